[tasks]
prove_small
prove_large
cover_small

[options]
prove_small: mode prove
prove_small: timeout 600
prove_large: mode prove
prove_large: timeout 600
cover_small: mode cover
cover_small: depth 24

[engines]
prove_small: abc pdr
prove_large: abc pdr
cover_small: smtbmc yices

[script]
prove_small: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_fifo.sv mhj_rr_arb.sv mhj_rac_banks.sv mhj_rac.sv mhj_bank_owner_fv.sv --top mhj_bank_owner_fv -G BUILD=mhj_pkg::BUILD_SMALL
prove_large: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_fifo.sv mhj_rr_arb.sv mhj_rac_banks.sv mhj_rac.sv mhj_bank_owner_fv.sv --top mhj_bank_owner_fv -G BUILD=mhj_pkg::BUILD_LARGE
cover_small: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_fifo.sv mhj_rr_arb.sv mhj_rac_banks.sv mhj_rac.sv mhj_bank_owner_fv.sv --top mhj_bank_owner_fv -G BUILD=mhj_pkg::BUILD_SMALL
prep -top mhj_bank_owner_fv

[files]
../rtl/common/mhj_pkg.sv
../rtl/common/mhj_fifo.sv
../rtl/common/mhj_rr_arb.sv
../rtl/rac/mhj_rac_banks.sv
../rtl/rac/mhj_rac.sv
mhj_bank_owner_fv.sv

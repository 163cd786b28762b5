[tasks]
prove_small
prove_small_free
prove_large
cover_small

[options]
prove_small: mode prove
prove_small: depth 4
prove_small: timeout 600
prove_small_free: mode prove
prove_small_free: timeout 600
prove_large: mode prove
prove_large: depth 4
prove_large: timeout 600
cover_small: mode cover
cover_small: depth 40

[engines]
prove_small: smtbmc yices
prove_small_free: abc pdr
prove_large: smtbmc yices
cover_small: smtbmc yices

[script]
prove_small: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_grant_bound_fv.sv --top mhj_grant_bound_fv -G BUILD=mhj_pkg::BUILD_SMALL -G FIXED_WEIGHTS=1
prove_small_free: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_grant_bound_fv.sv --top mhj_grant_bound_fv -G BUILD=mhj_pkg::BUILD_SMALL -G FIXED_WEIGHTS=0
prove_large: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_grant_bound_fv.sv --top mhj_grant_bound_fv -G BUILD=mhj_pkg::BUILD_LARGE -G FIXED_WEIGHTS=1
cover_small: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_grant_bound_fv.sv --top mhj_grant_bound_fv -G BUILD=mhj_pkg::BUILD_SMALL -G FIXED_WEIGHTS=1
prep -top mhj_grant_bound_fv

[files]
../rtl/common/mhj_pkg.sv
../rtl/common/mhj_rr_arb.sv
../rtl/sched/mhj_sched_wrr.sv
mhj_grant_bound_fv.sv

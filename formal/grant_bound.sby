[tasks]
prove_small
prove_small_free
prove_large
cover_small
prove_stage_small
cover_stage_small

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
prove_stage_small: mode prove
prove_stage_small: depth 4
prove_stage_small: timeout 600
cover_stage_small: mode cover
cover_stage_small: depth 40

[engines]
prove_small: smtbmc yices
prove_small_free: abc pdr
prove_large: smtbmc yices
cover_small: smtbmc yices
prove_stage_small: smtbmc yices
cover_stage_small: smtbmc yices

[script]
prove_small: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_grant_bound_fv.sv --top mhj_grant_bound_fv -G BUILD=mhj_pkg::BUILD_SMALL -G FIXED_WEIGHTS=1
prove_small_free: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_grant_bound_fv.sv --top mhj_grant_bound_fv -G BUILD=mhj_pkg::BUILD_SMALL -G FIXED_WEIGHTS=0
prove_large: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_grant_bound_fv.sv --top mhj_grant_bound_fv -G BUILD=mhj_pkg::BUILD_LARGE -G FIXED_WEIGHTS=1
cover_small: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_grant_bound_fv.sv --top mhj_grant_bound_fv -G BUILD=mhj_pkg::BUILD_SMALL -G FIXED_WEIGHTS=1
prove_stage_small: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_sched_grant.sv mhj_grant_stage_fv.sv --top mhj_grant_stage_fv -G BUILD=mhj_pkg::BUILD_SMALL
cover_stage_small: read_slang -D SYNTHESIS -D FORMAL mhj_pkg.sv mhj_rr_arb.sv mhj_sched_wrr.sv mhj_sched_grant.sv mhj_grant_stage_fv.sv --top mhj_grant_stage_fv -G BUILD=mhj_pkg::BUILD_SMALL
prove_small: prep -top mhj_grant_bound_fv
prove_small_free: prep -top mhj_grant_bound_fv
prove_large: prep -top mhj_grant_bound_fv
cover_small: prep -top mhj_grant_bound_fv
prove_stage_small: prep -top mhj_grant_stage_fv
cover_stage_small: prep -top mhj_grant_stage_fv

[files]
../rtl/common/mhj_pkg.sv
../rtl/common/mhj_rr_arb.sv
../rtl/sched/mhj_sched_wrr.sv
../rtl/sched/mhj_sched_grant.sv
mhj_grant_bound_fv.sv
mhj_grant_stage_fv.sv

-f rtl/common/common.f
-f rtl/common/models.f
rtl/sort/mhj_sort_pkg.sv
rtl/partition/mhj_part_pkg.sv
-f rtl/sched/sched.f
dv/unit/sched/tb_mhj_sched_job.sv
dv/unit/sched/tb_mhj_sched_seq_pass.sv
dv/unit/sched/tb_mhj_sched.sv

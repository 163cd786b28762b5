rtl/sched/mhj_sched_wrr.sv
rtl/sched/mhj_sched_loader.sv
rtl/sched/mhj_sched_seq.sv
rtl/sched/mhj_sched_sort.sv
rtl/sched/mhj_sched_part.sv
rtl/sched/mhj_sched_part_lock.sv
rtl/sched/mhj_sched_grant.sv
rtl/sched/mhj_sched_issue.sv
rtl/sched/mhj_sched.sv

-f rtl/common/common.f
-f rtl/common/models.f
rtl/key_norm/mhj_ht_in_queue.sv
dv/unit/ht_in_queue/tb_mhj_ht_in_queue.sv

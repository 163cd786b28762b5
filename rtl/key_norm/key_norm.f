rtl/key_norm/mhj_key_hash.sv
rtl/key_norm/mhj_key_norm_lane.sv
rtl/key_norm/mhj_key_norm.sv
rtl/key_norm/mhj_key_norm_queue.sv
rtl/key_norm/mhj_ht_in_queue.sv

-f rtl/common/common.f
-f rtl/key_norm/key_norm.f
dv/unit/key_norm/tb_mhj_key_norm.sv

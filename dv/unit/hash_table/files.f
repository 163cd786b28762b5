-f rtl/common/common.f
-f rtl/common/models.f
rtl/mem_port/mhj_mem_port_pkg.sv
-f rtl/hash_table/hash_table.f
dv/unit/hash_table/tb_mhj_ht_mem.sv
dv/unit/hash_table/tb_mhj_hash_table.sv

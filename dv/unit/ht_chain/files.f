-f rtl/common/common.f
-f rtl/common/models.f
rtl/mem_port/mhj_mem_port_pkg.sv
rtl/hash_table/mhj_ht_pkg.sv
rtl/hash_table/mhj_ht_chain_pkg.sv
rtl/hash_table/mhj_ht_chain_emit.sv
rtl/hash_table/mhj_ht_chain_match.sv
rtl/hash_table/mhj_ht_chain_scan.sv
rtl/hash_table/mhj_ht_share.sv
rtl/hash_table/mhj_ht_write_share.sv
rtl/hash_table/mhj_ht_chain_node.sv
rtl/hash_table/mhj_ht_chain.sv
dv/unit/ht_chain/tb_mhj_ht_chain.sv

rtl/hash_table/mhj_ht_pkg.sv
rtl/hash_table/mhj_ht_chain_pkg.sv
rtl/hash_table/mhj_ht_window.sv
rtl/hash_table/mhj_ht_compare.sv
rtl/hash_table/mhj_ht_bank.sv
rtl/hash_table/mhj_ht_scan.sv
rtl/hash_table/mhj_ht_out.sv
rtl/hash_table/mhj_ht_share.sv
rtl/hash_table/mhj_ht_write_share.sv
rtl/hash_table/mhj_ht_walks.sv
rtl/hash_table/mhj_ht_log_burst.sv
rtl/hash_table/mhj_ht_log.sv
rtl/hash_table/mhj_ht_chain_emit.sv
rtl/hash_table/mhj_ht_chain_match.sv
rtl/hash_table/mhj_ht_chain_scan.sv
rtl/hash_table/mhj_ht_chain_node.sv
rtl/hash_table/mhj_ht_chain.sv
rtl/hash_table/mhj_hash_table.sv

rtl/hash_table/mhj_ht_pkg.sv
rtl/hash_table/mhj_ht_window.sv
rtl/hash_table/mhj_ht_compare.sv
rtl/hash_table/mhj_ht_bank.sv
rtl/hash_table/mhj_ht_scan.sv
rtl/hash_table/mhj_ht_out.sv
rtl/hash_table/mhj_hash_table.sv

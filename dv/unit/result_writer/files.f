rtl/common/mhj_pkg.sv
rtl/mem_port/mhj_mem_port_pkg.sv
rtl/hash_table/mhj_ht_pkg.sv
rtl/hash_table/mhj_ht_chain_pkg.sv
rtl/common/mhj_fifo.sv
rtl/common/mhj_rr_arb.sv
rtl/common/mhj_spram.sv
rtl/common/mhj_banked_ram.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_64x256.sv
rtl/result_writer/mhj_result_writer_pack.sv
rtl/hash_table/mhj_ht_write_share.sv
rtl/result_writer/mhj_result_writer_burst.sv
rtl/result_writer/mhj_result_writer.sv
dv/unit/result_writer/tb_mhj_result_writer_env.sv
dv/unit/result_writer/tb_mhj_result_writer.sv

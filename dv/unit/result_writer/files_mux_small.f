rtl/common/mhj_pkg.sv
rtl/common/mhj_fifo.sv
rtl/result_writer/mhj_result_mux.sv
dv/unit/result_writer/tb_mhj_result_mux.sv

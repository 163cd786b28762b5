rtl/common/mhj_pkg.sv
rtl/common/mhj_fifo.sv
rtl/common/mhj_rr_arb.sv
-f rtl/host_if/host_if.f
dv/unit/host_if/tb_mhj_host_if_pkg.sv
dv/unit/host_if/tb_mhj_host_if.sv

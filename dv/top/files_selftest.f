dv/top/mhj_ref_pkg.sv
dv/top/mhj_axil_host_bfm.sv
dv/top/mhj_axi_mem_bfm.sv
dv/top/tb_bfm_selftest.sv

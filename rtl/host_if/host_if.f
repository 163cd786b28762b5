rtl/host_if/mhj_host_if_axil.sv
rtl/host_if/mhj_host_if_regs.sv
rtl/host_if/mhj_host_if_fetch.sv
rtl/host_if/mhj_host_if_cpl.sv
rtl/host_if/mhj_host_if.sv

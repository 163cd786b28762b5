-f rtl/mhj.f
-f rtl/common/models.f
+incdir+dv/top
dv/top/mhj_ref_pkg.sv
dv/top/mhj_tb_pkg.sv
dv/top/mhj_axil_host_bfm.sv
dv/top/mhj_axi_mem_bfm.sv
dv/top/tb_mhj_top.sv
dv/coverage/mhj_top_cover.sv

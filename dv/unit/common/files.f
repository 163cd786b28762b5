rtl/common/mhj_pkg.sv
rtl/common/mhj_fifo.sv
rtl/common/mhj_rr_arb.sv
rtl/common/mhj_spram.sv
rtl/common/mhj_banked_ram.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_64x256.sv
dv/unit/common/tb_mhj_common_spram_agent.sv
dv/unit/common/tb_mhj_common_banked_agent.sv
dv/unit/common/tb_mhj_common.sv

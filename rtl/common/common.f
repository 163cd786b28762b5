rtl/common/mhj_pkg.sv
rtl/common/mhj_fifo.sv
rtl/common/mhj_rr_arb.sv
rtl/common/mhj_spram.sv
rtl/common/mhj_banked_ram.sv

rtl/rac/mhj_rac_banks.sv
rtl/rac/mhj_rac.sv

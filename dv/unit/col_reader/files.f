-f rtl/common/common.f
-f rtl/common/models.f
-f rtl/col_reader/col_reader.f
dv/unit/col_reader/tb_mhj_col_reader.sv

-f rtl/common/common.f
-f rtl/common/models.f
-f rtl/rac/rac.f
dv/unit/rac/tb_mhj_rac.sv

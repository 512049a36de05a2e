-f rtl/l2_maint.f
dv/checkers/thb_l2_maint_chk.sv
dv/unit/l2_maint/tb_l2_maint.sv

+incdir+rtl
rtl/common/thb_prio_enc.v
rtl/l2/thb_l2_maint.v
dv/checkers/thb_l2_maint_chk.sv
dv/unit/l2_maint/tb_l2_maint.sv

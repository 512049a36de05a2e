+incdir+rtl
rtl/common/thb_prio_enc.v
rtl/l2/thb_l2_maint_sel.v
rtl/l2/thb_l2_maint_meta.v
rtl/l2/thb_l2_maint.v

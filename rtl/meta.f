+incdir+rtl
-f rtl/common.f
rtl/l2/thb_meta_surf.v
rtl/l2/thb_meta_trk.v
rtl/l2/thb_meta_wb.v
rtl/l2/thb_meta_arb.v
rtl/l2/thb_meta_walk.v
rtl/l2/thb_meta_decide.v
rtl/l2/thb_meta_pipe.v
rtl/l2/thb_meta_data.v
rtl/l2/thb_meta.v

+incdir+rtl
rtl/ras/thb_ras_surf.v
rtl/ras/thb_ras_err.v
rtl/ras/thb_ras_count.v
rtl/ras/thb_ras_maint.v
rtl/ras/thb_ras.v

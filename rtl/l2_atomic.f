+incdir+rtl
-f rtl/common.f
rtl/l2/thb_l2_atomic_alu.v
rtl/l2/thb_l2_atomic.v

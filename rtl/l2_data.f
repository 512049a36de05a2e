+incdir+rtl
-f rtl/common.f
rtl/l2/thb_l2_data_enc.v
rtl/l2/thb_l2_data_dec.v
rtl/l2/thb_l2_data_bank.v
rtl/l2/thb_l2_data_merge.v
rtl/l2/thb_l2_data_sched.v
rtl/l2/thb_l2_data.v
rtl/l2/thb_l2_scrub.v

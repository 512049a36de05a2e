+incdir+rtl
-f rtl/common.f
rtl/l2/thb_mif_free_list.v
rtl/l2/thb_mif_rd_queues.v
rtl/l2/thb_mif_rd_ar.v
rtl/l2/thb_mif_rd.v
rtl/l2/thb_mif_wbeat.v
rtl/l2/thb_mif_wbb_write.v
rtl/l2/thb_mif_wbb_alloc.v
rtl/l2/thb_mif_wbb_issue.v
rtl/l2/thb_mif_wbb.v
rtl/l2/thb_mif_wr.v
rtl/l2/thb_mif_amo.v
rtl/l2/thb_mif_wport.v
rtl/l2/thb_mif_core.v

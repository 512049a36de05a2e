+incdir+rtl
-f rtl/common.f
rtl/xbar/thb_xbar_alloc.v
rtl/xbar/thb_xbar_shared_queue.v
rtl/xbar/thb_xbar_rsp.v
rtl/xbar/thb_xbar_req_slice.v
rtl/xbar/thb_xbar_err.v
rtl/xbar/thb_xbar.v

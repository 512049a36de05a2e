+incdir+rtl
-f rtl/common.f
rtl/l1/thb_l1_array.v
rtl/l1/thb_l1_beat_enc.v
rtl/l1/thb_l1_beat_dec.v
rtl/l1/thb_l1_mshr.v
rtl/l1/thb_l1_wcb.v
rtl/l1/thb_l1_sendq.v
rtl/l1/thb_l1_wdata.v
rtl/l1/thb_l1_port.v
rtl/l1/thb_l1_events.v
rtl/l1/thb_l1_evq.v
rtl/l1/thb_l1_park.v
rtl/l1/thb_l1_queue.v
rtl/l1/thb_l1_hazard.v
rtl/l1/thb_l1_issue.v
rtl/l1/thb_l1_pipe.v
rtl/l1/thb_scope.v
rtl/l1/thb_l1_back.v
rtl/l1/thb_l1.v

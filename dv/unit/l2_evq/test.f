-f rtl/common.f
-f dv/checkers/common.f
rtl/l2/thb_l2_evq.v
dv/checkers/thb_l2_evq_chk.sv
dv/unit/l2_evq/tb_l2_evq.sv

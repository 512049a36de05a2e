+incdir+dv/common
-f rtl/xbar.f
-f dv/checkers/common.f
dv/checkers/thb_xbar_chk.sv
dv/checkers/thb_xbar_shared_queue_chk.sv
dv/unit/xbar/tb_xbar.sv

-f rtl/common.f
-f dv/checkers/common.f
rtl/l2/thb_l2_quar.v
dv/checkers/thb_l2_quar_chk.sv
dv/unit/l2_quar/tb_l2_quar.sv

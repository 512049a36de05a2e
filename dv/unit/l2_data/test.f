+incdir+dv/common
-f rtl/l2_data.f
-f dv/checkers/common.f
dv/checkers/thb_l2_data_chk.sv
dv/unit/l2_data/tb_l2_data.sv

+incdir+dv/common
-f rtl/l1.f
-f dv/checkers/common.f
dv/checkers/thb_l1_chk.sv
dv/checkers/thb_scope_chk.sv
dv/unit/l1/tb_l1.sv

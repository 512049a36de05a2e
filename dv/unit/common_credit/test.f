-f rtl/common.f
-f dv/checkers/common.f
dv/unit/common_credit/tb_common_credit.sv

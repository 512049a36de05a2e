-f rtl/common.f
-f dv/checkers/common.f
dv/unit/common_arb/tb_common_arb.sv

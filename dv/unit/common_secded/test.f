-f rtl/common.f
-f dv/checkers/common.f
dv/unit/common_secded/tb_common_secded.sv

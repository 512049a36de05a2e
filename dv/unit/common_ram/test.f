-f rtl/common.f
-f dv/checkers/common.f
dv/unit/common_ram/tb_common_ram.sv

-f rtl/common.f
-f dv/checkers/common.f
dv/unit/common_fifo/tb_common_fifo.sv

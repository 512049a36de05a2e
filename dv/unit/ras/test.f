-f rtl/ras.f
dv/checkers/thb_ras_chk.sv
dv/unit/ras/tb_ras.sv

-f rtl/ras.f
+incdir+dv/unit/ras
dv/checkers/thb_ras_chk.sv
dv/unit/ras/tb_ras.sv

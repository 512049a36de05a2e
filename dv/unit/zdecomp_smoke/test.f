+incdir+rtl
-f rtl/common.f
-f rtl/codec.f
dv/checkers/thb_fifo_chk.sv
dv/checkers/thb_zdecomp_chk.sv
dv/unit/zdecomp_smoke/tb_zdecomp_smoke.sv

+incdir+rtl
-f rtl/common.f
-f rtl/codec.f
dv/checkers/thb_credit_cnt_chk.sv
dv/checkers/thb_zcomp_chk.sv
dv/unit/zcomp_smoke/tb_zcomp_smoke.sv

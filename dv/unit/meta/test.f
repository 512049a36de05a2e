+incdir+rtl
-f rtl/meta.f
-f dv/checkers/common.f
dv/checkers/thb_meta_chk.sv
dv/unit/meta/tb_meta.sv

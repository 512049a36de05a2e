+incdir+rtl
-f rtl/common.f
-f rtl/codec.f
dv/checkers/thb_fifo_chk.sv
dv/checkers/thb_credit_cnt_chk.sv
dv/checkers/thb_zcomp_chk.sv
dv/checkers/thb_zdecomp_chk.sv
dv/model/thb_zcodec_ref_pkg.sv
dv/common/thb_zraster_pkg.sv
dv/unit/zcodec_rt/tb_zcodec_rt.sv

+incdir+rtl
-f rtl/common.f
-f rtl/codec.f
dv/checkers/thb_credit_cnt_chk.sv
dv/checkers/thb_zcomp_chk.sv
dv/model/thb_zcodec_ref_pkg.sv
dv/common/thb_zraster_pkg.sv
dv/model/thb_zcodec_stim_pkg.sv
dv/unit/zcomp/tb_zcomp.sv

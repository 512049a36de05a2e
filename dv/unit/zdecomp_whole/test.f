+incdir+rtl
-f rtl/common.f
-f rtl/codec.f
dv/checkers/thb_fifo_chk.sv
dv/checkers/thb_zdecomp_chk.sv
dv/model/thb_zcodec_ref_pkg.sv
dv/common/thb_zraster_pkg.sv
dv/model/thb_zcodec_stim_pkg.sv
dv/unit/zdecomp/tb_zdecomp.sv
dv/unit/zdecomp_whole/tb_zdecomp_whole.sv

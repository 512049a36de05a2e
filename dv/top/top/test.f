-f rtl/top.f
-f dv/checkers/top.f
dv/model/thb_ref_pkg.sv
dv/model/thb_zcodec_ref_pkg.sv
dv/common/thb_zraster_pkg.sv
dv/model/thb_zcodec_stim_pkg.sv
dv/common/thb_axi_mem.sv
dv/top/bfm/thb_core_bfm.sv
dv/top/bfm/thb_zb_bfm.sv
dv/top/bfm/thb_apb_bfm.sv
dv/top/bfm/thb_core_port_chk.sv
dv/top/bfm/thb_zb_port_chk.sv
+incdir+dv/top/top
dv/top/top/tb_top.sv

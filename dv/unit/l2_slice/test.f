+incdir+dv/common
+incdir+dv/unit/l2_slice
-f rtl/l2_slice.f
-f dv/checkers/common.f
dv/checkers/thb_l2_tag_chk.sv
dv/checkers/thb_l2_trk_chk.sv
dv/checkers/thb_l2_out_chk.sv
dv/checkers/thb_l2_trk_pool_chk.sv
dv/checkers/thb_l2_trk_pick_chk.sv
dv/checkers/thb_l2_adm_chk.sv
dv/checkers/thb_l2_atomic_chk.sv
dv/checkers/thb_l2_maint_chk.sv
dv/checkers/thb_l2_scrub_chk.sv
dv/checkers/thb_l2_slice_maint_chk.sv
dv/checkers/thb_l2_maint_hold_chk.sv
dv/checkers/thb_l2_evq_chk.sv
dv/checkers/thb_l2_quar_chk.sv
dv/checkers/thb_l2_zfill_chk.sv
dv/checkers/thb_l2_zevict_chk.sv
dv/checkers/thb_l2_code_chk.sv
dv/checkers/thb_zdecomp_chk.sv
dv/checkers/thb_l2_slice_amo_chk.sv
dv/checkers/thb_l2_dq_chk.sv
dv/common/thb_axi_mem.sv
dv/model/thb_zcodec_ref_pkg.sv
dv/common/thb_zraster_pkg.sv
dv/model/thb_zcodec_stim_pkg.sv
dv/unit/l2_atomic/thb_amo_ref_pkg.sv
dv/unit/l2_slice/tb_l2_slice.sv

dv/checkers/thb_l1_chk.sv
dv/checkers/thb_scope_chk.sv
dv/checkers/thb_xbar_chk.sv
dv/checkers/thb_xbar_shared_queue_chk.sv
dv/checkers/thb_l2_tag_chk.sv
dv/checkers/thb_l2_trk_chk.sv
dv/checkers/thb_l2_out_chk.sv
dv/checkers/thb_l2_trk_pool_chk.sv
dv/checkers/thb_l2_trk_pick_chk.sv
dv/checkers/thb_l2_atomic_chk.sv
dv/checkers/thb_l2_maint_chk.sv
dv/checkers/thb_l2_scrub_chk.sv
dv/checkers/thb_l2_slice_maint_chk.sv
dv/checkers/thb_l2_maint_hold_chk.sv
dv/checkers/thb_l2_slice_amo_chk.sv
dv/checkers/thb_l2_dq_chk.sv
dv/checkers/thb_l2_data_chk.sv
dv/checkers/thb_l2_zfill_chk.sv
dv/checkers/thb_zdecomp_chk.sv
dv/checkers/thb_mif_chk.sv
dv/checkers/thb_ras_chk.sv
dv/checkers/thb_l2_evq_chk.sv
dv/checkers/thb_l2_quar_chk.sv

+incdir+rtl
rtl/common/thb_fifo.v
rtl/common/thb_fifo_ram.v
rtl/common/thb_rr_arb.v
rtl/common/thb_prio_enc.v
rtl/common/thb_credit_cnt.v
rtl/common/thb_secded_enc.v
rtl/common/thb_secded_dec.v
rtl/common/thb_parity.v
rtl/common/thb_ram_sp.v
rtl/common/thb_ram_1r1w.v
rtl/l1/thb_l1_array.v
rtl/l1/thb_l1_beat_enc.v
rtl/l1/thb_l1_beat_dec.v
rtl/l1/thb_l1_mshr.v
rtl/l1/thb_l1_wcb.v
rtl/l1/thb_l1_sendq.v
rtl/l1/thb_l1_wdata.v
rtl/l1/thb_l1_port.v
rtl/l1/thb_l1_events.v
rtl/l1/thb_l1_evq.v
rtl/l1/thb_l1_park.v
rtl/l1/thb_l1_queue.v
rtl/l1/thb_l1_hazard.v
rtl/l1/thb_l1_issue.v
rtl/l1/thb_l1_pipe.v
rtl/l1/thb_scope.v
rtl/l1/thb_l1_back.v
rtl/l1/thb_l1.v
rtl/xbar/thb_xbar_alloc.v
rtl/xbar/thb_xbar_shared_queue.v
rtl/xbar/thb_xbar_rsp.v
rtl/xbar/thb_xbar_req_slice.v
rtl/xbar/thb_xbar_err.v
rtl/xbar/thb_xbar.v
rtl/l2/thb_l2_data_enc.v
rtl/l2/thb_l2_data_dec.v
rtl/l2/thb_l2_data_bank.v
rtl/l2/thb_l2_data_merge.v
rtl/l2/thb_l2_data_sched.v
rtl/l2/thb_l2_data.v
rtl/l2/thb_mif_free_list.v
rtl/l2/thb_mif_rd_queues.v
rtl/l2/thb_mif_rd_ar.v
rtl/l2/thb_mif_rd.v
rtl/l2/thb_mif_wbeat.v
rtl/l2/thb_mif_wbb_write.v
rtl/l2/thb_mif_wbb_alloc.v
rtl/l2/thb_mif_wbb_issue.v
rtl/l2/thb_mif_wbb.v
rtl/l2/thb_mif_wr.v
rtl/l2/thb_mif_amo.v
rtl/l2/thb_mif_wport.v
rtl/l2/thb_mif_core.v
rtl/l2/thb_l2_adm.v
rtl/l2/thb_l2_dq.v
rtl/l2/thb_l2_out_hold.v
rtl/l2/thb_l2_out.v
rtl/l2/thb_meta_surf.v
rtl/l2/thb_meta_trk.v
rtl/l2/thb_meta_wb.v
rtl/l2/thb_meta_arb.v
rtl/l2/thb_meta_walk.v
rtl/l2/thb_meta_decide.v
rtl/l2/thb_meta_pipe.v
rtl/l2/thb_meta_data.v
rtl/l2/thb_meta.v
rtl/codec/thb_zbp_encode.v
rtl/codec/thb_zcomp_ref_field.v
rtl/codec/thb_zcomp_fit.v
rtl/codec/thb_zcomp_region.v
rtl/codec/thb_zcomp_lane.v
rtl/codec/thb_zcomp_stats.v
rtl/codec/thb_zcomp_ofs.v
rtl/codec/thb_zcomp_pack.v
rtl/codec/thb_zcomp.v
rtl/codec/thb_zbp_decode.v
rtl/codec/thb_zdecomp_code.v
rtl/codec/thb_zdecomp_ref.v
rtl/codec/thb_zdecomp_count.v
rtl/codec/thb_zdecomp_tile.v
rtl/codec/thb_zdecomp_subtile.v
rtl/codec/thb_zdecomp_decode.v
rtl/codec/thb_zdecomp_lane.v
rtl/codec/thb_zdecomp_lane_ctl.v
rtl/codec/thb_zdecomp.v
rtl/l2/thb_l2_code.v
rtl/l2/thb_l2_zfill.v
rtl/l2/thb_l2_zevict.v
rtl/l2/thb_l2_tag_lookup.v
rtl/l2/thb_l2_tag_final.v
rtl/l2/thb_l2_tag_maint_act.v
rtl/l2/thb_l2_tag_req.v
rtl/l2/thb_l2_tag_act.v
rtl/l2/thb_l2_tag_choose.v
rtl/l2/thb_l2_tag_decide.v
rtl/l2/thb_l2_tag_arb.v
rtl/l2/thb_l2_tag_ram.v
rtl/l2/thb_l2_tag_gen.v
rtl/l2/thb_l2_tag_check.v
rtl/l2/thb_l2_tag_write.v
rtl/l2/thb_l2_tag_stage.v
rtl/l2/thb_l2_tag_na.v
rtl/l2/thb_l2_tag_pair.v
rtl/l2/thb_l2_tag.v
rtl/l2/thb_l2_trk_pool.v
rtl/l2/thb_l2_trk_fill.v
rtl/l2/thb_l2_trk_line.v
rtl/l2/thb_l2_trk_pick.v
rtl/l2/thb_l2_trk_work.v
rtl/l2/thb_l2_trk.v
rtl/l2/thb_l2_atomic_alu.v
rtl/l2/thb_l2_atomic.v
rtl/l2/thb_l2_slice_amo_result.v
rtl/l2/thb_l2_slice_amo.v
rtl/l2/thb_l2_scrub.v
rtl/l2/thb_l2_maint_sel.v
rtl/l2/thb_l2_maint_meta.v
rtl/l2/thb_l2_maint.v
rtl/l2/thb_l2_maint_hold.v
rtl/l2/thb_l2_slice_maint_report.v
rtl/l2/thb_l2_slice_maint.v
rtl/l2/thb_l2_evq.v
rtl/l2/thb_l2_quar.v
rtl/l2/thb_l2_qgate.v
rtl/l2/thb_l2_slice_zpath.v
rtl/l2/thb_l2_slice_err.v
rtl/l2/thb_l2_slice.v
rtl/ras/thb_ras_surf.v
rtl/ras/thb_ras_err.v
rtl/ras/thb_ras_count.v
rtl/ras/thb_ras_maint.v
rtl/ras/thb_ras.v
rtl/top/thb_top.v

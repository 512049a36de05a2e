+incdir+rtl
rtl/codec/thb_zbp_encode.v
rtl/codec/thb_zbp_decode.v
rtl/codec/thb_zcomp_ref_field.v
rtl/codec/thb_zcomp_fit.v
rtl/codec/thb_zcomp_region.v
rtl/codec/thb_zcomp_lane.v
rtl/codec/thb_zcomp_stats.v
rtl/codec/thb_zcomp_ofs.v
rtl/codec/thb_zcomp_pack.v
rtl/codec/thb_zcomp.v
rtl/codec/thb_zdecomp_code.v
rtl/codec/thb_zdecomp_ref.v
rtl/codec/thb_zdecomp_count.v
rtl/codec/thb_zdecomp_tile.v
rtl/codec/thb_zdecomp_subtile.v
rtl/codec/thb_zdecomp_decode.v
rtl/codec/thb_zdecomp_lane.v
rtl/codec/thb_zdecomp_lane_ctl.v
rtl/codec/thb_zdecomp.v

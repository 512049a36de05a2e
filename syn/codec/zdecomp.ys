# =============================================================================
# zdecomp.ys : Yosys synthesis of thb_zdecomp alone for ASAP7
# =============================================================================
# Run from the repository root after the slow-corner libraries are unpacked
# into build/zdecomp/lib (see the timing section of the unit datasheet).

read_liberty -lib build/zdecomp/lib/SEQ_RVT_SS_nldm_220123.lib
read_liberty -lib build/zdecomp/lib/INVBUF_RVT_SS_nldm_220122.lib
read_liberty -lib build/zdecomp/lib/SIMPLE_RVT_SS_nldm_211120.lib
read_liberty -lib build/zdecomp/lib/AO_RVT_SS_nldm_211120.lib
read_liberty -lib build/zdecomp/lib/OA_RVT_SS_nldm_211120.lib

read_verilog -sv -Irtl \
  rtl/common/thb_fifo.v \
  rtl/codec/thb_zbp_decode.v \
  rtl/codec/thb_zdecomp_code.v \
  rtl/codec/thb_zdecomp_ref.v \
  rtl/codec/thb_zdecomp_count.v \
  rtl/codec/thb_zdecomp_tile.v \
  rtl/codec/thb_zdecomp_subtile.v \
  rtl/codec/thb_zdecomp_decode.v \
  rtl/codec/thb_zdecomp_lane.v \
  rtl/codec/thb_zdecomp_lane_ctl.v \
  rtl/codec/thb_zdecomp.v
hierarchy -check -top thb_zdecomp

# The lane control copies and the beat FIFO slices stay separate instances.
# Each holds its own copy of a high-fanout register, and flattening would let
# opt_merge fold the copies back into one.
setattr -set keep_hierarchy 1 c:*u_control c:*g_out*u_fifo

synth -flatten -top thb_zdecomp
opt_clean -purge

dfflibmap -liberty build/zdecomp/lib/SEQ_RVT_SS_nldm_220123.lib

# Delay mapping, then buffering and sizing of the high-fanout selects. Without
# the last four steps the netlist keeps unbuffered nets of several thousand
# loads, which no placed design would have.
abc -D 2083 \
  -script +strash;&get,-n;&fraig,-x;&put;scorr;dc2;strash;&get,-n;&dch,-f;&nf,{D};&put;buffer,-c;topo;stime,-c;upsize,-c;dnsize,-c \
  -liberty build/zdecomp/lib/SEQ_RVT_SS_nldm_220123.lib \
  -liberty build/zdecomp/lib/INVBUF_RVT_SS_nldm_220122.lib \
  -liberty build/zdecomp/lib/SIMPLE_RVT_SS_nldm_211120.lib \
  -liberty build/zdecomp/lib/AO_RVT_SS_nldm_211120.lib \
  -liberty build/zdecomp/lib/OA_RVT_SS_nldm_211120.lib
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

tee -o build/zdecomp/stat.txt stat -top thb_zdecomp \
  -liberty build/zdecomp/lib/SEQ_RVT_SS_nldm_220123.lib \
  -liberty build/zdecomp/lib/INVBUF_RVT_SS_nldm_220122.lib \
  -liberty build/zdecomp/lib/SIMPLE_RVT_SS_nldm_211120.lib \
  -liberty build/zdecomp/lib/AO_RVT_SS_nldm_211120.lib \
  -liberty build/zdecomp/lib/OA_RVT_SS_nldm_211120.lib
write_verilog -noattr -noexpr build/zdecomp/thb_zdecomp_netlist.v

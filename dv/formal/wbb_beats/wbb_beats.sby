# =============================================================================
# wbb_beats.sby
# W beat order and contents of thb_mif_wbb, bounded
# =============================================================================

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_verilog -I. thb_secded_enc.v thb_secded_dec.v thb_fifo.v thb_ram_1r1w.v thb_mif_free_list.v
read_verilog -I. thb_mif_wbb_write.v thb_mif_wbb_alloc.v thb_mif_wbeat.v thb_mif_wbb_issue.v thb_mif_wbb.v
read -formal -I. thb_wbb_order_formal.sv
chparam -set LINES 0 thb_wbb_order_formal
prep -top thb_wbb_order_formal
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
thb_defs.vh dv/formal/wbb_order/thb_wbb_beats_defs.vh
thb_defs_base.vh rtl/thb_defs.vh
thb_secded_enc.v dv/formal/mshr_merge/thb_secded_enc_ideal.v
thb_secded_dec.v dv/formal/mshr_merge/thb_secded_dec_ideal.v
rtl/common/thb_fifo.v
rtl/common/thb_ram_1r1w.v
rtl/l2/thb_mif_free_list.v
rtl/l2/thb_mif_wbb_write.v
rtl/l2/thb_mif_wbb_alloc.v
rtl/l2/thb_mif_wbeat.v
rtl/l2/thb_mif_wbb_issue.v
rtl/l2/thb_mif_wbb.v
dv/formal/wbb_order/thb_wbb_order_formal.sv

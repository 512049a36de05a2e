# =============================================================================
# mshr_merge.sby
# Merge and answer order of thb_l1_mshr at two MSHRs of two requests
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I. thb_secded_enc.v thb_secded_dec.v thb_prio_enc.v thb_parity.v thb_ram_1r1w.v thb_l1_mshr.v
read -formal -I. thb_mshr_merge_formal.sv
prep -top thb_mshr_merge_formal
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
thb_defs.vh dv/formal/mshr_merge/thb_mshr_formal_defs.vh
thb_defs_base.vh rtl/thb_defs.vh
l1/thb_l1_fields.vh dv/formal/mshr_merge/thb_mshr_formal_fields.vh
thb_l1_fields_base.vh rtl/l1/thb_l1_fields.vh
thb_secded_enc.v dv/formal/mshr_merge/thb_secded_enc_ideal.v
thb_secded_dec.v dv/formal/mshr_merge/thb_secded_dec_ideal.v
rtl/common/thb_prio_enc.v
rtl/common/thb_parity.v
rtl/common/thb_ram_1r1w.v
rtl/l1/thb_l1_mshr.v
dv/formal/mshr_merge/thb_mshr_merge_formal.sv

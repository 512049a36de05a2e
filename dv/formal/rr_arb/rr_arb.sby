# =============================================================================
# rr_arb.sby
# One-hot grant and bounded wait of thb_rr_arb
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog thb_prio_enc.v thb_rr_arb.v
read -formal thb_rr_arb_formal.sv
chparam -set N 4 thb_rr_arb_formal
prep -top thb_rr_arb_formal

[files]
rtl/common/thb_prio_enc.v
rtl/common/thb_rr_arb.v
dv/formal/rr_arb/thb_rr_arb_formal.sv

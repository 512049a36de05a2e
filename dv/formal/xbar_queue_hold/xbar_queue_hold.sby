# =============================================================================
# xbar_queue_hold.sby
# Crossbar queue order with the read port held
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog thb_secded_enc.v thb_secded_dec.v thb_prio_enc.v thb_rr_arb.v thb_ram_1r1w.v thb_xbar_shared_queue.v
read -formal thb_formal_tag.sv thb_xbar_queue_formal.sv
chparam -set ONE_POP 0 -set HOLD 1 -set FREE_W 0 -set WAIT_LIMIT 4 thb_xbar_queue_formal
prep -top thb_xbar_queue_formal

[files]
rtl/thb_defs.vh
common/thb_secded_columns.vh rtl/common/thb_secded_columns.vh
rtl/common/thb_secded_enc.v
rtl/common/thb_secded_dec.v
rtl/common/thb_prio_enc.v
rtl/common/thb_rr_arb.v
rtl/common/thb_ram_1r1w.v
rtl/xbar/thb_xbar_shared_queue.v
dv/formal/xbar_queue/thb_xbar_queue_formal.sv
dv/common/thb_formal_tag.sv

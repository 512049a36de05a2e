# =============================================================================
# fifo.sby
# Order, loss and duplication of thb_fifo at DEPTH 3
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog thb_fifo.v
read -formal thb_formal_tag.sv thb_fifo_formal.sv
chparam -set RAM 0 -set WIDTH 4 -set DEPTH 3 thb_fifo_formal
prep -top thb_fifo_formal

[files]
rtl/common/thb_fifo.v
dv/formal/fifo/thb_fifo_formal.sv
dv/common/thb_formal_tag.sv

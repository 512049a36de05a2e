# =============================================================================
# fifo_ram.sby
# Order, loss and duplication of thb_fifo_ram at DEPTH 5
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog thb_ram_1r1w.v thb_fifo_ram.v
read -formal thb_formal_tag.sv thb_fifo_formal.sv
chparam -set RAM 1 -set WIDTH 4 -set DEPTH 5 thb_fifo_formal
prep -top thb_fifo_formal

[files]
rtl/common/thb_ram_1r1w.v
rtl/common/thb_fifo_ram.v
dv/formal/fifo/thb_fifo_formal.sv
dv/common/thb_formal_tag.sv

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

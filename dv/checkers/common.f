dv/checkers/thb_fifo_chk.sv
dv/checkers/thb_rr_arb_chk.sv
dv/checkers/thb_credit_cnt_chk.sv
dv/checkers/thb_ram_chk.sv

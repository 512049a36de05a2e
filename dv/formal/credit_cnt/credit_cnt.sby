# =============================================================================
# credit_cnt.sby
# Credit count balance of thb_credit_cnt at MAX 5
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog thb_credit_cnt.v
read -formal thb_credit_cnt_formal.sv
prep -top thb_credit_cnt_formal

[files]
rtl/common/thb_credit_cnt.v
dv/formal/credit_cnt/thb_credit_cnt_formal.sv

-f rtl/l2_atomic.f
-f dv/checkers/common.f
dv/checkers/thb_l2_atomic_chk.sv
dv/unit/l2_atomic/thb_amo_ref_pkg.sv
dv/unit/l2_atomic/tb_l2_atomic.sv

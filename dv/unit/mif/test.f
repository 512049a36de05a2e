+incdir+rtl
-f rtl/mif.f
dv/common/thb_axi_mem.sv
-f dv/checkers/common.f
dv/checkers/thb_mif_chk.sv
dv/checkers/thb_mif_wbb_chk.sv
dv/unit/l2_atomic/thb_amo_ref_pkg.sv
dv/unit/mif/tb_mif.sv

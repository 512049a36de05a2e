dv/model/thb_ref_pkg.sv
dv/unit/ref_model/tb_ref_model.sv

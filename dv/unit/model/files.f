rtl/bdl_pkg.sv
dv/model/bdl_ref_pkg.sv
dv/model/bdl_ref_pallas_pkg.sv
dv/unit/model/tb_model.sv

rtl/bdl_pkg.sv
rtl/bdl_scalar.sv
dv/unit/scalar/tb_scalar.sv

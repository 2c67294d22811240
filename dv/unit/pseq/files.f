rtl/bdl_pkg.sv
rtl/bdl_pseq.sv
dv/unit/pseq/tb_pseq.sv

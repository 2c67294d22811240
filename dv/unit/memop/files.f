rtl/bdl_pkg.sv
rtl/bdl_tbuild.sv
rtl/bdl_memop.sv
dv/unit/memop/tb_memop.sv

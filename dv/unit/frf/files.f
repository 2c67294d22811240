rtl/bdl_pkg.sv
rtl/bdl_tsqrt_pkg.sv
rtl/bdl_alu.sv
rtl/bdl_frf.sv
dv/unit/frf/tb_frf.sv

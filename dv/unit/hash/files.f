rtl/bdl_pkg.sv
rtl/bdl_hash.sv
dv/unit/hash/tb_hash.sv

rtl/bdl_pkg.sv
rtl/bdl_hash.sv
dv/unit/hash/tb_hash.sv
dv/formal/bdl_zero_hash_chk.sv
dv/formal/bdl_zero_hash_bind.sv

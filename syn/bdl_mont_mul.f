rtl/bdl_pkg.sv
rtl/bdl_csa_tree.sv
rtl/bdl_mont_resolve.sv
rtl/bdl_mont_mul.sv

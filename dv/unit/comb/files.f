rtl/bdl_pkg.sv
rtl/bdl_rst_sync.sv
rtl/bdl_sram_sp.sv
rtl/bdl_comb.sv
dv/unit/comb/tb_comb.sv

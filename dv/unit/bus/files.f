rtl/bdl_pkg.sv
rtl/bdl_axi_mgr.sv
rtl/bdl_ring.sv
rtl/bdl_bus.sv
dv/common/bdl_axi_mem.sv
dv/unit/bus/tb_bus.sv

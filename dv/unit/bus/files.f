rtl/bdl_pkg.sv
rtl/bdl_axi_mgr.sv
rtl/bdl_ring.sv
rtl/bdl_ring_fetch.sv
rtl/bdl_bus.sv
dv/common/bdl_axi_mem.sv
dv/unit/bus/tb_bus.sv
dv/formal/bdl_ring_order_chk.sv
dv/formal/bdl_ring_order_bind.sv
dv/formal/bdl_zero_mgr_chk.sv
dv/formal/bdl_zero_mgr_bind.sv

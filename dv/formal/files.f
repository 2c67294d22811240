rtl/bdl_pkg.sv
rtl/bdl_slot_sched.sv
dv/formal/bdl_slot_iso.sv
dv/formal/tb_slot_iso.sv

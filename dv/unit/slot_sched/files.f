rtl/bdl_pkg.sv
rtl/bdl_slot_sched.sv
dv/unit/slot_sched/tb_slot_sched.sv

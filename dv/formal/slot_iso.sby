[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL bdl_pkg.sv bdl_slot_sched.sv bdl_slot_iso.sv --top bdl_slot_iso
prep -top bdl_slot_iso
async2sync
chformal -assume -early

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_slot_sched.sv
bdl_slot_iso.sv

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G Checks=9'b010011000 bdl_pkg.sv bdl_axi_mgr.sv bdl_ring.sv bdl_ring_fetch.sv bdl_bus.sv bdl_ring_order_chk.sv bdl_ring_order_env.sv --top bdl_ring_order_env
prep -top bdl_ring_order_env
async2sync
chformal -assume -early
flatten
setundef -undriven -anyseq
setundef -anyseq
opt -keepdc -fast
techmap
opt -keepdc -fast
setundef -anyseq
opt_clean

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_axi_mgr.sv
../../rtl/bdl_ring.sv
../../rtl/bdl_ring_fetch.sv
../../rtl/bdl_bus.sv
bdl_ring_order_chk.sv
bdl_ring_order_env.sv

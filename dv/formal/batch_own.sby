[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL bdl_pkg.sv bdl_sram_free.sv bdl_comb.sv bdl_batch_own_chk.sv bdl_batch_own_bind.sv bdl_batch_own_env.sv --top bdl_batch_own_env
prep -top bdl_batch_own_env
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
../../rtl/bdl_comb.sv
bdl_sram_free.sv
bdl_batch_own_chk.sv
bdl_batch_own_bind.sv
bdl_batch_own_env.sv

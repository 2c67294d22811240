[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL bdl_pkg.sv bdl_hash.sv bdl_zero_hash_chk.sv bdl_zero_hash_bind.sv bdl_zero_hash_env.sv --top bdl_zero_hash_env
prep -top bdl_zero_hash_env
async2sync
chformal -assume -early
flatten
setundef -undriven -anyseq
setundef -anyseq
opt -keepdc -fast

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_hash.sv
bdl_zero_hash_chk.sv
bdl_zero_hash_bind.sv
bdl_zero_hash_env.sv

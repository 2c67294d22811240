[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL bdl_pkg.sv bdl_keyslot.sv bdl_key_res_chk.sv bdl_key_res_bind.sv bdl_key_res_env.sv --top bdl_key_res_env
prep -top bdl_key_res_env
async2sync
chformal -assume -early
flatten
setundef -undriven -anyseq
setundef -anyseq
opt -keepdc -fast

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_keyslot.sv
bdl_key_res_chk.sv
bdl_key_res_bind.sv
bdl_key_res_env.sv

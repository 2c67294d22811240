[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL bdl_pkg.sv bdl_axi_mgr.sv bdl_zero_mgr_chk.sv bdl_zero_mgr_bind.sv bdl_zero_mgr_env.sv --top bdl_zero_mgr_env
prep -top bdl_zero_mgr_env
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
bdl_zero_mgr_chk.sv
bdl_zero_mgr_bind.sv
bdl_zero_mgr_env.sv

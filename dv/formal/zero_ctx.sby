[options]
mode prove

[engines]
# SymbiYosys already gives PDR the -l switch, and a second one turns its
# anytime schedule off, so that no output is dropped on a time limit and
# retried, and each run takes the same path whatever the load.
abc pdr -l

[script]
read_slang -D FORMAL bdl_pkg.sv bdl_engine_free.sv bdl_ctx_job.sv bdl_ctx_intake.sv bdl_segdec.sv bdl_ctx_hash.sv bdl_ctx.sv bdl_zero_ctx_chk.sv bdl_zero_ctx_bind.sv bdl_zero_ctx_env.sv --top bdl_zero_ctx_env
prep -top bdl_zero_ctx_env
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
../../rtl/bdl_ctx_job.sv
../../rtl/bdl_ctx_intake.sv
../../rtl/bdl_segdec.sv
../../rtl/bdl_ctx_hash.sv
../../rtl/bdl_ctx.sv
bdl_engine_free.sv
bdl_zero_ctx_chk.sv
bdl_zero_ctx_bind.sv
bdl_zero_ctx_env.sv

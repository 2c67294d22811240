[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL bdl_pkg.sv bdl_tsqrt_pkg.sv bdl_ucode_pkg.sv bdl_alu.sv bdl_frf.sv bdl_pseq.sv bdl_scalar.sv bdl_tbuild.sv bdl_memop.sv bdl_engine.sv bdl_zero_eng_chk.sv bdl_zero_eng_bind.sv bdl_zero_eng_env.sv --top bdl_zero_eng_env

# Constant tables cut to free values
# A table read is a $bmux whose data input is all constant. Its output is
# made free in every cycle, which only adds traces. The tables hold public
# curve data, and the square-root table alone made the netlist checks take
# most of the run.
select -set tables t:$bmux t:$bmux %ci1:+$bmux[A] w:* %i %co1:+$bmux[A] t:$bmux %i %d
select -set table_out @tables %co1:+$bmux[Y] w:* %i
delete @tables
setundef -undriven -anyseq @table_out

prep -top bdl_zero_eng_env
async2sync
chformal -assume -early
flatten
setundef -undriven -anyseq
setundef -anyseq
opt -keepdc -fast

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_tsqrt_pkg.sv
../../rtl/bdl_ucode_pkg.sv
../../rtl/bdl_alu.sv
../../rtl/bdl_frf.sv
../../rtl/bdl_pseq.sv
../../rtl/bdl_scalar.sv
../../rtl/bdl_tbuild.sv
../../rtl/bdl_memop.sv
../../rtl/bdl_engine.sv
bdl_zero_eng_chk.sv
bdl_zero_eng_bind.sv
bdl_zero_eng_env.sv

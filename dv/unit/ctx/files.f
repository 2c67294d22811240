rtl/bdl_pkg.sv
rtl/bdl_ctx_job.sv
rtl/bdl_ctx_intake.sv
rtl/bdl_segdec.sv
rtl/bdl_ctx_hash.sv
rtl/bdl_ctx.sv
dv/unit/ctx/bdl_engine_model.sv
dv/unit/ctx/tb_ctx.sv
dv/formal/bdl_zero_ctx_chk.sv
dv/formal/bdl_zero_ctx_bind.sv

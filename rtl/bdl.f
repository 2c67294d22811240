rtl/bdl_pkg.sv
rtl/bdl_tsqrt_pkg.sv
rtl/bdl_ucode_pkg.sv
rtl/bdl_csa_tree.sv
rtl/bdl_mont_resolve.sv
rtl/bdl_mont_mul.sv
rtl/bdl_alu.sv
rtl/bdl_frf.sv
rtl/bdl_slot_sched.sv
rtl/bdl_pseq.sv
rtl/bdl_scalar.sv
rtl/bdl_tbuild.sv
rtl/bdl_memop.sv
rtl/bdl_engine.sv
rtl/bdl_ucode_rom.sv
rtl/bdl_sram_sp.sv
rtl/bdl_comb.sv
rtl/bdl_keyslot.sv
rtl/bdl_csr.sv
rtl/bdl_rst_sync.sv
rtl/bdl_fault.sv
rtl/bdl_ring.sv
rtl/bdl_ring_fetch.sv
rtl/bdl_axi_mgr.sv
rtl/bdl_bus.sv
rtl/bdl_ctx_job.sv
rtl/bdl_ctx_intake.sv
rtl/bdl_segdec.sv
rtl/bdl_ctx_hash.sv
rtl/bdl_ctx.sv
rtl/bdl_hash.sv
rtl/bdl_glue.sv
rtl/bdl_ecp_top.sv

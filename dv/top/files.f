+incdir+dv/top
+incdir+dv/common
-f rtl/bdl.f
dv/model/bdl_ref_pkg.sv
dv/model/bdl_ref_pallas_pkg.sv
dv/common/bdl_axil_host.sv
dv/common/bdl_axi_mem.sv
dv/common/bdl_entropy_src.sv
dv/top/bdl_cover.sv
dv/top/tb_top.sv
dv/formal/bdl_ring_order_chk.sv
dv/formal/bdl_ring_order_bind.sv
dv/formal/bdl_zero_ctx_chk.sv
dv/formal/bdl_zero_ctx_bind.sv
dv/formal/bdl_zero_eng_chk.sv
dv/formal/bdl_zero_eng_bind.sv
dv/formal/bdl_zero_mgr_chk.sv
dv/formal/bdl_zero_mgr_bind.sv
dv/formal/bdl_batch_own_chk.sv
dv/formal/bdl_batch_own_bind.sv
dv/formal/bdl_zero_hash_chk.sv
dv/formal/bdl_zero_hash_bind.sv
dv/formal/bdl_key_res_chk.sv
dv/formal/bdl_key_res_bind.sv

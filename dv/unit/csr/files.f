rtl/bdl_pkg.sv
rtl/bdl_rst_sync.sv
rtl/bdl_fault.sv
rtl/bdl_keyslot.sv
rtl/bdl_csr.sv
dv/common/bdl_axil_host.sv
dv/unit/csr/tb_csr.sv
dv/formal/bdl_key_res_chk.sv
dv/formal/bdl_key_res_bind.sv

+incdir+dv/common
rtl/bdl_pkg.sv
dv/model/bdl_ref_pkg.sv
dv/common/bdl_axil_host.sv
dv/common/bdl_axi_mem.sv
dv/common/bdl_entropy_src.sv
dv/gate/tb_gate.sv

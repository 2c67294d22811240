+incdir+dv/top
-f rtl/bdl.f
dv/model/bdl_ref_pkg.sv
dv/common/bdl_axil_host.sv
dv/common/bdl_axi_mem.sv
dv/common/bdl_entropy_src.sv
dv/top/bdl_cover.sv
dv/top/tb_top.sv

rtl/bdl_pkg.sv
rtl/bdl_segdec.sv
dv/unit/segdec/tb_segdec.sv

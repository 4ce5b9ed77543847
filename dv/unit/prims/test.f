+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_stream_check.sv
rtl/common/fb_scalar_check.sv
rtl/common/fb_compound_add.sv
rtl/common/fb_fp32_add.sv
rtl/common/fb_fp32_mul.sv
rtl/common/fb_fp32_minmax.sv
rtl/cluster/fb_value_unit_alu.sv
rtl/cluster/fb_repeat.sv
rtl/cluster/fb_crd_drop.sv
rtl/cluster/fb_value_unit.sv
rtl/cluster/fb_reducer.sv
-CFLAGS -O2
dv/unit/prims/tb_prims_fp.c
dv/unit/prims/tb_prims.sv

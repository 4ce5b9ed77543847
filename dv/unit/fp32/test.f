+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_compound_add.sv
rtl/common/fb_fp32_add.sv
rtl/common/fb_fp32_mul.sv
rtl/common/fb_fp32_minmax.sv
-CFLAGS -O2
dv/unit/fp32/fp32_model.c
dv/unit/fp32/tb_fp32.sv

+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_stream_check.sv
rtl/common/fb_scalar_check.sv
rtl/cluster/fb_isect.sv
dv/unit/isect/tb_isect.sv

+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/cluster/fb_xbar.sv
dv/unit/xbar/tb_xbar.sv

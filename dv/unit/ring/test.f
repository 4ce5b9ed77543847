+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/cluster/fb_ring_link.sv
rtl/cluster/fb_ring_stop.sv
rtl/top/fb_ring.sv
dv/unit/ring/tb_ring.sv

+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_rr_arb.sv
rtl/cluster/fb_xbar.sv
rtl/cluster/fb_ring_link.sv
rtl/cluster/fb_ring_stop.sv
formal/fb_fifo_props.sv
formal/fb_rr_arb_props.sv
formal/fb_lb_arb_props.sv
formal/fb_xbar_props.sv
formal/fb_ring_props.sv
formal/tb_fb_props.sv

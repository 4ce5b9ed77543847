+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_skid.sv
rtl/common/fb_rr_arb.sv
rtl/common/fb_rst_sync.sv
-f rtl/asap7/asap7_sim.f
dv/unit/common/tb_common.sv

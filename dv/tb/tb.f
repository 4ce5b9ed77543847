+incdir+rtl/include
+incdir+dv/tb
dv/tb/fb_mem_pkg.sv
dv/tb/fb_model_pkg.sv
dv/tb/fb_tb_pkg.sv
dv/tb/fb_rand_pkg.sv
dv/tb/fb_axil_if.sv
dv/tb/fb_axi_mem.sv
dv/tb/fb_stream_mon.sv
dv/tb/fb_xbar_mon.sv
dv/tb/fb_port_mon.sv
dv/tb/fb_tb_bind.sv
dv/tb/fb_cov.sv
dv/tb/fb_axi_cov.sv
dv/tb/fb_xbar_cov.sv
dv/tb/fb_ring_cov.sv
dv/tb/fb_ring_xbar_cov.sv
dv/tb/fb_gather_cov.sv
dv/tb/fb_fifo_cov.sv
dv/tb/fb_tile_arb_cov.sv
dv/tb/fb_dma_cov.sv
dv/tb/fb_regs_cov.sv
dv/tb/fb_cov_bind.sv
dv/tb/tb_top.sv
dv/tb/fb_fp32_dpi.c
dv/tb/fb_regs_dpi.c

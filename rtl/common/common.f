rtl/common/fb_fifo.sv
rtl/common/fb_stream_check.sv
rtl/common/fb_scalar_check.sv
rtl/common/fb_skid.sv
rtl/common/fb_rr_arb.sv
rtl/common/fb_rst_sync.sv
rtl/common/fb_compound_add.sv
rtl/common/fb_fp32_add.sv
rtl/common/fb_fp32_mul.sv
rtl/common/fb_fp32_minmax.sv
rtl/models/fb_ram_tile.sv
rtl/models/fb_ram_rob.sv
rtl/models/fb_ram_merge.sv
rtl/models/fb_ram_desc.sv

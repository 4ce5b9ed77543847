+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_skid.sv
rtl/common/fb_rr_arb.sv
rtl/common/fb_rst_sync.sv
rtl/models/fb_ram_tile.sv
rtl/models/fb_ram_rob.sv
rtl/models/fb_ram_merge.sv
dv/unit/common/tb_common.sv

+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_stream_check.sv
rtl/common/fb_scalar_check.sv
rtl/common/fb_skid.sv
rtl/common/fb_rr_arb.sv
rtl/models/fb_ram_tile.sv
rtl/cluster/fb_lb_tile.sv
rtl/cluster/fb_scanner_fetch.sv
rtl/cluster/fb_scanner_pkg.sv
rtl/cluster/fb_scanner_port.sv
rtl/cluster/fb_scanner_mem.sv
rtl/cluster/fb_scanner_out.sv
rtl/cluster/fb_scanner_task.sv
rtl/cluster/fb_scanner_bv.sv
rtl/cluster/fb_scanner_emit.sv
rtl/cluster/fb_scanner.sv
rtl/cluster/fb_writer_pack.sv
rtl/cluster/fb_writer_port.sv
rtl/cluster/fb_writer_mask.sv
rtl/cluster/fb_writer.sv
dv/unit/scanner/tb_scanner.sv

+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/models/fb_ram_desc.sv
rtl/cmd/fb_cmd_pkg.sv
rtl/cmd/fb_cmd_regs.sv
rtl/cmd/fb_cmd_ids.sv
rtl/cmd/fb_cmd_desc_buf.sv
rtl/cmd/fb_cmd_front.sv
rtl/cmd/fb_cmd_wdog.sv
rtl/cmd/fb_cmd_jobs.sv
rtl/cmd/fb_cmd_cpl.sv
rtl/cmd/fb_cmd_proc.sv
dv/unit/cmd/tb_cmd.sv

rtl/asap7/fb_ram_1r1w_regfile.sv
rtl/asap7/fb_ram_tile.sv
rtl/asap7/fb_ram_rob.sv
rtl/asap7/fb_ram_stage.sv
rtl/asap7/fb_ram_baddr.sv
rtl/asap7/fb_ram_merge.sv
rtl/asap7/fb_ram_desc.sv

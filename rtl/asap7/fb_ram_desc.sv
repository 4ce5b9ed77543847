`include "fb_assert.svh"

module fb_ram_desc
  import fb_pkg::*;
#(
    localparam int unsigned DESC_WORDS = 128,
    localparam int unsigned ADDR_W = $clog2(DESC_WORDS)
) (
    input  logic                  clk_i,
    input  logic                  we_i,
    input  logic [    ADDR_W-1:0] waddr_i,
    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic                  re_i,
    input  logic [    ADDR_W-1:0] raddr_i,
    output logic [AXI_DATA_W-1:0] rdata_o
);

  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned SLICES = AXI_DATA_W / MACRO_BITS;

  // one bank of four slices; both clocks of every macro are clk_i
  for (genvar s = 0; s < SLICES; s++) begin : gen_slice
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o[s*MACRO_BITS+:MACRO_BITS]),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i[s*MACRO_BITS+:MACRO_BITS]),
        .wmask_in ('1)
    );
  end

  `FB_ASSERT_INIT(one_bank, DESC_WORDS == MACRO_WORDS && AXI_DATA_W % MACRO_BITS == 0)
  `FB_ASSERT(write_known, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `FB_ASSERT(read_known, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

endmodule

`include "fb_assert.svh"

module fb_ram_baddr
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    we_i,
    input  logic [B_ADDR_RAM_W-1:0] waddr_i,
    input  logic [ BEAT_ADDR_W-1:0] wdata_i,
    input  logic                    re_i,
    input  logic [B_ADDR_RAM_W-1:0] raddr_i,
    output logic [ BEAT_ADDR_W-1:0] rdata_o
);

  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;

  logic [MACRO_BITS-1:0] wdata;
  /* verilator lint_off UNUSEDSIGNAL */  // the macro's bits above the beat address
  logic [MACRO_BITS-1:0] rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata   = MACRO_BITS'(wdata_i);
  assign rdata_o = rdata[BEAT_ADDR_W-1:0];

  // one macro; both clocks are clk_i
  fakeregfile_128x64 u_macro (
      .rclk     (clk_i),
      .wclk     (clk_i),
      .ren_in   (re_i),
      .raddr_in (raddr_i),
      .rdata_out(rdata),
      .wen_in   (we_i),
      .waddr_in (waddr_i),
      .wdata_in (wdata),
      .wmask_in ('1)
  );

  `FB_ASSERT_INIT(one_macro, B_ADDR_WORDS == MACRO_WORDS && BEAT_ADDR_W <= MACRO_BITS)
  `FB_ASSERT(write_known, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `FB_ASSERT(read_known, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

endmodule

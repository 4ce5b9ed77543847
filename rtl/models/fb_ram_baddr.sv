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

  logic [BEAT_ADDR_W-1:0] memory_q[B_ADDR_WORDS];
  logic [BEAT_ADDR_W-1:0] rdata_q;

  // a read of the word written in the same cycle returns the old word
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      memory_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= memory_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  `FB_ASSERT(write_known, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `FB_ASSERT(read_known, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

endmodule

`include "fb_assert.svh"

module fb_ram_tile
  import fb_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   en_i,
    input  logic                   we_i,
    input  logic [TILE_ADDR_W-1:0] addr_i,
    input  logic [     WORD_W-1:0] wdata_i,
    output logic [     WORD_W-1:0] rdata_o
);

  logic [WORD_W-1:0] memory_q[TILE_WORDS];
  logic [WORD_W-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        memory_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= memory_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  `FB_ASSERT(request_known, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule

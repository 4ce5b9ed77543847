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

  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_BITS = 39;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned BANKS = TILE_WORDS / MACRO_WORDS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SLICES = (WORD_W + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned PADDED_W = SLICES * MACRO_BITS;

  logic [PADDED_W-1:0] wdata_padded;
  logic [PADDED_W-1:0] rdata_bank[BANKS];
  logic [BANK_W-1:0] bank;
  logic [BANK_W-1:0] read_bank_q;

  assign bank = addr_i[TILE_ADDR_W-1-:BANK_W];
  assign wdata_padded = PADDED_W'(wdata_i);

  // two banks of two 39-bit slices; the top 14 bits of the upper slice are unused
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    for (genvar s = 0; s < SLICES; s++) begin : gen_slice
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i && bank == BANK_W'(b)),
          .we_in  (we_i),
          .addr_in(addr_i[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata_padded[s*MACRO_BITS+:MACRO_BITS]),
          .rd_out (rdata_bank[b][s*MACRO_BITS+:MACRO_BITS])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      read_bank_q <= bank;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the upper slice are never read
  logic [PADDED_W-1:0] rdata_selected;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rdata_selected = rdata_bank[read_bank_q];
  assign rdata_o = rdata_selected[WORD_W-1:0];

  `FB_ASSERT(request_known, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule

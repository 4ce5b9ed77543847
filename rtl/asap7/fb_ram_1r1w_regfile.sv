`include "fb_assert.svh"

module fb_ram_1r1w_regfile #(
    parameter  int unsigned WORDS  = 512,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned BANKS = WORDS / MACRO_WORDS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned SLICES = WIDTH / MACRO_BITS;

  logic [ WIDTH-1:0] rdata_bank  [BANKS];
  logic [BANK_W-1:0] write_bank;
  logic [BANK_W-1:0] read_bank;
  logic [BANK_W-1:0] read_bank_q;

  assign write_bank = BANK_W'(waddr_i >> MACRO_ADDR_W);
  assign read_bank  = BANK_W'(raddr_i >> MACRO_ADDR_W);

  // both clocks of every macro are clk_i; a same-address read and write return the old word
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    for (genvar s = 0; s < SLICES; s++) begin : gen_slice
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i && read_bank == BANK_W'(b)),
          .raddr_in (raddr_i[MACRO_ADDR_W-1:0]),
          .rdata_out(rdata_bank[b][s*MACRO_BITS+:MACRO_BITS]),
          .wen_in   (we_i && write_bank == BANK_W'(b)),
          .waddr_in (waddr_i[MACRO_ADDR_W-1:0]),
          .wdata_in (wdata_i[s*MACRO_BITS+:MACRO_BITS]),
          .wmask_in ('1)
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_bank_q <= read_bank;
    end
  end

  assign rdata_o = rdata_bank[read_bank_q];

  `FB_ASSERT_INIT(whole_macros, WORDS % MACRO_WORDS == 0 && WIDTH % MACRO_BITS == 0)
  `FB_ASSERT(write_known, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `FB_ASSERT(read_known, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

endmodule

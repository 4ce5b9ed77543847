module fb_ram_merge
  import fb_pkg::*;
#(
    localparam int unsigned MERGE_WORDS = 512,
    localparam int unsigned ADDR_W = $clog2(MERGE_WORDS)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [WORD_W-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [WORD_W-1:0] rdata_o
);

  fb_ram_1r1w_regfile #(
      .WORDS(MERGE_WORDS),
      .WIDTH(WORD_W)
  ) u_array (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

endmodule

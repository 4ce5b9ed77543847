module fb_ram_stage
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    we_i,
    input  logic [STAGE_ADDR_W-1:0] waddr_i,
    input  logic [  AXI_DATA_W-1:0] wdata_i,
    input  logic                    re_i,
    input  logic [STAGE_ADDR_W-1:0] raddr_i,
    output logic [  AXI_DATA_W-1:0] rdata_o
);

  fb_ram_1r1w_regfile #(
      .WORDS(STAGE_WORDS),
      .WIDTH(AXI_DATA_W)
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

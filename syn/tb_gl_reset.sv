`timescale 1ns / 1ps

module tb_gl_reset;
  import fb_pkg::*;

  localparam int unsigned START_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  logic irq;

  always #0.938 clk = ~clk;

  // every input idle, so that nothing but the reset moves the block
  fb_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i ('0),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i  ('0),
      .s_axil_wstrb_i  ('0),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (1'b0),
      .s_axil_araddr_i ('0),
      .s_axil_arprot_i ('0),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o  (),
      .s_axil_rresp_o  (s_axil_rresp),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (1'b0),
      .m_axi_awid_o    (),
      .m_axi_awaddr_o  (),
      .m_axi_awlen_o   (),
      .m_axi_awsize_o  (),
      .m_axi_awburst_o (),
      .m_axi_awlock_o  (),
      .m_axi_awcache_o (),
      .m_axi_awprot_o  (),
      .m_axi_awqos_o   (),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (1'b0),
      .m_axi_wdata_o   (),
      .m_axi_wstrb_o   (),
      .m_axi_wlast_o   (),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (1'b0),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_arid_o    (),
      .m_axi_araddr_o  (),
      .m_axi_arlen_o   (),
      .m_axi_arsize_o  (),
      .m_axi_arburst_o (),
      .m_axi_arlock_o  (),
      .m_axi_arcache_o (),
      .m_axi_arprot_o  (),
      .m_axi_arqos_o   (),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (1'b0),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   ('0),
      .m_axi_rlast_i   (1'b0),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (m_axi_rready),
      .irq_o           (irq)
  );

  wire [14:0] controls = {
    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_bresp, s_axil_arready, s_axil_rvalid,
    s_axil_rresp, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, irq
  };

  int unsigned unknown_cycles;

  // The clock runs for a few cycles before reset is asserted, so that every register has been
  // clocked from X. A netlist whose control outputs are all known by then did not start from X.
  initial begin
    unknown_cycles = 0;

    repeat (START_CYCLES) @(posedge clk);
    @(negedge clk);
    $display("tb_gl_reset: control outputs before reset %b", controls);
    if (!$isunknown(controls)) $error("tb_gl_reset: control outputs known before reset");
    rst_n <= 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // the reset synchronizer releases the block a few cycles after the port
    repeat (SETTLE_CYCLES) @(posedge clk);

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        unknown_cycles++;
        if (unknown_cycles == 1) $error("tb_gl_reset: unknown control outputs %b", controls);
      end
    end

    if (unknown_cycles == 0) $display("PASS tb_gl_reset");
    else $error("tb_gl_reset: control outputs unknown in %0d of %0d cycles", unknown_cycles, CHECK_CYCLES);
    $finish;
  end
endmodule

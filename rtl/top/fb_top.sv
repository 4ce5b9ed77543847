`include "fb_assert.svh"

module fb_top
  import fb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register slave
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [          31:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    output logic [           1:0] s_axil_bresp_o,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    output logic [          31:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,

    // memory
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic [           3:0] m_axi_awqos_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arlock_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic [           3:0] m_axi_arqos_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    output logic irq_o
);

  logic rst_n;

  // command processor and DMA
  fb_cmd_rd_req_t [1:0] cmd_entry_req;
  logic [1:0] cmd_entry_ready;
  fb_cmd_rd_req_t [1:0] cmd_desc_req;
  logic [1:0] cmd_desc_ready;
  fb_cmd_rd_beat_t [1:0] cmd_rd_beat;
  fb_cmd_wr_req_t cmd_wr_req;
  logic cmd_wr_ready;
  fb_cmd_wr_rsp_t cmd_wr_rsp;
  fb_job_start_t job_start;
  logic job_discard;
  logic [JOB_W-1:0] job_discard_job;
  logic [NUM_JOBS-1:0] job_idle;
  logic [NUM_JOBS-1:0] job_writes_done;
  logic [NUM_JOBS-1:0] job_active;
  fb_dma_err_t dma_err;
  logic [NUM_CLUSTERS-1:0] urgent_clusters;

  // clusters
  fb_cfg_wr_t [NUM_CLUSTERS-1:0] cfg_wr;
  logic [NUM_CLUSTERS-1:0] cfg_clear;
  logic [NUM_CLUSTERS-1:0] cfg_link_up;
  logic [NUM_CLUSTERS-1:0] cfg_start;
  logic [NUM_CLUSTERS-1:0] flush;
  logic [NUM_CLUSTERS-1:0][JOB_W-1:0] cluster_job;
  fb_cluster_err_t [NUM_CLUSTERS-1:0] shadow_err;
  logic [NUM_CLUSTERS-1:0] sinks_done;
  fb_cluster_err_t [NUM_CLUSTERS-1:0] cluster_err;
  logic [NUM_CLUSTERS-1:0] cluster_active;
  fb_stream_table_t [NUM_CLUSTERS-1:0] stream_table;
  fb_array_count_t [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count;
  fb_tile_fill_t [NUM_CLUSTERS-1:0][NUM_TILES-1:0] fill;
  logic [NUM_CLUSTERS-1:0][NUM_TILES-1:0] fill_credit;
  fb_tile_pop_t [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain;
  logic [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain_credit;
  fb_tile_rsp_t [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain_rsp;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_valid;
  fb_gather_req_t [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_req;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_ready;
  fb_ring_shadow_t [NUM_CLUSTERS-1:0] ring_shadow;
  logic [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_valid;
  fb_token_t [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_token;
  logic [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_ready;
  logic [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_valid;
  fb_token_t [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_token;
  logic [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_ready;

  fb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  fb_cmd_proc u_cmd_proc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .cmd_entry_req_o  (cmd_entry_req),
      .cmd_entry_ready_i(cmd_entry_ready),
      .cmd_desc_req_o   (cmd_desc_req),
      .cmd_desc_ready_i (cmd_desc_ready),
      .cmd_rd_beat_i    (cmd_rd_beat),
      .cmd_wr_req_o     (cmd_wr_req),
      .cmd_wr_ready_i   (cmd_wr_ready),
      .cmd_wr_rsp_i     (cmd_wr_rsp),
      .job_start_o      (job_start),
      .job_discard_o    (job_discard),
      .job_discard_job_o(job_discard_job),
      .job_idle_i       (job_idle),
      .job_writes_done_i(job_writes_done),
      .job_active_i     (job_active),
      .dma_err_i        (dma_err),
      .urgent_clusters_o(urgent_clusters),
      .cfg_wr_o         (cfg_wr),
      .cfg_clear_o      (cfg_clear),
      .cfg_link_up_o    (cfg_link_up),
      .cfg_start_o      (cfg_start),
      .flush_o          (flush),
      .cluster_job_o    (cluster_job),
      .shadow_err_i     (shadow_err),
      .sinks_done_i     (sinks_done),
      .cluster_err_i    (cluster_err),
      .cluster_active_i (cluster_active),
      .array_count_i    (array_count),
      .irq_o            (irq_o)
  );

  fb_dma u_dma (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awlock_o   (m_axi_awlock_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .m_axi_awqos_o    (m_axi_awqos_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arlock_o   (m_axi_arlock_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_arqos_o    (m_axi_arqos_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .cmd_entry_req_i  (cmd_entry_req),
      .cmd_entry_ready_o(cmd_entry_ready),
      .cmd_desc_req_i   (cmd_desc_req),
      .cmd_desc_ready_o (cmd_desc_ready),
      .cmd_rd_beat_o    (cmd_rd_beat),
      .cmd_wr_req_i     (cmd_wr_req),
      .cmd_wr_ready_o   (cmd_wr_ready),
      .cmd_wr_rsp_o     (cmd_wr_rsp),
      .job_start_i      (job_start),
      .job_discard_i    (job_discard),
      .job_discard_job_i(job_discard_job),
      .job_idle_o       (job_idle),
      .job_writes_done_o(job_writes_done),
      .job_active_o     (job_active),
      .err_o            (dma_err),
      .table_i          (stream_table),
      .array_count_i    (array_count),
      .fill_o           (fill),
      .fill_credit_i    (fill_credit),
      .drain_o          (drain),
      .drain_credit_i   (drain_credit),
      .drain_rsp_i      (drain_rsp),
      .gather_valid_i   (gather_valid),
      .gather_req_i     (gather_req),
      .gather_ready_o   (gather_ready),
      .urgent_clusters_i(urgent_clusters)
  );

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    fb_cluster u_cluster (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .cfg_wr_i      (cfg_wr[c]),
        .cfg_clear_i   (cfg_clear[c]),
        .cfg_start_i   (cfg_start[c]),
        .flush_i       (flush[c]),
        .job_i         (cluster_job[c]),
        .shadow_err_o  (shadow_err[c]),
        .sinks_done_o  (sinks_done[c]),
        .err_o         (cluster_err[c]),
        .active_o      (cluster_active[c]),
        .table_o       (stream_table[c]),
        .array_count_o (array_count[c]),
        .fill_i        (fill[c]),
        .fill_credit_o (fill_credit[c]),
        .drain_i       (drain[c]),
        .drain_credit_o(drain_credit[c]),
        .drain_rsp_o   (drain_rsp[c]),
        .gather_valid_o(gather_valid[c]),
        .gather_req_o  (gather_req[c]),
        .gather_ready_i(gather_ready[c]),
        .link_up_i     (cfg_link_up[c]),
        .ring_below_i  (ring_shadow[(c+NUM_CLUSTERS-1)%NUM_CLUSTERS]),
        .ring_above_i  (ring_shadow[(c+1)%NUM_CLUSTERS]),
        .ring_shadow_o (ring_shadow[c]),
        .arrive_valid_i(arrive_valid[c]),
        .arrive_token_i(arrive_token[c]),
        .arrive_ready_o(arrive_ready[c]),
        .depart_valid_o(depart_valid[c]),
        .depart_token_o(depart_token[c]),
        .depart_ready_i(depart_ready[c])
    );
  end

  // links between the ring stops
  fb_ring u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .depart_valid_i(depart_valid),
      .depart_token_i(depart_token),
      .depart_ready_o(depart_ready),
      .arrive_valid_o(arrive_valid),
      .arrive_token_o(arrive_token),
      .arrive_ready_i(arrive_ready)
  );

  // no handshake offered until the synchronized release
  logic slave_offer;
  logic master_offer;
  assign slave_offer = s_axil_awready_o || s_axil_wready_o || s_axil_arready_o ||
      s_axil_bvalid_o || s_axil_rvalid_o;
  assign master_offer = m_axi_awvalid_o || m_axi_wvalid_o || m_axi_arvalid_o || m_axi_rready_o ||
      m_axi_bready_o;

  `FB_ASSERT(slave_quiet_in_reset, !rst_n |-> !slave_offer, clk_i, 1'b1)
  `FB_ASSERT(master_quiet_in_reset, !rst_n |-> !master_offer, clk_i, 1'b1)

`ifdef FB_ASSERTIONS_ON
  // Words and pops sent to a tile and not yet given back as credits never
  // exceed its queue, and a flush leaves none of them. The count clears
  // where both ends act on the flush, CTL_LATENCY cycles after the command
  // processor raises it, since words and credits still cross until then.
  logic [NUM_CLUSTERS-1:0][CTL_LATENCY-1:0] port_flush_q;
  logic [NUM_CLUSTERS-1:0] port_flush;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      port_flush_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        port_flush_q[c] <= {port_flush_q[c][CTL_LATENCY-2:0], flush[c]};
      end
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : gen_port_flush
    assign port_flush[c] = port_flush_q[c][CTL_LATENCY-1];
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : gen_port_check
    for (genvar t = 0; t < NUM_TILES; t++) begin : gen_tile_check
      logic [TILE_CREDIT_W:0] fill_out_q;
      logic [TILE_CREDIT_W:0] drain_out_q;

      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
          fill_out_q  <= '0;
          drain_out_q <= '0;
        end else if (port_flush[c]) begin
          fill_out_q  <= '0;
          drain_out_q <= '0;
        end else begin
          fill_out_q <= fill_out_q + (TILE_CREDIT_W + 1)'(fill[c][t].valid)
              - (TILE_CREDIT_W + 1)'(fill_credit[c][t]);
          drain_out_q <= drain_out_q + (TILE_CREDIT_W + 1)'(drain[c][t].valid)
              - (TILE_CREDIT_W + 1)'(drain_credit[c][t]);
        end
      end

      `FB_ASSERT(fill_within_queue, fill_out_q <= (TILE_CREDIT_W + 1)'(TILE_PORT_DEPTH), clk_i,
                 rst_n)
      `FB_ASSERT(drain_within_queue, drain_out_q <= (TILE_CREDIT_W + 1)'(TILE_PORT_DEPTH), clk_i,
                 rst_n)
      `FB_ASSERT(fill_credit_owed, fill_credit[c][t] && !port_flush[c] |-> fill_out_q != '0, clk_i,
                 rst_n)
      `FB_ASSERT(drain_credit_owed, drain_credit[c][t] && !port_flush[c] |-> drain_out_q != '0,
                 clk_i, rst_n)
    end
  end
`endif

endmodule

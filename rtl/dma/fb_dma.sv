`include "fb_assert.svh"

module fb_dma
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // memory
    output logic              [    AXI_ID_W-1:0]                       m_axi_awid_o,
    output logic              [  AXI_ADDR_W-1:0]                       m_axi_awaddr_o,
    output logic              [             7:0]                       m_axi_awlen_o,
    output logic              [             2:0]                       m_axi_awsize_o,
    output logic              [             1:0]                       m_axi_awburst_o,
    output logic                                                       m_axi_awlock_o,
    output logic              [             3:0]                       m_axi_awcache_o,
    output logic              [             2:0]                       m_axi_awprot_o,
    output logic              [             3:0]                       m_axi_awqos_o,
    output logic                                                       m_axi_awvalid_o,
    input  logic                                                       m_axi_awready_i,
    output logic              [  AXI_DATA_W-1:0]                       m_axi_wdata_o,
    output logic              [  AXI_STRB_W-1:0]                       m_axi_wstrb_o,
    output logic                                                       m_axi_wlast_o,
    output logic                                                       m_axi_wvalid_o,
    input  logic                                                       m_axi_wready_i,
    input  logic              [    AXI_ID_W-1:0]                       m_axi_bid_i,
    input  logic              [             1:0]                       m_axi_bresp_i,
    input  logic                                                       m_axi_bvalid_i,
    output logic                                                       m_axi_bready_o,
    output logic              [    AXI_ID_W-1:0]                       m_axi_arid_o,
    output logic              [  AXI_ADDR_W-1:0]                       m_axi_araddr_o,
    output logic              [             7:0]                       m_axi_arlen_o,
    output logic              [             2:0]                       m_axi_arsize_o,
    output logic              [             1:0]                       m_axi_arburst_o,
    output logic                                                       m_axi_arlock_o,
    output logic              [             3:0]                       m_axi_arcache_o,
    output logic              [             2:0]                       m_axi_arprot_o,
    output logic              [             3:0]                       m_axi_arqos_o,
    output logic                                                       m_axi_arvalid_o,
    input  logic                                                       m_axi_arready_i,
    input  logic              [    AXI_ID_W-1:0]                       m_axi_rid_i,
    input  logic              [  AXI_DATA_W-1:0]                       m_axi_rdata_i,
    input  logic              [             1:0]                       m_axi_rresp_i,
    input  logic                                                       m_axi_rlast_i,
    input  logic                                                       m_axi_rvalid_i,
    output logic                                                       m_axi_rready_o,
    // command processor
    input  fb_cmd_rd_req_t    [             1:0]                       cmd_entry_req_i,
    output logic              [             1:0]                       cmd_entry_ready_o,
    input  fb_cmd_rd_req_t    [             1:0]                       cmd_desc_req_i,
    output logic              [             1:0]                       cmd_desc_ready_o,
    output fb_cmd_rd_beat_t   [             1:0]                       cmd_rd_beat_o,
    input  fb_cmd_wr_req_t                                             cmd_wr_req_i,
    output logic                                                       cmd_wr_ready_o,
    output fb_cmd_wr_rsp_t                                             cmd_wr_rsp_o,
    input  fb_job_start_t                                              job_start_i,
    input  logic                                                       job_discard_i,
    input  logic              [       JOB_W-1:0]                       job_discard_job_i,
    output logic              [    NUM_JOBS-1:0]                       job_idle_o,
    output logic              [    NUM_JOBS-1:0]                       job_writes_done_o,
    output logic              [    NUM_JOBS-1:0]                       job_active_o,
    output fb_dma_err_t                                                err_o,
    // clusters
    input  fb_stream_table_t  [NUM_CLUSTERS-1:0]                       table_i,
    input  fb_array_count_t   [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_i,
    output fb_tile_fill_t     [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      fill_o,
    input  logic              [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      fill_credit_i,
    output fb_tile_pop_t      [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_o,
    input  logic              [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_credit_i,
    input  fb_tile_rsp_t      [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_rsp_i,
    input  logic              [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0]      gather_valid_i,
    input  fb_gather_req_t    [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0]      gather_req_i,
    output logic              [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0]      gather_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the class of each cluster comes with its job start
    input  logic              [NUM_CLUSTERS-1:0]                       urgent_clusters_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned DISCARD_STAGES = CTL_LATENCY;
  localparam int unsigned START_STAGES = CTL_LATENCY + 1;

  // boundary registers; the discard reaches the DMA with the cluster flush,
  // the start one cycle after the clusters, ahead of their first table entry
  fb_job_start_t [START_STAGES-1:0] start_pipe_q;
  logic [DISCARD_STAGES-1:0] discard_pipe_q;
  logic [DISCARD_STAGES-1:0][JOB_W-1:0] discard_job_pipe_q;
  fb_stream_table_t [NUM_CLUSTERS-1:0] table_q;
  fb_array_count_t [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_q;
  logic [START_STAGES-1:0] start_killed;
  logic discard;
  logic [JOB_W-1:0] discard_job;

  // The discard overtakes a start of its job that reached the port with it or before it, so
  // such a start is dropped on the way and its streams never load. Stage 0 holds a start
  // that came after the discard, which belongs to a later job of the same number.
  always_comb begin
    start_killed[0] = 1'b0;
    for (int i = 1; i < START_STAGES; i++) begin
      start_killed[i] = discard && start_pipe_q[i].valid && (start_pipe_q[i].job == discard_job);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
      discard_pipe_q <= '0;
      discard_job_pipe_q <= '0;
      table_q <= '0;
      array_count_q <= '0;
    end else begin
      start_pipe_q[0] <= job_start_i;
      discard_pipe_q[0] <= job_discard_i;
      discard_job_pipe_q[0] <= job_discard_job_i;
      for (int i = 1; i < START_STAGES; i++) begin
        start_pipe_q[i] <= start_pipe_q[i-1];
        if (start_killed[i-1]) begin
          start_pipe_q[i].valid <= 1'b0;
        end
      end
      for (int i = 1; i < DISCARD_STAGES; i++) begin
        discard_pipe_q[i] <= discard_pipe_q[i-1];
        discard_job_pipe_q[i] <= discard_job_pipe_q[i-1];
      end
      table_q <= table_i;
      array_count_q <= array_count_i;
    end
  end

  fb_job_start_t job_start;
  fb_array_count_t [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count;

  always_comb begin
    job_start = start_pipe_q[START_STAGES-1];
    if (start_killed[START_STAGES-1]) begin
      job_start.valid = 1'b0;
    end
  end

  assign discard = discard_pipe_q[DISCARD_STAGES-1];
  assign discard_job = discard_job_pipe_q[DISCARD_STAGES-1];
  assign array_count = array_count_q;

  // clusters and their jobs
  logic [NUM_CLUSTERS-1:0] run_q;
  logic [NUM_CLUSTERS-1:0][JOB_W-1:0] cluster_job_q;
  fb_class_e [NUM_CLUSTERS-1:0] cluster_cls_q;
  logic start_valid_q;
  logic [JOB_W-1:0] start_job_q;
  logic [NUM_CLUSTERS-1:0] start_clusters_q;
  logic [NUM_CLUSTERS-1:0] load;
  logic [NUM_CLUSTERS-1:0] cluster_discard;
  logic [FILL_DESTS-1:0] fill_flush;
  logic discard_late_q;
  logic [JOB_W-1:0] discard_late_job_q;
  logic [NUM_CLUSTERS-1:0] copy_q;
  fb_stream_table_t [NUM_CLUSTERS-1:0] stream_table;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cluster_discard[c] = discard && run_q[c] && (cluster_job_q[c] == discard_job);
      load[c] = start_valid_q && start_clusters_q[c] &&
          !(discard && (start_job_q == discard_job));
      for (int t = 0; t < NUM_TILES; t++) begin
        fill_flush[c*NUM_TILES+t] = cluster_discard[c];
      end
      // an entry loads only into the running job of its cluster; one left over from an ended
      // copy finds no job there
      stream_table[c] = table_q[c];
      stream_table[c].valid = table_q[c].valid && run_q[c] && !cluster_discard[c];
      stream_table[c].wr_valid = table_q[c].wr_valid && stream_table[c].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      cluster_job_q <= '0;
      cluster_cls_q <= {NUM_CLUSTERS{CLASS_NORMAL}};
      start_valid_q <= 1'b0;
      start_job_q <= '0;
      start_clusters_q <= '0;
      discard_late_q <= 1'b0;
      discard_late_job_q <= '0;
      copy_q <= '0;
    end else begin
      discard_late_q <= discard;
      discard_late_job_q <= discard_job;
      start_valid_q <= job_start.valid;
      start_job_q <= job_start.job;
      start_clusters_q <= job_start.clusters;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (stream_table[c].valid && (stream_table[c].index == RD_STREAM_W'(RD_STREAMS - 1))) begin
          copy_q[c] <= 1'b0;
        end
        if (cluster_discard[c]) begin
          run_q[c] <= 1'b0;
          copy_q[c] <= 1'b0;
        end
        if (job_start.valid && job_start.clusters[c]) begin
          run_q[c] <= 1'b1;
          copy_q[c] <= 1'b1;
          cluster_job_q[c] <= job_start.job;
          cluster_cls_q[c] <= job_start.cls;
        end
      end
    end
  end

  // read engine
  fb_dma_alloc_t alloc;
  logic free_found;
  logic [TAG_W-1:0] free_tag;
  logic [NUM_STREAMS-1:0] purge;
  logic retire_valid;
  logic [STREAM_W-1:0] retire_stream;
  fb_dma_free_t tag_free;
  logic ar_fire;
  logic ar_command;
  logic [JOB_W-1:0] ar_job;
  logic [DATA_STREAMS-1:0] row_idle;
  logic [DATA_STREAMS-1:0] row_take;
  logic [DATA_STREAMS-1:0][BEAT_ADDR_W-1:0] row_addr;
  logic [DATA_STREAMS-1:0][ROW_BEATS_W-1:0] row_beats;

  fb_dma_gather u_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run_q),
      .discard_i     (cluster_discard),
      .table_i       (stream_table),
      .gather_valid_i(gather_valid_i),
      .gather_req_i  (gather_req_i),
      .gather_ready_o(gather_ready_o),
      .idle_i        (row_idle),
      .row_take_o    (row_take),
      .row_addr_o    (row_addr),
      .row_beats_o   (row_beats)
  );

  // command read slices, one per class and request kind
  localparam int unsigned CMD_REQ_W = $bits(fb_cmd_rd_req_t) - 1;

  logic [1:0] entry_valid;
  logic [1:0][CMD_REQ_W-1:0] entry_data;
  logic [1:0] entry_ready;
  logic [1:0] desc_valid;
  logic [1:0][CMD_REQ_W-1:0] desc_data;
  logic [1:0] desc_ready;
  fb_cmd_rd_req_t [1:0] cmd_rd_req;
  logic [1:0] cmd_rd_ready;

  for (genvar k = 0; k < 2; k++) begin : g_cmd_slice
    fb_skid #(
        .WIDTH(CMD_REQ_W)
    ) u_entry_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (cmd_entry_req_i[k].valid),
        .in_data_i  (cmd_entry_req_i[k][CMD_REQ_W-1:0]),
        .in_ready_o (cmd_entry_ready_o[k]),
        .out_valid_o(entry_valid[k]),
        .out_data_o (entry_data[k]),
        .out_ready_i(entry_ready[k])
    );

    fb_skid #(
        .WIDTH(CMD_REQ_W)
    ) u_desc_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (cmd_desc_req_i[k].valid),
        .in_data_i  (cmd_desc_req_i[k][CMD_REQ_W-1:0]),
        .in_ready_o (cmd_desc_ready_o[k]),
        .out_valid_o(desc_valid[k]),
        .out_data_o (desc_data[k]),
        .out_ready_i(desc_ready[k])
    );

    // entry read first
    assign cmd_rd_req[k] = entry_valid[k] ? fb_cmd_rd_req_t'({1'b1, entry_data[k]}) :
        fb_cmd_rd_req_t'({desc_valid[k], desc_data[k]});
    assign entry_ready[k] = cmd_rd_ready[k];
    assign desc_ready[k] = cmd_rd_ready[k] && !entry_valid[k];

    `FB_ASSERT(entry_port_kind, cmd_entry_req_i[k].valid |-> cmd_entry_req_i[k].entry)
    `FB_ASSERT(desc_port_kind, cmd_desc_req_i[k].valid |-> !cmd_desc_req_i[k].entry)
  end

  fb_dma_rd_req u_rd_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cluster_job_i  (cluster_job_q),
      .cluster_cls_i  (cluster_cls_q),
      .table_i        (stream_table),
      .row_idle_o     (row_idle),
      .row_take_i     (row_take),
      .row_addr_i     (row_addr),
      .row_beats_i    (row_beats),
      .discard_i      (discard),
      .discard_job_i  (discard_job),
      .cmd_rd_req_i   (cmd_rd_req),
      .cmd_rd_ready_o (cmd_rd_ready),
      .free_found_i   (free_found),
      .free_tag_i     (free_tag),
      .retire_valid_i (retire_valid),
      .retire_stream_i(retire_stream),
      .free_i         (tag_free),
      .alloc_o        (alloc),
      .purge_o        (purge),
      .ar_id_o        (m_axi_arid_o),
      .ar_addr_o      (m_axi_araddr_o),
      .ar_len_o       (m_axi_arlen_o),
      .ar_qos_o       (m_axi_arqos_o),
      .ar_valid_o     (m_axi_arvalid_o),
      .ar_ready_i     (m_axi_arready_i),
      .ar_fire_o      (ar_fire),
      .ar_command_o   (ar_command),
      .ar_job_o       (ar_job)
  );

  assign m_axi_arsize_o  = 3'(BEAT_OFFSET_W);
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = 4'b0000;
  assign m_axi_arprot_o  = 3'b000;

  // tags and reorder buffer
  logic rx_valid;
  logic [TAG_W-1:0] rx_tag;
  logic rx_err;
  logic rx_last;
  logic [BEAT_INDEX_W-1:0] rx_beat;
  logic rx_drop;
  logic rx_report;
  logic [BEAT_ADDR_W-1:0] rx_addr;
  logic [JOB_W-1:0] rx_job;
  logic rx_command;
  logic [NUM_DESTS-1:0] room;
  logic [NUM_TAGS-1:0] deliver_req;
  logic [NUM_TAGS-1:0] deliver_urgent;
  logic [NUM_TAGS-1:0] deliver_gnt;
  fb_dma_deliver_t deliver;
  logic [NUM_JOBS-1:0] tag_job_busy;
  fb_dma_err_t rd_err;
  logic rx_active;
  logic [JOB_W-1:0] rx_active_job;
  logic [FILL_DESTS-1:0] fill_push;
  logic [FILL_DESTS-1:0] fill_pop;
  fb_dma_fill_entry_t fill_entry;

  fb_dma_tags u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .free_found_o   (free_found),
      .free_tag_o     (free_tag),
      .purge_i        (purge),
      .discard_i      (discard),
      .discard_job_i  (discard_job),
      .late_discard_i (discard_late_q),
      .late_job_i     (discard_late_job_q),
      .rx_valid_i     (rx_valid),
      .rx_tag_i       (rx_tag),
      .rx_err_i       (rx_err),
      .rx_last_i      (rx_last),
      .rx_beat_o      (rx_beat),
      .rx_drop_o      (rx_drop),
      .rx_report_o    (rx_report),
      .rx_addr_o      (rx_addr),
      .rx_job_o       (rx_job),
      .rx_command_o   (rx_command),
      .room_i         (room),
      .req_o          (deliver_req),
      .urgent_o       (deliver_urgent),
      .gnt_i          (deliver_gnt),
      .deliver_o      (deliver),
      .retire_valid_o (retire_valid),
      .retire_stream_o(retire_stream),
      .free_o         (tag_free),
      .job_busy_o     (tag_job_busy)
  );

  fb_dma_rob u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .r_id_i         (m_axi_rid_i),
      .r_data_i       (m_axi_rdata_i),
      .r_resp_i       (m_axi_rresp_i),
      .r_last_i       (m_axi_rlast_i),
      .r_valid_i      (m_axi_rvalid_i),
      .r_ready_o      (m_axi_rready_o),
      .rx_valid_o     (rx_valid),
      .rx_tag_o       (rx_tag),
      .rx_err_o       (rx_err),
      .rx_last_o      (rx_last),
      .rx_beat_i      (rx_beat),
      .rx_drop_i      (rx_drop),
      .rx_report_i    (rx_report),
      .rx_addr_i      (rx_addr),
      .rx_job_i       (rx_job),
      .rx_command_i   (rx_command),
      .rd_err_o       (rd_err),
      .rx_active_o    (rx_active),
      .rx_active_job_o(rx_active_job),
      .req_i          (deliver_req),
      .urgent_i       (deliver_urgent),
      .gnt_o          (deliver_gnt),
      .deliver_i      (deliver),
      .room_o         (room),
      .fill_push_o    (fill_push),
      .fill_entry_o   (fill_entry),
      .fill_pop_i     (fill_pop),
      .fill_flush_i   (fill_flush),
      .cmd_rd_beat_o  (cmd_rd_beat_o),
      .discard_i      (discard),
      .discard_job_i  (discard_job),
      .late_discard_i (discard_late_q),
      .late_job_i     (discard_late_job_q)
  );

  // tile fill queues
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : gen_cluster
    for (genvar t = 0; t < NUM_TILES; t++) begin : gen_tile
      fb_dma_fill u_fill (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .flush_i (fill_flush[c*NUM_TILES+t]),
          .push_i  (fill_push[c*NUM_TILES+t]),
          .entry_i (fill_entry),
          .pop_o   (fill_pop[c*NUM_TILES+t]),
          .fill_o  (fill_o[c][t]),
          .credit_i(fill_credit_i[c][t])
      );
    end
  end

  // write engine
  fb_dma_err_t wr_err;
  logic wr_err_taken;
  logic [NUM_JOBS-1:0] wr_pending;
  logic [NUM_JOBS-1:0] wr_busy;
  logic [NUM_JOBS-1:0] wr_active;

  fb_dma_wr u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (load),
      .cluster_job_i (cluster_job_q),
      .cluster_cls_i (cluster_cls_q),
      .table_i       (stream_table),
      .array_count_i (array_count),
      .discard_i     (discard),
      .discard_job_i (discard_job),
      .drain_o       (drain_o),
      .drain_credit_i(drain_credit_i),
      .drain_rsp_i   (drain_rsp_i),
      .cmd_wr_req_i  (cmd_wr_req_i),
      .cmd_wr_ready_o(cmd_wr_ready_o),
      .cmd_wr_rsp_o  (cmd_wr_rsp_o),
      .aw_id_o       (m_axi_awid_o),
      .aw_addr_o     (m_axi_awaddr_o),
      .aw_len_o      (m_axi_awlen_o),
      .aw_qos_o      (m_axi_awqos_o),
      .aw_valid_o    (m_axi_awvalid_o),
      .aw_ready_i    (m_axi_awready_i),
      .w_data_o      (m_axi_wdata_o),
      .w_strb_o      (m_axi_wstrb_o),
      .w_last_o      (m_axi_wlast_o),
      .w_valid_o     (m_axi_wvalid_o),
      .w_ready_i     (m_axi_wready_i),
      .b_id_i        (m_axi_bid_i),
      .b_resp_i      (m_axi_bresp_i),
      .b_valid_i     (m_axi_bvalid_i),
      .b_ready_o     (m_axi_bready_o),
      .wr_err_o      (wr_err),
      .wr_err_taken_i(wr_err_taken),
      .job_pending_o (wr_pending),
      .job_busy_o    (wr_busy),
      .job_active_o  (wr_active)
  );

  assign m_axi_awsize_o  = 3'(BEAT_OFFSET_W);
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = 4'b0000;
  assign m_axi_awprot_o  = 3'b000;

  // errors: read errors go first, a write error waits in the write engine
  fb_dma_err_t rd_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_q <= '0;
    end else begin
      rd_err_q <= rd_err;
    end
  end

  assign wr_err_taken = wr_err.valid && !rd_err_q.valid;
  assign err_o = rd_err_q.valid ? rd_err_q : wr_err;

  // job status
  logic [NUM_JOBS-1:0] job_idle_q;
  logic [NUM_JOBS-1:0] job_writes_done_q;
  logic [NUM_JOBS-1:0] job_active_q;
  logic [NUM_JOBS-1:0] job_starting;
  logic [NUM_JOBS-1:0] job_running;

  always_comb begin
    job_starting = '0;
    job_running  = '0;
    // a start still on its way already holds its job open
    for (int i = 0; i < START_STAGES; i++) begin
      if (start_pipe_q[i].valid) begin
        job_starting[start_pipe_q[i].job] = 1'b1;
      end
    end
    if (start_valid_q) begin
      job_starting[start_job_q] = 1'b1;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (run_q[c] && !cluster_discard[c]) begin
        job_running[cluster_job_q[c]] = 1'b1;
      end
      // the writes of a job are not done before its write streams are loaded
      if (copy_q[c] && !cluster_discard[c]) begin
        job_starting[cluster_job_q[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_idle_q <= '1;
      job_writes_done_q <= '1;
      job_active_q <= '0;
    end else begin
      job_idle_q <= ~(job_starting | job_running | tag_job_busy | wr_busy);
      job_writes_done_q <= ~(job_starting | wr_pending);
      // progress is an address or data beat on AXI, as the watchdog counts it
      job_active_q <= wr_active;
      if (ar_fire && !ar_command) begin
        job_active_q[ar_job] <= 1'b1;
      end
      if (rx_active) begin
        job_active_q[rx_active_job] <= 1'b1;
      end
    end
  end

  assign job_idle_o = job_idle_q;
  assign job_writes_done_o = job_writes_done_q;
  assign job_active_o = job_active_q;

  `FB_ASSERT(discard_latency, job_discard_i |-> ##DISCARD_STAGES discard &&
                                 discard_job == $past(job_discard_job_i, DISCARD_STAGES))
  `FB_ASSERT(start_latency,
             job_start_i.valid |-> ##START_STAGES job_start.job == $past(job_start_i.job, START_STAGES)
                 && job_start.clusters == $past(job_start_i.clusters, START_STAGES)
                 && (job_start.valid || discard || $past(discard)))
  `FB_ASSERT(start_dropped_by_discard,
             start_pipe_q[START_STAGES-1].valid && !job_start.valid |-> discard &&
                 discard_job == job_start.job)
  `FB_ASSERT(start_on_idle_clusters, job_start.valid |-> (job_start.clusters & run_q) == '0)
  `FB_ASSERT(start_not_discarded,
             job_start.valid && discard |-> job_start.job != discard_job)
  `FB_ASSERT(copy_while_running, (copy_q & ~run_q) == '0)
  `FB_ASSERT_KNOWN(axi_valid_known, {m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o,
                                     m_axi_bready_o, m_axi_rready_o})

`ifdef FB_ASSERTIONS_ON
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : gen_copy_check
    `FB_ASSERT(entry_while_copying, stream_table[c].valid |-> copy_q[c])
  end
`endif

endmodule

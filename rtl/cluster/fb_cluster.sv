`include "fb_assert.svh"

module fb_cluster
  import fb_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  fb_cfg_wr_t                               cfg_wr_i,
    input  logic                                     cfg_clear_i,
    input  logic                                     cfg_start_i,
    input  logic                                     flush_i,
    input  logic              [      JOB_W-1:0]      job_i,
    output fb_cluster_err_t                          shadow_err_o,
    output logic                                     sinks_done_o,
    output fb_cluster_err_t                          err_o,
    output logic                                     active_o,
    output fb_stream_table_t                         table_o,
    output fb_array_count_t   [NUM_WRITERS-1:0][2:0] array_count_o,
    input  fb_tile_fill_t     [  NUM_TILES-1:0]      fill_i,
    output logic              [  NUM_TILES-1:0]      fill_credit_o,
    input  fb_tile_pop_t      [  NUM_TILES-1:0]      drain_i,
    output logic              [  NUM_TILES-1:0]      drain_credit_o,
    output fb_tile_rsp_t      [  NUM_TILES-1:0]      drain_rsp_o,
    output logic              [NUM_GATHERS-1:0]      gather_valid_o,
    output fb_gather_req_t    [NUM_GATHERS-1:0]      gather_req_o,
    input  logic              [NUM_GATHERS-1:0]      gather_ready_i,
    input  logic                                     link_up_i,
    input  fb_ring_shadow_t                          ring_below_i,
    input  fb_ring_shadow_t                          ring_above_i,
    output fb_ring_shadow_t                          ring_shadow_o,
    input  logic              [ RING_LANES-1:0]      arrive_valid_i,
    input  fb_token_t         [ RING_LANES-1:0]      arrive_token_i,
    output logic              [ RING_LANES-1:0]      arrive_ready_o,
    output logic              [ RING_LANES-1:0]      depart_valid_o,
    output fb_token_t         [ RING_LANES-1:0]      depart_token_o,
    input  logic              [ RING_LANES-1:0]      depart_ready_i
);

  localparam int unsigned STREAM_UNITS = NUM_SCANNERS + NUM_WRITERS + NUM_ISECTS + NUM_REPEATS
      + NUM_DROPS + NUM_VALUES + NUM_REDUCERS + NUM_MERGES;

  // flush copies, one per unit
  localparam int unsigned FLUSH_CFG = 0;
  localparam int unsigned FLUSH_XBAR = 1;
  localparam int unsigned FLUSH_RING = 2;
  localparam int unsigned FLUSH_ERR = 3;
  localparam int unsigned FLUSH_TILE = 4;
  localparam int unsigned FLUSH_GATHER = FLUSH_TILE + NUM_TILES;
  localparam int unsigned FLUSH_SCANNER = FLUSH_GATHER + NUM_GATHERS;
  localparam int unsigned FLUSH_WRITER = FLUSH_SCANNER + NUM_SCANNERS;
  localparam int unsigned FLUSH_ISECT = FLUSH_WRITER + NUM_WRITERS;
  localparam int unsigned FLUSH_REPEAT = FLUSH_ISECT + NUM_ISECTS;
  localparam int unsigned FLUSH_DROP = FLUSH_REPEAT + NUM_REPEATS;
  localparam int unsigned FLUSH_VALUE = FLUSH_DROP + NUM_DROPS;
  localparam int unsigned FLUSH_REDUCER = FLUSH_VALUE + NUM_VALUES;
  localparam int unsigned FLUSH_MERGE = FLUSH_REDUCER + NUM_REDUCERS;
  localparam int unsigned FLUSH_COPIES = FLUSH_MERGE + NUM_MERGES;

  // start copies
  localparam int unsigned START_CFG = 0;
  localparam int unsigned START_GATHER = 1;
  localparam int unsigned START_COPIES = START_GATHER + NUM_GATHERS;

  // control tree
  fb_cfg_wr_t cfg_wr;
  logic cfg_clear;
  logic link_up;
  logic [START_COPIES-1:0] start;
  logic [FLUSH_COPIES-1:0] flush;
  logic [JOB_W-1:0] job;

  fb_cluster_ctl #(
      .FLUSH_COPIES(FLUSH_COPIES),
      .START_COPIES(START_COPIES)
  ) u_ctl (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg_wr_i (cfg_wr_i),
      .clear_i  (cfg_clear_i),
      .start_i  (cfg_start_i),
      .flush_i  (flush_i),
      .job_i    (job_i),
      .link_up_i(link_up_i),
      .cfg_wr_o (cfg_wr),
      .clear_o  (cfg_clear),
      .start_o  (start),
      .flush_o  (flush),
      .job_o    (job),
      .link_up_o(link_up)
  );

  // neighbour lane modes
  fb_ring_shadow_t ring_below_q;
  fb_ring_shadow_t ring_above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_below_q <= '0;
      ring_above_q <= '0;
    end else begin
      ring_below_q <= ring_below_i;
      ring_above_q <= ring_above_i;
    end
  end

  // configuration
  fb_scanner_cfg_t [NUM_SCANNERS-1:0]                  scanner_cfg;
  fb_writer_cfg_t  [ NUM_WRITERS-1:0]                  writer_cfg;
  fb_isect_cfg_t   [  NUM_ISECTS-1:0]                  isect_cfg;
  fb_repeat_cfg_t  [ NUM_REPEATS-1:0]                  repeat_cfg;
  fb_drop_cfg_t                                        drop_cfg;
  fb_value_cfg_t   [  NUM_VALUES-1:0]                  value_cfg;
  fb_reducer_cfg_t [NUM_REDUCERS-1:0]                  reducer_cfg;
  fb_merge_cfg_t                                       merge_cfg;
  logic            [   XBAR_DSTS-1:0][ XBAR_SEL_W-1:0] xbar_sel;
  fb_region_cfg_t  [   NUM_TILES-1:0][NUM_REGIONS-1:0] region_cfg;
  fb_cluster_cfg_t                                     cluster_cfg;
  fb_lane_mode_e   [  RING_LANES-1:0]                  ring_mode;
  fb_rd_stream_cfg_t [RD_STREAMS-1:0]                  rd_stream;
  fb_wr_stream_cfg_t [WR_STREAMS-1:0]                  wr_stream;

  fb_cluster_err_t shadow_err;

  fb_cluster_cfg u_cfg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_wr_i     (cfg_wr),
      .clear_i      (cfg_clear),
      .start_i      (start[START_CFG]),
      .flush_i      (flush[FLUSH_CFG]),
      .link_up_i    (link_up),
      .ring_below_i (ring_below_q),
      .ring_above_i (ring_above_q),
      .ring_shadow_o(ring_shadow_o),
      .shadow_err_o (shadow_err),
      .scanner_cfg_o(scanner_cfg),
      .writer_cfg_o (writer_cfg),
      .isect_cfg_o  (isect_cfg),
      .repeat_cfg_o (repeat_cfg),
      .drop_cfg_o   (drop_cfg),
      .value_cfg_o  (value_cfg),
      .reducer_cfg_o(reducer_cfg),
      .merge_cfg_o  (merge_cfg),
      .xbar_sel_o   (xbar_sel),
      .region_o     (region_cfg),
      .rd_stream_o  (rd_stream),
      .wr_stream_o  (wr_stream),
      .cluster_cfg_o(cluster_cfg),
      .ring_mode_o  (ring_mode)
  );

  // stream tables to the DMA, copied once per start
  fb_cluster_tables u_tables (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start[START_CFG]),
      .flush_i    (flush[FLUSH_CFG]),
      .rd_stream_i(rd_stream),
      .wr_stream_i(wr_stream),
      .table_o    (table_o)
  );

  // crossbar
  logic      [XBAR_SRCS-1:0] src_valid;
  fb_token_t [XBAR_SRCS-1:0] src_token;
  logic      [XBAR_SRCS-1:0] src_ready;
  logic      [XBAR_DSTS-1:0] dst_valid;
  fb_token_t [XBAR_DSTS-1:0] dst_token;
  logic      [XBAR_DSTS-1:0] dst_ready;

  fb_xbar u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush[FLUSH_XBAR]),
      .sel_i      (xbar_sel),
      .src_valid_i(src_valid),
      .src_token_i(src_token),
      .src_ready_o(src_ready),
      .dst_valid_o(dst_valid),
      .dst_token_o(dst_token),
      .dst_ready_i(dst_ready),
      .active_o   (active_o)
  );

  // ring stop
  fb_ring_stop u_ring_stop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush[FLUSH_RING]),
      .mode_i        (ring_mode),
      .arrive_valid_i(arrive_valid_i),
      .arrive_token_i(arrive_token_i),
      .arrive_ready_o(arrive_ready_o),
      .depart_valid_o(depart_valid_o),
      .depart_token_o(depart_token_o),
      .depart_ready_i(depart_ready_i),
      .inject_valid_i(dst_valid[DST_RING+:RING_LANES]),
      .inject_token_i(dst_token[DST_RING+:RING_LANES]),
      .inject_ready_o(dst_ready[DST_RING+:RING_LANES]),
      .eject_valid_o (src_valid[SRC_RING+:RING_LANES]),
      .eject_token_o (src_token[SRC_RING+:RING_LANES]),
      .eject_ready_i (src_ready[SRC_RING+:RING_LANES])
  );

  // tile clients
  fb_tile_req_t [NUM_SCANNERS-1:0][   NUM_TILES-1:0] scanner_req;
  logic         [NUM_SCANNERS-1:0][   NUM_TILES-1:0] scanner_gnt;
  fb_tile_rsp_t [NUM_SCANNERS-1:0][   NUM_TILES-1:0] scanner_rsp;
  fb_tile_req_t [ NUM_WRITERS-1:0][   NUM_TILES-1:0] writer_req;
  logic         [ NUM_WRITERS-1:0][   NUM_TILES-1:0] writer_gnt;
  fb_tile_rsp_t [ NUM_WRITERS-1:0][   NUM_TILES-1:0] writer_rsp;
  fb_tile_req_t [   NUM_TILES-1:0]                   merge_req;
  logic         [   NUM_TILES-1:0]                   merge_gnt;
  fb_tile_rsp_t [   NUM_TILES-1:0]                   merge_rsp;
  fb_tile_req_t [   NUM_TILES-1:0][TILE_LOCAL_CLIENTS-1:0] tile_req;
  logic         [   NUM_TILES-1:0][TILE_LOCAL_CLIENTS-1:0] tile_gnt;
  fb_tile_rsp_t [   NUM_TILES-1:0][TILE_LOCAL_CLIENTS-1:0] tile_rsp;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int u = 0; u < NUM_SCANNERS; u++) begin
        tile_req[t][CLIENT_SCANNER0+u] = scanner_req[u][t];
        scanner_gnt[u][t] = tile_gnt[t][CLIENT_SCANNER0+u];
        scanner_rsp[u][t] = tile_rsp[t][CLIENT_SCANNER0+u];
      end
      for (int w = 0; w < NUM_WRITERS; w++) begin
        tile_req[t][CLIENT_WRITER0+w] = writer_req[w][t];
        writer_gnt[w][t] = tile_gnt[t][CLIENT_WRITER0+w];
        writer_rsp[w][t] = tile_rsp[t][CLIENT_WRITER0+w];
      end
      tile_req[t][CLIENT_MERGE] = merge_req[t];
      merge_gnt[t] = tile_gnt[t][CLIENT_MERGE];
      merge_rsp[t] = tile_rsp[t][CLIENT_MERGE];
    end
  end

  logic [NUM_TILES-1:0][NUM_REGIONS-1:0] tile_gather_free;

  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_tile
    // Each tile takes the job number a cycle after the start from a copy of
    // its own, to keep the job number off the arbiter. The DMA takes the
    // start in that same cycle, so no fill of the job arrives sooner.
    logic [JOB_W-1:0] job_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_q <= '0;
      end else begin
        job_q <= job;
      end
    end

    fb_lb_tile u_tile (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .flush_i (flush[FLUSH_TILE+t]),
        .job_i   (job_q),
        .region_i(region_cfg[t]),
        .req_i   (tile_req[t]),
        .gnt_o   (tile_gnt[t]),
        .rsp_o   (tile_rsp[t]),
        .fill_i  (fill_i[t]),
        .fill_credit_o(fill_credit_o[t]),
        .drain_i (drain_i[t]),
        .drain_credit_o(drain_credit_o[t]),
        .drain_rsp_o(drain_rsp_o[t]),
        .gather_free_o(tile_gather_free[t])
    );
  end

  // gather front ends, one per dma gather input
  logic         [NUM_GATHERS-1:0] gather_done;
  fb_unit_err_t [NUM_GATHERS-1:0] gather_err;

  for (genvar g = 0; g < NUM_GATHERS; g++) begin : gen_gather
    fb_gather #(
        .GATHER_INPUT(g)
    ) u_gather (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush[FLUSH_GATHER+g]),
        .start_i    (start[START_GATHER+g]),
        .rd_stream_i(rd_stream),
        .region_i   (region_cfg),
        .free_i     (tile_gather_free),
        .in_valid_i (dst_valid[DST_GATHER+g]),
        .in_token_i (dst_token[DST_GATHER+g]),
        .in_ready_o (dst_ready[DST_GATHER+g]),
        .req_valid_o(gather_valid_o[g]),
        .req_o      (gather_req_o[g]),
        .req_ready_i(gather_ready_i[g]),
        .done_o     (gather_done[g]),
        .err_o      (gather_err[g])
    );
  end

  // unit errors, indexed by configuration unit number
  fb_unit_err_t [STREAM_UNITS-1:0] unit_err;

  // scanners
  for (genvar u = 0; u < NUM_SCANNERS; u++) begin : gen_scanner
    fb_scanner u_scanner (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush[FLUSH_SCANNER+u]),
        .cfg_i      (scanner_cfg[u]),
        .in_valid_i (dst_valid[DST_SCANNER+u]),
        .in_token_i (dst_token[DST_SCANNER+u]),
        .in_ready_o (dst_ready[DST_SCANNER+u]),
        .out_valid_o(src_valid[SRC_SCANNER+2*u+:2]),
        .out_token_o(src_token[SRC_SCANNER+2*u+:2]),
        .out_ready_i(src_ready[SRC_SCANNER+2*u+:2]),
        .err_o      (unit_err[UNIT_SCANNER+u]),
        .tile_req_o (scanner_req[u]),
        .tile_gnt_i (scanner_gnt[u]),
        .tile_rsp_i (scanner_rsp[u])
    );
  end

  // writers
  logic [NUM_WRITERS-1:0] writer_done;

  for (genvar w = 0; w < NUM_WRITERS; w++) begin : gen_writer
    fb_writer #(
        .CRD_DEPTH(w == 1 ? LEAD_FIFO_DEPTH : IN_FIFO_DEPTH)
    ) u_writer (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (flush[FLUSH_WRITER+w]),
        .cfg_i     (writer_cfg[w]),
        .in_valid_i(dst_valid[DST_WRITER+2*w+:2]),
        .in_token_i(dst_token[DST_WRITER+2*w+:2]),
        .in_ready_o(dst_ready[DST_WRITER+2*w+:2]),
        .err_o     (unit_err[UNIT_WRITER+w]),
        .tile_req_o(writer_req[w]),
        .tile_gnt_i(writer_gnt[w]),
        .tile_rsp_i(writer_rsp[w]),
        .count_o   (array_count_o[w]),
        .done_o    (writer_done[w])
    );
  end

  // intersect and union
  for (genvar u = 0; u < NUM_ISECTS; u++) begin : gen_isect
    fb_isect u_isect (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush[FLUSH_ISECT+u]),
        .cfg_i      (isect_cfg[u]),
        .in_valid_i (dst_valid[DST_ISECT+4*u+:4]),
        .in_token_i (dst_token[DST_ISECT+4*u+:4]),
        .in_ready_o (dst_ready[DST_ISECT+4*u+:4]),
        .out_valid_o(src_valid[SRC_ISECT+3*u+:3]),
        .out_token_o(src_token[SRC_ISECT+3*u+:3]),
        .out_ready_i(src_ready[SRC_ISECT+3*u+:3]),
        .err_o      (unit_err[UNIT_ISECT+u])
    );
  end

  // repeaters
  for (genvar u = 0; u < NUM_REPEATS; u++) begin : gen_repeat
    fb_repeat #(
        .REF_DEPTH(u == 0 ? LEAD_FIFO_DEPTH : IN_FIFO_DEPTH)
    ) u_repeat (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush[FLUSH_REPEAT+u]),
        .cfg_i      (repeat_cfg[u]),
        .in_valid_i (dst_valid[DST_REPEAT+2*u+:2]),
        .in_token_i (dst_token[DST_REPEAT+2*u+:2]),
        .in_ready_o (dst_ready[DST_REPEAT+2*u+:2]),
        .out_valid_o(src_valid[SRC_REPEAT+u]),
        .out_token_o(src_token[SRC_REPEAT+u]),
        .out_ready_i(src_ready[SRC_REPEAT+u]),
        .err_o      (unit_err[UNIT_REPEAT+u])
    );
  end

  // coordinate dropper
  fb_crd_drop u_drop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush[FLUSH_DROP]),
      .cfg_i      (drop_cfg),
      .in_valid_i (dst_valid[DST_DROP+:2]),
      .in_token_i (dst_token[DST_DROP+:2]),
      .in_ready_o (dst_ready[DST_DROP+:2]),
      .out_valid_o(src_valid[SRC_DROP+:2]),
      .out_token_o(src_token[SRC_DROP+:2]),
      .out_ready_i(src_ready[SRC_DROP+:2]),
      .err_o      (unit_err[UNIT_DROP])
  );

  // value units
  for (genvar u = 0; u < NUM_VALUES; u++) begin : gen_value
    fb_value_unit #(
        .B_DEPTH(LEAD_FIFO_DEPTH)
    ) u_value (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush[FLUSH_VALUE+u]),
        .cfg_i      (value_cfg[u]),
        .in_valid_i (dst_valid[DST_VALUE+2*u+:2]),
        .in_token_i (dst_token[DST_VALUE+2*u+:2]),
        .in_ready_o (dst_ready[DST_VALUE+2*u+:2]),
        .out_valid_o(src_valid[SRC_VALUE+u]),
        .out_token_o(src_token[SRC_VALUE+u]),
        .out_ready_i(src_ready[SRC_VALUE+u]),
        .err_o      (unit_err[UNIT_VALUE+u])
    );
  end

  // reducers
  for (genvar u = 0; u < NUM_REDUCERS; u++) begin : gen_reducer
    fb_reducer u_reducer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush[FLUSH_REDUCER+u]),
        .cfg_i      (reducer_cfg[u]),
        .in_valid_i (dst_valid[DST_REDUCER+u]),
        .in_token_i (dst_token[DST_REDUCER+u]),
        .in_ready_o (dst_ready[DST_REDUCER+u]),
        .out_valid_o(src_valid[SRC_REDUCER+u]),
        .out_token_o(src_token[SRC_REDUCER+u]),
        .out_ready_i(src_ready[SRC_REDUCER+u]),
        .err_o      (unit_err[UNIT_REDUCER+u])
    );
  end

  // merge-accumulator
  fb_merge_acc u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush[FLUSH_MERGE]),
      .cfg_i       (merge_cfg),
      .spill_size_i(region_cfg[merge_cfg.spill.tile][merge_cfg.spill.region].size),
      .in_valid_i  (dst_valid[DST_MERGE+:2]),
      .in_token_i  (dst_token[DST_MERGE+:2]),
      .in_ready_o  (dst_ready[DST_MERGE+:2]),
      .out_valid_o (src_valid[SRC_MERGE+:2]),
      .out_token_o (src_token[SRC_MERGE+:2]),
      .out_ready_i (src_ready[SRC_MERGE+:2]),
      .err_o       (unit_err[UNIT_MERGE]),
      .tile_req_o  (merge_req),
      .tile_gnt_i  (merge_gnt),
      .tile_rsp_i  (merge_rsp)
  );

  // first stream error of the job
  fb_cluster_err_t err_d, err_q;

  // the read streams unit reports the gather front ends, after every primitive
  always_comb begin
    err_d = err_q;
    if (!err_q.valid) begin
      for (int g = NUM_GATHERS - 1; g >= 0; g--) begin
        if (gather_err[g].valid) begin
          err_d.valid  = 1'b1;
          err_d.status = STATUS_STREAM;
          err_d.unit   = UNIT_RDSTREAM;
          err_d.info   = 32'(gather_err[g].code);
        end
      end
      for (int u = STREAM_UNITS - 1; u >= 0; u--) begin
        if (unit_err[u].valid) begin
          err_d.valid  = 1'b1;
          err_d.status = (unit_err[u].code == SERR_OVERFLOW) ? STATUS_OVERFLOW : STATUS_STREAM;
          err_d.unit   = CFG_UNIT_W'(u);
          err_d.info   = 32'(unit_err[u].code);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (flush[FLUSH_ERR]) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // sinks
  logic [NUM_GATHERS-1:0] gather_routed;
  logic [NUM_WRITERS-1:0] writer_sink;
  logic                   gather_sink;

  always_comb begin
    for (int g = 0; g < NUM_GATHERS; g++) begin
      gather_routed[g] = xbar_sel[DST_GATHER+g] != XBAR_NONE;
    end
    for (int w = 0; w < NUM_WRITERS; w++) begin
      writer_sink[w] = cluster_cfg.writer_sink[w] && writer_cfg[w].enable;
    end
    gather_sink = cluster_cfg.gather_sink && (|gather_routed);
  end

  // a cluster without a sink of its own (one that only feeds others) counts as done
  logic sinks_done_q;
  fb_cluster_err_t shadow_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sinks_done_q <= 1'b1;
      shadow_err_q <= '0;
    end else begin
      sinks_done_q <= ((writer_sink & ~writer_done) == '0)
          && (!gather_sink || ((gather_routed & ~gather_done) == '0));
      shadow_err_q <= shadow_err;
    end
  end

  assign sinks_done_o = sinks_done_q;
  assign shadow_err_o = shadow_err_q;

  // assertions
`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  `FB_ASSERT(err_sticky, err_q.valid && !flush[FLUSH_ERR] |=> $stable(err_q))
  `FB_ASSERT(flush_clears_err, flush[FLUSH_ERR] |=> !err_q.valid)
  `FB_ASSERT(flush_reaches_units, flush_i |-> ##CTL_LATENCY (&flush))
  for (genvar g = 0; g < NUM_GATHERS; g++) begin : gen_gather_assert
    `FB_ASSERT(gather_stable,
               gather_valid_o[g] && !gather_ready_i[g] && !flush[FLUSH_GATHER+g] |=> gather_valid_o[g] && $stable(
                   gather_req_o[g]
               ))
  end
  `FB_ASSERT_KNOWN(sinks_done_known, sinks_done_o)

  // The DMA pops only words that the writer has counted as appended, so a pop at the head of
  // a tile's drain queue always finds its word. A tile alone lets such a pop wait, so the check
  // sits here, where the writers and the tiles meet.
  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_drain_assert
    `FB_ASSERT(drain_pop_has_word,
               gen_tile[t].u_tile.drain_head_valid
               && region_cfg[t][gen_tile[t].u_tile.drain_head.region].kind == REGION_OUTPUT
               |-> !gen_tile[t].u_tile.empty[gen_tile[t].u_tile.drain_head.region])
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

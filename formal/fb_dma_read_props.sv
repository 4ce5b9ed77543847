`include "fb_assert.svh"

module fb_dma_read_props
  import fb_pkg::*;
  import fb_dma_pkg::*;
#(
    parameter  int unsigned TAGS_USED = NUM_TAGS,
    localparam int unsigned SEQ_W     = 4,
    localparam int unsigned MARK_W    = 1 + BEAT_INDEX_W + SEQ_W + STREAM_W,
    localparam int unsigned PENDING_W = TAG_COUNT_W + 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    // bursts granted by the read engine
    input logic                        alloc_req_i,
    input logic      [   STREAM_W-1:0] alloc_stream_i,
    input logic      [     DEST_W-1:0] alloc_dest_i,
    input logic      [      JOB_W-1:0] alloc_job_i,
    input fb_class_e                   alloc_cls_i,
    input logic                        alloc_entry_i,
    input logic      [    BURST_W-1:0] alloc_beats_i,
    input logic                        alloc_last_i,
    // memory responses
    input logic                        r_valid_i,
    input logic      [   AXI_ID_W-1:0] r_id_i,
    input logic      [ AXI_DATA_W-1:0] r_data_i,
    input logic      [            1:0] r_resp_i,
    input logic                        r_last_i,
    // fill queues, job ends
    input logic      [ FILL_DESTS-1:0] fill_pop_i,
    input logic      [ FILL_DESTS-1:0] fill_flush_i,
    input logic      [NUM_STREAMS-1:0] purge_i,
    input logic                        discard_i,
    input logic      [      JOB_W-1:0] discard_job_i,
    // watched stream and tag
    input logic      [   STREAM_W-1:0] watch_stream_i,
    input logic      [     DEST_W-1:0] watch_dest_i,
    input logic      [      JOB_W-1:0] watch_job_i,
    input logic      [      TAG_W-1:0] watch_tag_i
);

  // tag table and reorder buffer, wired as in the DMA
  fb_dma_alloc_t                         alloc;
  logic                                  free_found;
  logic               [       TAG_W-1:0] free_tag;
  logic                                  late_discard_q;
  logic               [       JOB_W-1:0] late_job_q;
  logic                                  rx_valid;
  logic               [       TAG_W-1:0] rx_tag;
  logic                                  rx_err;
  logic                                  rx_last;
  logic               [BEAT_INDEX_W-1:0] rx_beat;
  logic                                  rx_drop;
  logic                                  rx_report;
  logic               [ BEAT_ADDR_W-1:0] rx_addr;
  logic               [       JOB_W-1:0] rx_job;
  logic                                  rx_command;
  logic               [   NUM_DESTS-1:0] room;
  logic               [    NUM_TAGS-1:0] deliver_req;
  logic               [    NUM_TAGS-1:0] deliver_urgent;
  logic               [    NUM_TAGS-1:0] deliver_gnt;
  fb_dma_deliver_t                       deliver;
  fb_dma_free_t                          tag_free;
  logic                                  r_ready;
  logic               [  FILL_DESTS-1:0] fill_push;
  fb_dma_fill_entry_t                    fill_entry;
  fb_cmd_rd_beat_t    [             1:0] cmd_beat;

  always_comb begin
    alloc         = '0;
    alloc.valid   = alloc_req_i && free_found;
    alloc.tag     = free_tag;
    alloc.stream  = alloc_stream_i;
    alloc.command = 32'(alloc_stream_i) >= CMD_STREAM;
    alloc.entry   = alloc_entry_i;
    alloc.dest    = alloc_dest_i;
    alloc.job     = alloc_job_i;
    alloc.cls     = alloc_cls_i;
    alloc.beats   = alloc_beats_i;
    alloc.last    = alloc_last_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_discard_q <= 1'b0;
      late_job_q     <= '0;
    end else begin
      late_discard_q <= discard_i;
      late_job_q     <= discard_job_i;
    end
  end

  fb_dma_tags u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .free_found_o   (free_found),
      .free_tag_o     (free_tag),
      .purge_i        (purge_i),
      .discard_i      (discard_i),
      .discard_job_i  (discard_job_i),
      .late_discard_i (late_discard_q),
      .late_job_i     (late_job_q),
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
      /* verilator lint_off PINCONNECTEMPTY */
      .retire_valid_o (),
      .retire_stream_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .free_o         (tag_free),
      /* verilator lint_off PINCONNECTEMPTY */
      .job_busy_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fb_dma_rob u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .r_id_i         (r_id_i),
      .r_data_i       (AXI_DATA_W'(r_data_i[MARK_W-1:0])),
      .r_resp_i       (r_resp_i),
      .r_last_i       (r_last_i),
      .r_valid_i      (r_valid_i),
      .r_ready_o      (r_ready),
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
      /* verilator lint_off PINCONNECTEMPTY */
      .rd_err_o       (),
      .rx_active_o    (),
      .rx_active_job_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .req_i          (deliver_req),
      .urgent_i       (deliver_urgent),
      .gnt_o          (deliver_gnt),
      .deliver_i      (deliver),
      .room_o         (room),
      .fill_push_o    (fill_push),
      .fill_entry_o   (fill_entry),
      .fill_pop_i     (fill_pop_i),
      .fill_flush_i   (fill_flush_i),
      .cmd_rd_beat_o  (cmd_beat),
      .discard_i      (discard_i),
      .discard_job_i  (discard_job_i),
      .late_discard_i (late_discard_q),
      .late_job_i     (late_job_q)
  );

  // burst model
  // every granted burst is answered by its own beats in order on its tag, each
  // beat marked with its stream, the burst's number within the watched
  // stream, its index and whether it is the burst's last
  logic      [NUM_TAGS-1:0]               held_q;
  logic      [NUM_TAGS-1:0]               finished_q;
  logic      [NUM_TAGS-1:0]               discarded_q;
  fb_class_e [NUM_TAGS-1:0]               cls_q;
  logic      [NUM_TAGS-1:0][STREAM_W-1:0] stream_q;
  logic      [NUM_TAGS-1:0][   JOB_W-1:0] job_q;
  logic      [NUM_TAGS-1:0][  DEST_W-1:0] dest_q;
  logic      [NUM_TAGS-1:0]               command_q;
  logic      [NUM_TAGS-1:0][   SEQ_W-1:0] seq_q;
  logic      [NUM_TAGS-1:0][ BURST_W-1:0] beats_q;
  logic      [NUM_TAGS-1:0][ BURST_W-1:0] received_q;
  logic      [NUM_TAGS-1:0][ BURST_W-1:0] delivered_q;
  logic      [   SEQ_W-1:0]               watch_bursts_q;
  logic                                   granted_q;
  logic      [   TAG_W-1:0]               granted_tag_q;
  logic      [   TAG_W-1:0]               r_tag;
  logic      [  MARK_W-1:0]               r_mark;

  assign r_tag = TAG_W'(r_id_i);
  assign r_mark = {
    stream_q[r_tag],
    seq_q[r_tag],
    received_q[r_tag][BEAT_INDEX_W-1:0],
    (received_q[r_tag] + 1'b1) == beats_q[r_tag]
  };

  logic [NUM_TAGS-1:0] killed;
  logic [NUM_TAGS-1:0] finishing;
  logic [NUM_TAGS-1:0] discarded_d;
  logic [NUM_TAGS-1:0][BURST_W-1:0] received_d;
  logic [NUM_TAGS-1:0][BURST_W-1:0] delivered_d;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      killed[t] = held_q[t] && !command_q[t] &&
          ((discard_i && job_q[t] == discard_job_i) ||
           (late_discard_q && job_q[t] == late_job_q && granted_q && granted_tag_q == TAG_W'(t)));
      discarded_d[t] = discarded_q[t] || killed[t];
      received_d[t] = received_q[t] + BURST_W'(r_valid_i && r_tag == TAG_W'(t));
      delivered_d[t] = delivered_q[t] + BURST_W'(deliver_gnt[t]);
      finishing[t] = held_q[t] && !finished_q[t] &&
          (delivered_d[t] == beats_q[t] || (discarded_d[t] && received_d[t] == beats_q[t]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '0;
      finished_q     <= '0;
      discarded_q    <= '0;
      cls_q          <= '0;
      stream_q       <= '0;
      job_q          <= '0;
      dest_q         <= '0;
      command_q      <= '0;
      seq_q          <= '0;
      beats_q        <= '0;
      received_q     <= '0;
      delivered_q    <= '0;
      watch_bursts_q <= '0;
      granted_q      <= 1'b0;
      granted_tag_q  <= '0;
    end else begin
      granted_q     <= alloc.valid;
      granted_tag_q <= alloc.tag;
      finished_q    <= finished_q | finishing;
      discarded_q   <= discarded_d;
      received_q    <= received_d;
      delivered_q   <= delivered_d;
      if (alloc.valid) begin
        held_q[alloc.tag]      <= 1'b1;
        finished_q[alloc.tag]  <= 1'b0;
        discarded_q[alloc.tag] <= 1'b0;
        cls_q[alloc.tag]       <= alloc.cls;
        stream_q[alloc.tag]    <= alloc.stream;
        job_q[alloc.tag]       <= alloc.job;
        dest_q[alloc.tag]      <= alloc.dest;
        command_q[alloc.tag]   <= alloc.command;
        seq_q[alloc.tag]       <= watch_bursts_q;
        beats_q[alloc.tag]     <= alloc.beats;
        received_q[alloc.tag]  <= '0;
        delivered_q[alloc.tag] <= '0;
        if (alloc.stream == watch_stream_i) begin
          watch_bursts_q <= watch_bursts_q + 1'b1;
        end
      end
    end
  end

  // fill queue occupancy, as the fill queues of the DMA would hold it
  logic [FILL_DESTS-1:0][CREDIT_W-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int d = 0; d < FILL_DESTS; d++) begin
        if (fill_flush_i[d]) begin
          queued_q[d] <= '0;
        end else begin
          queued_q[d] <= queued_q[d] + CREDIT_W'(fill_push[d]) - CREDIT_W'(fill_pop_i[d]);
        end
      end
    end
  end

  // finished bursts whose last beat has left the buffer
  logic [NUM_TAGS-1:0] finished_past_q;
  logic [NUM_TAGS-1:0] finished_older_q;
  logic [NUM_TAGS-1:0] settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_past_q  <= '0;
      finished_older_q <= '0;
    end else begin
      finished_past_q  <= finished_q;
      finished_older_q <= finished_past_q;
    end
  end

  assign settled = finished_q & finished_past_q & finished_older_q;

  // environment rules
  logic alloc_legal;
  logic r_legal;
  logic pop_legal;
  logic end_legal;

  always_comb begin
    alloc_legal = !alloc_req_i ||
        (32'(free_tag) < TAGS_USED && alloc_beats_i != '0 && 32'(alloc_beats_i) <= BURST_BEATS && 32'(alloc_stream_i) < NUM_STREAMS &&
         (alloc.command ? alloc_dest_i == DEST_W'(CMD_DEST + 32'(alloc_stream_i) - CMD_STREAM) :
                          (32'(alloc_dest_i) < FILL_DESTS && !alloc_entry_i)) &&
         (alloc_stream_i != watch_stream_i || (alloc_dest_i == watch_dest_i && alloc_job_i == watch_job_i)));
    r_legal = !r_valid_i ||
        (r_ready && held_q[r_tag] && received_q[r_tag] < beats_q[r_tag] &&
         r_last_i == ((received_q[r_tag] + 1'b1) == beats_q[r_tag]) &&
         r_data_i[MARK_W-1:0] == r_mark);
    pop_legal = 1'b1;
    for (int d = 0; d < FILL_DESTS; d++) begin
      if (fill_pop_i[d] && queued_q[d] == '0) begin
        pop_legal = 1'b0;
      end
    end
    end_legal = !purge_i[watch_stream_i] && !(discard_i && discard_job_i == watch_job_i);

    // a data stream's bursts in flight belong to its one job, and a job end
    // purges exactly the streams with bursts of that job, as the read request
    // state does
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (held_q[t] && !finished_q[t] && !discarded_q[t] && !command_q[t]) begin
        if (alloc_req_i && !alloc.command && stream_q[t] == alloc_stream_i &&
            job_q[t] != alloc_job_i) begin
          alloc_legal = 1'b0;
        end
        if (purge_i[stream_q[t]] != (discard_i && job_q[t] == discard_job_i)) begin
          end_legal = 1'b0;
        end
      end
    end
    for (int s = CMD_STREAM; s < NUM_STREAMS; s++) begin
      if (purge_i[s]) begin
        end_legal = 1'b0;
      end
    end

    // a fill queue is flushed only by the end of the job that owns it, so no
    // live burst of another job delivers into it
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (held_q[t] && !command_q[t] && !discarded_d[t] && !settled[t] &&
          32'(dest_q[t]) < FILL_DESTS && fill_flush_i[dest_q[t]]) begin
        end_legal = 1'b0;
      end
    end
  end

  // watched stream at the outputs
  logic [       SEQ_W-1:0] expect_seq_q;
  logic [BEAT_INDEX_W-1:0] expect_beat_q;
  logic                    out_valid;
  logic [      MARK_W-1:0] out_mark;
  logic                    out_watched;
  logic                    out_where;
  logic                    out_in_order;

  always_comb begin
    out_valid = 1'b0;
    out_mark  = '0;
    out_where = 1'b1;
    for (int d = 0; d < FILL_DESTS; d++) begin
      if (fill_push[d]) begin
        out_valid = 1'b1;
        out_mark  = fill_entry.data[MARK_W-1:0];
        out_where = DEST_W'(d) == watch_dest_i;
      end
    end
    for (int c = 0; c < 2; c++) begin
      if (cmd_beat[c].valid && cmd_beat[c].data[MARK_W-1:MARK_W-STREAM_W] == watch_stream_i) begin
        out_valid = 1'b1;
        out_mark  = cmd_beat[c].data[MARK_W-1:0];
        out_where = DEST_W'(CMD_DEST + c) == watch_dest_i;
      end
    end
  end

  assign out_watched = out_valid && out_mark[MARK_W-1:MARK_W-STREAM_W] == watch_stream_i;
  assign out_in_order = !out_watched ||
      (out_mark[SEQ_W+BEAT_INDEX_W:1] == {expect_seq_q, expect_beat_q} && out_where);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_seq_q  <= '0;
      expect_beat_q <= '0;
    end else if (out_watched) begin
      if (out_mark[0]) begin
        expect_seq_q  <= expect_seq_q + 1'b1;
        expect_beat_q <= '0;
      end else begin
        expect_beat_q <= expect_beat_q + 1'b1;
      end
    end
  end

  // tags
  // finished bursts waiting for their release, per class. A release must
  // take one of them, and the watched tag is never offered for a new burst
  // while its burst runs.
  logic [1:0][PENDING_W-1:0] pending_q;
  logic [1:0][PENDING_W-1:0] finishing_count;
  logic                      release_held;
  logic                      watched_tag_kept;

  always_comb begin
    finishing_count = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      finishing_count[cls_q[t]] += PENDING_W'(finishing[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        pending_q[c] <= pending_q[c] + finishing_count[c] -
            PENDING_W'(tag_free.valid && tag_free.cls == fb_class_e'(c));
      end
    end
  end

  assign release_held = !tag_free.valid || pending_q[tag_free.cls] != '0;
  assign watched_tag_kept = !(free_found && free_tag == watch_tag_i) ||
      !held_q[watch_tag_i] || finished_q[watch_tag_i];
`ifdef FORMAL
  // start in reset
  logic                started_q = 1'b0;
  logic [STREAM_W-1:0] watch_stream_q;
  logic [  DEST_W-1:0] watch_dest_q;
  logic [   JOB_W-1:0] watch_job_q;
  logic [   TAG_W-1:0] watch_tag_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    watch_stream_q <= watch_stream_i;
    watch_dest_q   <= watch_dest_i;
    watch_job_q    <= watch_job_i;
    watch_tag_q    <= watch_tag_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  fixed_watch :
  assume property (@(posedge clk_i) (!started_q || {watch_stream_i, watch_dest_i, watch_job_i, watch_tag_i} ==
                   {watch_stream_q, watch_dest_q, watch_job_q, watch_tag_q}) && 32'(watch_tag_i) < TAGS_USED);
  alloc_rules :
  assume property (@(posedge clk_i) !rst_ni || alloc_legal);
  r_rules :
  assume property (@(posedge clk_i) !rst_ni || r_legal);
  pop_rules :
  assume property (@(posedge clk_i) !rst_ni || pop_legal);
  end_rules :
  assume property (@(posedge clk_i) !rst_ni || end_legal);

  // proof obligations
  watched_in_order :
  assert property (@(posedge clk_i) !rst_ni || out_in_order);
  release_of_finished :
  assert property (@(posedge clk_i) !rst_ni || release_held);
  watched_tag_exclusive :
  assert property (@(posedge clk_i) !rst_ni || watched_tag_kept);

  // reachability
  watched_second_burst :
  cover property (@(posedge clk_i) rst_ni && out_watched && out_mark[SEQ_W+BEAT_INDEX_W:1] == {SEQ_W'(1), BEAT_INDEX_W'(1)});
  watched_tag_reused :
  cover property (@(posedge clk_i) rst_ni && alloc.valid && alloc.tag == watch_tag_i && held_q[watch_tag_i]);
`endif

  // the same obligations in simulation
  `FB_ASSERT(alloc_rules_sva, alloc_legal)
  `FB_ASSERT(r_rules_sva, r_legal)
  `FB_ASSERT(pop_rules_sva, pop_legal)
  `FB_ASSERT(end_rules_sva, end_legal)
  `FB_ASSERT(watched_in_order_sva, out_in_order)
  `FB_ASSERT(release_of_finished_sva, release_held)
  `FB_ASSERT(watched_tag_exclusive_sva, watched_tag_kept)

endmodule

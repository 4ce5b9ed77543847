`include "fb_assert.svh"

module fb_dma_tags
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  fb_dma_alloc_t                      alloc_i,
    output logic                               free_found_o,
    output logic            [       TAG_W-1:0] free_tag_o,
    input  logic            [ NUM_STREAMS-1:0] purge_i,
    input  logic                               discard_i,
    input  logic            [       JOB_W-1:0] discard_job_i,
    input  logic                               late_discard_i,
    input  logic            [       JOB_W-1:0] late_job_i,
    input  logic                               rx_valid_i,
    input  logic            [       TAG_W-1:0] rx_tag_i,
    input  logic                               rx_err_i,
    input  logic                               rx_last_i,
    output logic            [BEAT_INDEX_W-1:0] rx_beat_o,
    output logic                               rx_drop_o,
    output logic                               rx_report_o,
    output logic            [ BEAT_ADDR_W-1:0] rx_addr_o,
    output logic            [       JOB_W-1:0] rx_job_o,
    output logic                               rx_command_o,
    input  logic            [   NUM_DESTS-1:0] room_i,
    output logic            [    NUM_TAGS-1:0] req_o,
    output logic            [    NUM_TAGS-1:0] urgent_o,
    input  logic            [    NUM_TAGS-1:0] gnt_i,
    output fb_dma_deliver_t                    deliver_o,
    output logic                               retire_valid_o,
    output logic            [    STREAM_W-1:0] retire_stream_o,
    output fb_dma_free_t                       free_o,
    output logic            [    NUM_JOBS-1:0] job_busy_o
);

  // per tag
  logic [NUM_TAGS-1:0] busy_q;
  logic [NUM_TAGS-1:0] busy_d;
  logic [NUM_TAGS-1:0] command_q;
  logic [NUM_TAGS-1:0] command_d;
  logic [NUM_TAGS-1:0] entry_q;
  logic [NUM_TAGS-1:0] entry_d;
  fb_class_e [NUM_TAGS-1:0] cls_q;
  fb_class_e [NUM_TAGS-1:0] cls_d;
  logic [NUM_TAGS-1:0][JOB_W-1:0] job_q;
  logic [NUM_TAGS-1:0][JOB_W-1:0] job_d;
  logic [NUM_TAGS-1:0][STREAM_W-1:0] stream_q;
  logic [NUM_TAGS-1:0][STREAM_W-1:0] stream_d;
  logic [NUM_TAGS-1:0][DEST_W-1:0] dest_q;
  logic [NUM_TAGS-1:0][DEST_W-1:0] dest_d;
  logic [NUM_TAGS-1:0][REGION_W-1:0] region_q;
  logic [NUM_TAGS-1:0][REGION_W-1:0] region_d;
  logic [NUM_TAGS-1:0][BURST_W-1:0] beats_q;
  logic [NUM_TAGS-1:0][BURST_W-1:0] beats_d;
  logic [NUM_TAGS-1:0][BURST_W-1:0] received_q;
  logic [NUM_TAGS-1:0][BURST_W-1:0] received_d;
  logic [NUM_TAGS-1:0][BURST_W-1:0] delivered_q;
  logic [NUM_TAGS-1:0][BURST_W-1:0] delivered_d;
  logic [NUM_TAGS-1:0][BEAT_ADDR_W-1:0] addr_q;
  logic [NUM_TAGS-1:0][BEAT_ADDR_W-1:0] addr_d;
  logic [NUM_TAGS-1:0] last_q;
  logic [NUM_TAGS-1:0] last_d;
  logic [NUM_TAGS-1:0] err_q;
  logic [NUM_TAGS-1:0] err_d;
  logic [NUM_TAGS-1:0] discard_q;
  logic [NUM_TAGS-1:0] discard_d;
  logic [NUM_TAGS-1:0] head_q;
  logic [NUM_TAGS-1:0] head_d;
  logic [NUM_TAGS-1:0] done_q;
  logic [NUM_TAGS-1:0] done_d;
  logic [NUM_TAGS-1:0][TAG_W-1:0] next_q;
  logic [NUM_TAGS-1:0][TAG_W-1:0] next_d;
  logic [NUM_TAGS-1:0] next_valid_q;
  logic [NUM_TAGS-1:0] next_valid_d;

  // per stream order list
  logic [NUM_STREAMS-1:0][TAG_W-1:0] tail_q;
  logic [NUM_STREAMS-1:0][TAG_W-1:0] tail_d;
  logic [NUM_STREAMS-1:0] empty_q;
  logic [NUM_STREAMS-1:0] empty_d;

  // list work is done one cycle after the grant that caused it
  logic append_valid_q;
  logic [TAG_W-1:0] append_tag_q;
  logic [STREAM_W-1:0] append_stream_q;
  logic append_command_q;
  logic [JOB_W-1:0] append_job_q;
  fb_dma_retire_t retire_q;
  fb_dma_retire_t retire_d;

  logic [NUM_TAGS-1:0] freeable;
  logic [NUM_TAGS-1:0] free_onehot;
  logic free_found;
  logic [TAG_W-1:0] free_tag;
  logic [NUM_TAGS-1:0] killed;
  logic append_skip;
  logic append_late_skip;
  logic [NUM_TAGS-1:0] deliver_last;
  logic append_head;
  logic append_empty;
  logic [TAG_W-1:0] append_tail;
  logic retire_tail;

  // normal share of delivery
  logic [NUM_TAGS-1:0] tag_urgent;
  logic normal_waiting;
  logic urgent_granted;
  logic [URGENT_RUN_W-1:0] urgent_run_q;
  logic [URGENT_RUN_W-1:0] urgent_run_d;
  logic normal_turn_q;
  logic normal_turn_d;

  // free tag for the next address
  fb_dma_first #(
      .WIDTH(NUM_TAGS),
      .GROUP(8)
  ) u_free_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (~busy_q),
      .found_o (free_found_o),
      .index_o (free_tag_o),
      /* verilator lint_off PINCONNECTEMPTY */  // the index alone is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // one finished tag returned a cycle
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      freeable[t] = busy_q[t] && (done_q[t] || (discard_q[t] && (received_q[t] == beats_q[t])));
      killed[t]   = discard_i && !command_q[t] && (job_q[t] == discard_job_i);
    end
  end

  fb_dma_first #(
      .WIDTH(NUM_TAGS),
      .GROUP(8)
  ) u_release_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (freeable),
      .found_o (free_found),
      .index_o (free_tag),
      .onehot_o(free_onehot)
  );

  assign free_o.valid = free_found;
  assign free_o.cls   = cls_q[free_tag];
  assign free_o.entry = entry_q[free_tag];

  // delivery requests: the head tag of each stream with a beat in the buffer
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      req_o[t] = busy_q[t] && head_q[t] && !discard_q[t] && !done_q[t] &&
          (received_q[t] > delivered_q[t]) &&
          ((32'(dest_q[t]) < NUM_DESTS) && room_i[dest_q[t]]);
      tag_urgent[t] = cls_q[t] == CLASS_URGENT;
      // on the normal turn the preference is inverted for one delivery
      urgent_o[t] = tag_urgent[t] != normal_turn_q;
    end
  end

  // after a run of urgent deliveries past a waiting normal beat, one normal beat goes first
  assign normal_waiting = |(req_o & ~tag_urgent);
  assign urgent_granted = |(gnt_i & tag_urgent);

  always_comb begin
    urgent_run_d  = urgent_run_q;
    normal_turn_d = normal_turn_q;
    if (|(gnt_i & ~tag_urgent)) begin
      urgent_run_d  = '0;
      normal_turn_d = 1'b0;
    end else if (urgent_granted && normal_waiting) begin
      urgent_run_d = urgent_run_q + 1'b1;
      if (urgent_run_q == URGENT_RUN_W'(URGENT_RUN_MAX - 1)) begin
        normal_turn_d = 1'b1;
      end
    end
  end

  // and-or select on the one-hot grant
  always_comb begin
    deliver_o = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      deliver_last[t] = (delivered_q[t] + 1'b1) == beats_q[t];
      deliver_o.beat = deliver_o.beat |
          (delivered_q[t][BEAT_INDEX_W-1:0] & {BEAT_INDEX_W{gnt_i[t]}});
      deliver_o.dest = deliver_o.dest | (dest_q[t] & {DEST_W{gnt_i[t]}});
      deliver_o.region = deliver_o.region | (region_q[t] & {REGION_W{gnt_i[t]}});
      deliver_o.job = deliver_o.job | (job_q[t] & {JOB_W{gnt_i[t]}});
      deliver_o.last = deliver_o.last | (last_q[t] && deliver_last[t] && gnt_i[t]);
      deliver_o.err = deliver_o.err | (err_q[t] && gnt_i[t]);
      deliver_o.entry = deliver_o.entry | (entry_q[t] && gnt_i[t]);
    end
  end

  // received beats
  assign rx_beat_o = received_q[rx_tag_i][BEAT_INDEX_W-1:0];
  assign rx_drop_o = discard_q[rx_tag_i] || killed[rx_tag_i];
  assign rx_report_o = rx_valid_i && rx_err_i && !rx_drop_o && !err_q[rx_tag_i] &&
      !command_q[rx_tag_i];
  assign rx_addr_o = addr_q[rx_tag_i];
  assign rx_job_o = job_q[rx_tag_i];
  assign rx_command_o = command_q[rx_tag_i];

  // list append a cycle after the grant, unless the job is being discarded
  assign append_late_skip = late_discard_i && !append_command_q && (append_job_q == late_job_i);
  assign append_skip = append_late_skip ||
      (discard_i && !append_command_q && (append_job_q == discard_job_i));
  assign retire_tail = retire_q.valid && !next_valid_q[retire_q.tag];
  assign append_empty = (32'(append_stream_q) < NUM_STREAMS) ? empty_q[append_stream_q] : 1'b1;
  assign append_tail = (32'(append_stream_q) < NUM_STREAMS) ? tail_q[append_stream_q] : '0;
  assign append_head = append_empty || (retire_tail && (retire_q.stream == append_stream_q));

  always_comb begin
    busy_d = busy_q;
    command_d = command_q;
    entry_d = entry_q;
    cls_d = cls_q;
    job_d = job_q;
    stream_d = stream_q;
    dest_d = dest_q;
    region_d = region_q;
    beats_d = beats_q;
    received_d = received_q;
    delivered_d = delivered_q;
    addr_d = addr_q;
    last_d = last_q;
    err_d = err_q;
    discard_d = discard_q;
    head_d = head_q;
    done_d = done_q;
    next_d = next_q;
    next_valid_d = next_valid_q;
    tail_d = tail_q;
    empty_d = empty_q;
    retire_d = '0;

    // new burst
    if (alloc_i.valid) begin
      busy_d[alloc_i.tag] = 1'b1;
      command_d[alloc_i.tag] = alloc_i.command;
      entry_d[alloc_i.tag] = alloc_i.entry;
      cls_d[alloc_i.tag] = alloc_i.cls;
      job_d[alloc_i.tag] = alloc_i.job;
      stream_d[alloc_i.tag] = alloc_i.stream;
      dest_d[alloc_i.tag] = alloc_i.dest;
      region_d[alloc_i.tag] = alloc_i.region;
      beats_d[alloc_i.tag] = alloc_i.beats;
      addr_d[alloc_i.tag] = alloc_i.addr;
      last_d[alloc_i.tag] = alloc_i.last;
      received_d[alloc_i.tag] = '0;
      delivered_d[alloc_i.tag] = '0;
      err_d[alloc_i.tag] = 1'b0;
      discard_d[alloc_i.tag] = 1'b0;
      head_d[alloc_i.tag] = 1'b0;
      done_d[alloc_i.tag] = 1'b0;
      next_valid_d[alloc_i.tag] = 1'b0;
    end

    // order list append
    if (append_valid_q && !append_skip) begin
      if (append_head) begin
        head_d[append_tag_q] = 1'b1;
      end else begin
        next_d[append_tail] = append_tag_q;
        next_valid_d[append_tail] = 1'b1;
      end
      tail_d[append_stream_q]  = append_tag_q;
      empty_d[append_stream_q] = 1'b0;
    end

    // order list advance
    if (retire_q.valid) begin
      if (next_valid_q[retire_q.tag]) begin
        head_d[next_q[retire_q.tag]] = 1'b1;
      end else if (!(append_valid_q && !append_skip && (append_stream_q == retire_q.stream))) begin
        empty_d[retire_q.stream] = 1'b1;
      end
    end

    // delivery
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (gnt_i[t]) begin
        delivered_d[t] = delivered_q[t] + 1'b1;
        if (deliver_last[t]) begin
          head_d[t] = 1'b0;
          done_d[t] = 1'b1;
        end
      end
      // the stream of a killed tag is purged in this cycle and counts no retire
      if (gnt_i[t] && deliver_last[t] && !killed[t]) begin
        retire_d.valid = 1'b1;
      end
      retire_d.stream = retire_d.stream | (stream_q[t] & {STREAM_W{gnt_i[t]}});
      retire_d.tag = retire_d.tag | (TAG_W'(t) & {TAG_W{gnt_i[t]}});
    end

    // response beats
    if (rx_valid_i) begin
      received_d[rx_tag_i] = received_q[rx_tag_i] + 1'b1;
      if (rx_err_i) begin
        err_d[rx_tag_i] = 1'b1;
      end
    end

    // release
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (free_onehot[t]) begin
        busy_d[t] = 1'b0;
        received_d[t] = '0;
        delivered_d[t] = '0;
        err_d[t] = 1'b0;
        discard_d[t] = 1'b0;
        head_d[t] = 1'b0;
        done_d[t] = 1'b0;
        next_valid_d[t] = 1'b0;
      end
    end

    // job discard
    for (int t = 0; t < NUM_TAGS; t++) begin
      // a tag released in this cycle must not come back marked, or its next burst is lost
      if (busy_q[t] && killed[t] && !free_onehot[t]) begin
        discard_d[t] = 1'b1;
        head_d[t] = 1'b0;
      end
    end
    // a burst granted in the discard cycle is marked when its append is skipped
    if (append_valid_q && append_late_skip) begin
      discard_d[append_tag_q] = 1'b1;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (purge_i[s]) begin
        empty_d[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      command_q <= '0;
      entry_q <= '0;
      cls_q <= '0;
      job_q <= '0;
      stream_q <= '0;
      dest_q <= '0;
      region_q <= '0;
      beats_q <= '0;
      received_q <= '0;
      delivered_q <= '0;
      addr_q <= '0;
      last_q <= '0;
      err_q <= '0;
      discard_q <= '0;
      head_q <= '0;
      done_q <= '0;
      next_q <= '0;
      next_valid_q <= '0;
      tail_q <= '0;
      empty_q <= '1;
      append_valid_q <= 1'b0;
      append_tag_q <= '0;
      append_stream_q <= '0;
      append_command_q <= 1'b0;
      append_job_q <= '0;
      retire_q <= '0;
      urgent_run_q <= '0;
      normal_turn_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      command_q <= command_d;
      entry_q <= entry_d;
      cls_q <= cls_d;
      job_q <= job_d;
      stream_q <= stream_d;
      dest_q <= dest_d;
      region_q <= region_d;
      beats_q <= beats_d;
      received_q <= received_d;
      delivered_q <= delivered_d;
      addr_q <= addr_d;
      last_q <= last_d;
      err_q <= err_d;
      discard_q <= discard_d;
      head_q <= head_d;
      done_q <= done_d;
      next_q <= next_d;
      next_valid_q <= next_valid_d;
      tail_q <= tail_d;
      empty_q <= empty_d;
      append_valid_q <= alloc_i.valid;
      append_tag_q <= alloc_i.tag;
      append_stream_q <= alloc_i.stream;
      append_command_q <= alloc_i.command;
      append_job_q <= alloc_i.job;
      retire_q <= retire_d;
      urgent_run_q <= urgent_run_d;
      normal_turn_q <= normal_turn_d;
    end
  end

  assign retire_valid_o  = retire_q.valid;
  assign retire_stream_o = retire_q.stream;

  always_comb begin
    job_busy_o = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (busy_q[t] && !command_q[t]) begin
        job_busy_o[job_q[t]] = 1'b1;
      end
    end
  end

  `FB_ASSERT(alloc_free_tag, alloc_i.valid |-> !busy_q[alloc_i.tag])
  `FB_ASSERT(rx_busy_tag, rx_valid_i |-> busy_q[rx_tag_i])
  `FB_ASSERT(rx_within_burst, rx_valid_i |-> received_q[rx_tag_i] < beats_q[rx_tag_i])
  `FB_ASSERT(rx_last_matches,
             rx_valid_i |-> rx_last_i == ((received_q[rx_tag_i] + 1'b1) == beats_q[rx_tag_i]))
  `FB_ASSERT_ONEHOT0(grant_onehot, gnt_i)
  `FB_ASSERT(grant_requested, (gnt_i & ~req_o) == '0)
  `FB_ASSERT(append_busy, append_valid_q |-> busy_q[append_tag_q])
  `FB_ASSERT(append_after_busy_tail,
             append_valid_q && !append_skip && !append_head |-> busy_q[tail_q[append_stream_q]])
  `FB_ASSERT_ONEHOT0(release_onehot, free_onehot)
  `FB_ASSERT(normal_turn_used, normal_turn_q && normal_waiting |-> (gnt_i & tag_urgent) == '0)
  `FB_ASSERT(urgent_run_bound, 32'(urgent_run_q) <= URGENT_RUN_MAX)
  `FB_ASSERT(alloc_clean, alloc_i.valid |=> !discard_q[$past(alloc_i.tag)] && !done_q[$past
                          (alloc_i.tag)])

endmodule

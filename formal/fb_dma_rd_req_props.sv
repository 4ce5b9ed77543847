`include "fb_assert.svh"

module fb_dma_rd_req_props
  import fb_pkg::*;
  import fb_dma_pkg::*;
#(
    localparam int unsigned ADDR_USED_W = 16,
    localparam int unsigned HELD_W      = TAG_COUNT_W + 1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    // job starts and ends, as the DMA's input registers hand them on
    input logic                                        start_valid_i,
    input logic        [      JOB_W-1:0]               start_job_i,
    input fb_class_e                                   start_cls_i,
    input logic        [NUM_CLUSTERS-1:0]              start_clusters_i,
    input logic                                        discard_i,
    input logic        [      JOB_W-1:0]               discard_job_i,
    // stream tables, narrowed to the low address and length bits, and the table ports
    input logic        [NUM_CLUSTERS-1:0]              table_valid_i,
    input fb_rd_kind_e [DATA_STREAMS-1:0]              stream_kind_i,
    input logic        [DATA_STREAMS-1:0][ TILE_SEL_W-1:0] stream_tile_i,
    input logic        [ADDR_USED_W-1:0]               stream_addr_i,
    input logic        [ADDR_USED_W-1:0]               stream_len_i,
    // gather rows, one row address and length shared by every stream
    input logic        [DATA_STREAMS-1:0]              row_take_i,
    input logic        [ADDR_USED_W-1:0]               row_addr_i,
    input logic        [ROW_BEATS_W-1:0]               row_beats_i,
    // command reads
    input logic        [             1:0]              cmd_valid_i,
    input logic        [             1:0]              cmd_entry_i,
    input logic        [             1:0][ADDR_USED_W-1:0] cmd_addr_i,
    input logic        [             1:0][          7:0] cmd_beats_i,
    input logic                                        ar_ready_i,
    // responses and deliveries, in any order between tags
    input logic                                        rx_valid_i,
    input logic        [      TAG_W-1:0]               rx_tag_i,
    input logic                                        rx_err_i,
    input logic        [  NUM_DESTS-1:0]               room_i,
    input logic        [   NUM_TAGS-1:0]               deliver_gnt_i,
    // watched data stream
    input logic        [   STREAM_W-1:0]               watch_stream_i
);

  // the read engine's job state, as in the DMA
  logic          [NUM_CLUSTERS-1:0]              run_q;
  logic          [NUM_CLUSTERS-1:0][  JOB_W-1:0] cluster_job_q;
  fb_class_e     [NUM_CLUSTERS-1:0]              cluster_cls_q;
  logic                                          start_valid_q;
  logic          [       JOB_W-1:0]              start_job_q;
  logic          [NUM_CLUSTERS-1:0]              start_clusters_q;
  logic                                          late_discard_q;
  logic          [       JOB_W-1:0]              late_job_q;
  logic          [NUM_CLUSTERS-1:0]              cluster_discard;
  // each cluster's copy, one entry in order on any cycle that the port offers one
  logic          [NUM_CLUSTERS-1:0]              copy_q;
  logic          [NUM_CLUSTERS-1:0][RD_STREAM_W-1:0] index_q;
  logic          [NUM_CLUSTERS-1:0]              entry_load;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cluster_discard[c] = discard_i && run_q[c] && (cluster_job_q[c] == discard_job_i);
      entry_load[c] = table_valid_i[c] && copy_q[c] && run_q[c] && !cluster_discard[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q            <= '0;
      cluster_job_q    <= '0;
      cluster_cls_q    <= {NUM_CLUSTERS{CLASS_NORMAL}};
      start_valid_q    <= 1'b0;
      start_job_q      <= '0;
      start_clusters_q <= '0;
      late_discard_q   <= 1'b0;
      late_job_q       <= '0;
      copy_q           <= '0;
      index_q          <= '0;
    end else begin
      late_discard_q   <= discard_i;
      late_job_q       <= discard_job_i;
      start_valid_q    <= start_valid_i;
      start_job_q      <= start_job_i;
      start_clusters_q <= start_clusters_i;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (entry_load[c]) begin
          index_q[c] <= index_q[c] + 1'b1;
          if (index_q[c] == RD_STREAM_W'(RD_STREAMS - 1)) begin
            copy_q[c] <= 1'b0;
          end
        end
        if (cluster_discard[c]) begin
          run_q[c]  <= 1'b0;
          copy_q[c] <= 1'b0;
        end
        if (start_valid_i && start_clusters_i[c]) begin
          run_q[c]         <= 1'b1;
          copy_q[c]        <= 1'b1;
          index_q[c]       <= '0;
          cluster_job_q[c] <= start_job_i;
          cluster_cls_q[c] <= start_cls_i;
        end
      end
    end
  end

  fb_stream_table_t  [NUM_CLUSTERS-1:0]                 stream_table;
  fb_cmd_rd_req_t    [             1:0]                 cmd_rd_req;
  logic              [DATA_STREAMS-1:0][BEAT_ADDR_W-1:0] row_addr;
  logic              [DATA_STREAMS-1:0][ROW_BEATS_W-1:0] row_beats;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      stream_table[c]             = '0;
      stream_table[c].valid       = entry_load[c];
      stream_table[c].index       = index_q[c];
      stream_table[c].rd.kind     = stream_kind_i[c*RD_STREAMS+int'(index_q[c])];
      stream_table[c].rd.dst.tile = stream_tile_i[c*RD_STREAMS+int'(index_q[c])];
      stream_table[c].rd.addr     = AXI_ADDR_W'(stream_addr_i);
      stream_table[c].rd.len      = 32'(stream_len_i);
    end
    for (int s = 0; s < DATA_STREAMS; s++) begin
      row_addr[s]  = BEAT_ADDR_W'(row_addr_i);
      row_beats[s] = row_beats_i;
    end
    for (int c = 0; c < 2; c++) begin
      cmd_rd_req[c].valid = cmd_valid_i[c];
      cmd_rd_req[c].entry = cmd_entry_i[c];
      cmd_rd_req[c].addr  = AXI_ADDR_W'(cmd_addr_i[c]);
      cmd_rd_req[c].beats = cmd_beats_i[c];
    end
  end

  // read request state and tag table, wired as in the DMA
  fb_dma_alloc_t                         alloc;
  logic                                  free_found;
  logic            [        TAG_W-1:0]   free_tag;
  logic            [  NUM_STREAMS-1:0]   purge;
  logic                                  retire_valid;
  logic            [     STREAM_W-1:0]   retire_stream;
  fb_dma_free_t                          tag_free;
  logic            [ DATA_STREAMS-1:0]   row_idle;
  logic            [             1:0]    cmd_rd_ready;
  logic                                  rx_last;
  logic            [   NUM_TAGS-1:0]     deliver_req;
  logic            [   NUM_TAGS-1:0]     deliver_urgent;

  fb_dma_rd_req u_rd_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cluster_job_i  (cluster_job_q),
      .cluster_cls_i  (cluster_cls_q),
      .table_i        (stream_table),
      .row_idle_o     (row_idle),
      .row_take_i     (row_take_i),
      .row_addr_i     (row_addr),
      .row_beats_i    (row_beats),
      .discard_i      (discard_i),
      .discard_job_i  (discard_job_i),
      .cmd_rd_req_i   (cmd_rd_req),
      .cmd_rd_ready_o (cmd_rd_ready),
      .free_found_i   (free_found),
      .free_tag_i     (free_tag),
      .retire_valid_i (retire_valid),
      .retire_stream_i(retire_stream),
      .free_i         (tag_free),
      .alloc_o        (alloc),
      .purge_o        (purge),
      /* verilator lint_off PINCONNECTEMPTY */
      .ar_id_o        (),
      .ar_addr_o      (),
      .ar_len_o       (),
      .ar_qos_o       (),
      .ar_valid_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .ar_ready_i     (ar_ready_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .ar_fire_o      (),
      .ar_command_o   (),
      .ar_job_o       ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fb_dma_tags u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .free_found_o   (free_found),
      .free_tag_o     (free_tag),
      .purge_i        (purge),
      .discard_i      (discard_i),
      .discard_job_i  (discard_job_i),
      .late_discard_i (late_discard_q),
      .late_job_i     (late_job_q),
      .rx_valid_i     (rx_valid_i),
      .rx_tag_i       (rx_tag_i),
      .rx_err_i       (rx_err_i),
      .rx_last_i      (rx_last),
      /* verilator lint_off PINCONNECTEMPTY */
      .rx_beat_o      (),
      .rx_drop_o      (),
      .rx_report_o    (),
      .rx_addr_o      (),
      .rx_job_o       (),
      .rx_command_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .room_i         (room_i),
      .req_o          (deliver_req),
      .urgent_o       (deliver_urgent),
      .gnt_i          (deliver_gnt_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .deliver_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .retire_valid_o (retire_valid),
      .retire_stream_o(retire_stream),
      .free_o         (tag_free),
      /* verilator lint_off PINCONNECTEMPTY */
      .job_busy_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // burst model
  // each granted burst as the memory and the reorder buffer see it: its class,
  // kind, stream and job, its beats received and delivered, and whether its
  // job was discarded while it ran
  logic      [NUM_TAGS-1:0]               held_q;
  fb_class_e [NUM_TAGS-1:0]               cls_q;
  logic      [NUM_TAGS-1:0]               entry_q;
  logic      [NUM_TAGS-1:0]               command_q;
  logic      [NUM_TAGS-1:0][STREAM_W-1:0] stream_q;
  logic      [NUM_TAGS-1:0][   JOB_W-1:0] job_q;
  logic      [NUM_TAGS-1:0][ BURST_W-1:0] beats_q;
  logic      [NUM_TAGS-1:0][ BURST_W-1:0] received_q;
  logic      [NUM_TAGS-1:0][ BURST_W-1:0] delivered_q;
  logic      [NUM_TAGS-1:0]               killed_q;
  logic                                   granted_q;
  logic      [   TAG_W-1:0]               granted_tag_q;
  logic      [NUM_TAGS-1:0]               killed;
  logic      [NUM_TAGS-1:0]               released;

  // the tag table's own release choice, since a release names only its class
  assign released = u_tags.free_onehot;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      killed[t] = held_q[t] && !command_q[t] &&
          ((discard_i && job_q[t] == discard_job_i) ||
           (late_discard_q && job_q[t] == late_job_q && granted_q && granted_tag_q == TAG_W'(t)));
    end
  end

  assign rx_last = (received_q[rx_tag_i] + 1'b1) == beats_q[rx_tag_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      cls_q         <= '0;
      entry_q       <= '0;
      command_q     <= '0;
      stream_q      <= '0;
      job_q         <= '0;
      beats_q       <= '0;
      received_q    <= '0;
      delivered_q   <= '0;
      killed_q      <= '0;
      granted_q     <= 1'b0;
      granted_tag_q <= '0;
    end else begin
      granted_q     <= alloc.valid;
      granted_tag_q <= alloc.tag;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (released[t]) begin
          held_q[t] <= 1'b0;
        end
        if (killed[t] && !released[t]) begin
          killed_q[t] <= 1'b1;
        end
        if (rx_valid_i && rx_tag_i == TAG_W'(t)) begin
          received_q[t] <= received_q[t] + 1'b1;
        end
        if (deliver_gnt_i[t]) begin
          delivered_q[t] <= delivered_q[t] + 1'b1;
        end
      end
      if (alloc.valid) begin
        held_q[alloc.tag]      <= 1'b1;
        cls_q[alloc.tag]       <= alloc.cls;
        entry_q[alloc.tag]     <= alloc.entry;
        command_q[alloc.tag]   <= alloc.command;
        stream_q[alloc.tag]    <= alloc.stream;
        job_q[alloc.tag]       <= alloc.job;
        beats_q[alloc.tag]     <= alloc.beats;
        received_q[alloc.tag]  <= '0;
        delivered_q[alloc.tag] <= '0;
        killed_q[alloc.tag]    <= 1'b0;
      end
    end
  end

  // environment rules
  // starts only on clusters whose job has ended, as the job controller gives
  // them, rows only to a stream that is idle and not granted, command reads of
  // one beat per entry, responses only on a held tag owing beats, deliveries
  // one a cycle to a requesting tag
  logic start_legal;
  logic row_legal;
  logic cmd_legal;
  logic rx_legal;
  logic deliver_legal;
  logic watch_legal;

  always_comb begin
    start_legal = !start_valid_i ||
        (start_clusters_i != '0 && (start_clusters_i & run_q & ~cluster_discard) == '0);
    row_legal = 1'b1;
    for (int s = 0; s < DATA_STREAMS; s++) begin
      if (row_take_i[s] && (!row_idle[s] ||
          (alloc.valid && !alloc.command && alloc.stream == STREAM_W'(s)))) begin
        row_legal = 1'b0;
      end
    end
    cmd_legal = 1'b1;
    for (int c = 0; c < 2; c++) begin
      if (cmd_valid_i[c] && (cmd_beats_i[c] == '0 || (cmd_entry_i[c] && cmd_beats_i[c] != 8'd1))) begin
        cmd_legal = 1'b0;
      end
    end
    rx_legal = !rx_valid_i || (held_q[rx_tag_i] && received_q[rx_tag_i] < beats_q[rx_tag_i]);
    deliver_legal = (deliver_gnt_i & (deliver_gnt_i - 1'b1)) == '0 && (deliver_gnt_i & ~deliver_req) == '0;
    watch_legal = 32'(watch_stream_i) < DATA_STREAMS;
  end

  // tags held, per class and kind, and by the watched stream
  logic [HELD_W-1:0] held_normal;
  logic [HELD_W-1:0] held_urgent;
  logic [HELD_W-1:0] held_urgent_other;
  logic [HELD_W-1:0] held_shared;
  logic [HELD_W-1:0] held_all;
  logic [HELD_W-1:0] held_watched;
  logic [NUM_TAGS-1:0] finished;

  always_comb begin
    held_normal       = '0;
    held_urgent       = '0;
    held_urgent_other = '0;
    held_shared       = '0;
    held_all          = '0;
    held_watched      = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      finished[t] = delivered_q[t] == beats_q[t] || (killed_q[t] && received_q[t] == beats_q[t]);
      if (held_q[t]) begin
        held_all += 1'b1;
        if (cls_q[t] == CLASS_URGENT) begin
          held_urgent += 1'b1;
          if (!entry_q[t]) begin
            held_urgent_other += 1'b1;
          end
        end else begin
          held_normal += 1'b1;
        end
        if (!(cls_q[t] == CLASS_URGENT && entry_q[t])) begin
          held_shared += 1'b1;
        end
        // a burst stops counting against its stream when its last beat leaves
        if (stream_q[t] == watch_stream_i && !killed_q[t] && delivered_q[t] != beats_q[t]) begin
          held_watched += 1'b1;
        end
      end
    end
  end

  // proof obligations
  logic normal_within_cap;
  logic urgent_within_cap;
  logic urgent_other_within_cap;
  logic kept_tags_left;
  logic stream_within_cap;
  logic grant_of_free_tag;
  logic release_of_held;
  logic table_matches;

  assign normal_within_cap = held_normal <= HELD_W'(CLASS_TAG_CAP);
  assign urgent_within_cap = held_urgent <= HELD_W'(CLASS_TAG_CAP);
  assign urgent_other_within_cap = held_urgent_other <= HELD_W'(CLASS_TAG_CAP - ENTRY_TAGS);
  assign kept_tags_left = held_shared <= HELD_W'(NUM_TAGS - ENTRY_TAGS);
  assign stream_within_cap = held_watched <= HELD_W'(STREAM_TAG_CAP);
  assign grant_of_free_tag = !alloc.valid || !held_q[alloc.tag];

  always_comb begin
    release_of_held = (released & (released - 1'b1)) == '0 && (tag_free.valid == (released != '0));
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (released[t] && !(held_q[t] && finished[t] && tag_free.cls == cls_q[t] &&
                           tag_free.entry == entry_q[t])) begin
        release_of_held = 1'b0;
      end
    end
  end

  // the tag table holds exactly the model's bursts
  always_comb begin
    table_matches = u_tags.busy_q == held_q;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (held_q[t] && (u_tags.cls_q[t] != cls_q[t] || u_tags.entry_q[t] != entry_q[t] ||
                        u_tags.stream_q[t] != stream_q[t] || u_tags.beats_q[t] != beats_q[t] ||
                        u_tags.received_q[t] != received_q[t] ||
                        u_tags.delivered_q[t] != delivered_q[t])) begin
        table_matches = 1'b0;
      end
    end
  end

  // bookkeeping of the read request state and the tag table against the model
  // they hold in every reachable state and are the strengthening invariants
  // for a k-induction proof, which did not close
  logic [STREAM_COUNT_W-1:0] watched_count;
  logic                      watched_late;
  logic                      watched_retire;
  logic                      counts_match;
  logic                      bursts_consistent;

  assign watched_count = u_rd_req.count_q[watch_stream_i];
  assign watched_late = granted_q && held_q[granted_tag_q] && !command_q[granted_tag_q] &&
      stream_q[granted_tag_q] == watch_stream_i && late_discard_q &&
      job_q[granted_tag_q] == late_job_q;
  assign watched_retire = u_tags.retire_q.valid && u_tags.retire_q.stream == watch_stream_i;

  assign counts_match = u_rd_req.normal_used_q == TAG_COUNT_W'(held_normal) &&
      u_rd_req.urgent_used_q == TAG_COUNT_W'(held_urgent) &&
      u_rd_req.urgent_other_q == TAG_COUNT_W'(held_urgent_other) &&
      u_rd_req.shared_used_q == TAG_COUNT_W'(held_shared) &&
      u_rd_req.total_used_q == TAG_COUNT_W'(held_all) &&
      u_rd_req.normal_used_q <= TAG_COUNT_W'(CLASS_TAG_CAP) &&
      u_rd_req.urgent_used_q <= TAG_COUNT_W'(CLASS_TAG_CAP) &&
      u_rd_req.urgent_other_q <= TAG_COUNT_W'(CLASS_TAG_CAP - ENTRY_TAGS) &&
      u_rd_req.shared_used_q <= TAG_COUNT_W'(NUM_TAGS - ENTRY_TAGS) &&
      32'(watched_count) <= STREAM_TAG_CAP &&
      HELD_W'(watched_count) + HELD_W'(watched_late) == held_watched + HELD_W'(watched_retire) &&
      (!watched_late || watched_count == '0);

  logic [5:0] burst_faults;

  always_comb begin
    burst_faults = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (held_q[t]) begin
        if (beats_q[t] == '0 || 32'(beats_q[t]) > BURST_BEATS || received_q[t] > beats_q[t] ||
            delivered_q[t] > received_q[t] || (entry_q[t] && !command_q[t]) ||
            (command_q[t] ? (32'(stream_q[t]) < CMD_STREAM || 32'(stream_q[t]) >= NUM_STREAMS ||
                             killed_q[t]) :
                            32'(stream_q[t]) >= CMD_STREAM)) begin
          burst_faults[0] = 1'b1;
        end
        if (u_tags.command_q[t] != command_q[t] || u_tags.job_q[t] != job_q[t]) begin
          burst_faults[1] = 1'b1;
        end
        if (u_tags.done_q[t] != (delivered_q[t] == beats_q[t])) begin
          burst_faults[2] = 1'b1;
        end
        if (u_tags.discard_q[t] != killed_q[t]) begin
          burst_faults[3] = 1'b1;
        end
        // a live data burst belongs to the running job of its stream's cluster
        if (!command_q[t] && !killed_q[t] && !(granted_q && granted_tag_q == TAG_W'(t) &&
            late_discard_q && job_q[t] == late_job_q) &&
            !(run_q[32'(stream_q[t])/RD_STREAMS] &&
              cluster_job_q[32'(stream_q[t])/RD_STREAMS] == job_q[t] &&
              !(start_valid_q && start_clusters_q[32'(stream_q[t])/RD_STREAMS]) &&
              u_rd_req.active_q[stream_q[t]])) begin
          burst_faults[4] = 1'b1;
        end
      end
    end
    // a start in the harness's register has already taken its clusters
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (start_valid_q && start_clusters_q[c] && !(run_q[c] && cluster_job_q[c] == start_job_q)) begin
        burst_faults[4] = 1'b1;
      end
    end
    // an active stream's cluster runs a job whose streams are not being loaded
    for (int r = 0; r < DATA_STREAMS; r++) begin
      if (u_rd_req.active_q[r] && !(run_q[r/RD_STREAMS] &&
                                    !(start_valid_q && start_clusters_q[r/RD_STREAMS]))) begin
        burst_faults[4] = 1'b1;
      end
    end
    if ((u_tags.retire_q.valid && !(held_q[u_tags.retire_q.tag] &&
        stream_q[u_tags.retire_q.tag] == u_tags.retire_q.stream &&
        delivered_q[u_tags.retire_q.tag] == beats_q[u_tags.retire_q.tag] &&
        !killed_q[u_tags.retire_q.tag])) ||
        u_tags.append_valid_q != granted_q ||
        (granted_q && (u_tags.append_tag_q != granted_tag_q ||
                       u_tags.append_command_q != command_q[granted_tag_q] ||
                       u_tags.append_job_q != job_q[granted_tag_q] ||
                       u_tags.append_stream_q != stream_q[granted_tag_q])) ||
        (granted_q && !(held_q[granted_tag_q] && received_q[granted_tag_q] == '0 &&
                        delivered_q[granted_tag_q] == '0 && !killed_q[granted_tag_q]))) begin
      burst_faults[5] = 1'b1;
    end
  end

  assign bursts_consistent = burst_faults == '0;

`ifdef FORMAL
  // start in reset
  logic                started_q = 1'b0;
  logic [STREAM_W-1:0] watch_stream_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    watch_stream_q <= watch_stream_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  fixed_watch :
  assume property (@(posedge clk_i) (!started_q || watch_stream_i == watch_stream_q) && watch_legal);
  start_rules :
  assume property (@(posedge clk_i) !rst_ni || start_legal);
  row_rules :
  assume property (@(posedge clk_i) !rst_ni || row_legal);
  cmd_rules :
  assume property (@(posedge clk_i) !rst_ni || cmd_legal);
  rx_rules :
  assume property (@(posedge clk_i) !rst_ni || rx_legal);
  deliver_rules :
  assume property (@(posedge clk_i) !rst_ni || deliver_legal);

  // proof obligations
  normal_cap :
  assert property (@(posedge clk_i) !rst_ni || normal_within_cap);
  urgent_cap :
  assert property (@(posedge clk_i) !rst_ni || urgent_within_cap);
  urgent_other_cap :
  assert property (@(posedge clk_i) !rst_ni || urgent_other_within_cap);
  kept_tags :
  assert property (@(posedge clk_i) !rst_ni || kept_tags_left);
  stream_cap :
  assert property (@(posedge clk_i) !rst_ni || stream_within_cap);
  grant_free :
  assert property (@(posedge clk_i) !rst_ni || grant_of_free_tag);
  release_held :
  assert property (@(posedge clk_i) !rst_ni || release_of_held);
  table_held :
  assert property (@(posedge clk_i) !rst_ni || table_matches);
  counts_held :
  assert property (@(posedge clk_i) !rst_ni || counts_match);
  bursts_held :
  assert property (@(posedge clk_i) !rst_ni || bursts_consistent);

  // reachability
  finished_released :
  cover property (@(posedge clk_i) rst_ni && tag_free.valid && !tag_free.entry);
  urgent_entry_granted :
  cover property (@(posedge clk_i) rst_ni && alloc.valid && alloc.entry && alloc.cls == CLASS_URGENT);
`endif

  // the same obligations in simulation
  `FB_ASSERT(start_rules_sva, start_legal)
  `FB_ASSERT(row_rules_sva, row_legal)
  `FB_ASSERT(cmd_rules_sva, cmd_legal)
  `FB_ASSERT(rx_rules_sva, rx_legal)
  `FB_ASSERT(deliver_rules_sva, deliver_legal)
  `FB_ASSERT(normal_cap_sva, normal_within_cap)
  `FB_ASSERT(urgent_cap_sva, urgent_within_cap)
  `FB_ASSERT(urgent_other_cap_sva, urgent_other_within_cap)
  `FB_ASSERT(kept_tags_sva, kept_tags_left)
  `FB_ASSERT(stream_cap_sva, stream_within_cap)
  `FB_ASSERT(grant_free_sva, grant_of_free_tag)
  `FB_ASSERT(release_held_sva, release_of_held)
  `FB_ASSERT(table_held_sva, table_matches)
  `FB_ASSERT(counts_held_sva, counts_match)
  `FB_ASSERT(bursts_held_sva, bursts_consistent)

endmodule

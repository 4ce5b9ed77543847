module tb_fb_props;
  import fb_pkg::*;
  import fb_dma_pkg::*;
  import fb_cmd_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned FIFO_SIZES = 4;
  localparam int unsigned FIFO_WIDTH = 8;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // fifo harnesses at depth 1 to 4
  logic        [FIFO_SIZES-1:0]                 fifo_flush;
  logic        [FIFO_SIZES-1:0]                 fifo_in_valid;
  logic        [FIFO_SIZES-1:0][FIFO_WIDTH-1:0] fifo_in_data;
  logic        [FIFO_SIZES-1:0]                 fifo_out_ready;
  logic        [FIFO_SIZES-1:0]                 fifo_mark_first;
  logic        [FIFO_SIZES-1:0]                 fifo_mark_second;
  int unsigned                                  fifo_leaves      [FIFO_SIZES];

  for (genvar i = 0; i < FIFO_SIZES; i++) begin : gen_fifo
    fb_fifo_props #(
        .WIDTH(FIFO_WIDTH),
        .DEPTH(i + 1)
    ) u_props (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .flush_i      (fifo_flush[i]),
        .in_valid_i   (fifo_in_valid[i]),
        .in_data_i    (fifo_in_data[i]),
        .out_ready_i  (fifo_out_ready[i]),
        .mark_first_i (fifo_mark_first[i]),
        .mark_second_i(fifo_mark_second[i])
    );

    always @(posedge clk) begin
      if (rst_n && u_props.first_leaves) begin
        fifo_leaves[i] <= fifo_leaves[i] + 1;
      end
    end
  end

  // arbiter harnesses
  logic [3:0] arb4_req;
  logic       arb4_take;
  logic [8:0] arb9_req;
  logic       arb9_take;

  fb_rr_arb_props #(
      .N(4)
  ) u_arb4 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (arb4_req),
      .take_i(arb4_take)
  );

  fb_rr_arb_props #(
      .N(9)
  ) u_arb9 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (arb9_req),
      .take_i(arb9_take)
  );

  // tile arbiter harness; a request stays up until it is granted
  logic        [TILE_CLIENTS-1:0] lb_request;
  logic        [TILE_CLIENTS-1:0] lb_hold;
  int unsigned                    lb_grants;

  fb_lb_arb_props u_lb_arb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .request_i(lb_request)
  );

  always @(posedge clk) begin
    lb_hold <= rst_n ? lb_request & ~u_lb_arb.grant : '0;
    if (rst_n && u_lb_arb.grant != '0) begin
      lb_grants <= lb_grants + 1;
    end
  end

  // merge node harnesses, integer and FP32; an element stays until popped, and
  // each k's coordinates rise by one to three within a pass
  logic                        node_flush   [2];
  logic                        node_valid   [2] [2];
  fb_merge_elem_t              node_elem    [2] [2];
  logic                        node_hold    [2] [2];
  logic                        node_open    [2] [2];
  logic           [DATA_W-1:0] node_next_crd[2] [2];
  logic                        node_out_pop [2];
  logic                        node_arm     [2];
  logic           [DATA_W-1:0] node_watch   [2];
  int unsigned                 node_sums    [2];

  for (genvar i = 0; i < 2; i++) begin : gen_node
    fb_merge_node_props #(
        .DEPTH(6),
        .INT  (i == 0)
    ) u_props (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (node_flush[i]),
        .a_valid_i  (node_valid[i][0]),
        .a_elem_i   (node_elem[i][0]),
        .b_valid_i  (node_valid[i][1]),
        .b_elem_i   (node_elem[i][1]),
        .out_pop_i  (node_out_pop[i]),
        .arm_i      (node_arm[i]),
        .watch_crd_i(node_watch[i])
    );

    logic [1:0] pop;

    assign pop = {u_props.b_pop, u_props.a_pop};

    always @(posedge clk) begin
      for (int k = 0; k < 2; k++) begin
        if (!rst_n || node_flush[i]) begin
          node_hold[i][k] <= 1'b0;
          node_open[i][k] <= 1'b0;
          node_next_crd[i][k] <= '0;
        end else begin
          node_hold[i][k] <= node_valid[i][k] && !pop[k];
          if (pop[k]) begin
            node_open[i][k] <= !node_elem[i][k].last;
            node_next_crd[i][k] <= node_elem[i][k].last ? '0 : node_elem[i][k].crd + 1;
          end
        end
      end
      if (rst_n && u_props.out_hit && u_props.a_has_q && u_props.b_has_q) begin
        node_sums[i] <= node_sums[i] + 1;
      end
    end
  end

  // read tag table and reorder buffer harness
  // bursts of a watched stream, of one other data stream whose job ends now
  // and then, and of both command streams, answered in random order between
  // tags. The other job fills the tiles of every cluster but the watched
  // one's, and its end purges its stream and flushes those fill queues, as
  // the DMA flushes the ended job's clusters. A dropped beat has already
  // spent its queue's credit, and only the flush gives it back.
  localparam int unsigned OTHER_STREAM = 3;

  logic                          rd_alloc_req;
  logic        [   STREAM_W-1:0] rd_alloc_stream;
  logic        [     DEST_W-1:0] rd_alloc_dest;
  logic        [      JOB_W-1:0] rd_alloc_job;
  fb_class_e                     rd_alloc_cls;
  logic                          rd_alloc_entry;
  logic        [    BURST_W-1:0] rd_alloc_beats;
  logic                          rd_r_valid;
  logic        [   AXI_ID_W-1:0] rd_r_id;
  logic        [ AXI_DATA_W-1:0] rd_r_data;
  logic                          rd_r_last;
  logic        [ FILL_DESTS-1:0] rd_fill_pop;
  logic        [ FILL_DESTS-1:0] rd_fill_flush;
  logic        [NUM_STREAMS-1:0] rd_purge;
  logic                          rd_discard;
  logic        [      JOB_W-1:0] rd_other_job;
  logic        [   STREAM_W-1:0] rd_watch_stream;
  logic        [     DEST_W-1:0] rd_watch_dest;
  logic        [      JOB_W-1:0] rd_watch_job;
  logic        [      TAG_W-1:0] rd_watch_tag;
  int unsigned                   rd_watched_beats;
  int unsigned                   rd_tag_reuses;
  logic                          rd_discard_q;

  fb_dma_read_props u_dma (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_req_i   (rd_alloc_req),
      .alloc_stream_i(rd_alloc_stream),
      .alloc_dest_i  (rd_alloc_dest),
      .alloc_job_i   (rd_alloc_job),
      .alloc_cls_i   (rd_alloc_cls),
      .alloc_entry_i (rd_alloc_entry),
      .alloc_beats_i (rd_alloc_beats),
      .alloc_last_i  (1'b0),
      .r_valid_i     (rd_r_valid),
      .r_id_i        (rd_r_id),
      .r_data_i      (rd_r_data),
      .r_resp_i      (2'b00),
      .r_last_i      (rd_r_last),
      .fill_pop_i    (rd_fill_pop),
      .fill_flush_i  (rd_fill_flush),
      .purge_i       (rd_purge),
      .discard_i     (rd_discard),
      .discard_job_i (rd_other_job),
      .watch_stream_i(rd_watch_stream),
      .watch_dest_i  (rd_watch_dest),
      .watch_job_i   (rd_watch_job),
      .watch_tag_i   (rd_watch_tag)
  );

  always @(posedge clk) begin
    if (rst_n && u_dma.out_watched) begin
      rd_watched_beats <= rd_watched_beats + 1;
    end
    if (rst_n && u_dma.alloc.valid && u_dma.alloc.tag == rd_watch_tag && u_dma.held_q[rd_watch_tag]) begin
      rd_tag_reuses <= rd_tag_reuses + 1;
    end
    rd_discard_q <= rst_n && rd_discard;
    if (rst_n && rd_discard) begin
      rd_other_job <= (rd_other_job + JOB_W'(1) == rd_watch_job) ? rd_other_job + JOB_W'(2) :
          rd_other_job + JOB_W'(1);
    end
  end

  task automatic drive_read();
    int unsigned pick;
    int unsigned open;
    logic [TAG_W-1:0] tag;

    rd_discard = rst_n && ($urandom_range(199) == 0);
    rd_purge = '0;
    rd_purge[OTHER_STREAM] = rd_discard;
    for (int d = 0; d < FILL_DESTS; d++) begin
      rd_fill_flush[d] = rd_discard && (d / NUM_TILES != 32'(rd_watch_dest) / NUM_TILES);
    end

    rd_alloc_req = ($urandom_range(2) == 0);
    pick = $urandom_range(3);
    // the ended job's last burst is marked a cycle after its end, and the next
    // job's bursts of that stream come after it
    if (pick == 1 && rd_discard_q) begin
      pick = 0;
    end
    rd_alloc_beats = BURST_W'($urandom_range(1, BURST_BEATS));
    rd_alloc_cls = fb_class_e'($urandom_range(1));
    rd_alloc_entry = 1'b0;
    case (pick)
      0: begin
        rd_alloc_stream = rd_watch_stream;
        rd_alloc_dest = rd_watch_dest;
        rd_alloc_job = rd_watch_job;
      end
      1: begin
        rd_alloc_stream = STREAM_W'(OTHER_STREAM);
        rd_alloc_dest = DEST_W'($urandom_range(FILL_DESTS - NUM_TILES - 1));
        if (rd_alloc_dest / NUM_TILES >= rd_watch_dest / NUM_TILES) begin
          rd_alloc_dest += DEST_W'(NUM_TILES);
        end
        rd_alloc_job = rd_other_job;
      end
      default: begin
        rd_alloc_stream = STREAM_W'(CMD_STREAM + pick - 2);
        rd_alloc_dest = DEST_W'(CMD_DEST + pick - 2);
        rd_alloc_job = JOB_W'($urandom());
        rd_alloc_entry = 1'($urandom());
      end
    endcase

    // one beat of a random burst still owing beats
    rd_r_valid = 1'b0;
    rd_r_id = '0;
    rd_r_data = '0;
    rd_r_last = 1'b0;
    open = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (u_dma.held_q[t] && u_dma.received_q[t] < u_dma.beats_q[t]) begin
        open++;
      end
    end
    if (rst_n && open != 0 && $urandom_range(3) != 0) begin
      pick = $urandom_range(open - 1);
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (u_dma.held_q[t] && u_dma.received_q[t] < u_dma.beats_q[t]) begin
          if (pick == 0) begin
            tag = TAG_W'(t);
          end
          pick--;
        end
      end
      rd_r_valid = 1'b1;
      rd_r_id = AXI_ID_W'(tag);
      rd_r_last = (u_dma.received_q[tag] + 1'b1) == u_dma.beats_q[tag];
      rd_r_data = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      rd_r_data[u_dma.MARK_W-1:0] = {
        u_dma.stream_q[tag], u_dma.seq_q[tag], u_dma.received_q[tag][BEAT_INDEX_W-1:0], rd_r_last
      };
    end

    for (int d = 0; d < FILL_DESTS; d++) begin
      rd_fill_pop[d] = rst_n && !rd_fill_flush[d] && u_dma.queued_q[d] != '0 &&
          ($urandom_range(1) == 0);
    end
  endtask

  // read request and tag table harness
  // single-cluster jobs start on idle clusters and end at random, their
  // streams mostly fills; responses come on random held tags and deliveries go
  // to random requesting tags
  localparam int unsigned RQ_ADDR_W = 16;

  logic                                      rq_start_valid;
  logic        [       JOB_W-1:0]            rq_start_job;
  fb_class_e                                 rq_start_cls;
  logic        [NUM_CLUSTERS-1:0]            rq_start_clusters;
  logic                                      rq_discard;
  logic        [NUM_CLUSTERS-1:0]            rq_table_valid;
  logic        [       JOB_W-1:0]            rq_discard_job;
  fb_rd_kind_e [DATA_STREAMS-1:0]            rq_kind;
  logic        [DATA_STREAMS-1:0][TILE_SEL_W-1:0] rq_tile;
  logic        [   RQ_ADDR_W-1:0]            rq_addr;
  logic        [   RQ_ADDR_W-1:0]            rq_len;
  logic        [DATA_STREAMS-1:0]            rq_row_take;
  logic        [   RQ_ADDR_W-1:0]            rq_row_addr;
  logic        [ ROW_BEATS_W-1:0]            rq_row_beats;
  logic        [             1:0]            rq_cmd_valid;
  logic        [             1:0]            rq_cmd_entry;
  logic        [             1:0][RQ_ADDR_W-1:0] rq_cmd_addr;
  logic        [             1:0][       7:0] rq_cmd_beats;
  logic                                      rq_ar_ready;
  logic                                      rq_rx_valid;
  logic        [       TAG_W-1:0]            rq_rx_tag;
  logic        [   NUM_DESTS-1:0]            rq_room;
  logic        [    NUM_TAGS-1:0]            rq_gnt;
  logic        [    STREAM_W-1:0]            rq_watch;
  logic        [       JOB_W-1:0]            rq_next_job;
  int unsigned                               rq_grants;
  int unsigned                               rq_watch_max;
  int unsigned                               rq_normal_max;
  int unsigned                               rq_cycle;
  logic                                      rq_stall;
  logic        [    NUM_TAGS-1:0]            rq_choice;

  fb_dma_rd_req_props u_rq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .start_valid_i   (rq_start_valid),
      .start_job_i     (rq_start_job),
      .start_cls_i     (rq_start_cls),
      .start_clusters_i(rq_start_clusters),
      .discard_i       (rq_discard),
      .discard_job_i   (rq_discard_job),
      .table_valid_i   (rq_table_valid),
      .stream_kind_i   (rq_kind),
      .stream_tile_i   (rq_tile),
      .stream_addr_i   (rq_addr),
      .stream_len_i    (rq_len),
      .row_take_i      (rq_row_take),
      .row_addr_i      (rq_row_addr),
      .row_beats_i     (rq_row_beats),
      .cmd_valid_i     (rq_cmd_valid),
      .cmd_entry_i     (rq_cmd_entry),
      .cmd_addr_i      (rq_cmd_addr),
      .cmd_beats_i     (rq_cmd_beats),
      .ar_ready_i      (rq_ar_ready),
      .rx_valid_i      (rq_rx_valid),
      .rx_tag_i        (rq_rx_tag),
      .rx_err_i        (1'b0),
      .room_i          (rq_room),
      .deliver_gnt_i   (rq_gnt),
      .watch_stream_i  (rq_watch)
  );

  // room changes at the rising edge, so the delivery requests are settled when
  // a grant is chosen
  always @(posedge clk) begin
    for (int d = 0; d < NUM_DESTS; d++) begin
      rq_room[d] <= ($urandom_range(3) != 0);
    end
    if (rst_n && u_rq.alloc.valid) begin
      rq_grants <= rq_grants + 1;
    end
    if (rst_n && 32'(u_rq.held_watched) > rq_watch_max) begin
      rq_watch_max <= 32'(u_rq.held_watched);
    end
    if (rst_n && 32'(u_rq.held_normal) > rq_normal_max) begin
      rq_normal_max <= 32'(u_rq.held_normal);
    end
  end

  task automatic drive_rd_req();
    int unsigned pick;
    int unsigned open;
    logic [NUM_CLUSTERS-1:0] ending;

    // job ends, then starts on idle clusters with a number no running job holds
    rq_discard = 1'b0;
    rq_discard_job = '0;
    ending = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (rst_n && !rq_discard && u_rq.run_q[c] && $urandom_range(299) == 0) begin
        rq_discard = 1'b1;
        rq_discard_job = u_rq.cluster_job_q[c];
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      ending[c] = u_rq.run_q[c] && rq_discard && u_rq.cluster_job_q[c] == rq_discard_job;
    end
    // a cluster's table port offers an entry on most cycles of its copy
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      rq_table_valid[c] = ($urandom_range(7) != 0);
    end
    rq_start_valid = 1'b0;
    rq_start_clusters = '0;
    rq_start_job = rq_next_job;
    rq_start_cls = fb_class_e'($urandom_range(7) == 0);
    pick = $urandom_range(NUM_CLUSTERS - 1);
    if (rst_n && (!u_rq.run_q[pick] || ending[pick]) && $urandom_range(7) == 0) begin
      rq_start_valid = 1'b1;
      rq_start_clusters[pick] = 1'b1;
    end

    // few streams per job and the watched one always, and in every other
    // 1,024 cycles the watched one alone, so that it reaches the stream cap
    // before the others fill the class
    for (int s = 0; s < DATA_STREAMS; s++) begin
      pick = $urandom_range(31);
      rq_kind[s] = (pick < 2 || s == 32'(rq_watch)) ? RD_FILL : (pick < 3 ? RD_GATHER : RD_OFF);
      if (rq_cycle[10] && s != 32'(rq_watch)) begin
        rq_kind[s] = RD_OFF;
      end
      rq_tile[s] = TILE_SEL_W'($urandom());
      // a stream's rows arrive only while it has no beats left to request
      rq_row_take[s] = rst_n && u_rq.row_idle[s] && ($urandom_range(15) == 0);
    end
    rq_addr = RQ_ADDR_W'($urandom());
    rq_len = ($urandom_range(1) == 0) ? RQ_ADDR_W'($urandom_range(4096, 16384)) :
        RQ_ADDR_W'($urandom_range(1, 256));
    rq_row_addr = RQ_ADDR_W'($urandom());
    rq_row_beats = ROW_BEATS_W'($urandom_range(1, 40));

    for (int c = 0; c < 2; c++) begin
      // the front end's credit keeps its command reads in flight to about 21
      rq_cmd_valid[c] = ($urandom_range(c == 0 ? 7 : 63) == 0) &&
          u_rq.u_rd_req.count_q[CMD_STREAM+c] < 16;
      rq_cmd_entry[c] = 1'($urandom());
      rq_cmd_addr[c] = RQ_ADDR_W'($urandom());
      rq_cmd_beats[c] = rq_cmd_entry[c] ? 8'd1 : 8'($urandom_range(1, 24));
    end
    rq_ar_ready = ($urandom_range(3) != 0);

    // one beat of a random burst still owing beats
    rq_rx_valid = 1'b0;
    rq_rx_tag = '0;
    open = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (u_rq.held_q[t] && u_rq.received_q[t] < u_rq.beats_q[t]) begin
        open++;
      end
    end
    if (rst_n && open != 0 && !rq_stall && $urandom_range(3) != 0) begin
      pick = $urandom_range(open - 1);
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (u_rq.held_q[t] && u_rq.received_q[t] < u_rq.beats_q[t]) begin
          if (pick == 0) begin
            rq_rx_tag = TAG_W'(t);
          end
          pick--;
        end
      end
      rq_rx_valid = 1'b1;
    end

    // one delivery to a random requesting tag, among the preferred class's
    // tags if it has one, as the reorder buffer chooses
    rq_gnt = '0;
    rq_choice = u_rq.deliver_req;
    if ((u_rq.deliver_req & u_rq.deliver_urgent) != '0) begin
      rq_choice = u_rq.deliver_req & u_rq.deliver_urgent;
    end
    open = $countones(rq_choice);
    if (rst_n && open != 0 && $urandom_range(4) != 0) begin
      pick = $urandom_range(open - 1);
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (rq_choice[t]) begin
          if (pick == 0) begin
            rq_gnt[t] = 1'b1;
          end
          pick--;
        end
      end
    end
  endtask

  // responses stop for a while now and then, so the classes and streams fill
  // up to their caps
  always @(posedge clk) begin
    if (rst_n && rq_start_valid) begin
      rq_next_job <= rq_next_job + 1'b1;
    end
    rq_cycle <= rq_cycle + 1;
    if (rq_cycle % 512 == 511) begin
      rq_stall <= ($urandom_range(1) == 0);
    end
  end

  // job controller harness
  // front ends take numbers that no live job holds, clusters finish and fail
  // at random, and the urgent clusters change now and then
  logic [NUM_CLUSTERS-1:0]                      cj_urgent;
  logic [             1:0]                      cj_take;
  logic [             1:0][          JOB_W-1:0] cj_take_job;
  logic [             1:0][CLUSTER_COUNT_W-1:0] cj_take_count;
  logic [             1:0]                      cj_give_up;
  logic [             1:0]                      cj_load_done;
  logic [             1:0]                      cj_load_fail;
  logic [NUM_CLUSTERS-1:0]                      cj_sinks_done;
  logic [NUM_CLUSTERS-1:0]                      cj_cluster_err;
  logic [NUM_CLUSTERS-1:0]                      cj_cluster_active;
  logic [    NUM_JOBS-1:0]                      cj_writes_done;
  logic [    NUM_JOBS-1:0]                      cj_job_active;
  logic                                         cj_dma_err;
  logic [       JOB_W-1:0]                      cj_dma_err_job;
  logic [             1:0]                      cj_end_ready;
  int unsigned                                  cj_starts;
  int unsigned                                  cj_ends;

  fb_cmd_jobs_props u_cj (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .urgent_clusters_i(cj_urgent),
      .take_i           (cj_take),
      .take_job_i       (cj_take_job),
      .take_count_i     (cj_take_count),
      .give_up_i        (cj_give_up),
      .load_done_i      (cj_load_done),
      .load_fail_i      (cj_load_fail),
      .sinks_done_i     (cj_sinks_done),
      .cluster_err_i    (cj_cluster_err),
      .cluster_active_i (cj_cluster_active),
      .job_writes_done_i(cj_writes_done),
      .job_active_i     (cj_job_active),
      .dma_err_i        (cj_dma_err),
      .dma_err_job_i    (cj_dma_err_job),
      .end_ready_i      (cj_end_ready),
      .wdog_limit_i     (32'd40)
  );

  always @(posedge clk) begin
    if (rst_n && u_cj.job_start.valid) begin
      cj_starts <= cj_starts + 1;
    end
    if (rst_n && u_cj.job_discard) begin
      cj_ends <= cj_ends + 1;
    end
  end

  function automatic logic cj_live(logic [JOB_W-1:0] job);
    for (int k = 0; k < 2; k++) begin
      if (u_cj.front_live[k] && u_cj.front_job_q[k] == job) begin
        return 1'b1;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if ((!u_cj.shadow_free[c] && u_cj.shadow_job_q[c] == job) ||
          (u_cj.running_q[c] && u_cj.running_job_q[c] == job)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drive_jobs();
    logic [JOB_W-1:0] job;

    if ($urandom_range(499) == 0) begin
      cj_urgent = NUM_CLUSTERS'($urandom());
    end
    for (int k = 0; k < 2; k++) begin
      cj_take[k] = 1'b0;
      cj_take_job[k] = '0;
      cj_take_count[k] = CLUSTER_COUNT_W'($urandom_range(1, 2));
      if ($urandom_range(7) == 0) begin
        cj_take_count[k] = CLUSTER_COUNT_W'($urandom_range(1, NUM_CLUSTERS));
      end
      job = JOB_W'($urandom());
      for (int n = 0; n < NUM_JOBS; n++) begin
        if (!cj_take[k] && !cj_live(job) && !(k == 1 && cj_take[0] && cj_take_job[0] == job)) begin
          cj_take[k] = ($urandom_range(3) == 0);
          cj_take_job[k] = job;
        end
        job++;
      end
      cj_give_up[k] = ($urandom_range(63) == 0);
      cj_load_done[k] = ($urandom_range(7) == 0);
      cj_load_fail[k] = ($urandom_range(15) == 0);
      cj_end_ready[k] = ($urandom_range(3) != 0);
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cj_sinks_done[c] = ($urandom_range(15) == 0);
      cj_cluster_err[c] = ($urandom_range(255) == 0);
      cj_cluster_active[c] = ($urandom_range(1) == 0);
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      cj_writes_done[j] = ($urandom_range(1) == 0);
      cj_job_active[j] = ($urandom_range(1) == 0);
    end
    cj_dma_err = ($urandom_range(255) == 0);
    cj_dma_err_job = JOB_W'($urandom());
  endtask

  // crossbar harness; a source keeps its valid until it is taken
  logic                        xbar_flush;
  logic        [          2:0] route_valid;
  logic        [XBAR_DSTS-1:0] xbar_dst_ready;
  int unsigned                 xbar_pops;

  fb_xbar_props u_xbar (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (xbar_flush),
      .route_valid_i(route_valid),
      .dst_ready_i  (xbar_dst_ready)
  );

  always @(posedge clk) begin
    if (rst_n && !xbar_flush) begin
      xbar_pops <= xbar_pops + $countones(u_xbar.pop);
    end
  end

  // ring hop harnesses, passing and ejecting; an offered token stays until taken
  logic        [1:0] hop_flush;
  logic        [1:0] hop_in_valid;
  fb_token_t   [1:0] hop_in_token;
  logic        [1:0] hop_out_ready;
  logic        [1:0] hop_mark_first;
  logic        [1:0] hop_mark_second;
  logic        [1:0] hop_hold;
  int unsigned       hop_leaves      [2];

  for (genvar i = 0; i < 2; i++) begin : gen_hop
    fb_ring_props #(
        .EJECT(i)
    ) u_props (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .flush_i      (hop_flush[i]),
        .in_valid_i   (hop_in_valid[i]),
        .in_token_i   (hop_in_token[i]),
        .out_ready_i  (hop_out_ready[i]),
        .mark_first_i (hop_mark_first[i]),
        .mark_second_i(hop_mark_second[i])
    );

    always @(posedge clk) begin
      hop_hold[i] <= rst_n && !hop_flush[i] && hop_in_valid[i] && !u_props.in_ready;
      if (rst_n && u_props.second_leaves) begin
        hop_leaves[i] <= hop_leaves[i] + 1;
      end
    end
  end

  // stimulus, written at the falling edge
  logic [2:0] route_hold;

  // bitvector emitter harness, at one dimension for the whole run
  logic              bv_flush;
  logic [DATA_W-1:0] bv_dim;
  logic              bv_word_valid;
  logic [       7:0] bv_word;
  logic              bv_start;
  logic [       2:0] bv_count;
  logic              bv_take_en;
  int unsigned       bv_takes;

  fb_scanner_bv_props u_bv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (bv_flush),
      .dim_i       (bv_dim),
      .word_valid_i(bv_word_valid),
      .word_data_i (bv_word),
      .start_i     (bv_start),
      .count_i     (bv_count),
      .take_en_i   (bv_take_en)
  );

  always @(posedge clk) begin
    if (rst_n && u_bv.take) begin
      bv_takes <= bv_takes + 1;
    end
  end

  task automatic drive();
    for (int i = 0; i < FIFO_SIZES; i++) begin
      fifo_flush[i]       = ($urandom_range(63) == 0);
      fifo_in_valid[i]    = ($urandom_range(3) != 0);
      fifo_in_data[i]     = FIFO_WIDTH'($urandom());
      fifo_out_ready[i]   = ($urandom_range(2) != 0);
      fifo_mark_first[i]  = ($urandom_range(3) == 0);
      fifo_mark_second[i] = ($urandom_range(3) == 0);
    end

    arb4_req  = 4'($urandom());
    arb4_take = ($urandom_range(3) != 0);
    arb9_req  = 9'($urandom());
    arb9_take = ($urandom_range(3) != 0);

    for (int c = 0; c < TILE_CLIENTS; c++) begin
      lb_request[c] = lb_hold[c] || ($urandom_range(2) == 0);
    end

    for (int i = 0; i < 2; i++) begin
      node_flush[i] = ($urandom_range(1023) == 0);
      for (int k = 0; k < 2; k++) begin
        if (!node_hold[i][k]) begin
          node_valid[i][k] = ($urandom_range(3) != 0);
          node_elem[i][k].last = ($urandom_range(5) == 0);
          node_elem[i][k].crd = node_next_crd[i][k] + DATA_W'($urandom_range(2));
          node_elem[i][k].val = (i == 0) ? DATA_W'($urandom_range(255)) : $urandom();
        end
      end
      node_out_pop[i] = rst_n && (i == 0 ? gen_node[0].u_props.out_valid :
                                           gen_node[1].u_props.out_valid) && ($urandom_range(3) !=
          0);
      node_arm[i] = ($urandom_range(1) == 0);
    end

    for (int i = 0; i < 2; i++) begin
      hop_flush[i] = ($urandom_range(255) == 0);
      if (!hop_hold[i]) begin
        hop_in_valid[i] = ($urandom_range(3) != 0);
        hop_in_token[i] = fb_token_t'({$urandom(), $urandom()});
      end
      hop_out_ready[i]   = ($urandom_range(2) != 0);
      hop_mark_first[i]  = ($urandom_range(3) == 0);
      hop_mark_second[i] = ($urandom_range(3) == 0);
    end

    drive_read();
    drive_rd_req();
    drive_jobs();

    xbar_flush = ($urandom_range(255) == 0);
    for (int r = 0; r < 3; r++) begin
      route_valid[r] = route_hold[r] || ($urandom_range(3) != 0);
    end
    for (int d = 0; d < XBAR_DSTS; d++) begin
      xbar_dst_ready[d] = ($urandom_range(3) != 0);
    end
  endtask

  always @(posedge clk) begin
    route_hold <= (rst_n && !xbar_flush) ? route_valid & ~u_xbar.route_ready : '0;
  end

  initial begin
    rst_n = 1'b0;
    route_hold = '0;
    xbar_pops = 0;
    hop_hold = '0;
    lb_hold = '0;
    lb_grants = 0;
    rd_watch_stream = STREAM_W'(9);
    rd_watch_dest = DEST_W'(5);
    rd_watch_job = JOB_W'(7);
    rd_watch_tag = TAG_W'($urandom_range(3));
    rd_other_job = JOB_W'(2);
    rd_watched_beats = 0;
    rd_tag_reuses = 0;
    rd_discard_q = 1'b0;
    rq_room = '1;
    rq_watch = STREAM_W'($urandom_range(DATA_STREAMS - 1));
    rq_next_job = '0;
    rq_grants = 0;
    rq_watch_max = 0;
    rq_normal_max = 0;
    rq_cycle = 0;
    rq_stall = 1'b0;
    cj_urgent = NUM_CLUSTERS'(4'b1000);
    cj_starts = 0;
    cj_ends = 0;
    for (int i = 0; i < 2; i++) begin
      node_watch[i] = DATA_W'($urandom_range(4, 12));
      node_sums[i]  = 0;
      for (int k = 0; k < 2; k++) begin
        node_hold[i][k] = 1'b0;
        node_next_crd[i][k] = '0;
      end
    end
    for (int i = 0; i < 2; i++) begin
      hop_leaves[i] = 0;
    end
    for (int i = 0; i < FIFO_SIZES; i++) begin
      fifo_leaves[i] = 0;
    end
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
    end

    @(negedge clk);
    for (int i = 0; i < FIFO_SIZES; i++) begin
      if (fifo_leaves[i] == 0) begin
        $error("fifo depth %0d: no marked word left", i + 1);
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (hop_leaves[i] == 0) begin
        $error("ring hop %0d: no second marked token left", i);
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (node_sums[i] == 0) begin
        $error("merge node %0d: no watched coordinate came from both sides", i);
      end
    end
    $display("read harness: %0d watched beats delivered, watched tag reused %0d times",
             rd_watched_beats, rd_tag_reuses);
    if (rd_watched_beats < CYCLES / 20) begin
      $error("read harness: only %0d watched beats delivered", rd_watched_beats);
    end
    if (rd_tag_reuses == 0) begin
      $error("read harness: the watched tag was never reused");
    end
    if (rq_grants < CYCLES / 20) begin
      $error("read request harness: only %0d bursts granted", rq_grants);
    end
    if (rq_watch_max != STREAM_TAG_CAP || rq_normal_max != CLASS_TAG_CAP) begin
      $error("read request harness: the watched stream or the normal class never reached its cap");
    end
    $display("read request harness: %0d grants, watched stream held up to %0d tags, normal class up to %0d",
             rq_grants, rq_watch_max, rq_normal_max);
    if (cj_starts < CYCLES / 100 || cj_ends < CYCLES / 100) begin
      $error("job controller harness: only %0d starts and %0d ends", cj_starts, cj_ends);
    end
    if (bv_takes < CYCLES / 20) begin
      $error("bitvector emitter took only %0d coordinates", bv_takes);
    end
    if (lb_grants < CYCLES / 2) begin
      $error("tile arbiter granted only %0d accesses", lb_grants);
    end
    if (xbar_pops < CYCLES) begin
      $error("crossbar moved only %0d tokens", xbar_pops);
    end
    $display("PASS tb_fb_props");
    $finish;
  end

  // The emitter draws its stimulus in a process of its own, so that the
  // other harnesses keep the random sequence they were tuned with. A fiber
  // that runs out of bits is flushed, as the scanner's error would end it.
  initial begin
    bv_dim   = DATA_W'($urandom_range(32, 1));
    bv_takes = 0;
    forever begin
      bv_flush = (rst_n && u_bv.err) || ($urandom_range(499) == 0);
      bv_word_valid = ($urandom_range(2) != 0);
      bv_word = 8'($urandom()) & 8'($urandom());
      bv_start = ($urandom_range(1) == 0);
      bv_count = 3'($urandom());
      bv_take_en = ($urandom_range(3) != 0);
      @(negedge clk);
    end
  end

endmodule

module tb_fb_props;
  import fb_pkg::*;
  import fb_dma_pkg::*;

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
  // tags. An ending job purges the other stream.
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
  logic        [NUM_STREAMS-1:0] rd_purge;
  logic                          rd_discard;
  logic        [      JOB_W-1:0] rd_other_job;
  logic        [   STREAM_W-1:0] rd_watch_stream;
  logic        [     DEST_W-1:0] rd_watch_dest;
  logic        [      JOB_W-1:0] rd_watch_job;
  logic        [      TAG_W-1:0] rd_watch_tag;
  int unsigned                   rd_watched_beats;
  int unsigned                   rd_tag_reuses;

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

    rd_alloc_req = ($urandom_range(2) == 0);
    pick = $urandom_range(3);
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
        rd_alloc_dest = DEST_W'($urandom_range(FILL_DESTS - 1));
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
      rd_fill_pop[d] = rst_n && u_dma.queued_q[d] != '0 && ($urandom_range(1) == 0);
    end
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
    if (rd_watched_beats < CYCLES / 20) begin
      $error("read harness: only %0d watched beats delivered", rd_watched_beats);
    end
    if (rd_tag_reuses == 0) begin
      $error("read harness: the watched tag was never reused");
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

endmodule

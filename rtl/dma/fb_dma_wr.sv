`include "fb_assert.svh"

module fb_dma_wr
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic             [NUM_CLUSTERS-1:0]                       load_i,
    input  logic             [NUM_CLUSTERS-1:0][      JOB_W-1:0]      cluster_job_i,
    input  fb_class_e        [NUM_CLUSTERS-1:0]                       cluster_cls_i,
    input  fb_stream_table_t [NUM_CLUSTERS-1:0]                       table_i,
    input  fb_array_count_t  [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_i,
    input  logic                                                      discard_i,
    input  logic             [       JOB_W-1:0]                       discard_job_i,
    output fb_tile_pop_t     [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_o,
    input  logic             [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_credit_i,
    input  fb_tile_rsp_t     [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_rsp_i,
    input  fb_cmd_wr_req_t                                            cmd_wr_req_i,
    output logic                                                      cmd_wr_ready_o,
    output fb_cmd_wr_rsp_t                                            cmd_wr_rsp_o,
    output logic             [    AXI_ID_W-1:0]                       aw_id_o,
    output logic             [  AXI_ADDR_W-1:0]                       aw_addr_o,
    output logic             [             7:0]                       aw_len_o,
    output logic             [             3:0]                       aw_qos_o,
    output logic                                                      aw_valid_o,
    input  logic                                                      aw_ready_i,
    output logic             [  AXI_DATA_W-1:0]                       w_data_o,
    output logic             [  AXI_STRB_W-1:0]                       w_strb_o,
    output logic                                                      w_last_o,
    output logic                                                      w_valid_o,
    input  logic                                                      w_ready_i,
    input  logic             [    AXI_ID_W-1:0]                       b_id_i,
    input  logic             [             1:0]                       b_resp_i,
    input  logic                                                      b_valid_i,
    output logic                                                      b_ready_o,
    output fb_dma_err_t                                               wr_err_o,
    input  logic                                                      wr_err_taken_i,
    output logic             [    NUM_JOBS-1:0]                       job_pending_o,
    output logic             [    NUM_JOBS-1:0]                       job_busy_o,
    output logic             [    NUM_JOBS-1:0]                       job_active_o
);

  localparam logic [1:0] W_LIMIT = 2'(MAX_WR_OUTSTANDING);
  localparam int unsigned BURST_BYTES_W = $clog2(BURST_BYTES);
  localparam int unsigned W_COUNT_W = $clog2(W_QUEUE_DEPTH + 1);

  // burst picks
  logic [DRAIN_ENGINES-1:0] engine_room;
  logic [1:0] class_room;
  fb_dma_wr_burst_t [1:0] pick_burst;
  fb_dma_wr_burst_t [1:0] live_burst;
  logic [1:0] pick_killed;
  logic [NUM_JOBS-1:0] stream_pending;
  logic [NUM_JOBS-1:0] stream_busy;

  fb_dma_wr_pick u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load_i),
      .cluster_job_i(cluster_job_i),
      .cluster_cls_i(cluster_cls_i),
      .table_i      (table_i),
      .array_count_i(array_count_i),
      .discard_i    (discard_i),
      .discard_job_i(discard_job_i),
      .engine_room_i(engine_room),
      .class_room_i (class_room),
      .burst_o      (pick_burst),
      .killed_o     (pick_killed),
      .job_pending_o(stream_pending),
      .job_busy_o   (stream_busy)
  );

  // a burst of a job that ends in this cycle is picked but goes nowhere, so the discard compare
  // stays off the pick arbiters
  always_comb begin
    live_burst = pick_burst;
    for (int c = 0; c < 2; c++) begin
      if (pick_killed[c]) begin
        live_burst[c].valid = 1'b0;
      end
    end
  end

  // staging buffers, staging RAM and staged queues
  logic [1:0][STAGE_BUFFER_W-1:0] alloc_buffer;
  logic [DRAIN_ENGINES-1:0] beat_valid;
  fb_dma_stage_beat_t [DRAIN_ENGINES-1:0] beat;
  logic [DRAIN_ENGINES-1:0] beat_take;
  fb_dma_staged_t [1:0] staged;
  logic [1:0][STAGE_BUFFER_W-1:0] staged_buffer;
  logic [1:0] stage_issue;
  logic stage_read;
  logic stage_ram_read;
  fb_class_e stage_read_cls;
  logic [STAGE_BUFFER_W-1:0] stage_read_buffer;
  logic [BEAT_INDEX_W-1:0] stage_read_beat;
  logic [AXI_STRB_W-1:0] stage_strb;
  logic [AXI_DATA_W-1:0] stage_data;
  logic stage_release;
  logic [NUM_JOBS-1:0] stage_pending;

  fb_dma_wr_stage u_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .burst_i         (live_burst),
      .class_room_o    (class_room),
      .alloc_buffer_o  (alloc_buffer),
      .beat_valid_i    (beat_valid),
      .beat_i          (beat),
      .beat_take_o     (beat_take),
      .staged_o        (staged),
      .staged_buffer_o (staged_buffer),
      .issue_i         (stage_issue),
      .read_i          (stage_ram_read),
      .read_cls_i      (stage_read_cls),
      .read_buffer_i   (stage_read_buffer),
      .read_beat_i     (stage_read_beat),
      .read_strb_o     (stage_strb),
      .read_data_o     (stage_data),
      .release_i       (stage_release),
      .release_cls_i   (stage_read_cls),
      .release_buffer_i(stage_read_buffer),
      .discard_i       (discard_i),
      .discard_job_i   (discard_job_i),
      .job_pending_o   (stage_pending)
  );

  // drain engines, one per tile

  for (genvar e = 0; e < DRAIN_ENGINES; e++) begin : gen_engine
    localparam int unsigned CLUSTER = e / NUM_TILES;
    localparam int unsigned TILE = e % NUM_TILES;

    logic take;
    fb_dma_drain_entry_t entry;

    always_comb begin
      take  = 1'b0;
      entry = '0;
      for (int c = 0; c < 2; c++) begin
        if (live_burst[c].valid && (live_burst[c].engine == ENGINE_W'(e))) begin
          take = 1'b1;
          entry.cls = fb_class_e'(c);
          entry.buffer = alloc_buffer[c];
          entry.region = live_burst[c].region;
          entry.job = live_burst[c].job;
          entry.words = live_burst[c].words;
        end
      end
    end

    fb_dma_wr_drain u_drain (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .take_i       (take),
        .entry_i      (entry),
        .room_o       (engine_room[e]),
        .drain_o      (drain_o[CLUSTER][TILE]),
        .credit_i     (drain_credit_i[CLUSTER][TILE]),
        .drain_rsp_i  (drain_rsp_i[CLUSTER][TILE]),
        .beat_valid_o (beat_valid[e]),
        .beat_o       (beat[e]),
        .beat_take_i  (beat_take[e]),
        .discard_i    (discard_i),
        .discard_job_i(discard_job_i)
    );

  end

  // command write, one beat
  logic cmd_valid_q;
  logic cmd_issued_q;
  fb_class_e cmd_cls_q;
  logic [BEAT_ADDR_W-1:0] cmd_addr_q;
  logic [AXI_DATA_W-1:0] cmd_data_q;
  logic [AXI_STRB_W-1:0] cmd_strb_q;
  logic cmd_issue;
  logic cmd_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_issued_q <= 1'b0;
      cmd_cls_q <= CLASS_NORMAL;
      cmd_addr_q <= '0;
      cmd_strb_q <= '0;
    end else begin
      if (cmd_wr_req_i.valid && cmd_wr_ready_o) begin
        cmd_valid_q <= 1'b1;
        cmd_issued_q <= 1'b0;
        cmd_cls_q <= cmd_wr_req_i.cls;
        cmd_addr_q <= cmd_wr_req_i.addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
        cmd_strb_q <= cmd_wr_req_i.strb;
      end else begin
        if (cmd_issue) begin
          cmd_issued_q <= 1'b1;
        end
        if (cmd_release) begin
          cmd_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_wr_req_i.valid && cmd_wr_ready_o) begin
      cmd_data_q <= cmd_wr_req_i.data;
    end
  end

  assign cmd_wr_ready_o = !cmd_valid_q;

  // address channel: urgent command, urgent data, normal command, normal data
  logic aw_valid_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [BURST_W-1:0] aw_beats_q;
  fb_class_e aw_cls_q;
  logic [JOB_W-1:0] aw_job_q;
  logic aw_command_q;
  logic [1:0] w_open_q;
  logic [1:0] w_open_d;
  logic aw_take;
  logic [1:0] b_queue_ready;
  logic w_queue_ready;
  logic aw_issue;
  logic issue_command;
  fb_class_e issue_cls;
  fb_dma_w_entry_t w_entry;
  logic [BEAT_ADDR_W-1:0] issue_addr;

  assign aw_take = (!aw_valid_q || aw_ready_i) && (w_open_q < W_LIMIT) && w_queue_ready;

  // a class with a full response queue is passed over, not waited for
  always_comb begin
    logic [1:0] cmd_waiting;
    for (int c = 0; c < 2; c++) begin
      cmd_waiting[c] = cmd_valid_q && !cmd_issued_q && (cmd_cls_q == fb_class_e'(c));
    end
    issue_command = 1'b0;
    issue_cls = CLASS_NORMAL;
    aw_issue = 1'b0;
    if (cmd_waiting[CLASS_URGENT] && b_queue_ready[CLASS_URGENT]) begin
      aw_issue = 1'b1;
      issue_command = 1'b1;
      issue_cls = CLASS_URGENT;
    end else if (staged[CLASS_URGENT].valid && b_queue_ready[CLASS_URGENT]) begin
      aw_issue  = 1'b1;
      issue_cls = CLASS_URGENT;
    end else if (cmd_waiting[CLASS_NORMAL] && b_queue_ready[CLASS_NORMAL]) begin
      aw_issue = 1'b1;
      issue_command = 1'b1;
    end else if (staged[CLASS_NORMAL].valid && b_queue_ready[CLASS_NORMAL]) begin
      aw_issue = 1'b1;
    end
    aw_issue = aw_issue && aw_take;
  end

  assign cmd_issue = aw_issue && issue_command;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      stage_issue[c] = aw_issue && !issue_command && (issue_cls == fb_class_e'(c));
    end
  end

  always_comb begin
    w_entry.command = issue_command;
    w_entry.cls = issue_cls;
    w_entry.buffer = staged_buffer[issue_cls];
    w_entry.beats = issue_command ? BURST_W'(1) : staged[issue_cls].beats;
    w_entry.job = issue_command ? '0 : staged[issue_cls].job;
    issue_addr = issue_command ? cmd_addr_q : staged[issue_cls].addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      aw_beats_q <= '0;
      aw_cls_q <= CLASS_NORMAL;
      aw_job_q <= '0;
      aw_command_q <= 1'b0;
    end else begin
      if (aw_issue) begin
        aw_valid_q <= 1'b1;
        aw_addr_q <= {issue_addr, BEAT_OFFSET_W'(0)};
        aw_beats_q <= w_entry.beats;
        aw_cls_q <= issue_cls;
        aw_job_q <= w_entry.job;
        aw_command_q <= issue_command;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_id_o = AXI_ID_W'(aw_cls_q);
  assign aw_addr_o = aw_addr_q;
  assign aw_len_o = 8'(aw_beats_q) - 8'd1;
  assign aw_qos_o = {3'b000, aw_cls_q == CLASS_URGENT};

  // data channel follows address order
  fb_dma_w_entry_t w_head;
  logic w_head_valid;
  logic w_head_pop;
  logic [BEAT_INDEX_W-1:0] read_beat_q;
  logic read_last;
  logic read_valid_q;
  logic read_command_q;
  logic [AXI_STRB_W-1:0] read_strb_q;
  logic read_last_q;
  logic [JOB_W-1:0] read_job_q;
  fb_dma_w_beat_t w_push;
  logic w_queue_valid;
  fb_dma_w_beat_t w_queue_head;
  logic [W_COUNT_W-1:0] w_queue_count;
  logic w_load;
  logic w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic w_last_q;
  logic w_command_q;
  logic [JOB_W-1:0] w_job_q;

  fb_fifo #(
      .WIDTH($bits(fb_dma_w_entry_t)),
      .DEPTH(MAX_WR_OUTSTANDING)
  ) u_w_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_issue),
      .in_data_i  (w_entry),
      .in_ready_o (w_queue_ready),
      .out_valid_o(w_head_valid),
      .out_data_o (w_head),
      .out_ready_i(w_head_pop),
      /* verilator lint_off PINCONNECTEMPTY */  // the open-burst count limits it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // staging RAM reads, one beat a cycle while the W queue has room for what is in flight
  assign stage_read = w_head_valid && ((32'(w_queue_count) + 32'(read_valid_q)) < W_QUEUE_DEPTH);
  assign read_last = (32'(read_beat_q) + 1) == 32'(w_head.beats);
  assign stage_ram_read = stage_read && !w_head.command;
  assign w_head_pop = stage_read && read_last;
  assign stage_read_cls = w_head.cls;
  assign stage_read_buffer = w_head.buffer;
  assign stage_read_beat = read_beat_q;
  // the read of a burst's last beat frees its buffer
  assign stage_release = w_head_pop && !w_head.command;
  assign cmd_release = read_valid_q && read_command_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q <= '0;
      read_valid_q <= 1'b0;
      read_command_q <= 1'b0;
      read_strb_q <= '0;
      read_last_q <= 1'b0;
      read_job_q <= '0;
    end else begin
      read_valid_q <= stage_read;
      if (stage_read) begin
        read_beat_q <= read_last ? '0 : read_beat_q + 1'b1;
        read_command_q <= w_head.command;
        read_strb_q <= w_head.command ? cmd_strb_q : stage_strb;
        read_last_q <= read_last;
        read_job_q <= w_head.job;
      end
    end
  end

  // bytes past the array are driven as zero
  always_comb begin
    w_push.strb = read_strb_q;
    w_push.last = read_last_q;
    w_push.command = read_command_q;
    w_push.job = read_job_q;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      w_push.data[i*8+:8] = (read_command_q ? cmd_data_q[i*8+:8] : stage_data[i*8+:8]) &
          {8{read_strb_q[i]}};
    end
  end

  fb_fifo #(
      .WIDTH($bits(fb_dma_w_beat_t)),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_valid_q),
      .in_data_i  (w_push),
      /* verilator lint_off PINCONNECTEMPTY */  // reads are issued only into room
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_valid_o(w_queue_valid),
      .out_data_o (w_queue_head),
      .out_ready_i(w_load),
      .count_o    (w_queue_count)
  );

  assign w_load = w_queue_valid && (!w_valid_q || w_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_strb_q <= '0;
      w_last_q <= 1'b0;
      w_command_q <= 1'b0;
      w_job_q <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_strb_q <= w_queue_head.strb;
        w_last_q <= w_queue_head.last;
        w_command_q <= w_queue_head.command;
        w_job_q <= w_queue_head.job;
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= w_queue_head.data;
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_data_o  = w_data_q;
  assign w_strb_o  = w_strb_q;
  assign w_last_o  = w_last_q;

  // bursts with an address and W beats still to send
  always_comb begin
    w_open_d = w_open_q;
    if (aw_issue) begin
      w_open_d = w_open_d + 1'b1;
    end
    if (w_valid_q && w_ready_i && w_last_q) begin
      w_open_d = w_open_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q <= '0;
    end else begin
      w_open_q <= w_open_d;
    end
  end

  // write responses, their address RAM and the counts per job
  logic [NUM_JOBS-1:0] resp_waiting;

  fb_dma_wr_resp u_resp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (aw_issue),
      .issue_entry_i (w_entry),
      .aw_beat_i     (aw_addr_q[AXI_ADDR_W-1:BEAT_OFFSET_W]),
      .queue_ready_o (b_queue_ready),
      .b_id_i        (b_id_i),
      .b_resp_i      (b_resp_i),
      .b_valid_i     (b_valid_i),
      .b_ready_o     (b_ready_o),
      .wr_err_o      (wr_err_o),
      .wr_err_taken_i(wr_err_taken_i),
      .cmd_wr_rsp_o  (cmd_wr_rsp_o),
      .job_waiting_o (resp_waiting)
  );

  // job status
  always_comb begin
    job_pending_o = stage_pending | stream_pending | resp_waiting;
    job_busy_o = stage_pending | stream_busy | resp_waiting;
    job_active_o = '0;
    if (aw_valid_q && aw_ready_i && !aw_command_q) begin
      job_active_o[aw_job_q] = 1'b1;
    end
    if (w_valid_q && w_ready_i && !w_command_q) begin
      job_active_o[w_job_q] = 1'b1;
    end
  end

  `FB_ASSERT(w_open_limit, w_open_q <= W_LIMIT)
  `FB_ASSERT(w_queue_room, read_valid_q |-> 32'(w_queue_count) < W_QUEUE_DEPTH || w_load)
  `FB_ASSERT(cmd_write_aligned, cmd_wr_req_i.valid |-> cmd_wr_req_i.addr[BEAT_OFFSET_W-1:0] == '0)
  `FB_ASSERT_STABLE(aw_stable, aw_valid_o, aw_ready_i, {aw_id_o, aw_addr_o, aw_len_o, aw_qos_o})
  `FB_ASSERT_STABLE(w_stable, w_valid_o, w_ready_i, {w_data_o, w_strb_o, w_last_o})
  `FB_ASSERT(
      aw_in_block,
      aw_valid_o |-> (32'(aw_addr_o[BURST_BYTES_W-1:BEAT_OFFSET_W]) + 32'(aw_len_o)) < BURST_BEATS)

  for (genvar c = 0; c < 2; c++) begin : gen_issue_check
    `FB_ASSERT(issue_with_room, aw_take && staged[c].valid && b_queue_ready[c] |-> aw_issue)
  end

endmodule

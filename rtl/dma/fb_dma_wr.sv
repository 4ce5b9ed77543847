`include "fb_assert.svh"

module fb_dma_wr
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic              [NUM_CLUSTERS-1:0]                       load_i,
    input  logic              [NUM_CLUSTERS-1:0][      JOB_W-1:0]      cluster_job_i,
    input  fb_class_e         [NUM_CLUSTERS-1:0]                       cluster_cls_i,
    input  fb_wr_stream_cfg_t [NUM_CLUSTERS-1:0][ WR_STREAMS-1:0]      wr_stream_i,
    input  fb_array_count_t   [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_i,
    input  logic                                                       discard_i,
    input  logic              [       JOB_W-1:0]                       discard_job_i,
    output fb_tile_req_t      [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_req_o,
    input  logic              [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_gnt_i,
    input  fb_tile_rsp_t      [NUM_CLUSTERS-1:0][  NUM_TILES-1:0]      drain_rsp_i,
    input  fb_cmd_wr_req_t                                             cmd_wr_req_i,
    output logic                                                       cmd_wr_ready_o,
    output fb_cmd_wr_rsp_t                                             cmd_wr_rsp_o,
    output logic              [    AXI_ID_W-1:0]                       aw_id_o,
    output logic              [  AXI_ADDR_W-1:0]                       aw_addr_o,
    output logic              [             7:0]                       aw_len_o,
    output logic              [             3:0]                       aw_qos_o,
    output logic                                                       aw_valid_o,
    input  logic                                                       aw_ready_i,
    output logic              [  AXI_DATA_W-1:0]                       w_data_o,
    output logic              [  AXI_STRB_W-1:0]                       w_strb_o,
    output logic                                                       w_last_o,
    output logic                                                       w_valid_o,
    input  logic                                                       w_ready_i,
    input  logic              [    AXI_ID_W-1:0]                       b_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // SLVERR and DECERR both set bit 1
    input  logic              [             1:0]                       b_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                       b_valid_i,
    output logic                                                       b_ready_o,
    output fb_dma_err_t                                                wr_err_o,
    input  logic                                                       wr_err_taken_i,
    output logic              [    NUM_JOBS-1:0]                       job_pending_o,
    output logic              [    NUM_JOBS-1:0]                       job_busy_o,
    output logic              [    NUM_JOBS-1:0]                       job_active_o
);

  localparam int unsigned DEST_SEL_W = CLUSTER_W + TILE_SEL_W;
  localparam logic [1:0] W_LIMIT = 2'(MAX_WR_OUTSTANDING);
  localparam int unsigned BURST_BYTES_W = $clog2(BURST_BYTES);

  function automatic logic [BURST_W-1:0] burst_beats(logic [BEAT_INDEX_W-1:0] offset,
                                                     logic [WRITE_BEATS_W-1:0] left);
    logic [BURST_W-1:0] to_boundary;
    to_boundary = BURST_W'(BURST_BEATS) - BURST_W'(offset);
    if (left < WRITE_BEATS_W'(to_boundary)) begin
      return BURST_W'(left);
    end
    return to_boundary;
  endfunction

  // write stream state
  logic [WR_ALL_STREAMS-1:0] active_q;
  logic [WR_ALL_STREAMS-1:0] active_d;
  logic [WR_ALL_STREAMS-1:0] busy_q;
  logic [WR_ALL_STREAMS-1:0] busy_d;
  logic [WR_ALL_STREAMS-1:0][BEAT_ADDR_W-1:0] addr_q;
  logic [WR_ALL_STREAMS-1:0][BEAT_ADDR_W-1:0] addr_d;
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W-1:0] written_q;
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W-1:0] written_d;
  fb_array_loc_t [WR_ALL_STREAMS-1:0] src_q;
  logic [WR_ALL_STREAMS-1:0][0:0] writer_q;
  fb_array_e [WR_ALL_STREAMS-1:0] array_q;

  // array size, sampled a cycle behind the writer
  logic [WR_ALL_STREAMS-1:0] final_q;
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W-1:0] total_q;
  logic [WR_ALL_STREAMS-1:0][BEAT_OFFSET_W-1:0] tail_q;

  // next burst, one cycle behind the state above
  logic [WR_ALL_STREAMS-1:0] ready_q;
  logic [WR_ALL_STREAMS-1:0][BURST_W-1:0] next_beats_q;
  logic [WR_ALL_STREAMS-1:0] next_last_q;

  logic [WR_ALL_STREAMS-1:0] stream_urgent;
  logic [WR_ALL_STREAMS-1:0][JOB_W-1:0] stream_job;
  logic [WR_ALL_STREAMS-1:0] stream_killed;
  logic [WR_ALL_STREAMS-1:0] stream_complete;

  always_comb begin
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      stream_urgent[s] = cluster_cls_i[s/WR_STREAMS] == CLASS_URGENT;
      stream_job[s] = cluster_job_i[s/WR_STREAMS];
      stream_killed[s] = discard_i && (stream_job[s] == discard_job_i);
      stream_complete[s] = final_q[s] && (total_q[s] == written_q[s]) && !busy_q[s];
    end
  end

  // array sizes in beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
      total_q <= '0;
      tail_q  <= '0;
    end else begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        fb_array_count_t count;
        logic [33:0] bytes;
        count = (array_q[s] <= ARRAY_VAL) ?
            array_count_i[s/WR_STREAMS][writer_q[s]][array_q[s]] : '0;
        unique case (count.elem_bytes)
          3'd1: bytes = {2'b00, count.elements};
          3'd2: bytes = {1'b0, count.elements, 1'b0};
          default: bytes = {count.elements, 2'b00};
        endcase
        if (load_i[s/WR_STREAMS] || !active_q[s]) begin
          final_q[s] <= 1'b0;
          total_q[s] <= '0;
          tail_q[s]  <= '0;
        end else begin
          final_q[s] <= count.final_count;
          total_q[s] <= WRITE_BEATS_W'(bytes[33:BEAT_OFFSET_W]) +
              WRITE_BEATS_W'(count.final_count && (bytes[BEAT_OFFSET_W-1:0] != '0));
          tail_q[s] <= bytes[BEAT_OFFSET_W-1:0];
        end
      end
    end
  end

  // a burst is taken whole to its 256-byte boundary, or shorter only at the end of the array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      next_beats_q <= '0;
      next_last_q <= '0;
    end else begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        logic [WRITE_BEATS_W-1:0] left;
        logic [BURST_W-1:0] to_boundary;
        left = total_q[s] - written_q[s];
        to_boundary = BURST_W'(BURST_BEATS) - BURST_W'(addr_q[s][BEAT_INDEX_W-1:0]);
        ready_q[s] <= active_q[s] && (left != '0) &&
            (final_q[s] || (left >= WRITE_BEATS_W'(to_boundary)));
        next_beats_q[s] <= burst_beats(addr_q[s][BEAT_INDEX_W-1:0], left);
        next_last_q[s] <= final_q[s] && (left <= WRITE_BEATS_W'(to_boundary));
      end
    end
  end

  // burst selection per class
  logic [1:0][WR_ALL_STREAMS-1:0] pick_req;
  logic [1:0][WR_ALL_STREAMS-1:0] pick_gnt;
  logic [1:0] pick_ready;
  fb_dma_wr_burst_t [1:0] pick_burst;

  for (genvar c = 0; c < 2; c++) begin : gen_pick
    always_comb begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        pick_req[c][s] = ready_q[s] && active_q[s] && !busy_q[s] && !stream_killed[s] &&
            (stream_urgent[s] == (c == CLASS_URGENT));
      end
    end

    fb_rr_arb #(
        .N(WR_ALL_STREAMS)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (pick_req[c]),
        .gnt_o (pick_gnt[c]),
        .take_i(pick_ready[c])
    );

    always_comb begin
      logic [BEAT_OFFSET_W-1:0] tail;
      logic last;
      pick_burst[c] = '0;
      tail = '0;
      last = 1'b0;
      // and-or select on the one-hot grant
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        pick_burst[c].stream = pick_burst[c].stream |
            (WR_STREAM_W'(s) & {WR_STREAM_W{pick_gnt[c][s]}});
        pick_burst[c].cluster = pick_burst[c].cluster |
            (CLUSTER_W'(s / WR_STREAMS) & {CLUSTER_W{pick_gnt[c][s]}});
        pick_burst[c].tile = pick_burst[c].tile | (src_q[s].tile & {TILE_SEL_W{pick_gnt[c][s]}});
        pick_burst[c].region = pick_burst[c].region |
            (src_q[s].region & {REGION_W{pick_gnt[c][s]}});
        pick_burst[c].job = pick_burst[c].job | (stream_job[s] & {JOB_W{pick_gnt[c][s]}});
        pick_burst[c].addr = pick_burst[c].addr | (addr_q[s] & {BEAT_ADDR_W{pick_gnt[c][s]}});
        pick_burst[c].beats = pick_burst[c].beats | (next_beats_q[s] & {BURST_W{pick_gnt[c][s]}});
        tail = tail | (tail_q[s] & {BEAT_OFFSET_W{pick_gnt[c][s]}});
        last = last | (next_last_q[s] && pick_gnt[c][s]);
      end
      pick_burst[c].valid = |pick_gnt[c];
      pick_burst[c].words = BURST_WORD_W'(pick_burst[c].beats) * BURST_WORD_W'(WORDS_PER_BEAT);
      pick_burst[c].strb_last = '1;
      if (last && (tail != '0)) begin
        pick_burst[c].words = BURST_WORD_W'(pick_burst[c].beats - 1'b1) *
            BURST_WORD_W'(WORDS_PER_BEAT) + BURST_WORD_W'((6'(tail) + 6'd7) >> 3);
        pick_burst[c].strb_last = (AXI_STRB_W'(1) << tail) - 1'b1;
      end
    end
  end

  // stagers, one per class
  logic [1:0] stage_done;
  logic [1:0][WR_STREAM_W-1:0] stage_done_stream;
  logic [1:0][DEST_SEL_W-1:0] stage_dest;
  fb_tile_req_t [1:0] stage_req;
  logic [1:0] stage_gnt;
  fb_tile_rsp_t [1:0] stage_rsp;
  fb_dma_staged_t [1:0] staged;
  logic [1:0] staged_buffer;
  logic [1:0] stage_issue;
  logic [1:0][AXI_DATA_W-1:0] stage_data;
  logic [1:0][AXI_STRB_W-1:0] stage_strb;
  logic [1:0] stage_release;
  logic [1:0][NUM_JOBS-1:0] stage_pending;
  fb_dma_w_entry_t w_head;
  logic [BEAT_INDEX_W-1:0] w_beat_q;

  for (genvar c = 0; c < 2; c++) begin : gen_stage
    fb_dma_wr_stage u_stage (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .burst_i         (pick_burst[c]),
        .burst_ready_o   (pick_ready[c]),
        .done_o          (stage_done[c]),
        .done_stream_o   (stage_done_stream[c]),
        .drain_dest_o    (stage_dest[c]),
        .drain_req_o     (stage_req[c]),
        .drain_gnt_i     (stage_gnt[c]),
        .drain_rsp_i     (stage_rsp[c]),
        .staged_o        (staged[c]),
        .staged_buffer_o (staged_buffer[c]),
        .issue_i         (stage_issue[c]),
        .read_buffer_i   (w_head.buffer),
        .read_beat_i     (w_beat_q),
        .read_data_o     (stage_data[c]),
        .read_strb_o     (stage_strb[c]),
        .release_i       (stage_release[c]),
        .release_buffer_i(w_head.buffer),
        .discard_i       (discard_i),
        .discard_job_i   (discard_job_i),
        .job_pending_o   (stage_pending[c])
    );

    assign stage_gnt[c] = drain_gnt_i[stage_dest[c][DEST_SEL_W-1:TILE_SEL_W]]
                                     [stage_dest[c][TILE_SEL_W-1:0]] && stage_req[c].valid;
    assign stage_rsp[c] = drain_rsp_i[stage_dest[c][DEST_SEL_W-1:TILE_SEL_W]]
                                     [stage_dest[c][TILE_SEL_W-1:0]];
  end

  // drain clients; a cluster runs one class at a time, so the urgent stager wins a tie
  always_comb begin
    drain_req_o = '0;
    for (int c = 0; c < 2; c++) begin
      if (stage_req[c].valid) begin
        drain_req_o[stage_dest[c][DEST_SEL_W-1:TILE_SEL_W]][stage_dest[c][TILE_SEL_W-1:0]] =
            stage_req[c];
      end
    end
  end

  // stream updates
  always_comb begin
    active_d = active_q;
    busy_d = busy_q;
    addr_d = addr_q;
    written_d = written_q;
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        if (pick_ready[c] && pick_gnt[c][s]) begin
          busy_d[s] = 1'b1;
          addr_d[s] = addr_q[s] + BEAT_ADDR_W'(next_beats_q[s]);
          written_d[s] = written_q[s] + WRITE_BEATS_W'(next_beats_q[s]);
        end
      end
      if (stage_done[c]) begin
        busy_d[stage_done_stream[c]] = 1'b0;
      end
    end
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      if (active_q[s] && stream_killed[s]) begin
        active_d[s] = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (load_i[c]) begin
        for (int w = 0; w < WR_STREAMS; w++) begin
          active_d[c*WR_STREAMS+w] = wr_stream_i[c][w].enable;
          addr_d[c*WR_STREAMS+w] = wr_stream_i[c][w].addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
          written_d[c*WR_STREAMS+w] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      busy_q <= '0;
      addr_q <= '0;
      written_q <= '0;
      src_q <= '0;
      writer_q <= '0;
      array_q <= {WR_ALL_STREAMS{ARRAY_SEG}};
    end else begin
      active_q <= active_d;
      busy_q <= busy_d;
      addr_q <= addr_d;
      written_q <= written_d;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (load_i[c]) begin
          for (int w = 0; w < WR_STREAMS; w++) begin
            src_q[c*WR_STREAMS+w] <= wr_stream_i[c][w].src;
            writer_q[c*WR_STREAMS+w] <= wr_stream_i[c][w].writer[0];
            array_q[c*WR_STREAMS+w] <= wr_stream_i[c][w].array;
          end
        end
      end
    end
  end

  // command write, one beat
  logic cmd_valid_q;
  logic cmd_issued_q;
  fb_class_e cmd_cls_q;
  logic [AXI_ADDR_W-1:0] cmd_addr_q;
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
        cmd_addr_q <= cmd_wr_req_i.addr;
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
  fb_dma_b_entry_t b_entry;

  assign aw_take = (!aw_valid_q || aw_ready_i) && (w_open_q < W_LIMIT) && w_queue_ready;

  always_comb begin
    issue_command = 1'b0;
    issue_cls = CLASS_NORMAL;
    aw_issue = 1'b0;
    if (cmd_valid_q && !cmd_issued_q && (cmd_cls_q == CLASS_URGENT)) begin
      aw_issue = b_queue_ready[CLASS_URGENT];
      issue_command = 1'b1;
      issue_cls = CLASS_URGENT;
    end else if (staged[CLASS_URGENT].valid) begin
      aw_issue  = b_queue_ready[CLASS_URGENT];
      issue_cls = CLASS_URGENT;
    end else if (cmd_valid_q && !cmd_issued_q) begin
      aw_issue = b_queue_ready[CLASS_NORMAL];
      issue_command = 1'b1;
    end else if (staged[CLASS_NORMAL].valid) begin
      aw_issue = b_queue_ready[CLASS_NORMAL];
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
    b_entry.command = issue_command;
    b_entry.job = w_entry.job;
    b_entry.addr = issue_command ? cmd_addr_q : {staged[issue_cls].addr, BEAT_OFFSET_W'(0)};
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
        aw_addr_q <= b_entry.addr;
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
  logic w_head_valid;
  logic w_head_pop;
  logic w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic w_last_q;
  logic [JOB_W-1:0] w_job_q;
  logic w_command_q;
  logic w_load;
  logic w_head_last;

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

  assign w_load = w_head_valid && (!w_valid_q || w_ready_i);
  assign w_head_last = (32'(w_beat_q) + 1) == 32'(w_head.beats);
  assign w_head_pop = w_load && w_head_last;
  assign cmd_release = w_head_pop && w_head.command;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      stage_release[c] = w_head_pop && !w_head.command && (w_head.cls == fb_class_e'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
      w_valid_q <= 1'b0;
      w_strb_q <= '0;
      w_last_q <= 1'b0;
      w_job_q <= '0;
      w_command_q <= 1'b0;
    end else begin
      if (w_load) begin
        w_beat_q <= w_head_last ? '0 : w_beat_q + 1'b1;
        w_valid_q <= 1'b1;
        w_strb_q <= w_head.command ? cmd_strb_q : stage_strb[w_head.cls];
        w_last_q <= w_head_last;
        w_job_q <= w_head.job;
        w_command_q <= w_head.command;
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= w_head.command ? cmd_data_q : stage_data[w_head.cls];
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

  // responses, in address order per ID
  logic [1:0] b_queue_valid;
  fb_dma_b_entry_t [1:0] b_head;
  logic [1:0] b_pop;
  logic b_fire;
  fb_class_e b_cls;
  fb_dma_b_entry_t b_done;
  fb_cmd_wr_rsp_t cmd_rsp_q;
  fb_dma_err_t wr_err_q;

  // a response waits while an earlier write error has not left yet
  assign b_ready_o = rst_ni && (!wr_err_q.valid || wr_err_taken_i);
  assign b_fire = b_valid_i && b_ready_o;
  assign b_cls = fb_class_e'(b_id_i[0]);
  assign b_done = b_head[b_cls];

  for (genvar c = 0; c < 2; c++) begin : gen_b_queue
    assign b_pop[c] = b_fire && (b_cls == fb_class_e'(c));

    fb_fifo #(
        .WIDTH($bits(fb_dma_b_entry_t)),
        .DEPTH(B_QUEUE_DEPTH)
    ) u_b_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (aw_issue && (issue_cls == fb_class_e'(c))),
        .in_data_i  (b_entry),
        .in_ready_o (b_queue_ready[c]),
        .out_valid_o(b_queue_valid[c]),
        .out_data_o (b_head[c]),
        .out_ready_i(b_pop[c]),
        /* verilator lint_off PINCONNECTEMPTY */  // in_ready alone holds the address channel
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_rsp_q <= '0;
      wr_err_q  <= '0;
    end else begin
      cmd_rsp_q.valid <= b_fire && b_done.command;
      cmd_rsp_q.cls   <= b_cls;
      cmd_rsp_q.err   <= b_resp_i[1];
      if (b_fire && !b_done.command && b_resp_i[1]) begin
        wr_err_q.valid <= 1'b1;
        wr_err_q.job   <= b_done.job;
        wr_err_q.kind  <= DMA_ERR_WRITE;
        wr_err_q.addr  <= b_done.addr;
      end else if (wr_err_taken_i) begin
        wr_err_q.valid <= 1'b0;
      end
    end
  end

  assign cmd_wr_rsp_o = cmd_rsp_q;
  assign wr_err_o = wr_err_q;

  // data write responses outstanding per job
  logic [NUM_JOBS-1:0][B_COUNT_W-1:0] b_count_q;
  logic [NUM_JOBS-1:0][B_COUNT_W-1:0] b_count_d;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      b_count_d[j] = b_count_q[j];
      if (aw_issue && !issue_command && (w_entry.job == JOB_W'(j))) begin
        b_count_d[j] = b_count_d[j] + 1'b1;
      end
      if (b_fire && !b_done.command && (b_done.job == JOB_W'(j))) begin
        b_count_d[j] = b_count_d[j] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_count_q <= '0;
    end else begin
      b_count_q <= b_count_d;
    end
  end

  // job status
  always_comb begin
    job_pending_o = stage_pending[0] | stage_pending[1];
    job_busy_o = stage_pending[0] | stage_pending[1];
    job_active_o = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (b_count_q[j] != '0) begin
        job_pending_o[j] = 1'b1;
        job_busy_o[j] = 1'b1;
      end
    end
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      if (active_q[s]) begin
        job_busy_o[stream_job[s]] = 1'b1;
        if (!stream_complete[s]) begin
          job_pending_o[stream_job[s]] = 1'b1;
        end
      end
    end
    if (aw_valid_q && aw_ready_i && !aw_command_q) begin
      job_active_o[aw_job_q] = 1'b1;
    end
    if (w_valid_q && w_ready_i && !w_command_q) begin
      job_active_o[w_job_q] = 1'b1;
    end
    if (b_fire && !b_done.command) begin
      job_active_o[b_done.job] = 1'b1;
    end
    for (int c = 0; c < 2; c++) begin
      if (stage_gnt[c]) begin
        job_active_o[stage_req[c].job] = 1'b1;
      end
    end
  end

  `FB_ASSERT(b_id_class, b_valid_i |-> (32'(b_id_i) < 2))
  `FB_ASSERT(b_expected, b_fire |-> b_queue_valid[b_cls])
  `FB_ASSERT(w_open_limit, w_open_q <= W_LIMIT)
  `FB_ASSERT(drain_one_owner,
             !(stage_req[0].valid && stage_req[1].valid && (stage_dest[0] == stage_dest[1])))
  `FB_ASSERT(cmd_write_aligned, cmd_wr_req_i.valid |-> cmd_wr_req_i.addr[BEAT_OFFSET_W-1:0] == '0)
  `FB_ASSERT_STABLE(aw_stable, aw_valid_o, aw_ready_i, {aw_id_o, aw_addr_o, aw_len_o, aw_qos_o})
  `FB_ASSERT_STABLE(w_stable, w_valid_o, w_ready_i, {w_data_o, w_strb_o, w_last_o})
  `FB_ASSERT(
      aw_in_block,
      aw_valid_o |-> (32'(aw_addr_o[BURST_BYTES_W-1:BEAT_OFFSET_W]) + 32'(aw_len_o)) < BURST_BEATS)

`ifdef FB_ASSERTIONS_ON
  for (genvar j = 0; j < NUM_JOBS; j++) begin : gen_job_check
    `FB_ASSERT(b_count_no_wrap,
               !(b_fire && !b_done.command && (b_done.job == JOB_W'(j)) && (b_count_q[j] == '0)))
  end
`endif

endmodule

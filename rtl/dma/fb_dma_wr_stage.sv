`include "fb_assert.svh"

module fb_dma_wr_stage
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                                        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  fb_dma_wr_burst_t   [               1:0]                     burst_i,
    output logic               [               1:0]                     class_room_o,
    output logic               [               1:0][STAGE_BUFFER_W-1:0] alloc_buffer_o,
    input  logic               [ DRAIN_ENGINES-1:0]                     beat_valid_i,
    input  fb_dma_stage_beat_t [ DRAIN_ENGINES-1:0]                     beat_i,
    output logic               [ DRAIN_ENGINES-1:0]                     beat_take_o,
    output fb_dma_staged_t     [               1:0]                     staged_o,
    output logic               [               1:0][STAGE_BUFFER_W-1:0] staged_buffer_o,
    input  logic               [               1:0]                     issue_i,
    input  logic                                                        read_i,
    input  fb_class_e                                                   read_cls_i,
    input  logic               [STAGE_BUFFER_W-1:0]                     read_buffer_i,
    input  logic               [  BEAT_INDEX_W-1:0]                     read_beat_i,
    output logic               [    AXI_STRB_W-1:0]                     read_strb_o,
    output logic               [    AXI_DATA_W-1:0]                     read_data_o,
    input  logic                                                        release_i,
    input  fb_class_e                                                   release_cls_i,
    input  logic               [STAGE_BUFFER_W-1:0]                     release_buffer_i,
    input  logic                                                        discard_i,
    input  logic               [         JOB_W-1:0]                     discard_job_i,
    output logic               [      NUM_JOBS-1:0]                     job_pending_o
);

  // buffers of both classes
  fb_dma_buffer_e [1:0][STAGE_BUFFERS-1:0] buffer_q;
  fb_dma_buffer_e [1:0][STAGE_BUFFERS-1:0] buffer_d;
  logic [1:0][STAGE_BUFFERS-1:0][JOB_W-1:0] buffer_job_q;
  logic [1:0][STAGE_BUFFERS-1:0][BEAT_ADDR_W-1:0] buffer_addr_q;
  logic [1:0][STAGE_BUFFERS-1:0][BURST_W-1:0] buffer_beats_q;
  logic [1:0][STAGE_BUFFERS-1:0][AXI_STRB_W-1:0] buffer_strb_q;
  logic [1:0] free_any_q;
  logic [1:0][STAGE_BUFFER_W-1:0] free_index_q;

  assign class_room_o   = free_any_q;
  assign alloc_buffer_o = free_index_q;

  // staging RAM write port: urgent beats first, then round robin
  logic [DRAIN_ENGINES-1:0] urgent_req;
  logic [DRAIN_ENGINES-1:0] urgent_gnt;
  logic [DRAIN_ENGINES-1:0] normal_gnt;
  logic urgent_any;
  fb_dma_stage_beat_t granted;
  logic granted_killed;
  logic write_valid_q;
  fb_dma_stage_beat_t write_q;
  logic write_killed;
  logic stage_done;

  always_comb begin
    for (int e = 0; e < DRAIN_ENGINES; e++) begin
      urgent_req[e] = beat_valid_i[e] && (beat_i[e].cls == CLASS_URGENT);
    end
  end

  assign urgent_any = |urgent_req;

  fb_rr_arb #(
      .N(DRAIN_ENGINES)
  ) u_urgent_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (urgent_req),
      .gnt_o (urgent_gnt),
      .take_i(urgent_any)
  );

  fb_rr_arb #(
      .N(DRAIN_ENGINES)
  ) u_normal_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (beat_valid_i),
      .gnt_o (normal_gnt),
      .take_i(|beat_valid_i && !urgent_any)
  );

  assign beat_take_o = urgent_any ? urgent_gnt : normal_gnt;

  always_comb begin
    granted = '0;
    for (int e = 0; e < DRAIN_ENGINES; e++) begin
      granted = granted | (beat_i[e] & {$bits(fb_dma_stage_beat_t) {beat_take_o[e]}});
    end
  end

  // a beat of a job that ends in this cycle goes no further
  assign granted_killed = discard_i && (granted.job == discard_job_i);
  assign write_killed = discard_i && (write_q.job == discard_job_i);
  assign stage_done = write_valid_q && write_q.last && !write_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_q <= '0;
    end else begin
      write_valid_q <= |beat_take_o && !granted_killed;
      if (|beat_take_o) begin
        write_q <= granted;
      end
    end
  end

  fb_ram_stage u_ram (
      .clk_i  (clk_i),
      .we_i   (write_valid_q),
      .waddr_i({write_q.cls, write_q.buffer, write_q.beat}),
      .wdata_i(write_q.data),
      .re_i   (read_i),
      .raddr_i({read_cls_i, read_buffer_i, read_beat_i}),
      .rdata_o(read_data_o)
  );

  // staged queues, in the order staging completed
  logic [1:0] queue_push;
  logic [1:0] queue_ready;
  logic [1:0] queue_valid;
  logic [1:0][STAGE_BUFFER_W-1:0] queue_head;
  logic [1:0] head_dropped;
  logic [1:0] queue_pop;

  for (genvar c = 0; c < 2; c++) begin : gen_queue
    assign queue_push[c] = stage_done && (write_q.cls == fb_class_e'(c));
    assign head_dropped[c] = queue_valid[c] && (buffer_q[c][queue_head[c]] == BUFFER_DROPPED);
    assign queue_pop[c] = head_dropped[c] || issue_i[c];

    fb_fifo #(
        .WIDTH(STAGE_BUFFER_W),
        .DEPTH(STAGE_BUFFERS)
    ) u_staged (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (queue_push[c]),
        .in_data_i  (write_q.buffer),
        .in_ready_o (queue_ready[c]),
        .out_valid_o(queue_valid[c]),
        .out_data_o (queue_head[c]),
        .out_ready_i(queue_pop[c]),
        /* verilator lint_off PINCONNECTEMPTY */  // one entry per buffer, never full
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    always_comb begin
      staged_buffer_o[c] = queue_head[c];
      staged_o[c].valid = queue_valid[c] && (buffer_q[c][queue_head[c]] == BUFFER_STAGED);
      staged_o[c].job = buffer_job_q[c][queue_head[c]];
      staged_o[c].addr = buffer_addr_q[c][queue_head[c]];
      staged_o[c].beats = buffer_beats_q[c][queue_head[c]];
    end
  end

  // buffer states, first without this cycle's allocation
  fb_dma_buffer_e [1:0][STAGE_BUFFERS-1:0] buffer_next;
  logic [1:0][STAGE_BUFFERS-1:0] free_mask;
  logic [1:0][STAGE_BUFFERS-1:0] other_mask;
  logic [1:0] free_any_d;
  logic [1:0][STAGE_BUFFER_W-1:0] free_index_d;

  always_comb begin
    buffer_next = buffer_q;
    for (int c = 0; c < 2; c++) begin
      if (queue_push[c]) begin
        buffer_next[c][write_q.buffer] = BUFFER_STAGED;
      end
      if (head_dropped[c]) begin
        buffer_next[c][queue_head[c]] = BUFFER_FREE;
      end
      if (issue_i[c]) begin
        buffer_next[c][queue_head[c]] = BUFFER_ISSUED;
      end
      if (release_i && (release_cls_i == fb_class_e'(c))) begin
        buffer_next[c][release_buffer_i] = BUFFER_FREE;
      end
      // staged buffers of an ended job wait for their queue entry to leave before reuse
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        if (discard_i && (buffer_job_q[c][b] == discard_job_i)) begin
          if (buffer_q[c][b] == BUFFER_FILL) begin
            buffer_next[c][b] = BUFFER_FREE;
          end
          if ((buffer_q[c][b] == BUFFER_STAGED) &&
              !(issue_i[c] && (queue_head[c] == STAGE_BUFFER_W'(b)))) begin
            buffer_next[c][b] = BUFFER_DROPPED;
          end
        end
      end
    end
  end

  // the allocated buffer is free before the allocation, so only the final state and the choice
  // of the next free buffer wait for the pick
  always_comb begin
    buffer_d = buffer_next;
    for (int c = 0; c < 2; c++) begin
      if (burst_i[c].valid) begin
        buffer_d[c][free_index_q[c]] = BUFFER_FILL;
      end
    end
  end

  // lowest free buffer of each class, with and without the buffer allocated now
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic first_any;
      logic other_any;
      logic [STAGE_BUFFER_W-1:0] first_index;
      logic [STAGE_BUFFER_W-1:0] other_index;
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        free_mask[c][b]  = buffer_next[c][b] == BUFFER_FREE;
        other_mask[c][b] = free_mask[c][b] && (free_index_q[c] != STAGE_BUFFER_W'(b));
      end
      first_any   = 1'b0;
      other_any   = 1'b0;
      first_index = '0;
      other_index = '0;
      for (int b = STAGE_BUFFERS - 1; b >= 0; b--) begin
        if (free_mask[c][b]) begin
          first_any   = 1'b1;
          first_index = STAGE_BUFFER_W'(b);
        end
        if (other_mask[c][b]) begin
          other_any   = 1'b1;
          other_index = STAGE_BUFFER_W'(b);
        end
      end
      free_any_d[c]   = burst_i[c].valid ? other_any : first_any;
      free_index_d[c] = burst_i[c].valid ? other_index : first_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= {2 * STAGE_BUFFERS{BUFFER_FREE}};
      free_any_q <= '0;
      free_index_q <= '0;
    end else begin
      buffer_q <= buffer_d;
      free_any_q <= free_any_d;
      free_index_q <= free_index_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_job_q   <= '0;
      buffer_addr_q  <= '0;
      buffer_beats_q <= '0;
      buffer_strb_q  <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (burst_i[c].valid) begin
          buffer_job_q[c][free_index_q[c]]   <= burst_i[c].job;
          buffer_addr_q[c][free_index_q[c]]  <= burst_i[c].addr;
          buffer_beats_q[c][free_index_q[c]] <= burst_i[c].beats;
          buffer_strb_q[c][free_index_q[c]]  <= burst_i[c].strb_last;
        end
      end
    end
  end

  // strobes of the beat being read; the array's end is on the burst's last beat
  always_comb begin
    read_strb_o = '1;
    if ((32'(read_beat_i) + 1) == 32'(buffer_beats_q[read_cls_i][read_buffer_i])) begin
      read_strb_o = buffer_strb_q[read_cls_i][read_buffer_i];
    end
  end

  always_comb begin
    job_pending_o = '0;
    for (int c = 0; c < 2; c++) begin
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        if ((buffer_q[c][b] != BUFFER_FREE) && (buffer_q[c][b] != BUFFER_DROPPED)) begin
          job_pending_o[buffer_job_q[c][b]] = 1'b1;
        end
      end
    end
  end

  `FB_ASSERT_ONEHOT0(take_onehot, beat_take_o)
  `FB_ASSERT(take_valid, (beat_take_o & ~beat_valid_i) == '0)
  `FB_ASSERT(urgent_first, urgent_any |-> (beat_take_o & urgent_req) != '0)

  for (genvar c = 0; c < 2; c++) begin : gen_check
    `FB_ASSERT(alloc_free,
               burst_i[c].valid |-> free_any_q[c] && (buffer_q[c][free_index_q[c]] == BUFFER_FREE))
    `FB_ASSERT(push_room, queue_push[c] |-> queue_ready[c])
    `FB_ASSERT(push_filling, queue_push[c] |-> buffer_q[c][write_q.buffer] == BUFFER_FILL)
    `FB_ASSERT(issue_staged, issue_i[c] |-> staged_o[c].valid)
    `FB_ASSERT(head_waiting,
               queue_valid[c] |-> (buffer_q[c][queue_head[c]] == BUFFER_STAGED) ||
               (buffer_q[c][queue_head[c]] == BUFFER_DROPPED))
    `FB_ASSERT(release_issued,
               release_i && (release_cls_i == fb_class_e'(c)) |->
               buffer_q[c][release_buffer_i] == BUFFER_ISSUED)
  end

`ifdef FB_ASSERTIONS_ON
  // free list: every staged queue entry holds its own buffer, staged or dropped
  logic [1:0][STAGE_BUFFER_W:0] entries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        entries_q[c] <= entries_q[c] + (STAGE_BUFFER_W + 1)'(queue_push[c]) -
            (STAGE_BUFFER_W + 1)'(queue_pop[c]);
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : gen_free_check
    logic [STAGE_BUFFER_W:0] waiting;

    always_comb begin
      waiting = '0;
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        if ((buffer_q[c][b] == BUFFER_STAGED) || (buffer_q[c][b] == BUFFER_DROPPED)) begin
          waiting = waiting + 1'b1;
        end
      end
    end

    `FB_ASSERT(queue_owns_buffers, entries_q[c] == waiting)
    `FB_ASSERT(free_once,
               !(queue_push[c] && discard_i && (buffer_job_q[c][write_q.buffer] == discard_job_i)))
  end
`endif

endmodule

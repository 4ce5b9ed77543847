`include "fb_assert.svh"

module fb_dma_wr_pick
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic              [ NUM_CLUSTERS-1:0]                       load_i,
    input  logic              [ NUM_CLUSTERS-1:0][      JOB_W-1:0]      cluster_job_i,
    input  fb_class_e         [ NUM_CLUSTERS-1:0]                       cluster_cls_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the read entry goes to the read engine
    input  fb_stream_table_t  [ NUM_CLUSTERS-1:0]                       table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fb_array_count_t   [ NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_i,
    input  logic                                                        discard_i,
    input  logic              [        JOB_W-1:0]                       discard_job_i,
    input  logic              [DRAIN_ENGINES-1:0]                       engine_room_i,
    input  logic              [              1:0]                       class_room_i,
    output fb_dma_wr_burst_t  [              1:0]                       burst_o,
    output logic              [              1:0]                       killed_o,
    output logic              [     NUM_JOBS-1:0]                       job_pending_o,
    output logic              [     NUM_JOBS-1:0]                       job_busy_o
);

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
  logic [WR_ALL_STREAMS-1:0] picked_q;
  logic [WR_ALL_STREAMS-1:0] picked_d;
  logic [WR_ALL_STREAMS-1:0][BEAT_ADDR_W-1:0] addr_q;
  logic [WR_ALL_STREAMS-1:0][BEAT_ADDR_W-1:0] addr_d;
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W-1:0] written_q;
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W-1:0] written_d;
  // written beats plus 16, so that a compare tells a long rest from one that ends in two bursts
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W:0] written_far_q;
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W:0] written_far_d;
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
  logic [WR_ALL_STREAMS-1:0][ENGINE_W-1:0] stream_engine;
  logic [WR_ALL_STREAMS-1:0] stream_killed;
  logic [WR_ALL_STREAMS-1:0] stream_complete;

  always_comb begin
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      stream_urgent[s] = cluster_cls_i[s/WR_STREAMS] == CLASS_URGENT;
      stream_job[s] = cluster_job_i[s/WR_STREAMS];
      stream_engine[s] = ENGINE_W'((s / WR_STREAMS) * NUM_TILES) + ENGINE_W'(src_q[s].tile);
      stream_killed[s] = discard_i && (stream_job[s] == discard_job_i);
      stream_complete[s] = final_q[s] && (total_q[s] == written_q[s]);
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
        logic [3:0] left_low;
        logic [BURST_W-1:0] to_boundary;
        // Past 15 beats only the burst boundary counts, so the full subtraction is left out of
        // the burst's length and the rest is taken from the low bits.
        left_low = total_q[s][3:0] - written_q[s][3:0];
        if ({1'b0, total_q[s]} >= written_far_q[s]) begin
          left = WRITE_BEATS_W'(2 * BURST_BEATS);
        end else begin
          left = WRITE_BEATS_W'(left_low);
        end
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

  for (genvar c = 0; c < 2; c++) begin : gen_pick
    always_comb begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        pick_req[c][s] = ready_q[s] && active_q[s] && !picked_q[s] &&
            (stream_urgent[s] == (c == CLASS_URGENT)) && engine_room_i[stream_engine[s]] &&
            class_room_i[c];
      end
    end

    fb_rr_arb #(
        .N(WR_ALL_STREAMS)
    ) u_arb (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (pick_req[c]),
        .gnt_o (pick_gnt[c]),
        .take_i(|pick_gnt[c])
    );

    always_comb begin
      logic [BEAT_OFFSET_W-1:0] tail;
      logic last;
      burst_o[c] = '0;
      tail = '0;
      last = 1'b0;
      // and-or select on the one-hot grant
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        burst_o[c].engine = burst_o[c].engine | (stream_engine[s] & {ENGINE_W{pick_gnt[c][s]}});
        burst_o[c].region = burst_o[c].region | (src_q[s].region & {REGION_W{pick_gnt[c][s]}});
        burst_o[c].job = burst_o[c].job | (stream_job[s] & {JOB_W{pick_gnt[c][s]}});
        burst_o[c].addr = burst_o[c].addr | (addr_q[s] & {BEAT_ADDR_W{pick_gnt[c][s]}});
        burst_o[c].beats = burst_o[c].beats | (next_beats_q[s] & {BURST_W{pick_gnt[c][s]}});
        tail = tail | (tail_q[s] & {BEAT_OFFSET_W{pick_gnt[c][s]}});
        last = last | (next_last_q[s] && pick_gnt[c][s]);
      end
      burst_o[c].valid = |pick_gnt[c];
      burst_o[c].words = BURST_WORD_W'(burst_o[c].beats) * BURST_WORD_W'(WORDS_PER_BEAT);
      burst_o[c].strb_last = '1;
      if (last && (tail != '0)) begin
        burst_o[c].words = BURST_WORD_W'(burst_o[c].beats - 1'b1) *
            BURST_WORD_W'(WORDS_PER_BEAT) + BURST_WORD_W'((6'(tail) + 6'd7) >> 3);
        burst_o[c].strb_last = (AXI_STRB_W'(1) << tail) - 1'b1;
      end
    end

    // the discard compare is made on every stream ahead of the select
    assign killed_o[c] = |(pick_gnt[c] & stream_killed);
  end

  // The written counts step in two parts. The low bits add the burst, and their carry chooses
  // between the high bits and the high bits plus one, which come from the registers alone. The
  // far count is 16 above, so its low bits are those of the written count.
  localparam int unsigned STEP_LOW_W = $clog2(2 * BURST_BEATS);
  localparam int unsigned STEP_HIGH_W = WRITE_BEATS_W - STEP_LOW_W;

  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W-1:0] written_step;
  logic [WR_ALL_STREAMS-1:0][  WRITE_BEATS_W:0] written_far_step;

  always_comb begin
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      logic [STEP_LOW_W:0] low_sum;
      logic [STEP_HIGH_W-1:0] high_up;
      logic [STEP_HIGH_W:0] far_high_up;
      low_sum = {1'b0, written_q[s][STEP_LOW_W-1:0]} + (STEP_LOW_W + 1)'(next_beats_q[s]);
      high_up = written_q[s][WRITE_BEATS_W-1:STEP_LOW_W] + 1'b1;
      far_high_up = written_far_q[s][WRITE_BEATS_W:STEP_LOW_W] + 1'b1;
      written_step[s] = {
        low_sum[STEP_LOW_W] ? high_up : written_q[s][WRITE_BEATS_W-1:STEP_LOW_W],
        low_sum[STEP_LOW_W-1:0]
      };
      written_far_step[s] = {
        low_sum[STEP_LOW_W] ? far_high_up : written_far_q[s][WRITE_BEATS_W:STEP_LOW_W],
        low_sum[STEP_LOW_W-1:0]
      };
    end
  end

  // stream updates; a picked stream sits out one cycle while its next burst is worked out
  always_comb begin
    active_d = active_q;
    addr_d = addr_q;
    written_d = written_q;
    written_far_d = written_far_q;
    picked_d = '0;
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        if (pick_gnt[c][s]) begin
          picked_d[s] = 1'b1;
          addr_d[s] = addr_q[s] + BEAT_ADDR_W'(next_beats_q[s]);
          written_d[s] = written_step[s];
          written_far_d[s] = written_far_step[s];
        end
      end
    end
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      if (active_q[s] && stream_killed[s]) begin
        active_d[s] = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int w = 0; w < WR_STREAMS; w++) begin
        if (table_i[c].wr_valid && (32'(table_i[c].index) == w)) begin
          active_d[c*WR_STREAMS+w] = table_i[c].wr.enable;
          addr_d[c*WR_STREAMS+w] = table_i[c].wr.addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
          written_d[c*WR_STREAMS+w] = '0;
          written_far_d[c*WR_STREAMS+w] = (WRITE_BEATS_W + 1)'(2 * BURST_BEATS);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      picked_q <= '0;
      addr_q <= '0;
      written_q <= '0;
      written_far_q <= {WR_ALL_STREAMS{(WRITE_BEATS_W + 1)'(2 * BURST_BEATS)}};
      src_q <= '0;
      writer_q <= '0;
      array_q <= {WR_ALL_STREAMS{ARRAY_SEG}};
    end else begin
      active_q <= active_d;
      picked_q <= picked_d;
      addr_q <= addr_d;
      written_q <= written_d;
      written_far_q <= written_far_d;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int w = 0; w < WR_STREAMS; w++) begin
          if (table_i[c].wr_valid && (32'(table_i[c].index) == w)) begin
            src_q[c*WR_STREAMS+w] <= table_i[c].wr.src;
            writer_q[c*WR_STREAMS+w] <= table_i[c].wr.writer[0];
            array_q[c*WR_STREAMS+w] <= table_i[c].wr.array;
          end
        end
      end
    end
  end

  // streams that hold their job open
  always_comb begin
    job_pending_o = '0;
    job_busy_o = '0;
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      if (active_q[s]) begin
        job_busy_o[stream_job[s]] = 1'b1;
        if (!stream_complete[s]) begin
          job_pending_o[stream_job[s]] = 1'b1;
        end
      end
    end
  end

  `FB_ASSERT(pick_one_engine,
             !(burst_o[0].valid && burst_o[1].valid && (burst_o[0].engine == burst_o[1].engine)))
  `FB_ASSERT(pick_nonempty, burst_o[0].valid |-> burst_o[0].words != '0)
  `FB_ASSERT_INIT(step_carry_once, (1 << STEP_LOW_W) == 2 * BURST_BEATS)

`ifdef FB_ASSERTIONS_ON
  for (genvar s = 0; s < WR_ALL_STREAMS; s++) begin : gen_stream_check
    `FB_ASSERT(far_follows, 32'(written_far_q[s]) == 32'(written_q[s]) + 2 * BURST_BEATS)
    `FB_ASSERT(step_exact, 32'(written_step[s]) == 32'(written_q[s]) + 32'(next_beats_q[s]))
  end
`endif

endmodule

`include "fb_assert.svh"

module fb_dma_wr_pick
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic             [ NUM_CLUSTERS-1:0]                       load_i,
    input  logic             [ NUM_CLUSTERS-1:0][      JOB_W-1:0]      cluster_job_i,
    input  fb_class_e        [ NUM_CLUSTERS-1:0]                       cluster_cls_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the read entry goes to the read engine
    input  fb_stream_table_t [ NUM_CLUSTERS-1:0]                       table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fb_array_count_t  [ NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_i,
    input  logic                                                       discard_i,
    input  logic             [        JOB_W-1:0]                       discard_job_i,
    input  logic             [DRAIN_ENGINES-1:0]                       engine_room_i,
    input  logic             [              1:0]                       class_room_i,
    output fb_dma_wr_burst_t [              1:0]                       burst_o,
    output logic             [              1:0]                       killed_o,
    output logic             [     NUM_JOBS-1:0]                       job_pending_o,
    output logic             [     NUM_JOBS-1:0]                       job_busy_o
);

  localparam int unsigned ADDR_LOW_W = BEAT_INDEX_W;
  localparam int unsigned ADDR_HIGH_W = BEAT_ADDR_W - ADDR_LOW_W;
  localparam int unsigned ADDR_CHUNK_W = 10;
  localparam int unsigned ADDR_CHUNKS = ADDR_HIGH_W / ADDR_CHUNK_W;
  localparam int unsigned COUNT_LOW_W = $clog2(2 * BURST_BEATS);
  localparam int unsigned COUNT_HIGH_W = WRITE_BEATS_W - COUNT_LOW_W;
  localparam int unsigned COUNT_CHUNK_W = 13;
  localparam int unsigned COUNT_CHUNKS = COUNT_HIGH_W / COUNT_CHUNK_W;
  localparam int unsigned REST_W = COUNT_LOW_W + 1;
  localparam int unsigned LESS_W = WRITE_BEATS_W + 1;
  localparam logic [REST_W-1:0] LONG_REST = REST_W'(2 * BURST_BEATS);
  localparam logic [LESS_W-1:0] LESS_LONG = LESS_W'(-(2 * BURST_BEATS));

  // fields of a stream's next burst, selected by the grant
  typedef struct packed {
    logic [ENGINE_W-1:0]      engine;
    logic [REGION_W-1:0]      region;
    logic [JOB_W-1:0]         job;
    logic [BEAT_ADDR_W-1:0]   addr;
    logic [BURST_W-1:0]       beats;
    logic [BURST_WORD_W-1:0]  words;
    logic [BEAT_OFFSET_W-1:0] tail;
    logic                     partial;
  } pick_entry_t;

  localparam int unsigned ENTRY_W = $bits(pick_entry_t);

  // lowest set bit by a parallel prefix OR
  function automatic logic [WR_ALL_STREAMS-1:0] lowest(logic [WR_ALL_STREAMS-1:0] bits);
    logic [WR_ALL_STREAMS-1:0] below;
    below = bits;
    for (int span = 1; span < WR_ALL_STREAMS; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~(below << 1);
  endfunction

  // streams past the given one-hot bit
  function automatic logic [WR_ALL_STREAMS-1:0] above(logic [WR_ALL_STREAMS-1:0] onehot);
    logic [WR_ALL_STREAMS-1:0] reach;
    reach = onehot;
    for (int span = 1; span < WR_ALL_STREAMS; span = span * 2) begin
      reach = reach | (reach << span);
    end
    return reach << 1;
  endfunction

  // stream state
  logic [WR_ALL_STREAMS-1:0] active_q;
  logic [WR_ALL_STREAMS-1:0][ADDR_LOW_W-1:0] addr_low_q;
  logic [WR_ALL_STREAMS-1:0][ADDR_CHUNKS-1:0][ADDR_CHUNK_W-1:0] addr_high_q;
  logic [WR_ALL_STREAMS-1:0][ADDR_CHUNKS-1:0] addr_carry_q;
  logic [WR_ALL_STREAMS-1:0][COUNT_LOW_W-1:0] count_low_q;
  logic [WR_ALL_STREAMS-1:0][COUNT_CHUNKS-1:0][COUNT_CHUNK_W-1:0] count_high_q;
  logic [WR_ALL_STREAMS-1:0][COUNT_CHUNKS-1:0] count_carry_q;
  logic [1:0][WR_ALL_STREAMS-1:0] grant_q;
  logic [1:0][BURST_W-1:0] grant_beats_q;
  fb_array_loc_t [WR_ALL_STREAMS-1:0] src_q;
  logic [WR_ALL_STREAMS-1:0][0:0] writer_q;
  fb_array_e [WR_ALL_STREAMS-1:0] array_q;

  // array size, sampled a cycle behind the writer
  logic [WR_ALL_STREAMS-1:0] final_q;
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W-1:0] total_q;
  logic [WR_ALL_STREAMS-1:0][LESS_W-1:0] total_less_q;
  logic [WR_ALL_STREAMS-1:0][BEAT_OFFSET_W-1:0] tail_q;

  // next burst and requests, one cycle behind the state above
  logic [WR_ALL_STREAMS-1:0][BURST_W-1:0] next_beats_q;
  logic [WR_ALL_STREAMS-1:0][BURST_WORD_W-1:0] next_words_q;
  logic [WR_ALL_STREAMS-1:0] next_partial_q;
  logic [1:0][WR_ALL_STREAMS-1:0] request_q;

  logic [WR_ALL_STREAMS-1:0] stream_urgent;
  logic [WR_ALL_STREAMS-1:0][JOB_W-1:0] stream_job;
  logic [WR_ALL_STREAMS-1:0][ENGINE_W-1:0] stream_engine;
  logic [WR_ALL_STREAMS-1:0] stream_killed;
  logic [WR_ALL_STREAMS-1:0] stream_loaded;
  logic [WR_ALL_STREAMS-1:0][BEAT_ADDR_W-1:0] stream_base;
  logic [WR_ALL_STREAMS-1:0][WRITE_BEATS_W-1:0] stream_written;
  logic [WR_ALL_STREAMS-1:0] stream_complete;
  logic [WR_ALL_STREAMS-1:0] addr_ripple;

  always_comb begin
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      stream_urgent[s] = cluster_cls_i[s/WR_STREAMS] == CLASS_URGENT;
      stream_job[s] = cluster_job_i[s/WR_STREAMS];
      stream_engine[s] = ENGINE_W'((s / WR_STREAMS) * NUM_TILES) + ENGINE_W'(src_q[s].tile);
      stream_killed[s] = discard_i && (stream_job[s] == discard_job_i);
      stream_loaded[s] = table_i[s/WR_STREAMS].wr_valid &&
          (32'(table_i[s/WR_STREAMS].index) == s % WR_STREAMS);
      stream_base[s] = table_i[s/WR_STREAMS].wr.addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
      stream_written[s] = {count_high_q[s], count_low_q[s]};
      stream_complete[s] = final_q[s] && (total_q[s] == stream_written[s]);
      addr_ripple[s] = 1'b0;
      for (int k = 0; k + 1 < ADDR_CHUNKS; k++) begin
        addr_ripple[s] = addr_ripple[s] || (addr_carry_q[s][k] && (&addr_high_q[s][k]));
      end
    end
  end

  // array sizes in beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
      total_q <= '0;
      total_less_q <= {WR_ALL_STREAMS{LESS_LONG}};
      tail_q <= '0;
    end else begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        fb_array_count_t count;
        logic [33:0] bytes;
        logic round;
        count = (array_q[s] <= ARRAY_VAL) ?
            array_count_i[s/WR_STREAMS][writer_q[s]][array_q[s]] : '0;
        unique case (count.elem_bytes)
          3'd1: bytes = {2'b00, count.elements};
          3'd2: bytes = {1'b0, count.elements, 1'b0};
          default: bytes = {count.elements, 2'b00};
        endcase
        round = count.final_count && (bytes[BEAT_OFFSET_W-1:0] != '0);
        if (load_i[s/WR_STREAMS] || !active_q[s]) begin
          final_q[s] <= 1'b0;
          total_q[s] <= '0;
          total_less_q[s] <= LESS_LONG;
          tail_q[s] <= '0;
        end else begin
          final_q[s] <= count.final_count;
          total_q[s] <= WRITE_BEATS_W'(bytes[33:BEAT_OFFSET_W]) + WRITE_BEATS_W'(round);
          total_less_q[s] <= LESS_W'(bytes[33:BEAT_OFFSET_W]) + (LESS_LONG | LESS_W'(round));
          tail_q[s] <= bytes[BEAT_OFFSET_W-1:0];
        end
      end
    end
  end

  // next burst: whole to its 256-byte boundary, or shorter only at the end of the array
  logic [WR_ALL_STREAMS-1:0] burst_ready;
  logic [WR_ALL_STREAMS-1:0][BURST_W-1:0] burst_beats;
  logic [WR_ALL_STREAMS-1:0][BURST_WORD_W-1:0] burst_words;
  logic [WR_ALL_STREAMS-1:0] burst_partial;

  always_comb begin
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      logic long_rest;
      logic [REST_W-1:0] rest;
      logic [REST_W-1:0] to_boundary;
      logic last;
      long_rest = !total_less_q[s][LESS_W-1] &&
          (total_less_q[s][WRITE_BEATS_W-1:0] >= stream_written[s]);
      rest = long_rest ? LONG_REST : {1'b0, total_q[s][COUNT_LOW_W-1:0] - count_low_q[s]};
      to_boundary = REST_W'(BURST_BEATS) - REST_W'(addr_low_q[s]);
      last = final_q[s] && (rest <= to_boundary);
      burst_ready[s] = (rest != '0) && (final_q[s] || (rest >= to_boundary));
      burst_beats[s] = (rest < to_boundary) ? BURST_W'(rest) : BURST_W'(to_boundary);
      burst_partial[s] = last && (tail_q[s] != '0);
      burst_words[s] = BURST_WORD_W'(burst_beats[s]) * BURST_WORD_W'(WORDS_PER_BEAT);
      if (burst_partial[s]) begin
        burst_words[s] = BURST_WORD_W'(burst_beats[s] - 1'b1) * BURST_WORD_W'(WORDS_PER_BEAT) +
            BURST_WORD_W'((6'(tail_q[s]) + 6'd7) >> 3);
      end
    end
  end

  // The engine and class rooms show a grant only from the next cycle, so a class that requests in
  // this cycle requests nothing in the next, and its grant holds all the room it may take.
  logic [1:0][WR_ALL_STREAMS-1:0] request_d;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        request_d[c][s] = burst_ready[s] && (stream_urgent[s] == (c == 32'(CLASS_URGENT))) &&
            active_q[s] && !stream_killed[s] && !stream_loaded[s] && !load_i[s/WR_STREAMS] &&
            engine_room_i[stream_engine[s]] && class_room_i[c] && !(|request_q[c]) &&
            !request_q[0][s] && !request_q[1][s] && !grant_q[0][s] && !grant_q[1][s] &&
            (count_carry_q[s] == '0) && !addr_ripple[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_beats_q <= '0;
      next_words_q <= '0;
      next_partial_q <= '0;
      request_q <= '0;
    end else begin
      next_beats_q <= burst_beats;
      next_words_q <= burst_words;
      next_partial_q <= burst_partial;
      request_q <= request_d;
    end
  end

  // round-robin arbiters and burst selection per class
  pick_entry_t [WR_ALL_STREAMS-1:0] entry;
  logic [1:0][WR_ALL_STREAMS-1:0] gnt;
  logic [1:0][WR_ALL_STREAMS-1:0] mask_q;

  always_comb begin
    for (int s = 0; s < WR_ALL_STREAMS; s++) begin
      entry[s].engine = stream_engine[s];
      entry[s].region = src_q[s].region;
      entry[s].job = stream_job[s];
      entry[s].addr = {addr_high_q[s], addr_low_q[s]};
      entry[s].beats = next_beats_q[s];
      entry[s].words = next_words_q[s];
      entry[s].tail = tail_q[s];
      entry[s].partial = next_partial_q[s];
    end
  end

  for (genvar c = 0; c < 2; c++) begin : gen_pick
    logic [WR_ALL_STREAMS-1:0] masked;
    pick_entry_t picked;

    assign masked = request_q[c] & mask_q[c];
    assign gnt[c] = (|masked) ? lowest(masked) : lowest(request_q[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q[c] <= '1;
      end else if (|request_q[c]) begin
        mask_q[c] <= above(gnt[c]);
      end
    end

    // and-or select on the one-hot grant, one reduction per bit
    always_comb begin
      for (int b = 0; b < ENTRY_W; b++) begin
        logic [WR_ALL_STREAMS-1:0] column;
        for (int s = 0; s < WR_ALL_STREAMS; s++) begin
          column[s] = entry[s][b];
        end
        picked[b] = |(column & gnt[c]);
      end
    end

    always_comb begin
      burst_o[c] = '0;
      burst_o[c].valid = |request_q[c];
      burst_o[c].engine = picked.engine;
      burst_o[c].region = picked.region;
      burst_o[c].job = picked.job;
      burst_o[c].addr = picked.addr;
      burst_o[c].beats = picked.beats;
      burst_o[c].words = picked.words;
      burst_o[c].strb_last = picked.partial ? (AXI_STRB_W'(1) << picked.tail) - 1'b1 : '1;
    end

    // the discard compare is made on every stream ahead of the select
    assign killed_o[c] = |(gnt[c] & stream_killed);

    `FB_ASSERT_ONEHOT0(grant_onehot, gnt[c])
    `FB_ASSERT(grant_requested, (gnt[c] & ~request_q[c]) == '0)
    `FB_ASSERT(grant_when_request, |request_q[c] |-> |gnt[c])
    `FB_ASSERT(request_every_other, |request_q[c] |=> !(|request_q[c]))
    `FB_ASSERT(request_class_room, |request_q[c] |-> class_room_i[c])
    `FB_ASSERT(burst_in_block,
               burst_o[c].valid |->
                   (32'(burst_o[c].addr[ADDR_LOW_W-1:0]) + 32'(burst_o[c].beats)) <= BURST_BEATS)
    `FB_ASSERT(burst_nonempty, burst_o[c].valid |-> burst_o[c].beats != '0)
  end

  // The grant steps the low parts in the next cycle, and each carry steps its chunk a cycle later.
  // The stream requests nothing until its count and address are whole again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      grant_q <= '0;
      grant_beats_q <= '0;
      addr_low_q <= '0;
      addr_high_q <= '0;
      addr_carry_q <= '0;
      count_low_q <= '0;
      count_high_q <= '0;
      count_carry_q <= '0;
      src_q <= '0;
      writer_q <= '0;
      array_q <= {WR_ALL_STREAMS{ARRAY_SEG}};
    end else begin
      for (int c = 0; c < 2; c++) begin
        grant_beats_q[c] <= burst_o[c].beats;
      end
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        logic [  BURST_W-1:0] step;
        logic [ ADDR_LOW_W:0] addr_sum;
        logic [COUNT_LOW_W:0] count_sum;
        step = grant_beats_q[CLASS_NORMAL];
        if (grant_q[CLASS_URGENT][s]) begin
          step = grant_beats_q[CLASS_URGENT];
        end
        addr_sum  = {1'b0, addr_low_q[s]} + (ADDR_LOW_W + 1)'(step);
        count_sum = {1'b0, count_low_q[s]} + (COUNT_LOW_W + 1)'(step);
        if (stream_loaded[s]) begin
          active_q[s] <= table_i[s/WR_STREAMS].wr.enable;
          grant_q[0][s] <= 1'b0;
          grant_q[1][s] <= 1'b0;
          {addr_high_q[s], addr_low_q[s]} <= stream_base[s];
          addr_carry_q[s] <= '0;
          count_low_q[s] <= '0;
          count_high_q[s] <= '0;
          count_carry_q[s] <= '0;
          src_q[s] <= table_i[s/WR_STREAMS].wr.src;
          writer_q[s] <= table_i[s/WR_STREAMS].wr.writer[0];
          array_q[s] <= table_i[s/WR_STREAMS].wr.array;
        end else begin
          if (stream_killed[s]) begin
            active_q[s] <= 1'b0;
          end
          grant_q[0][s] <= gnt[0][s];
          grant_q[1][s] <= gnt[1][s];
          addr_carry_q[s][0] <= 1'b0;
          count_carry_q[s][0] <= 1'b0;
          if (grant_q[0][s] || grant_q[1][s]) begin
            addr_low_q[s] <= addr_sum[ADDR_LOW_W-1:0];
            addr_carry_q[s][0] <= addr_sum[ADDR_LOW_W];
            count_low_q[s] <= count_sum[COUNT_LOW_W-1:0];
            count_carry_q[s][0] <= count_sum[COUNT_LOW_W];
          end

          // each chunk steps on its registered carry and passes its own on a cycle later
          for (int k = 0; k < ADDR_CHUNKS; k++) begin
            if (addr_carry_q[s][k]) begin
              addr_high_q[s][k] <= addr_high_q[s][k] + 1'b1;
            end
            if (k + 1 < ADDR_CHUNKS) begin
              addr_carry_q[s][k+1] <= addr_carry_q[s][k] && (&addr_high_q[s][k]);
            end
          end
          for (int k = 0; k < COUNT_CHUNKS; k++) begin
            if (count_carry_q[s][k]) begin
              count_high_q[s][k] <= count_high_q[s][k] + 1'b1;
            end
            if (k + 1 < COUNT_CHUNKS) begin
              count_carry_q[s][k+1] <= count_carry_q[s][k] && (&count_high_q[s][k]);
            end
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
  `FB_ASSERT_INIT(count_carry_once, (1 << COUNT_LOW_W) == 2 * BURST_BEATS)
  `FB_ASSERT_INIT(addr_chunks_whole, ADDR_CHUNKS * ADDR_CHUNK_W == ADDR_HIGH_W)
  `FB_ASSERT_INIT(count_chunks_whole, COUNT_CHUNKS * COUNT_CHUNK_W == COUNT_HIGH_W)

`ifdef FB_ASSERTIONS_ON
  // beats picked, counted whole, against the split count and address
  logic [WR_ALL_STREAMS-1:0][31:0] shadow_written_q;
  logic [WR_ALL_STREAMS-1:0][BEAT_ADDR_W-1:0] shadow_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_written_q <= '0;
      shadow_addr_q <= '0;
    end else begin
      for (int s = 0; s < WR_ALL_STREAMS; s++) begin
        if (stream_loaded[s]) begin
          shadow_written_q[s] <= '0;
          shadow_addr_q[s] <= stream_base[s];
        end else if (gnt[0][s] || gnt[1][s]) begin
          shadow_written_q[s] <= shadow_written_q[s] + 32'(entry[s].beats);
          shadow_addr_q[s] <= shadow_addr_q[s] + BEAT_ADDR_W'(entry[s].beats);
        end
      end
    end
  end

  for (genvar s = 0; s < WR_ALL_STREAMS; s++) begin : gen_stream_check
    logic granted;
    logic settled;

    assign granted = gnt[0][s] || gnt[1][s];
    assign settled = !grant_q[0][s] && !grant_q[1][s] && (count_carry_q[s] == '0) &&
        (addr_carry_q[s] == '0);

    `FB_ASSERT(count_follows, settled |-> 32'(stream_written[s]) == shadow_written_q[s])
    `FB_ASSERT(addr_follows, settled |-> {addr_high_q[s], addr_low_q[s]} == shadow_addr_q[s])
    `FB_ASSERT(total_less_follows, total_less_q[s] == LESS_W'(total_q[s]) + LESS_LONG)
    `FB_ASSERT(grant_settled, granted |-> settled)
    `FB_ASSERT(
        carry_after_grant,
        ((count_carry_q[s] != '0) || (addr_carry_q[s] != '0)) |-> !grant_q[0][s] && !grant_q[1][s])
    `FB_ASSERT(request_active, (request_q[0][s] || request_q[1][s]) |-> active_q[s])
    `FB_ASSERT(request_engine_room,
               (request_q[0][s] || request_q[1][s]) |-> engine_room_i[stream_engine[s]])
    `FB_ASSERT(pick_within_count,
               granted |-> (32'(stream_written[s]) + 32'(entry[s].beats)) <= 32'(total_q[s]))
  end
`endif

endmodule

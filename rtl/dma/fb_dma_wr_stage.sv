`include "fb_assert.svh"

module fb_dma_wr_stage
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  fb_dma_wr_burst_t                            burst_i,
    output logic                                        burst_ready_o,
    output logic                                        done_o,
    output logic             [         WR_STREAM_W-1:0] done_stream_o,
    output logic             [CLUSTER_W+TILE_SEL_W-1:0] drain_dest_o,
    output fb_tile_req_t                                drain_req_o,
    input  logic                                        drain_gnt_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a pop never reports an error
    input  fb_tile_rsp_t                                drain_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output fb_dma_staged_t                              staged_o,
    output logic                                        staged_buffer_o,
    input  logic                                        issue_i,
    input  logic                                        read_buffer_i,
    input  logic             [        BEAT_INDEX_W-1:0] read_beat_i,
    output logic             [          AXI_DATA_W-1:0] read_data_o,
    output logic             [          AXI_STRB_W-1:0] read_strb_o,
    input  logic                                        release_i,
    input  logic                                        release_buffer_i,
    input  logic                                        discard_i,
    input  logic             [               JOB_W-1:0] discard_job_i,
    output logic             [            NUM_JOBS-1:0] job_pending_o
);

  localparam int unsigned QUIET_W = $clog2(DRAIN_QUIET_CYCLES + 1);
  localparam int unsigned WORD_SEL_W = $clog2(WORDS_PER_BEAT);

  // staging buffers
  logic [STAGE_BUFFERS-1:0][BURST_BEATS-1:0][AXI_DATA_W-1:0] data_q;
  fb_dma_buffer_e [STAGE_BUFFERS-1:0] buffer_q;
  fb_dma_buffer_e [STAGE_BUFFERS-1:0] buffer_d;
  logic [STAGE_BUFFERS-1:0][JOB_W-1:0] buffer_job_q;
  logic [STAGE_BUFFERS-1:0][BEAT_ADDR_W-1:0] buffer_addr_q;
  logic [STAGE_BUFFERS-1:0][BURST_W-1:0] buffer_beats_q;
  logic [STAGE_BUFFERS-1:0][AXI_STRB_W-1:0] buffer_strb_q;
  logic first_q;
  logic first_d;

  // stager
  fb_dma_stage_e state_q;
  fb_dma_stage_e state_d;
  logic [WR_STREAM_W-1:0] current_stream_q;
  logic [CLUSTER_W-1:0] current_cluster_q;
  logic [TILE_SEL_W-1:0] current_tile_q;
  logic [REGION_W-1:0] current_region_q;
  logic [JOB_W-1:0] current_job_q;
  logic [BURST_WORD_W-1:0] current_words_q;
  logic fill_buffer_q;
  logic [BURST_WORD_W-1:0] requested_q;
  logic [BURST_WORD_W-1:0] requested_d;
  logic [BURST_WORD_W-1:0] received_q;
  logic [BURST_WORD_W-1:0] received_d;
  logic [QUIET_W-1:0] quiet_q;
  logic [QUIET_W-1:0] quiet_d;

  logic free_buffer;
  logic any_free;
  logic take;
  logic abort;
  logic complete;

  assign any_free = (buffer_q[0] == BUFFER_FREE) || (buffer_q[1] == BUFFER_FREE);
  assign free_buffer = buffer_q[0] != BUFFER_FREE;
  assign burst_ready_o = (state_q == STAGE_IDLE) && any_free;
  assign take = burst_ready_o && burst_i.valid;
  assign abort = (state_q == STAGE_POP) && discard_i && (current_job_q == discard_job_i);
  assign complete = (state_q == STAGE_POP) && !abort && drain_rsp_i.valid &&
      ((received_q + 1'b1) == current_words_q);

  // pops
  always_comb begin
    drain_req_o = '0;
    drain_req_o.valid = (state_q == STAGE_POP) && (requested_q != current_words_q);
    drain_req_o.op = TILE_POP;
    drain_req_o.region = current_region_q;
    drain_req_o.job = current_job_q;
  end

  assign drain_dest_o = {current_cluster_q, current_tile_q};

  always_comb begin
    state_d = state_q;
    requested_d = requested_q;
    received_d = received_q;
    quiet_d = quiet_q;
    unique case (state_q)
      STAGE_IDLE: begin
        if (take) begin
          state_d = STAGE_POP;
          requested_d = '0;
          received_d = '0;
        end
      end
      STAGE_POP: begin
        if (drain_req_o.valid && drain_gnt_i) begin
          requested_d = requested_q + 1'b1;
        end
        if (drain_rsp_i.valid) begin
          received_d = received_q + 1'b1;
        end
        if (complete) begin
          state_d = STAGE_IDLE;
        end
        // responses to pops already granted may still arrive, so wait before the next burst
        if (abort) begin
          state_d = STAGE_QUIET;
          quiet_d = QUIET_W'(DRAIN_QUIET_CYCLES);
        end
      end
      STAGE_QUIET: begin
        quiet_d = quiet_q - 1'b1;
        if (quiet_q == QUIET_W'(1)) begin
          state_d = STAGE_IDLE;
        end
      end
      default: begin
        state_d = STAGE_IDLE;
      end
    endcase
  end

  assign done_o = complete || abort;
  assign done_stream_o = current_stream_q;

  // buffer states
  always_comb begin
    buffer_d = buffer_q;
    first_d  = first_q;
    if (take) begin
      buffer_d[free_buffer] = BUFFER_FILL;
    end
    if (complete) begin
      buffer_d[fill_buffer_q] = BUFFER_STAGED;
      first_d = (buffer_q[!fill_buffer_q] == BUFFER_STAGED) ? !fill_buffer_q : fill_buffer_q;
    end
    if (abort) begin
      buffer_d[fill_buffer_q] = BUFFER_FREE;
    end
    if (issue_i) begin
      buffer_d[staged_buffer_o] = BUFFER_ISSUED;
    end
    if (release_i) begin
      buffer_d[release_buffer_i] = BUFFER_FREE;
    end
    // staged bursts without an address are dropped with their job
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (discard_i && (buffer_q[b] == BUFFER_STAGED) && (buffer_job_q[b] == discard_job_i) &&
          !(issue_i && (staged_buffer_o == 1'(b)))) begin
        buffer_d[b] = BUFFER_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STAGE_IDLE;
      current_stream_q <= '0;
      current_cluster_q <= '0;
      current_tile_q <= '0;
      current_region_q <= '0;
      current_job_q <= '0;
      current_words_q <= '0;
      fill_buffer_q <= 1'b0;
      requested_q <= '0;
      received_q <= '0;
      quiet_q <= '0;
      buffer_q <= {STAGE_BUFFERS{BUFFER_FREE}};
      buffer_job_q <= '0;
      buffer_addr_q <= '0;
      buffer_beats_q <= '0;
      buffer_strb_q <= '0;
      first_q <= 1'b0;
    end else begin
      state_q <= state_d;
      requested_q <= requested_d;
      received_q <= received_d;
      quiet_q <= quiet_d;
      buffer_q <= buffer_d;
      first_q <= first_d;
      if (take) begin
        current_stream_q <= burst_i.stream;
        current_cluster_q <= burst_i.cluster;
        current_tile_q <= burst_i.tile;
        current_region_q <= burst_i.region;
        current_job_q <= burst_i.job;
        current_words_q <= burst_i.words;
        fill_buffer_q <= free_buffer;
        buffer_job_q[free_buffer] <= burst_i.job;
        buffer_addr_q[free_buffer] <= burst_i.addr;
        buffer_beats_q[free_buffer] <= burst_i.beats;
        buffer_strb_q[free_buffer] <= burst_i.strb_last;
      end
    end
  end

  // popped words, in order
  always_ff @(posedge clk_i) begin
    if ((state_q == STAGE_POP) && drain_rsp_i.valid) begin
      data_q[fill_buffer_q][received_q[BURST_WORD_W-2:WORD_SEL_W]][received_q[WORD_SEL_W-1:0]*
          WORD_W+:WORD_W] <= drain_rsp_i.rdata;
    end
  end

  // oldest staged burst goes first
  always_comb begin
    staged_buffer_o = first_q;
    if (buffer_q[first_q] != BUFFER_STAGED) begin
      staged_buffer_o = !first_q;
    end
    staged_o.valid = buffer_q[staged_buffer_o] == BUFFER_STAGED;
    staged_o.job   = buffer_job_q[staged_buffer_o];
    staged_o.addr  = buffer_addr_q[staged_buffer_o];
    staged_o.beats = buffer_beats_q[staged_buffer_o];
  end

  // write data, bytes past the array masked off
  always_comb begin
    read_strb_o = '1;
    if ((32'(read_beat_i) + 1) == 32'(buffer_beats_q[read_buffer_i])) begin
      read_strb_o = buffer_strb_q[read_buffer_i];
    end
    for (int i = 0; i < AXI_STRB_W; i++) begin
      read_data_o[i*8+:8] = data_q[read_buffer_i][read_beat_i][i*8+:8] & {8{read_strb_o[i]}};
    end
  end

  always_comb begin
    job_pending_o = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (buffer_q[b] != BUFFER_FREE) begin
        job_pending_o[buffer_job_q[b]] = 1'b1;
      end
    end
  end

  `FB_ASSERT(take_nonempty, take |-> (burst_i.words != '0) && (burst_i.beats != '0))
  `FB_ASSERT(rsp_expected, drain_rsp_i.valid && (state_q == STAGE_POP) |-> received_q < requested_q)
  `FB_ASSERT(issue_staged, issue_i |-> staged_o.valid)
  `FB_ASSERT(release_issued, release_i |-> buffer_q[release_buffer_i] == BUFFER_ISSUED)
  `FB_ASSERT(pop_held, drain_req_o.valid && !drain_gnt_i && !abort |=> drain_req_o.valid && $stable
                       (drain_req_o))

endmodule

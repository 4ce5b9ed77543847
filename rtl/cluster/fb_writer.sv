`include "fb_assert.svh"

module fb_writer
  import fb_pkg::*;
#(
    parameter int unsigned WORD_DEPTH = 2,
    parameter int unsigned CRD_DEPTH = IN_FIFO_DEPTH,
    localparam int unsigned N_IN = 2
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            flush_i,
    input  fb_writer_cfg_t                  cfg_i,
    input  logic            [     N_IN-1:0] in_valid_i,
    input  fb_token_t       [     N_IN-1:0] in_token_i,
    output logic            [     N_IN-1:0] in_ready_o,
    output fb_unit_err_t                    err_o,
    output fb_tile_req_t    [NUM_TILES-1:0] tile_req_o,
    input  logic            [NUM_TILES-1:0] tile_gnt_i,
    /* verilator lint_off UNUSEDSIGNAL */  // appends get no response
    input  fb_tile_rsp_t    [NUM_TILES-1:0] tile_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output fb_array_count_t [          2:0] count_o,
    output logic                            done_o
);

  localparam int unsigned ARRAYS = 3;
  localparam int unsigned IN_CRD = 0;
  localparam int unsigned IN_VAL = 1;

  typedef enum logic [1:0] {
    STATE_START = 2'd0,
    STATE_RUN   = 2'd1,
    STATE_CLOSE = 2'd2,
    STATE_DONE  = 2'd3
  } state_e;

  state_e state_q;
  state_e state_d;
  fb_unit_err_t err_q;
  fb_unit_err_t err_d;
  logic run;
  logic mode_bad;
  logic use_crd;
  logic use_val;
  logic use_mask;

  assign mode_bad = !(cfg_i.mode inside {WRITE_CRD, WRITE_CRD_VAL, WRITE_DENSE});
  assign use_crd = cfg_i.mode inside {WRITE_CRD, WRITE_CRD_VAL};
  assign use_val = cfg_i.mode inside {WRITE_CRD_VAL, WRITE_DENSE};
  assign run = cfg_i.enable && !err_q.valid && !mode_bad;
  assign use_mask = cfg_i.mask && use_crd;

  // inputs
  logic [N_IN-1:0] head_valid;
  fb_token_t [N_IN-1:0] head;
  logic [N_IN-1:0] head_pop;

  for (genvar i = 0; i < N_IN; i++) begin : gen_in
    fb_fifo #(
        .WIDTH(TOKEN_W),
        .DEPTH(i == 0 ? CRD_DEPTH : IN_FIFO_DEPTH)
    ) u_in_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i[i]),
        .in_data_i  (in_token_i[i]),
        .in_ready_o (in_ready_o[i]),
        .out_valid_o(head_valid[i]),
        .out_data_o (head[i]),
        .out_ready_i(head_pop[i]),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // packers, index fb_array_e
  logic mask_crd;
  logic mask_stop;
  logic mask_append;
  logic mask_finish;
  logic mask_advance;
  logic [WORD_W-1:0] mask_word;
  logic [DATA_W-1:0] mask_count_q;
  logic [ARRAYS-1:0] entry_valid;
  logic [ARRAYS-1:0][DATA_W-1:0] entry_data;
  logic [ARRAYS-1:0] entry_ready;
  logic [ARRAYS-1:0] at_cap;
  /* verilator lint_off UNUSEDSIGNAL */  // only the coordinate array takes whole words
  logic [ARRAYS-1:0] pair_at_cap;
  logic [ARRAYS-1:0] whole_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ARRAYS-1:0] whole_valid;
  logic [ARRAYS-1:0] drained;
  logic [ARRAYS-1:0][DATA_W-1:0] count;
  logic [ARRAYS-1:0] word_valid;
  logic [ARRAYS-1:0][WORD_W-1:0] word_data;
  logic [ARRAYS-1:0] word_pop;
  logic [ARRAYS-1:0] append;
  logic [ARRAYS-1:0][DATA_W-1:0] appended;
  logic [ARRAYS-1:0][DATA_W-1:0] cap;
  logic [ARRAYS-1:0] wide;
  fb_array_loc_t [ARRAYS-1:0] loc;
  logic close;

  assign cap[ARRAY_SEG]  = cfg_i.seg_cap;
  assign cap[ARRAY_CRD]  = cfg_i.crd_cap;
  assign cap[ARRAY_VAL]  = cfg_i.val_cap;
  assign wide[ARRAY_SEG] = 1'b1;
  assign wide[ARRAY_CRD] = 1'b1;
  assign wide[ARRAY_VAL] = cfg_i.val_wide;
  assign loc[ARRAY_SEG]  = cfg_i.seg;
  assign loc[ARRAY_CRD]  = cfg_i.crd;
  assign loc[ARRAY_VAL]  = cfg_i.val;

  for (genvar a = 0; a < ARRAYS; a++) begin : gen_pack
    fb_writer_pack #(
        .WORD_DEPTH(WORD_DEPTH)
    ) u_pack (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (flush_i),
        .wide_i       (wide[a]),
        .cap_i        (cap[a]),
        .entry_valid_i(entry_valid[a]),
        .entry_data_i (entry_data[a]),
        .entry_ready_o(entry_ready[a]),
        .at_cap_o     (at_cap[a]),
        .pair_at_cap_o(pair_at_cap[a]),
        .whole_valid_i(whole_valid[a]),
        .whole_data_i (mask_word),
        .whole_ready_o(whole_ready[a]),
        .close_i      (close),
        .drained_o    (drained[a]),
        .count_o      (count[a]),
        .word_valid_o (word_valid[a]),
        .word_data_o  (word_data[a]),
        .word_pop_i   (word_pop[a]),
        .append_i     (append[a]),
        .appended_o   (appended[a])
    );
  end

  // bitvector mask, appended as whole words of the coordinate array
  // The token kind is taken only from a valid head, because an empty FIFO shows a slot that may
  // never have been written.
  assign mask_crd  = use_mask && head_valid[IN_CRD] && head[IN_CRD].ctl == CTL_DATA;
  assign mask_stop = use_mask && head_valid[IN_CRD] && head[IN_CRD].ctl == CTL_S0;

  fb_writer_mask u_mask (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .dim_i    (cfg_i.dim),
      .crd_i    (mask_crd),
      .stop_i   (mask_stop),
      .data_i   (head[IN_CRD].data),
      .advance_i(mask_advance),
      .append_o (mask_append),
      .finish_o (mask_finish),
      .word_o   (mask_word)
  );

  // token pairing
  logic in_fiber_q;
  logic in_fiber_d;
  logic [DATA_W-1:0] last_crd_q;
  logic [DATA_W-1:0] last_crd_d;
  logic step_ready;
  logic step;
  logic pop;
  logic got_done;
  fb_stream_err_e step_err;
  logic [ARRAYS-1:0] want;

  // level without stops
  // The values follow the coordinates token for token, so only the stream that leads the
  // mode is counted.
  logic lead_input;
  logic scalar_error;

  assign lead_input = (cfg_i.mode == WRITE_DENSE) ? 1'(IN_VAL) : 1'(IN_CRD);

  fb_scalar_check u_scalar (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .element_i(pop && head[lead_input].ctl inside {CTL_DATA, CTL_EMPTY}),
      .stop_i   (pop && fb_is_stop(head[lead_input].ctl)),
      .done_i   (head_valid[lead_input] && head[lead_input].ctl == CTL_DONE),
      .error_o  (scalar_error)
  );

  always_comb begin
    fb_token_t crd;
    fb_token_t val;
    logic heads_ready;
    crd = head[IN_CRD];
    val = head[IN_VAL];
    heads_ready = (!use_crd || head_valid[IN_CRD]) && (!use_val || head_valid[IN_VAL]);
    want = '0;
    entry_data[ARRAY_SEG] = use_mask ? mask_count_q : count[ARRAY_CRD];
    entry_data[ARRAY_CRD] = crd.data;
    entry_data[ARRAY_VAL] = (val.ctl == CTL_EMPTY) ? '0 : val.data;
    step_err = SERR_NONE;
    got_done = 1'b0;
    in_fiber_d = in_fiber_q;
    last_crd_d = last_crd_q;

    if (cfg_i.mode == WRITE_DENSE) begin
      unique case (val.ctl)
        CTL_DATA, CTL_EMPTY: want[ARRAY_VAL] = 1'b1;
        CTL_DONE: got_done = 1'b1;
        CTL_RSVD: step_err = SERR_RESERVED;
        default: ;
      endcase
    end else begin
      if (crd.ctl == CTL_RSVD || (use_val && val.ctl == CTL_RSVD)) begin
        step_err = SERR_RESERVED;
      end else if (crd.ctl == CTL_EMPTY) begin
        step_err = SERR_TYPE;
      end else if (use_val && ((crd.ctl == CTL_DATA) != (val.ctl inside {CTL_DATA, CTL_EMPTY})
                  || (crd.ctl != CTL_DATA && crd.ctl != val.ctl))) begin
        step_err = SERR_STOP;
      end else begin
        unique case (crd.ctl)
          CTL_DATA: begin
            want[ARRAY_CRD] = !use_mask;
            want[ARRAY_VAL] = use_val;
            if (in_fiber_q && crd.data <= last_crd_q) begin
              step_err = SERR_ORDER;
            end
            if (use_mask && crd.data >= cfg_i.dim) begin
              step_err = SERR_REGION;
            end
            in_fiber_d = 1'b1;
            last_crd_d = crd.data;
          end
          CTL_S0: begin
            want[ARRAY_SEG] = 1'b1;
            in_fiber_d = 1'b0;
          end
          CTL_DONE: begin
            got_done = 1'b1;
            if (use_mask && in_fiber_q) begin
              step_err = SERR_STOP;
            end
          end
          default: begin
            in_fiber_d = 1'b0;
            if (use_mask && in_fiber_q) begin
              step_err = SERR_STOP;
            end
          end
        endcase
      end
    end
    if (got_done && scalar_error) begin
      step_err = SERR_STOP;
    end

    // a token that waits for mask words writes its entries with the last of them
    if (use_mask && !mask_finish) begin
      want = '0;
    end

    if (!heads_ready || state_q != STATE_RUN || !run) begin
      step_err = SERR_NONE;
      want = '0;
      got_done = 1'b0;
      in_fiber_d = in_fiber_q;
      last_crd_d = last_crd_q;
    end else if (((want & at_cap) != '0 || (mask_append && pair_at_cap[ARRAY_CRD]))
                 && step_err == SERR_NONE) begin
      step_err = SERR_OVERFLOW;
    end
  end

  // the first segment entry (0) is placed before any token
  assign step_ready = ((want & ~entry_ready) == '0) && (!mask_append || whole_ready[ARRAY_CRD]);
  assign step = run && state_q == STATE_RUN && step_err == SERR_NONE
      && (!use_crd || head_valid[IN_CRD]) && (!use_val || head_valid[IN_VAL]) && step_ready;
  assign pop = step && (!use_mask || mask_finish);
  assign head_pop[IN_CRD] = pop && use_crd;
  assign head_pop[IN_VAL] = pop && use_val;
  assign mask_advance = step && use_mask;

  always_comb begin
    whole_valid = '0;
    whole_valid[ARRAY_CRD] = mask_advance && mask_append;
  end

  always_comb begin
    entry_valid = '0;
    if (state_q == STATE_START && run && use_crd) begin
      entry_valid[ARRAY_SEG] = !at_cap[ARRAY_SEG];
    end else if (step) begin
      entry_valid = want;
    end
  end

  // coordinates of the mask level, for its segment entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_count_q <= '0;
    end else if (flush_i) begin
      mask_count_q <= '0;
    end else if (pop && mask_crd) begin
      mask_count_q <= mask_count_q + 1'b1;
    end
  end

  // level state
  logic [NUM_TILES-1:0] port_busy;
  logic [NUM_TILES-1:0][ARRAYS-1:0] word_pop_part;
  logic [NUM_TILES-1:0][ARRAYS-1:0] append_part;

  assign close = state_q == STATE_CLOSE;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      STATE_START: begin
        if (run) begin
          if (!use_crd) begin
            state_d = STATE_RUN;
          end else if (entry_valid[ARRAY_SEG] && entry_ready[ARRAY_SEG]) begin
            state_d = STATE_RUN;
          end
        end
      end
      STATE_RUN: begin
        if (pop && got_done) begin
          state_d = STATE_CLOSE;
        end
      end
      STATE_CLOSE: begin
        if ((&drained) && !(|port_busy)) begin
          state_d = STATE_DONE;
        end
      end
      default: ;
    endcase
    if (flush_i) begin
      state_d = STATE_START;
    end
  end

  always_comb begin
    err_d = err_q;
    if (!err_q.valid && cfg_i.enable) begin
      if (mode_bad) begin
        err_d = '{valid: 1'b1, code: SERR_TYPE};
      end else if (step_err != SERR_NONE) begin
        err_d = '{valid: 1'b1, code: step_err};
      end else if (state_q == STATE_START && use_crd && at_cap[ARRAY_SEG]) begin
        err_d = '{valid: 1'b1, code: SERR_OVERFLOW};
      end
    end
    if (flush_i) begin
      err_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_START;
      err_q <= '0;
      in_fiber_q <= 1'b0;
      last_crd_q <= '0;
    end else begin
      state_q <= state_d;
      err_q   <= err_d;
      if (flush_i) begin
        in_fiber_q <= 1'b0;
        last_crd_q <= '0;
      end else if (pop) begin
        in_fiber_q <= in_fiber_d;
        last_crd_q <= last_crd_d;
      end
    end
  end

  assign err_o  = err_q;
  assign done_o = state_q == STATE_DONE;

  // counts, of elements whose words are in their regions
  always_comb begin
    for (int a = 0; a < ARRAYS; a++) begin
      count_o[a].final_count = state_q == STATE_DONE;
      count_o[a].elements = appended[a];
      count_o[a].elem_bytes = (a == int'(ARRAY_VAL) && !cfg_i.val_wide) ? 3'd2 : 3'd4;
    end
  end

  // tile ports
  logic [ARRAYS-1:0][REGION_W-1:0] array_region;

  for (genvar a = 0; a < ARRAYS; a++) begin : gen_region
    assign array_region[a] = loc[a].region;
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_port
    logic [ARRAYS-1:0] ready;

    for (genvar a = 0; a < ARRAYS; a++) begin : gen_ready
      assign ready[a] = word_valid[a] && (loc[a].tile == TILE_SEL_W'(t));
    end

    fb_writer_port #(
        .ARRAYS(ARRAYS)
    ) u_port (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (flush_i),
        .ready_i   (ready),
        .wdata_i   (word_data),
        .region_i  (array_region),
        .take_o    (word_pop_part[t]),
        .tile_req_o(tile_req_o[t]),
        .tile_gnt_i(tile_gnt_i[t]),
        .append_o  (append_part[t]),
        .busy_o    (port_busy[t])
    );
  end

  always_comb begin
    word_pop = '0;
    append   = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      word_pop |= word_pop_part[t];
      append |= append_part[t];
    end
  end

  `FB_ASSERT(nothing_after_done, done_o |-> !(|entry_valid))
  `FB_ASSERT(step_when_running, step |-> state_q == STATE_RUN)
  `FB_ASSERT(final_count_exact, done_o |-> appended == count)

  // the packers' capacity flags are formed a cycle ahead, so a running job keeps its capacities
  `FB_ASSERT(cap_held_in_job, run && state_q != STATE_START |-> $stable(cap))

endmodule

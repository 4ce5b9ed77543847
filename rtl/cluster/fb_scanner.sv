module fb_scanner
  import fb_pkg::*;
  import fb_scanner_pkg::*;
#(
    parameter int unsigned SEG_BUF_DEPTH = 4,
    parameter int unsigned CRD_BUF_DEPTH = 8,
    parameter int unsigned VAL_BUF_DEPTH = 8,
    parameter int unsigned TASK_DEPTH = 4,
    parameter int unsigned EMIT_DEPTH = 4,
    localparam int unsigned N_IN = 1,
    localparam int unsigned N_OUT = 2
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            flush_i,
    input  fb_scanner_cfg_t                 cfg_i,
    input  logic            [     N_IN-1:0] in_valid_i,
    input  fb_token_t       [     N_IN-1:0] in_token_i,
    output logic            [     N_IN-1:0] in_ready_o,
    output logic            [    N_OUT-1:0] out_valid_o,
    output fb_token_t       [    N_OUT-1:0] out_token_o,
    input  logic            [    N_OUT-1:0] out_ready_i,
    output fb_unit_err_t                    err_o,
    output fb_tile_req_t    [NUM_TILES-1:0] tile_req_o,
    input  logic            [NUM_TILES-1:0] tile_gnt_i,
    input  fb_tile_rsp_t    [NUM_TILES-1:0] tile_rsp_i
);

  localparam int unsigned ARRAYS = 3;
  localparam int unsigned WORD_INDEX_W = DATA_W;

  // mode decode
  logic mode_seg;
  logic mode_dense;
  logic mode_lookup;
  logic mode_gather;
  logic mode_bv;
  logic mode_bad;
  logic val_fiber;
  logic run;
  task_kind_e data_kind;

  assign mode_seg = cfg_i.mode inside {SCAN_COMPRESSED, SCAN_CMP_VALUE};
  assign mode_dense = cfg_i.mode inside {SCAN_DENSE, SCAN_DENSE_VAL};
  assign mode_lookup = cfg_i.mode == SCAN_LOOKUP;
  assign mode_gather = cfg_i.mode == SCAN_GATHER;
  assign mode_bv = cfg_i.mode inside {SCAN_BITVECTOR, SCAN_BV_VALUE};
  assign mode_bad = !(mode_seg || mode_dense || mode_lookup || mode_gather || mode_bv);
  assign val_fiber = cfg_i.mode inside {SCAN_CMP_VALUE, SCAN_DENSE_VAL, SCAN_GATHER, SCAN_BV_VALUE};
  assign data_kind = (mode_seg || mode_bv) ? TASK_SCAN
      : ((mode_dense || mode_gather) ? TASK_RANGE : TASK_VALUE);

  fb_unit_err_t err_q;
  fb_unit_err_t err_d;
  assign run = cfg_i.enable && !err_q.valid;

  // fetchers, index fb_array_e
  logic [ARRAYS-1:0] cmd_valid;
  logic [ARRAYS-1:0][WORD_INDEX_W-1:0] cmd_first;
  logic [ARRAYS-1:0][WORD_INDEX_W-1:0] cmd_last;
  logic [ARRAYS-1:0] cmd_ready;
  logic [ARRAYS-1:0] word_valid;
  logic [ARRAYS-1:0][WORD_W-1:0] word_data;
  /* verilator lint_off UNUSEDSIGNAL */  // only the mask fetcher defers its errors
  logic [ARRAYS-1:0] word_err;
  logic [ARRAYS-1:0] stuck;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ARRAYS-1:0] word_pop;
  logic [ARRAYS-1:0] defer;
  logic [ARRAYS-1:0] close;
  logic [ARRAYS-1:0] cut;
  logic [ARRAYS-1:0][WORD_INDEX_W-1:0] cut_left;
  fb_array_loc_t [ARRAYS-1:0] loc;
  logic [ARRAYS-1:0] pop;
  logic mem_err;

  assign loc[ARRAY_SEG] = cfg_i.seg;
  assign loc[ARRAY_CRD] = cfg_i.crd;
  assign loc[ARRAY_VAL] = cfg_i.val;

  // a GATHER row is freed once its words have been read
  assign pop[ARRAY_SEG] = 1'b0;
  assign pop[ARRAY_CRD] = 1'b0;
  assign pop[ARRAY_VAL] = mode_gather;

  // mask words are judged when the emitter needs them, and a fiber can end before its last word
  assign defer = {1'b0, mode_bv, 1'b0};
  assign close[ARRAY_SEG] = 1'b0;
  assign close[ARRAY_VAL] = 1'b0;
  assign cut[ARRAY_SEG] = 1'b0;
  assign cut[ARRAY_VAL] = 1'b0;
  assign cut_left[ARRAY_SEG] = '0;
  assign cut_left[ARRAY_VAL] = '0;

  // input, decode, dense multiply and task queue
  logic           task_valid;
  queued_task_t   task_queued;
  task_t          task_head;
  logic           task_pop;
  fb_stream_err_e decode_err;

  fb_scanner_task #(
      .TASK_DEPTH  (TASK_DEPTH),
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_task (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .root_i         (cfg_i.root),
      .dim_i          (cfg_i.dim),
      .run_i          (run),
      .mode_bad_i     (mode_bad),
      .mode_lookup_i  (mode_lookup),
      .mode_gather_i  (mode_gather),
      .mode_bv_i      (mode_bv),
      .data_kind_i    (data_kind),
      .in_valid_i     (in_valid_i[0]),
      .in_token_i     (in_token_i[0]),
      .in_ready_o     (in_ready_o[0]),
      .seg_cmd_valid_o(cmd_valid[ARRAY_SEG]),
      .seg_cmd_first_o(cmd_first[ARRAY_SEG]),
      .seg_cmd_last_o (cmd_last[ARRAY_SEG]),
      .seg_cmd_ready_i(cmd_ready[ARRAY_SEG]),
      .decode_err_o   (decode_err),
      .task_valid_o   (task_valid),
      .task_o         (task_queued),
      .task_pop_i     (task_pop)
  );

  assign task_head = task_queued.work;

  // segment pair
  logic seg_held_valid_q;
  logic [WORD_INDEX_W-1:0] seg_held_addr_q;
  logic [WORD_INDEX_W-1:0] seg_held_prev_q;
  logic [WORD_W-1:0] seg_held_data_q;
  logic [INDEX_W-1:0] seg_e0;
  logic [WORD_INDEX_W-1:0] seg_w0;
  logic seg_e0_held;
  logic seg_e1_held;
  logic seg_resolve;
  logic seg_load;
  logic [DATA_W-1:0] seg_start;
  logic [DATA_W-1:0] seg_end;

  logic fiber_valid_q;
  task_kind_e fiber_kind_q;
  logic [1:0] fiber_level_q;
  logic fiber_outside_q;
  logic [DATA_W-1:0] fiber_start_q;
  logic [INDEX_W-1:0] fiber_end_q;
  logic [WORD_INDEX_W-1:0] fiber_base_q;
  logic [WORD_INDEX_W-1:0] fiber_last_word_q;
  logic fiber_accept;
  logic push_fire;
  logic seg_step;

  // An odd ref has its end entry in the next word. The held address minus
  // one is kept beside it, so no adder sits ahead of the compare.
  assign seg_e0 = {1'b0, task_head.index};
  assign seg_w0 = seg_e0[INDEX_W-1:1];
  assign seg_e0_held = seg_held_valid_q && (seg_held_addr_q == seg_w0);
  assign seg_e1_held = seg_e0[0] ? (seg_held_valid_q && (seg_held_prev_q == seg_w0)) : seg_e0_held;

  assign fiber_accept = !fiber_valid_q || push_fire;
  assign seg_step = run && task_valid && fiber_accept;

  // Both entries resolve in one cycle unless they span two words that are
  // not held yet; then the first word moves to the held register first.
  always_comb begin
    seg_resolve = 1'b0;
    seg_load = 1'b0;
    if (seg_step && task_head.kind == TASK_SCAN) begin
      if (seg_e0_held) begin
        seg_resolve = seg_e1_held || word_valid[ARRAY_SEG];
        seg_load = !seg_e1_held && word_valid[ARRAY_SEG];
      end else begin
        seg_load = word_valid[ARRAY_SEG];
        seg_resolve = word_valid[ARRAY_SEG] && !seg_e0[0];
      end
    end
  end

  assign word_pop[ARRAY_SEG] = seg_load;
  assign task_pop = seg_step && (task_head.kind != TASK_SCAN || seg_resolve);

  always_comb begin
    logic [WORD_W-1:0] e0_word;
    logic [WORD_W-1:0] e1_word;
    e0_word   = seg_e0_held ? seg_held_data_q : word_data[ARRAY_SEG];
    e1_word   = seg_e1_held ? seg_held_data_q : word_data[ARRAY_SEG];
    seg_start = seg_e0[0] ? e0_word[WORD_W-1:DATA_W] : e0_word[DATA_W-1:0];
    seg_end   = seg_e0[0] ? e1_word[DATA_W-1:0] : e1_word[WORD_W-1:DATA_W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_held_valid_q <= 1'b0;
      seg_held_addr_q <= '0;
      seg_held_prev_q <= '0;
      fiber_valid_q <= 1'b0;
      fiber_kind_q <= TASK_RANGE;
      fiber_level_q <= '0;
      fiber_outside_q <= 1'b0;
      fiber_start_q <= '0;
      fiber_end_q <= '0;
      fiber_base_q <= '0;
      fiber_last_word_q <= '0;
    end else if (flush_i) begin
      seg_held_valid_q <= 1'b0;
      seg_held_addr_q <= '0;
      fiber_valid_q <= 1'b0;
    end else begin
      if (seg_load) begin
        seg_held_valid_q <= 1'b1;
        seg_held_addr_q  <= seg_e0_held ? seg_w0 + 1'b1 : seg_w0;
        seg_held_prev_q  <= seg_e0_held ? seg_w0 : seg_w0 - 1'b1;
      end
      if (fiber_accept) begin
        fiber_valid_q <= task_pop;
      end
      if (task_pop) begin
        fiber_kind_q <= task_head.kind;
        fiber_level_q <= task_head.level;
        fiber_outside_q <= task_head.outside && (cfg_i.mode == SCAN_DENSE_VAL);
        fiber_base_q <= task_queued.base;
        fiber_last_word_q <= task_queued.range_end[WORD_INDEX_W-1:0];
        unique case (task_head.kind)
          TASK_SCAN: begin
            fiber_kind_q <= TASK_RANGE;
            fiber_start_q <= seg_start;
            fiber_end_q <= {1'b0, seg_end};
            // the mask base overflows past every tile, which only a fiber with bits reads
            fiber_outside_q <= task_head.outside && mode_bv && (seg_end > seg_start);
          end
          TASK_RANGE: begin
            fiber_start_q <= task_head.index;
            fiber_end_q   <= task_queued.range_end;
          end
          TASK_EMPTY: begin
            fiber_kind_q  <= TASK_RANGE;
            fiber_start_q <= '0;
            fiber_end_q   <= '0;
          end
          default: begin
            fiber_start_q <= task_head.index;
            fiber_end_q   <= {1'b0, task_head.index} + 1'b1;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_load) begin
      seg_held_data_q <= word_data[ARRAY_SEG];
    end
  end

  // descriptor push, with the coordinate and value word ranges
  logic fiber_nonempty;
  logic [DATA_W-1:0] fiber_count;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 selects within a word
  logic [INDEX_W-1:0] fiber_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic need_crd;
  logic need_val;
  logic emit_in_ready;
  desc_t push_desc;
  logic outside_err;

  assign fiber_nonempty = fiber_end_q > {1'b0, fiber_start_q};
  assign fiber_count = DATA_W'(fiber_end_q - {1'b0, fiber_start_q});
  assign fiber_last = fiber_end_q - 1'b1;
  assign need_crd = fiber_kind_q == TASK_RANGE && fiber_nonempty && (mode_seg || mode_bv);
  assign need_val = (fiber_kind_q == TASK_RANGE && fiber_nonempty && val_fiber)
      || fiber_kind_q == TASK_VALUE;
  assign outside_err = fiber_valid_q && fiber_outside_q && run;
  assign push_fire = fiber_valid_q && run && !fiber_outside_q && emit_in_ready
      && (!need_crd || cmd_ready[ARRAY_CRD]) && (!need_val || cmd_ready[ARRAY_VAL]);

  always_comb begin
    push_desc.kind  = fiber_kind_q;
    push_desc.level = fiber_level_q;
    push_desc.start = fiber_start_q;
    push_desc.count = fiber_nonempty ? fiber_count : '0;
  end

  assign cmd_valid[ARRAY_CRD] = push_fire && need_crd;
  assign cmd_first[ARRAY_CRD] = mode_bv ? fiber_base_q : {1'b0, fiber_start_q[DATA_W-1:1]};
  assign cmd_last[ARRAY_CRD] = mode_bv ? fiber_last_word_q : fiber_last[INDEX_W-1:1];
  assign cmd_valid[ARRAY_VAL] = push_fire && need_val;
  assign cmd_first[ARRAY_VAL] = cfg_i.val_wide ? {1'b0, fiber_start_q[DATA_W-1:1]}
      : {2'b00, fiber_start_q[DATA_W-1:2]};
  assign cmd_last[ARRAY_VAL] = cfg_i.val_wide ? fiber_last[INDEX_W-1:1]
      : {1'b0, fiber_last[INDEX_W-1:2]};

  logic  emit_valid;
  desc_t emit_head;
  logic  emit_pop;

  fb_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(EMIT_DEPTH)
  ) u_emit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (push_fire),
      .in_data_i  (push_desc),
      .in_ready_o (emit_in_ready),
      .out_valid_o(emit_valid),
      .out_data_o (emit_head),
      .out_ready_i(emit_pop),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fb_scanner_mem #(
      .ARRAYS       (ARRAYS),
      .WORD_INDEX_W (WORD_INDEX_W),
      .SEG_BUF_DEPTH(SEG_BUF_DEPTH),
      .CRD_BUF_DEPTH(CRD_BUF_DEPTH),
      .VAL_BUF_DEPTH(VAL_BUF_DEPTH)
  ) u_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .loc_i       (loc),
      .pop_i       (pop),
      .defer_i     (defer),
      .close_i     (close),
      .cut_i       (cut),
      .cut_left_i  (cut_left),
      .cmd_valid_i (cmd_valid),
      .cmd_first_i (cmd_first),
      .cmd_last_i  (cmd_last),
      .cmd_ready_o (cmd_ready),
      .word_valid_o(word_valid),
      .word_data_o (word_data),
      .word_err_o  (word_err),
      .word_pop_i  (word_pop),
      .stuck_o     (stuck),
      .err_o       (mem_err),
      .tile_req_o  (tile_req_o),
      .tile_gnt_i  (tile_gnt_i),
      .tile_rsp_i  (tile_rsp_i)
  );

  // emitter
  logic [N_OUT-1:0] out_en;
  logic [N_OUT-1:0] skid_ready;
  logic [N_OUT-1:0] skid_push;
  fb_token_t [N_OUT-1:0] emit_token;
  logic bv_err;

  // out0 carries nothing in lookup mode
  assign out_en[0] = cfg_i.out0_en && !mode_lookup;
  assign out_en[1] = cfg_i.out1_en;

  fb_scanner_emit #(
      .WORD_INDEX_W(WORD_INDEX_W),
      .N_OUT       (N_OUT)
  ) u_emit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .run_i           (run),
      .mode_seg_i      (mode_seg),
      .mode_gather_i   (mode_gather),
      .mode_bv_i       (mode_bv),
      .val_fiber_i     (val_fiber),
      .val_wide_i      (cfg_i.val_wide),
      .out_en_i        (out_en),
      .dim_i           (cfg_i.dim),
      .desc_valid_i    (emit_valid),
      .desc_i          (emit_head),
      .desc_pop_o      (emit_pop),
      .crd_word_valid_i(word_valid[ARRAY_CRD]),
      .crd_word_data_i (word_data[ARRAY_CRD]),
      .crd_word_err_i  (word_err[ARRAY_CRD]),
      .crd_stuck_i     (stuck[ARRAY_CRD]),
      .crd_word_pop_o  (word_pop[ARRAY_CRD]),
      .val_word_valid_i(word_valid[ARRAY_VAL]),
      .val_word_data_i (word_data[ARRAY_VAL]),
      .val_word_pop_o  (word_pop[ARRAY_VAL]),
      .crd_close_o     (close[ARRAY_CRD]),
      .crd_cut_o       (cut[ARRAY_CRD]),
      .crd_cut_left_o  (cut_left[ARRAY_CRD]),
      .bv_err_o        (bv_err),
      .token_ready_i   (skid_ready),
      .token_push_o    (skid_push),
      .token_o         (emit_token)
  );

  // output registers
  fb_scanner_out #(
      .N_OUT(N_OUT)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .crd_stream_i(!mode_lookup),
      .push_i      (skid_push),
      .token_i     (emit_token),
      .ready_o     (skid_ready),
      .out_valid_o (out_valid_o),
      .out_token_o (out_token_o),
      .out_ready_i (out_ready_i)
  );

  // errors, the first one is kept
  always_comb begin
    err_d = err_q;
    if (!err_q.valid && cfg_i.enable) begin
      if (mode_bad) begin
        err_d = '{valid: 1'b1, code: SERR_TYPE};
      end else if (decode_err != SERR_NONE) begin
        err_d = '{valid: 1'b1, code: decode_err};
      end else if (mem_err || outside_err || bv_err) begin
        err_d = '{valid: 1'b1, code: SERR_REGION};
      end
    end
    if (flush_i) begin
      err_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

endmodule

`include "fb_assert.svh"

module fb_scanner_emit
  import fb_pkg::*;
  import fb_scanner_pkg::*;
#(
    parameter int unsigned WORD_INDEX_W = DATA_W,
    parameter int unsigned N_OUT = 2
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         flush_i,
    input  logic                         run_i,
    input  logic                         mode_seg_i,
    input  logic                         mode_gather_i,
    input  logic                         mode_bv_i,
    input  logic                         val_fiber_i,
    input  logic                         val_wide_i,
    input  logic      [       N_OUT-1:0] out_en_i,
    input  logic      [      DATA_W-1:0] dim_i,
    input  logic                         desc_valid_i,
    input  desc_t                        desc_i,
    output logic                         desc_pop_o,
    input  logic                         crd_word_valid_i,
    input  logic      [      WORD_W-1:0] crd_word_data_i,
    input  logic                         crd_word_err_i,
    input  logic                         crd_stuck_i,
    output logic                         crd_word_pop_o,
    input  logic                         val_word_valid_i,
    input  logic      [      WORD_W-1:0] val_word_data_i,
    output logic                         val_word_pop_o,
    output logic                         crd_close_o,
    output logic                         crd_cut_o,
    output logic      [WORD_INDEX_W-1:0] crd_cut_left_o,
    output logic                         bv_err_o,
    input  logic      [       N_OUT-1:0] token_ready_i,
    output logic      [       N_OUT-1:0] token_push_o,
    output fb_token_t [       N_OUT-1:0] token_o
);

  localparam int unsigned HALF_W = DATA_W / 2;

  // current descriptor
  logic cur_valid_q;
  task_kind_e cur_kind_q;
  logic [1:0] cur_level_q;
  logic [DATA_W-1:0] pos_q;
  logic [DATA_W-1:0] idx_q;
  logic [DATA_W-1:0] left_q;
  logic emit_done_q;

  logic crd_held_valid_q;
  logic [WORD_INDEX_W-1:0] crd_held_addr_q;
  logic [WORD_W-1:0] crd_held_data_q;
  logic val_held_valid_q;
  logic [WORD_INDEX_W-1:0] val_held_addr_q;
  logic [WORD_W-1:0] val_held_data_q;

  logic out_room;
  logic data_phase;
  logic crd_need;
  logic val_need;
  logic [WORD_INDEX_W-1:0] crd_word;
  logic [WORD_INDEX_W-1:0] val_word;
  logic crd_hit;
  logic val_hit;
  logic crd_ok;
  logic val_ok;
  logic bv_need;
  logic bv_ok;
  logic bv_bit_valid;
  logic bv_pop;
  logic [DATA_W-1:0] bv_crd;
  logic fire;
  logic finish;
  logic cur_load;
  logic [WORD_W-1:0] crd_line;
  logic [WORD_W-1:0] val_line;
  logic [DATA_W-1:0] crd_value;
  logic [DATA_W-1:0] val_value;

  assign out_room = (!out_en_i[0] || token_ready_i[0]) && (!out_en_i[1] || token_ready_i[1]);

  assign data_phase = cur_kind_q == TASK_RANGE && left_q != '0;
  assign crd_need = data_phase && mode_seg_i;
  assign val_need = (data_phase && val_fiber_i) || cur_kind_q == TASK_VALUE;
  assign crd_word = {1'b0, pos_q[DATA_W-1:1]};
  assign val_word = val_wide_i ? {1'b0, pos_q[DATA_W-1:1]} : {2'b00, pos_q[DATA_W-1:2]};
  assign crd_hit = crd_held_valid_q && (crd_held_addr_q == crd_word);
  assign val_hit = val_held_valid_q && (val_held_addr_q == val_word);
  assign crd_ok = !crd_need || crd_hit || crd_word_valid_i;
  assign val_ok = !val_need || val_hit || val_word_valid_i;
  assign bv_need = cur_valid_q && data_phase && mode_bv_i;
  assign bv_ok = !bv_need || bv_bit_valid;

  assign fire = cur_valid_q && run_i && out_room && crd_ok && val_ok && bv_ok;
  assign finish = fire && !data_phase;
  assign cur_load = run_i && (!cur_valid_q || finish);
  assign desc_pop_o = cur_load && desc_valid_i;

  assign crd_word_pop_o = (fire && crd_need && !crd_hit) || bv_pop;
  assign val_word_pop_o = fire && val_need && !val_hit;

  assign crd_line = crd_hit ? crd_held_data_q : crd_word_data_i;
  assign val_line = val_hit ? val_held_data_q : val_word_data_i;
  assign crd_value = pos_q[0] ? crd_line[WORD_W-1:DATA_W] : crd_line[DATA_W-1:0];

  always_comb begin
    val_value = '0;
    if (val_wide_i) begin
      val_value = pos_q[0] ? val_line[WORD_W-1:DATA_W] : val_line[DATA_W-1:0];
    end else begin
      unique case (pos_q[1:0])
        2'd0: val_value[HALF_W-1:0] = val_line[HALF_W-1:0];
        2'd1: val_value[HALF_W-1:0] = val_line[2*HALF_W-1:HALF_W];
        2'd2: val_value[HALF_W-1:0] = val_line[3*HALF_W-1:2*HALF_W];
        default: val_value[HALF_W-1:0] = val_line[4*HALF_W-1:3*HALF_W];
      endcase
    end
  end

  // tokens of the current descriptor
  always_comb begin
    token_o[0].ctl = CTL_DATA;
    token_o[0].data = mode_seg_i ? crd_value : (mode_bv_i ? bv_crd : idx_q);
    token_o[1].ctl = CTL_DATA;
    token_o[1].data = val_fiber_i ? val_value : pos_q;
    token_push_o = {N_OUT{fire}} & out_en_i;
    unique case (cur_kind_q)
      TASK_RANGE: begin
        if (!data_phase) begin
          token_o[0] = '{ctl: CTL_S0, data: '0};
          token_o[1] = '{ctl: CTL_S0, data: '0};
        end
      end
      TASK_STOP: begin
        token_o[0] = '{ctl: fb_stop(cur_level_q), data: '0};
        token_o[1] = '{ctl: fb_stop(cur_level_q), data: '0};
      end
      TASK_DONE: begin
        token_o[0] = '{ctl: CTL_DONE, data: '0};
        token_o[1] = '{ctl: CTL_DONE, data: '0};
      end
      TASK_VALUE: token_o[1].data = val_value;
      default: token_o[1].data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_kind_q <= TASK_RANGE;
      cur_level_q <= '0;
      pos_q <= '0;
      idx_q <= '0;
      left_q <= '0;
      emit_done_q <= 1'b0;
      crd_held_valid_q <= 1'b0;
      crd_held_addr_q <= '0;
      val_held_valid_q <= 1'b0;
      val_held_addr_q <= '0;
    end else if (flush_i) begin
      cur_valid_q <= 1'b0;
      emit_done_q <= 1'b0;
      crd_held_valid_q <= 1'b0;
      val_held_valid_q <= 1'b0;
    end else begin
      if (cur_load) begin
        cur_valid_q <= desc_valid_i;
        cur_kind_q <= desc_i.kind;
        cur_level_q <= desc_i.level;
        pos_q <= desc_i.start;
        idx_q <= '0;
        left_q <= desc_i.count;
      end else if (fire && data_phase) begin
        pos_q  <= pos_q + 1'b1;
        idx_q  <= idx_q + 1'b1;
        left_q <= left_q - 1'b1;
      end
      if (finish && cur_kind_q == TASK_DONE) begin
        emit_done_q <= 1'b1;
      end
      if (crd_word_pop_o) begin
        crd_held_valid_q <= 1'b1;
        crd_held_addr_q  <= crd_word;
      end
      if (val_word_pop_o) begin
        val_held_valid_q <= 1'b1;
        val_held_addr_q  <= val_word;
      end
      // rows share word offsets, so a new row never hits the held word
      if (cur_load && mode_gather_i) begin
        val_held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (crd_word_pop_o) begin
      crd_held_data_q <= crd_word_data_i;
    end
    if (val_word_pop_o) begin
      val_held_data_q <= val_word_data_i;
    end
  end

  // mask words
  fb_scanner_bv #(
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_bv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .enable_i    (run_i && mode_bv_i),
      .dim_i       (dim_i),
      .word_valid_i(crd_word_valid_i),
      .word_data_i (crd_word_data_i),
      .word_err_i  (crd_word_err_i),
      .word_pop_o  (bv_pop),
      .stuck_i     (crd_stuck_i),
      .need_i      (bv_need && run_i),
      .last_i      (left_q == DATA_W'(1)),
      .take_i      (fire && bv_need),
      .bit_valid_o (bv_bit_valid),
      .crd_o       (bv_crd),
      .close_o     (crd_close_o),
      .cut_o       (crd_cut_o),
      .cut_left_o  (crd_cut_left_o),
      .err_o       (bv_err_o)
  );

  // assertions
  `FB_ASSERT(emit_after_done, !(cur_valid_q && emit_done_q))
  `FB_ASSERT(gather_load_no_pop, cur_load && mode_gather_i |-> !val_word_pop_o)
  `FB_ASSERT(bv_no_crd_hold, mode_bv_i |-> !crd_need)

`ifdef FB_ASSERTIONS_ON
  // a bitvector fiber that reaches its S0 carried exactly its pair's count
  logic [DATA_W-1:0] bv_count_q;
  logic [DATA_W-1:0] bv_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bv_count_q <= '0;
      bv_taken_q <= '0;
    end else if (cur_load) begin
      bv_count_q <= desc_i.count;
      bv_taken_q <= '0;
    end else if (fire && bv_need) begin
      bv_taken_q <= bv_taken_q + 1'b1;
    end
  end

  `FB_ASSERT(bv_count_exact,
             finish && mode_bv_i && cur_kind_q == TASK_RANGE |-> bv_taken_q == bv_count_q)
`endif

endmodule

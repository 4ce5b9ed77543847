`include "fb_assert.svh"

module fb_merge_dense
  import fb_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH   = 4,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned SLOT_W      = MERGE_COLUMN_W + 1
) (
    input  logic                                                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                flush_i,
    input  logic                                                active_i,
    input  logic                                                int_i,
    input  logic           [            10:0]                   columns_i,
    input  logic                                                in_valid_i,
    input  fb_merge_in_t                                        in_i,
    output logic                                                take_o,
    output fb_unit_err_t                                        err_o,
    output logic           [             1:0]                   read_en_o,
    output logic           [             1:0][MERGE_ADDR_W-1:0] read_addr_o,
    input  logic           [             1:0][      WORD_W-1:0] read_data_i,
    output logic           [             1:0]                   write_en_o,
    output logic           [MERGE_ADDR_W-1:0]                   write_addr_o,
    output logic           [      WORD_W-1:0]                   write_data_o,
    output logic                                                out_valid_o,
    output fb_token_pair_t                                      out_pair_o,
    input  logic                                                out_ready_i,
    input  logic           [ OUT_COUNT_W-1:0]                   out_count_i
);

  localparam int unsigned STAGES = 5;

  // one update in flight, for column c in word c[9:1] of its bank, half c[0]
  typedef struct packed {
    logic                      valid;
    logic                      bank;
    logic [MERGE_COLUMN_W-1:0] col;
    logic [DATA_W-1:0]         val;
    logic                      first;
    logic [DATA_W-1:0]         old;
    logic [DATA_W-1:0]         other;
    logic                      late;
    logic                      late_other;
    logic [DATA_W-1:0]         int_sum;
  } update_t;

  // groups
  logic                                                fiber_open_q;
  logic                                                group_open_q;
  logic    [        DATA_W-1:0]                        last_crd_q;
  logic                                                acc_bank_q;
  logic    [               1:0]                        full_q;
  logic                                                bank_free;
  logic                                                idle;

  // leaving row
  logic                                                emit_bank_q;
  logic    [        SLOT_W-1:0]                        emit_slot_q;
  logic                                                emit_stop;
  logic                                                emit_room;
  logic    [        STAGES-1:0]                        emit_hit;
  logic                                                issue;
  logic                                                issue_read;
  logic                                                pending_q;
  logic                                                pending_stop_q;
  logic                                                pending_bank_q;
  logic    [MERGE_COLUMN_W-1:0]                        pending_col_q;
  logic                                                pending_flag_q;
  logic    [        DATA_W-1:0]                        pending_word_half;
  logic    [        DATA_W-1:0]                        pending_val;

  logic    [               1:0][MERGE_COLUMNS_MAX-1:0] flag_q;

  // update pipeline
  update_t                                             take_q;
  update_t                                             read_q;
  update_t                                             add_q;
  update_t                                             align_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the operand fields are spent before the last stage
  update_t                                             sum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  update_t [        STAGES-1:0]                        stage;
  logic                                                written_q;
  logic                                                written_bank_q;
  logic    [  MERGE_ADDR_W-1:0]                        written_addr_q;
  logic    [        WORD_W-1:0]                        written_data_q;

  logic    [        WORD_W-1:0]                        read_word;
  logic    [        WORD_W-1:0]                        sum_word;
  logic    [        DATA_W-1:0]                        result;
  logic    [        DATA_W-1:0]                        operand;
  logic    [        DATA_W-1:0]                        align_other;
  logic                                                read_from_sum;
  logic                                                read_from_written;
  logic                                                read_near;
  logic                                                sum_same_word;
  logic                                                fp_valid;
  logic                                                fp_valid_out;
  logic    [        DATA_W-1:0]                        fp_sum;

  logic                                                update;
  logic                                                stop_push;

  function automatic logic [DATA_W-1:0] half_of(logic [WORD_W-1:0] word, logic odd);
    return odd ? word[WORD_W-1:DATA_W] : word[DATA_W-1:0];
  endfunction

  assign bank_free = !full_q[acc_bank_q];
  assign idle = full_q == '0 && !pending_q;

  // input rules
  always_comb begin
    take_o = 1'b0;
    update = 1'b0;
    stop_push = 1'b0;
    err_o = '0;
    if (active_i && in_valid_i) begin
      unique case (in_i.kind)
        MERGE_IN_ELEM: begin
          if (bank_free) begin
            if (fiber_open_q && in_i.crd <= last_crd_q) begin
              err_o = '{valid: 1'b1, code: SERR_ORDER};
            end else if (in_i.crd >= DATA_W'(columns_i)) begin
              err_o = '{valid: 1'b1, code: SERR_REGION};
            end else begin
              update = 1'b1;
              take_o = 1'b1;
            end
          end
        end
        MERGE_IN_STOP: begin
          if (in_i.level == 2'd0) begin
            take_o = bank_free;
          end else if (in_i.level == 2'd1) begin
            if (fiber_open_q) begin
              err_o = '{valid: 1'b1, code: SERR_STOP};
            end else begin
              take_o = bank_free;
            end
          end else if (group_open_q) begin
            err_o = '{valid: 1'b1, code: SERR_STOP};
          end else begin
            stop_push = idle && out_ready_i;
            take_o = stop_push;
          end
        end
        default: begin
          if (group_open_q) begin
            err_o = '{valid: 1'b1, code: SERR_STOP};
          end else begin
            stop_push = idle && out_ready_i;
            take_o = stop_push;
          end
        end
      endcase
    end
  end

  // groups take the banks in turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fiber_open_q <= 1'b0;
      group_open_q <= 1'b0;
      last_crd_q   <= '0;
      acc_bank_q   <= 1'b0;
    end else if (flush_i) begin
      fiber_open_q <= 1'b0;
      group_open_q <= 1'b0;
      last_crd_q   <= '0;
      acc_bank_q   <= 1'b0;
    end else if (take_o && in_i.kind == MERGE_IN_ELEM) begin
      fiber_open_q <= 1'b1;
      group_open_q <= 1'b1;
      last_crd_q   <= in_i.crd;
    end else if (take_o && in_i.kind == MERGE_IN_STOP && in_i.level == 2'd0) begin
      fiber_open_q <= 1'b0;
      group_open_q <= 1'b1;
    end else if (take_o && in_i.kind == MERGE_IN_STOP && in_i.level == 2'd1) begin
      group_open_q <= 1'b0;
      acc_bank_q   <= !acc_bank_q;
    end
  end

  // leaving row: one slot per column, then one for its S0
  assign stage = {sum_q, align_q, add_q, read_q, take_q};
  assign emit_stop = emit_slot_q == SLOT_W'(columns_i);

  // a word still being updated by the closing group is not read yet
  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      emit_hit[s] = stage[s].valid && stage[s].bank == emit_bank_q &&
          stage[s].col[MERGE_COLUMN_W-1:1] == emit_slot_q[MERGE_COLUMN_W-1:1];
    end
  end

  assign emit_room = OUT_COUNT_W'(out_count_i + OUT_COUNT_W'(pending_q)) < OUT_COUNT_W'(OUT_DEPTH);
  assign issue = active_i && full_q[emit_bank_q] && emit_room && (emit_stop || emit_hit == '0);
  assign issue_read = issue && !emit_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      emit_bank_q <= 1'b0;
      emit_slot_q <= '0;
      pending_q <= 1'b0;
      pending_stop_q <= 1'b0;
      pending_bank_q <= 1'b0;
      pending_col_q <= '0;
      pending_flag_q <= 1'b0;
    end else if (flush_i) begin
      full_q <= '0;
      emit_bank_q <= 1'b0;
      emit_slot_q <= '0;
      pending_q <= 1'b0;
      pending_stop_q <= 1'b0;
      pending_bank_q <= 1'b0;
      pending_col_q <= '0;
      pending_flag_q <= 1'b0;
    end else begin
      pending_q <= issue;
      if (issue) begin
        pending_stop_q <= emit_stop;
        pending_bank_q <= emit_bank_q;
        pending_col_q  <= emit_slot_q[MERGE_COLUMN_W-1:0];
        pending_flag_q <= flag_q[emit_bank_q][emit_slot_q[MERGE_COLUMN_W-1:0]];
      end

      if (take_o && in_i.kind == MERGE_IN_STOP && in_i.level == 2'd1) begin
        full_q[acc_bank_q] <= 1'b1;
      end

      if (issue && emit_stop) begin
        full_q[emit_bank_q] <= 1'b0;
        emit_bank_q <= !emit_bank_q;
        emit_slot_q <= '0;
      end else if (issue) begin
        emit_slot_q <= emit_slot_q + 1'b1;
      end
    end
  end

  // column flags, set by the first update and cleared as the row leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else if (flush_i) begin
      flag_q <= '0;
    end else begin
      if (take_q.valid) begin
        flag_q[take_q.bank][take_q.col] <= 1'b1;
      end
      if (issue_read) begin
        flag_q[emit_bank_q][emit_slot_q[MERGE_COLUMN_W-1:0]] <= 1'b0;
      end
    end
  end

  // update pipeline: take, read, select, add, add, write
  // the bank misses writes of the last four updates, so the word is patched at each stage from
  // the update in the write stage and, at the read, from the word written the cycle before
  assign sum_word = sum_q.col[0] ? {result, sum_q.other} : {sum_q.other, result};

  assign read_from_sum = sum_q.valid && read_q.valid && sum_q.bank == read_q.bank
      && sum_q.col[MERGE_COLUMN_W-1:1] == read_q.col[MERGE_COLUMN_W-1:1];
  assign read_from_written = written_q && written_bank_q == read_q.bank
      && written_addr_q == read_q.col[MERGE_COLUMN_W-1:1];
  assign read_near = align_q.valid && read_q.valid && align_q.bank == read_q.bank
      && align_q.col[MERGE_COLUMN_W-1:1] == read_q.col[MERGE_COLUMN_W-1:1];

  always_comb begin
    read_word = read_data_i[read_q.bank];
    if (read_from_sum) begin
      read_word = sum_word;
    end else if (read_from_written) begin
      read_word = written_data_q;
    end
  end

  assign operand  = add_q.late ? result : add_q.old;
  assign fp_valid = add_q.valid && !add_q.first && !int_i;

  always_comb begin
    align_other = add_q.other;
    if (add_q.late) begin
      align_other = sum_q.other;
    end else if (add_q.late_other) begin
      align_other = result;
    end
  end

  // an update one behind can only be the other column of the word
  assign sum_same_word = sum_q.valid && align_q.valid && sum_q.bank == align_q.bank
      && sum_q.col[MERGE_COLUMN_W-1:1] == align_q.col[MERGE_COLUMN_W-1:1];

  fb_fp32_add u_add (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fp_valid),
      .a_i    (operand),
      .b_i    (add_q.val),
      .valid_o(fp_valid_out),
      .sum_o  (fp_sum)
  );

  always_comb begin
    result = sum_q.val;
    if (!sum_q.first) begin
      result = int_i ? sum_q.int_sum : fp_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
      read_q <= '0;
      add_q <= '0;
      align_q <= '0;
      sum_q <= '0;
      written_q <= 1'b0;
      written_bank_q <= 1'b0;
      written_addr_q <= '0;
      written_data_q <= '0;
    end else if (flush_i) begin
      take_q <= '0;
      read_q <= '0;
      add_q <= '0;
      align_q <= '0;
      sum_q <= '0;
      written_q <= 1'b0;
      written_bank_q <= 1'b0;
      written_addr_q <= '0;
      written_data_q <= '0;
    end else begin
      take_q <= '0;
      take_q.valid <= update;
      take_q.bank <= acc_bank_q;
      take_q.col <= in_i.crd[MERGE_COLUMN_W-1:0];
      take_q.val <= in_i.val;

      read_q <= take_q;
      read_q.first <= !flag_q[take_q.bank][take_q.col];

      add_q <= read_q;
      add_q.old <= half_of(read_word, read_q.col[0]);
      add_q.other <= half_of(read_word, !read_q.col[0]);
      add_q.late <= read_near && align_q.col[0] == read_q.col[0];
      add_q.late_other <= read_near && align_q.col[0] != read_q.col[0];

      align_q <= add_q;
      align_q.other <= align_other;
      align_q.int_sum <= operand + add_q.val;

      sum_q <= align_q;
      if (sum_same_word) begin
        sum_q.other <= result;
      end

      written_q <= sum_q.valid;
      written_bank_q <= sum_q.bank;
      written_addr_q <= sum_q.col[MERGE_COLUMN_W-1:1];
      written_data_q <= sum_word;
    end
  end

  // bank ports; addresses come from flops, and only the row's read enable waits for the issue
  always_comb begin
    read_en_o = '0;
    for (int b = 0; b < 2; b++) begin
      read_addr_o[b] = emit_slot_q[MERGE_COLUMN_W-1:1];
      if (take_q.valid && take_q.bank == 1'(b)) begin
        read_addr_o[b] = take_q.col[MERGE_COLUMN_W-1:1];
      end
    end
    if (take_q.valid) begin
      read_en_o[take_q.bank] = 1'b1;
    end
    if (issue_read) begin
      read_en_o[emit_bank_q] = 1'b1;
    end
    write_en_o = '0;
    write_en_o[sum_q.bank] = sum_q.valid;
    write_addr_o = sum_q.col[MERGE_COLUMN_W-1:1];
    write_data_o = sum_word;
  end

  // output pairs: the row and its S0, or a higher stop or done
  assign pending_word_half = half_of(read_data_i[pending_bank_q], pending_col_q[0]);
  assign pending_val = pending_flag_q ? pending_word_half : '0;

  always_comb begin
    out_valid_o = 1'b0;
    out_pair_o  = '0;
    if (pending_q && pending_stop_q) begin
      out_valid_o = 1'b1;
      out_pair_o.crd = '{ctl: CTL_S0, data: '0};
      out_pair_o.val = '{ctl: CTL_S0, data: '0};
    end else if (pending_q) begin
      out_valid_o = 1'b1;
      out_pair_o.crd = '{ctl: CTL_DATA, data: DATA_W'(pending_col_q)};
      out_pair_o.val = '{ctl: CTL_DATA, data: pending_val};
    end else if (stop_push) begin
      out_valid_o = 1'b1;
      if (in_i.kind == MERGE_IN_DONE) begin
        out_pair_o.crd = '{ctl: CTL_DONE, data: '0};
        out_pair_o.val = '{ctl: CTL_DONE, data: '0};
      end else begin
        out_pair_o.crd = '{ctl: fb_stop(in_i.level - 2'd1), data: '0};
        out_pair_o.val = '{ctl: fb_stop(in_i.level - 2'd1), data: '0};
      end
    end
  end

  // assertions
  `FB_ASSERT(emit_has_room, pending_q |-> out_ready_i)
  `FB_ASSERT(push_alone, pending_q |-> !stop_push)
  `FB_ASSERT(fp_in_step, sum_q.valid && !sum_q.first && !int_i |-> fp_valid_out)
  `FB_ASSERT(update_in_free_bank, update |-> !full_q[acc_bank_q])
  `FB_ASSERT(row_port_free, issue_read && take_q.valid |-> take_q.bank != emit_bank_q)
  `FB_ASSERT(emit_after_close, issue |-> full_q[emit_bank_q])
  `FB_ASSERT(row_word_settled, issue_read |-> emit_hit == '0)
  `FB_ASSERT(both_full_order, full_q == 2'b11 |-> acc_bank_q == emit_bank_q)
  // the order check and the fiber's S0 keep two updates of one column two cycles apart
  `FB_ASSERT(
      no_adjacent_column,
      take_q.valid && read_q.valid && take_q.bank == read_q.bank |-> take_q.col != read_q.col)
  `FB_ASSERT(next_is_other_half, sum_same_word |-> sum_q.col[0] != align_q.col[0])
  `FB_ASSERT(slot_in_row, !flush_i && full_q[emit_bank_q] |-> emit_slot_q <= SLOT_W'(columns_i))
  `FB_ASSERT(columns_legal, active_i |-> columns_i != '0 && columns_i <= 11'(MERGE_COLUMNS_MAX))

endmodule

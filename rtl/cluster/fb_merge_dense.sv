`include "fb_assert.svh"

module fb_merge_dense
  import fb_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH   = 4,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic                                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                          flush_i,
    input  logic                                          active_i,
    input  logic                                          int_i,
    input  logic           [            10:0]             columns_i,
    input  logic                                          in_valid_i,
    input  fb_merge_in_t                                  in_i,
    output logic                                          take_o,
    output fb_unit_err_t                                  err_o,
    output logic           [             1:0]             read_en_o,
    output logic           [MERGE_ADDR_W-1:0]             read_addr_o,
    input  logic           [             1:0][WORD_W-1:0] read_data_i,
    output logic           [             1:0]             write_en_o,
    output logic           [MERGE_ADDR_W-1:0]             write_addr_o,
    output logic           [      WORD_W-1:0]             write_data_o,
    output logic                                          out_valid_o,
    output fb_token_pair_t                                out_pair_o,
    input  logic                                          out_ready_i,
    input  logic           [ OUT_COUNT_W-1:0]             out_count_i
);

  typedef enum logic [1:0] {
    DENSE_RUN,
    DENSE_DRAIN,
    DENSE_EMIT,
    DENSE_CLOSE
  } fb_merge_dense_e;

  // one update in flight, for column c in bank c[0] at word c[9:1]
  typedef struct packed {
    logic                      valid;
    logic [MERGE_COLUMN_W-1:0] col;
    logic [DATA_W-1:0]         val;
    logic                      first;
    logic [DATA_W-1:0]         old;
    logic                      late;
    logic [DATA_W-1:0]         int_sum;
  } update_t;

  fb_merge_dense_e                         state_q;
  logic                                    fiber_open_q;
  logic                                    group_open_q;
  logic            [           DATA_W-1:0] last_crd_q;
  logic            [MERGE_COLUMNS_MAX-1:0] flag_q;
  logic            [   MERGE_COLUMN_W-1:0] emit_col_q;
  logic            [   MERGE_COLUMN_W-1:0] last_col;

  update_t                                 take_q;
  update_t                                 read_q;
  update_t                                 add_q;
  update_t                                 align_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the operand fields are spent before the last stage
  update_t                                 sum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    written_q;
  logic            [   MERGE_COLUMN_W-1:0] written_col_q;
  logic            [           DATA_W-1:0] written_val_q;

  logic            [           DATA_W-1:0] result;
  logic            [           DATA_W-1:0] old;
  logic            [           DATA_W-1:0] operand;
  logic                                    fp_valid;
  logic                                    fp_valid_out;
  logic            [           DATA_W-1:0] fp_sum;
  logic                                    pipe_busy;

  logic                                    update;
  logic                                    stop_push;
  logic                                    issue;
  logic                                    close;
  logic                                    pending_q;
  logic            [   MERGE_COLUMN_W-1:0] pending_col_q;
  logic                                    pending_flag_q;
  logic            [           DATA_W-1:0] pending_val;

  assign last_col  = MERGE_COLUMN_W'(columns_i - 1'b1);
  assign pipe_busy = take_q.valid || read_q.valid || add_q.valid || align_q.valid || sum_q.valid;

  // input rules
  always_comb begin
    take_o = 1'b0;
    update = 1'b0;
    stop_push = 1'b0;
    err_o = '0;
    if (active_i && in_valid_i && state_q == DENSE_RUN) begin
      unique case (in_i.kind)
        MERGE_IN_ELEM: begin
          if (fiber_open_q && in_i.crd <= last_crd_q) begin
            err_o = '{valid: 1'b1, code: SERR_ORDER};
          end else if (in_i.crd >= DATA_W'(columns_i)) begin
            err_o = '{valid: 1'b1, code: SERR_REGION};
          end else begin
            update = 1'b1;
            take_o = 1'b1;
          end
        end
        MERGE_IN_STOP: begin
          if (in_i.level == 2'd0) begin
            take_o = 1'b1;
          end else if (in_i.level == 2'd1) begin
            if (fiber_open_q) begin
              err_o = '{valid: 1'b1, code: SERR_STOP};
            end else begin
              take_o = 1'b1;
            end
          end else if (group_open_q) begin
            err_o = '{valid: 1'b1, code: SERR_STOP};
          end else begin
            stop_push = out_ready_i;
            take_o = stop_push;
          end
        end
        default: begin
          if (group_open_q) begin
            err_o = '{valid: 1'b1, code: SERR_STOP};
          end else begin
            stop_push = out_ready_i;
            take_o = stop_push;
          end
        end
      endcase
    end
  end

  // a column is read only when the output has room for it
  assign issue = active_i && state_q == DENSE_EMIT
      && OUT_COUNT_W'(out_count_i + OUT_COUNT_W'(pending_q)) < OUT_COUNT_W'(OUT_DEPTH);
  assign close = active_i && state_q == DENSE_CLOSE && !pending_q && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DENSE_RUN;
      fiber_open_q <= 1'b0;
      group_open_q <= 1'b0;
      last_crd_q <= '0;
      emit_col_q <= '0;
      pending_q <= 1'b0;
      pending_col_q <= '0;
      pending_flag_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= DENSE_RUN;
      fiber_open_q <= 1'b0;
      group_open_q <= 1'b0;
      last_crd_q <= '0;
      emit_col_q <= '0;
      pending_q <= 1'b0;
      pending_col_q <= '0;
      pending_flag_q <= 1'b0;
    end else begin
      pending_q <= issue;
      if (issue) begin
        pending_col_q  <= emit_col_q;
        pending_flag_q <= flag_q[emit_col_q];
      end
      unique case (state_q)
        DENSE_RUN: begin
          if (update) begin
            fiber_open_q <= 1'b1;
            group_open_q <= 1'b1;
            last_crd_q   <= in_i.crd;
          end else if (take_o && in_i.kind == MERGE_IN_STOP && in_i.level == 2'd0) begin
            fiber_open_q <= 1'b0;
            group_open_q <= 1'b1;
          end else if (take_o && in_i.kind == MERGE_IN_STOP && in_i.level == 2'd1) begin
            group_open_q <= 1'b0;
            state_q <= DENSE_DRAIN;
          end
        end
        DENSE_DRAIN: begin
          if (!pipe_busy) begin
            state_q <= DENSE_EMIT;
            emit_col_q <= '0;
          end
        end
        DENSE_EMIT: begin
          if (issue) begin
            emit_col_q <= emit_col_q + 1'b1;
            if (emit_col_q == last_col) begin
              state_q <= DENSE_CLOSE;
            end
          end
        end
        default: begin
          if (close) begin
            state_q <= DENSE_RUN;
          end
        end
      endcase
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
        flag_q[take_q.col] <= 1'b1;
      end
      if (issue) begin
        flag_q[emit_col_q] <= 1'b0;
      end
    end
  end

  // update pipeline: take, read, select, add, add, write
  // the bank holds the old value for two cycles after an earlier update's write, and the
  // adder result is two cycles late for an update two behind, so both are forwarded
  always_comb begin
    old = read_data_i[read_q.col[0]][DATA_W-1:0];
    if (sum_q.valid && sum_q.col == read_q.col) begin
      old = result;
    end else if (written_q && written_col_q == read_q.col) begin
      old = written_val_q;
    end
  end

  assign operand  = add_q.late ? result : add_q.old;
  assign fp_valid = add_q.valid && !add_q.first && !int_i;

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
      written_col_q <= '0;
      written_val_q <= '0;
    end else if (flush_i) begin
      take_q <= '0;
      read_q <= '0;
      add_q <= '0;
      align_q <= '0;
      sum_q <= '0;
      written_q <= 1'b0;
      written_col_q <= '0;
      written_val_q <= '0;
    end else begin
      take_q <= '0;
      take_q.valid <= update;
      take_q.col <= in_i.crd[MERGE_COLUMN_W-1:0];
      take_q.val <= in_i.val;
      read_q <= take_q;
      read_q.first <= !flag_q[take_q.col];
      add_q <= read_q;
      add_q.old <= old;
      add_q.late <= align_q.valid && align_q.col == read_q.col;
      align_q <= add_q;
      align_q.int_sum <= operand + add_q.val;
      sum_q <= align_q;
      written_q <= sum_q.valid;
      written_col_q <= sum_q.col;
      written_val_q <= result;
    end
  end

  // bank ports
  always_comb begin
    // the address is chosen by flops alone, and only the enables wait for the emission decision
    read_en_o   = '0;
    read_addr_o = take_q.valid ? take_q.col[MERGE_COLUMN_W-1:1] : emit_col_q[MERGE_COLUMN_W-1:1];
    if (take_q.valid) begin
      read_en_o[take_q.col[0]] = 1'b1;
    end else if (issue) begin
      read_en_o[emit_col_q[0]] = 1'b1;
    end
    write_en_o = '0;
    write_en_o[sum_q.col[0]] = sum_q.valid;
    write_addr_o = sum_q.col[MERGE_COLUMN_W-1:1];
    write_data_o = {{(WORD_W - DATA_W) {1'b0}}, result};
  end

  // output pairs, the row and its S0, or a higher stop or done
  assign pending_val = pending_flag_q ? read_data_i[pending_col_q[0]][DATA_W-1:0] : '0;

  always_comb begin
    out_valid_o = 1'b0;
    out_pair_o  = '0;
    if (pending_q) begin
      out_valid_o = 1'b1;
      out_pair_o.crd = '{ctl: CTL_DATA, data: DATA_W'(pending_col_q)};
      out_pair_o.val = '{ctl: CTL_DATA, data: pending_val};
    end else if (close) begin
      out_valid_o = 1'b1;
      out_pair_o.crd = '{ctl: CTL_S0, data: '0};
      out_pair_o.val = '{ctl: CTL_S0, data: '0};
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
  `FB_ASSERT(emit_idle_pipe, issue |-> !pipe_busy)
  `FB_ASSERT(fp_in_step, sum_q.valid && !sum_q.first && !int_i |-> fp_valid_out)
  // the order check and the fiber's S0 keep two updates of one column two cycles apart
  `FB_ASSERT(no_adjacent_column, take_q.valid && read_q.valid |-> take_q.col != read_q.col)
  `FB_ASSERT(columns_legal, active_i |-> columns_i != '0 && columns_i <= 11'(MERGE_COLUMNS_MAX))

endmodule

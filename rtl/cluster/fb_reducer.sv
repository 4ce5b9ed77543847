`include "fb_assert.svh"

module fb_reducer
  import fb_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = IN_FIFO_DEPTH,
    localparam int unsigned N_IN = 1,
    localparam int unsigned N_OUT = 1,
    localparam int unsigned ACCS = 4,
    localparam int unsigned SLOT_W = $clog2(ACCS),
    localparam int unsigned SEEN_W = $clog2(ACCS + 1),
    // consume to output buffer: two stages to capture, two to issue the first level,
    // two for its second add, one to register that sum and two for the last add
    localparam int unsigned PIPE_STAGES = 9,
    localparam int unsigned OUT_DEPTH = PIPE_STAGES + 1,
    localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        flush_i,
    input  fb_reducer_cfg_t             cfg_i,
    input  logic            [ N_IN-1:0] in_valid_i,
    input  fb_token_t       [ N_IN-1:0] in_token_i,
    output logic            [ N_IN-1:0] in_ready_o,
    output logic            [N_OUT-1:0] out_valid_o,
    output fb_token_t       [N_OUT-1:0] out_token_o,
    input  logic            [N_OUT-1:0] out_ready_i,
    output fb_unit_err_t                err_o
);

  typedef enum logic [1:0] {
    KIND_ELEMENT,
    KIND_FIBER,
    KIND_PASS
  } fb_reducer_kind_e;

  // a stage of the result pipeline: a fiber result from the tree, or a finished token
  typedef struct packed {
    logic      valid;
    logic      tree;
    fb_token_t token;
  } fb_reducer_slot_t;

  logic                                        fifo_in_valid;
  logic                                        fifo_in_ready;
  logic                                        head_valid;
  fb_token_t                                   head;
  logic                                        take;

  fb_alu_op_e                                  op;
  logic             [  DATA_W-1:0]             identity;
  logic                                        active;
  logic                                        out_pop;
  logic                                        credit_free;
  logic                                        needs_credit;
  fb_reducer_kind_e                            head_kind;
  logic             [  DATA_W-1:0]             head_value;
  logic                                        error_found;
  fb_stream_err_e                              error_code;
  logic                                        scalar_error;

  logic             [  SLOT_W-1:0]             slot_q;
  logic             [  SEEN_W-1:0]             seen_q;
  logic             [    ACCS-1:0][DATA_W-1:0] acc_q;
  logic             [CREDIT_W-1:0]             pending_q;
  logic                                        done_q;
  fb_unit_err_t                                err_q;

  // consume stage
  logic                                        elem_valid_q;
  logic                                        elem_first_q;
  logic             [  SLOT_W-1:0]             elem_slot_q;
  logic             [  DATA_W-1:0]             elem_value_q;
  logic             [  DATA_W-1:0]             elem_acc_q;

  // accumulate add in flight
  logic                                        acc_alu_valid;
  logic                                        acc_alu_valid_out;
  logic             [  DATA_W-1:0]             acc_alu_result;
  logic             [         1:0]             acc_busy_q;
  logic             [         1:0][SLOT_W-1:0] acc_busy_slot_q;
  logic                                        acc_write;

  // result pipeline
  fb_reducer_slot_t [         1:0]             wait_q;
  logic             [         1:0][SEEN_W-1:0] wait_seen_q;
  logic             [         1:0]             wait_fiber_q;
  fb_reducer_slot_t                            capture_q;
  logic             [  DATA_W-1:0]             capture_v2_q;
  logic             [  DATA_W-1:0]             capture_v3_q;
  fb_reducer_slot_t                            level1_q;
  fb_reducer_slot_t [         4:0]             tail_q;
  logic             [  DATA_W-1:0]             pair_a_q;
  logic             [  DATA_W-1:0]             pair_b_q;
  logic             [  DATA_W-1:0]             low_pair_q;
  logic             [  DATA_W-1:0]             high_pair_q;
  logic             [    ACCS-1:0][DATA_W-1:0] final_acc;
  fb_reducer_slot_t                            capture_d;
  logic                                        wait_tree;

  logic                                        pair_alu_valid;
  logic                                        pair_alu_valid_out;
  logic             [  DATA_W-1:0]             pair_alu_result;
  logic                                        last_alu_valid;
  logic                                        last_alu_valid_out;
  logic             [  DATA_W-1:0]             last_alu_result;

  logic                                        out_push;
  fb_token_t                                   out_push_token;
  logic                                        out_fifo_ready;

  // input fifo
  assign fifo_in_valid = in_valid_i[0] && cfg_i.enable;
  assign in_ready_o[0] = fifo_in_ready && cfg_i.enable;

  fb_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (fifo_in_valid),
      .in_data_i  (in_token_i[0]),
      .in_ready_o (fifo_in_ready),
      .out_valid_o(head_valid),
      .out_data_o (head),
      .out_ready_i(take),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // operation and its identity
  // an absent accumulator enters the tree as the identity, which leaves the other operand
  // unchanged bit for bit (x + -0 is x for every x, -0 included)
  assign op = (cfg_i.op == OP_MUL) ? OP_ADD : cfg_i.op;

  always_comb begin
    unique case (op)
      OP_MAX:  identity = cfg_i.int_mode ? 32'h8000_0000 : 32'hFF80_0000;
      OP_MIN:  identity = cfg_i.int_mode ? 32'h7FFF_FFFF : 32'h7F80_0000;
      default: identity = cfg_i.int_mode ? 32'h0000_0000 : 32'h8000_0000;
    endcase
  end

  // output without stops
  // Each fiber result is an output element, so a done after two results and no stop above S0
  // would leave a stream without stops of two values.
  fb_scalar_check u_scalar (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .element_i(take && head.ctl == CTL_S0 && needs_credit),
      .stop_i   (take && fb_is_stop(head.ctl) && head.ctl != CTL_S0),
      .done_i   (head_valid && head.ctl == CTL_DONE),
      .error_o  (scalar_error)
  );

  // decode
  assign head_value = (head.ctl == CTL_EMPTY) ? '0 : head.data;
  assign out_pop = out_valid_o[0] && out_ready_i[0];
  assign credit_free = (pending_q < CREDIT_W'(OUT_DEPTH)) || out_pop;
  assign active = cfg_i.enable && !err_q.valid && !done_q;

  always_comb begin
    head_kind = KIND_PASS;
    needs_credit = 1'b1;
    error_found = 1'b0;
    error_code = SERR_NONE;
    unique case (head.ctl)
      CTL_DATA, CTL_EMPTY: begin
        head_kind = KIND_ELEMENT;
        needs_credit = 1'b0;
      end
      CTL_S0: begin
        head_kind = KIND_FIBER;
        needs_credit = (seen_q != '0) || cfg_i.empty_zero;
      end
      CTL_RSVD: begin
        error_found = head_valid;
        error_code  = SERR_RESERVED;
      end
      default: begin
        // a higher stop or done must not cut a fiber short
        if (seen_q != '0 || scalar_error) begin
          error_found = head_valid;
          error_code  = SERR_STOP;
        end
      end
    endcase
  end

  assign take = active && head_valid && !error_found && (credit_free || !needs_credit);

  // fiber position and element stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      seen_q <= '0;
      elem_valid_q <= 1'b0;
      elem_first_q <= 1'b0;
      elem_slot_q <= '0;
      pending_q <= '0;
      done_q <= 1'b0;
      err_q <= '0;
    end else if (flush_i) begin
      slot_q <= '0;
      seen_q <= '0;
      elem_valid_q <= 1'b0;
      elem_first_q <= 1'b0;
      elem_slot_q <= '0;
      pending_q <= '0;
      done_q <= 1'b0;
      err_q <= '0;
    end else begin
      elem_valid_q <= take && head_kind == KIND_ELEMENT;
      if (take && head_kind == KIND_ELEMENT) begin
        elem_first_q <= seen_q != SEEN_W'(ACCS);
        elem_slot_q <= slot_q;
        slot_q <= slot_q + 1'b1;
        if (seen_q != SEEN_W'(ACCS)) begin
          seen_q <= seen_q + 1'b1;
        end
      end
      if (take && head_kind == KIND_FIBER) begin
        slot_q <= '0;
        seen_q <= '0;
      end
      pending_q <= pending_q + CREDIT_W'(take && needs_credit) - CREDIT_W'(out_pop);
      if (take && head.ctl == CTL_DONE) begin
        done_q <= 1'b1;
      end
      if (cfg_i.enable && !err_q.valid && !done_q && error_found) begin
        err_q.valid <= 1'b1;
        err_q.code  <= error_code;
      end
    end
  end

  // the accumulator is read as the element is taken: its previous add was issued at least
  // four elements earlier and has landed, so the alu sees only flops
  always_ff @(posedge clk_i) begin
    if (take && head_kind == KIND_ELEMENT) begin
      elem_value_q <= head_value;
      elem_acc_q   <= acc_q[slot_q];
    end
  end

  // accumulate
  assign acc_alu_valid = elem_valid_q && !elem_first_q;

  fb_value_unit_alu #(
      .MUL_EN(1'b0)
  ) u_acc_alu (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op_i   (op),
      .int_i  (cfg_i.int_mode),
      .valid_i(acc_alu_valid),
      .a_i    (elem_acc_q),
      .b_i    (elem_value_q),
      .mul_a_i('0),
      .mul_b_i('0),
      .valid_o(acc_alu_valid_out),
      .res_o  (acc_alu_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_busy_q <= '0;
      acc_busy_slot_q <= '0;
    end else if (flush_i) begin
      acc_busy_q <= '0;
      acc_busy_slot_q <= '0;
    end else begin
      acc_busy_q <= {acc_busy_q[0], acc_alu_valid};
      acc_busy_slot_q <= {acc_busy_slot_q[0], elem_slot_q};
    end
  end

  // a first element of the next fiber may land on the same accumulator as the last add of
  // the previous one; the store wins and the capture below takes the add from the bypass
  assign acc_write = acc_busy_q[1] &&
      !(elem_valid_q && elem_first_q && elem_slot_q == acc_busy_slot_q[1]);

  always_ff @(posedge clk_i) begin
    if (elem_valid_q && elem_first_q) begin
      acc_q[elem_slot_q] <= elem_value_q;
    end
    if (acc_write) begin
      acc_q[acc_busy_slot_q[1]] <= acc_alu_result;
    end
  end

  // capture
  // the fiber's last add lands two cycles after its stop was taken, so the capture waits
  // two stages and reads that add from the bypass
  always_comb begin
    for (int j = 0; j < ACCS; j++) begin
      final_acc[j] = acc_q[j];
      if (acc_busy_q[1] && acc_busy_slot_q[1] == SLOT_W'(j)) begin
        final_acc[j] = acc_alu_result;
      end
      if (wait_seen_q[1] <= SEEN_W'(j)) begin
        final_acc[j] = identity;
      end
    end
  end

  assign wait_tree = wait_q[1].valid && wait_fiber_q[1] && wait_seen_q[1] >= SEEN_W'(2);

  always_comb begin
    capture_d = wait_q[1];
    if (wait_q[1].valid && wait_fiber_q[1]) begin
      capture_d.token.ctl = CTL_DATA;
      capture_d.token.data = final_acc[0];
      capture_d.tree = wait_tree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      wait_seen_q <= '0;
      wait_fiber_q <= '0;
      capture_q <= '0;
      level1_q <= '0;
      tail_q <= '0;
    end else if (flush_i) begin
      wait_q <= '0;
      wait_seen_q <= '0;
      wait_fiber_q <= '0;
      capture_q <= '0;
      level1_q <= '0;
      tail_q <= '0;
    end else begin
      wait_q[0].valid <= take && needs_credit;
      wait_q[0].tree  <= 1'b0;
      if (head.ctl == CTL_S0 && seen_q == '0) begin
        wait_q[0].token <= '{ctl: CTL_DATA, data: '0};
      end else if (fb_is_stop(head.ctl) && head.ctl != CTL_S0) begin
        wait_q[0].token <= '{ctl: fb_stop(fb_stop_level(head.ctl) - 2'd1), data: '0};
      end else begin
        wait_q[0].token <= head;
      end
      wait_seen_q[0] <= (head.ctl == CTL_S0) ? seen_q : '0;
      wait_fiber_q[0] <= head.ctl == CTL_S0 && seen_q != '0;
      wait_q[1] <= wait_q[0];
      wait_seen_q[1] <= wait_seen_q[0];
      wait_fiber_q[1] <= wait_fiber_q[0];
      capture_q <= capture_d;
      level1_q <= capture_q;
      tail_q <= {tail_q[3:0], level1_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (wait_q[1].valid) begin
      capture_v2_q <= final_acc[2];
      capture_v3_q <= final_acc[3];
    end
    if (tail_q[0].valid && tail_q[0].tree) begin
      low_pair_q <= pair_alu_result;
    end
    if (tail_q[1].valid && tail_q[1].tree) begin
      high_pair_q <= pair_alu_result;
    end
  end

  // tree
  // One alu takes acc0 + acc1 and then acc2 + acc3 on the next cycle. Fibers that reach the
  // tree are at least three tokens apart, so the two uses never overlap. Its operands are
  // picked a cycle ahead, to keep the pick off the adder's first stage.
  always_ff @(posedge clk_i) begin
    if (capture_q.valid && capture_q.tree) begin
      pair_a_q <= capture_v2_q;
      pair_b_q <= capture_v3_q;
    end else if (wait_tree) begin
      pair_a_q <= final_acc[0];
      pair_b_q <= final_acc[1];
    end
  end

  assign pair_alu_valid = (capture_q.valid && capture_q.tree) || (level1_q.valid && level1_q.tree);

  fb_value_unit_alu #(
      .MUL_EN(1'b0)
  ) u_pair_alu (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op_i   (op),
      .int_i  (cfg_i.int_mode),
      .valid_i(pair_alu_valid),
      .a_i    (pair_a_q),
      .b_i    (pair_b_q),
      .mul_a_i('0),
      .mul_b_i('0),
      .valid_o(pair_alu_valid_out),
      .res_o  (pair_alu_result)
  );

  assign last_alu_valid = tail_q[2].valid && tail_q[2].tree;

  fb_value_unit_alu #(
      .MUL_EN(1'b0)
  ) u_last_alu (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op_i   (op),
      .int_i  (cfg_i.int_mode),
      .valid_i(last_alu_valid),
      .a_i    (low_pair_q),
      .b_i    (high_pair_q),
      .mul_a_i('0),
      .mul_b_i('0),
      .valid_o(last_alu_valid_out),
      .res_o  (last_alu_result)
  );

  // output buffer
  assign out_push = tail_q[4].valid;
  assign out_push_token = tail_q[4].tree ?
      '{ctl: CTL_DATA, data: last_alu_result}
      : tail_q[4].token;

  fb_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_data_i  (out_push_token),
      .in_ready_o (out_fifo_ready),
      .out_valid_o(out_valid_o[0]),
      .out_data_o (out_token_o[0]),
      .out_ready_i(out_ready_i[0]),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign err_o = err_q;

  // assertions
  `FB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FB_ASSERT(no_mul, cfg_i.enable |-> cfg_i.op != OP_MUL)
  `FB_ASSERT(out_push_has_room, out_push |-> out_fifo_ready)
  `FB_ASSERT(pending_bounded, pending_q <= CREDIT_W'(OUT_DEPTH))
  `FB_ASSERT(acc_result_in_step, acc_busy_q[1] |-> acc_alu_valid_out)
  `FB_ASSERT(pair_alu_free, !(capture_q.valid && capture_q.tree && level1_q.valid && level1_q.tree))
  `FB_ASSERT(pair_result_in_step, tail_q[0].valid && tail_q[0].tree |-> pair_alu_valid_out)
  `FB_ASSERT(pair_operands_free, !(capture_q.valid && capture_q.tree && wait_tree))
  `FB_ASSERT(last_result_in_step, tail_q[4].valid && tail_q[4].tree |-> last_alu_valid_out)

  fb_stream_check #(
      .CRD_STREAM(1'b0)
  ) u_out_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(out_valid_o[0]),
      .ready_i(out_ready_i[0]),
      .token_i(out_token_o[0])
  );

endmodule

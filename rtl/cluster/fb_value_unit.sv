`include "fb_assert.svh"

module fb_value_unit
  import fb_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = IN_FIFO_DEPTH,
    parameter int unsigned B_DEPTH = FIFO_DEPTH,
    localparam int unsigned N_IN = 2,
    localparam int unsigned N_OUT = 1,
    localparam int unsigned ALU_LATENCY = 3,
    // issue register and the alu, then the output buffer
    localparam int unsigned PIPE_STAGES = ALU_LATENCY + 1,
    localparam int unsigned OUT_DEPTH = PIPE_STAGES + 1,
    localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      flush_i,
    input  fb_value_cfg_t             cfg_i,
    input  logic          [ N_IN-1:0] in_valid_i,
    input  fb_token_t     [ N_IN-1:0] in_token_i,
    output logic          [ N_IN-1:0] in_ready_o,
    output logic          [N_OUT-1:0] out_valid_o,
    output fb_token_t     [N_OUT-1:0] out_token_o,
    input  logic          [N_OUT-1:0] out_ready_i,
    output fb_unit_err_t              err_o
);

  localparam int unsigned IN_A = 0;
  localparam int unsigned IN_B = 1;
  localparam int unsigned HALF_W = DATA_W / 2;

  logic           [       N_IN-1:0]             fifo_in_valid;
  logic           [       N_IN-1:0]             fifo_in_ready;
  logic           [       N_IN-1:0]             head_valid;
  fb_token_t      [       N_IN-1:0]             head;
  logic                                         take;

  logic                                         float_a;
  logic                                         float_b;
  logic                                         int_mode;
  logic                                         type_mixed;
  logic           [       N_IN-1:0]             element;
  logic           [       N_IN-1:0][DATA_W-1:0] operand;
  logic                                         active;
  logic                                         credit_free;
  logic                                         error_found;
  fb_stream_err_e                               error_code;
  logic           [       N_IN-1:0]             scalar_error;

  logic                                         out_push;
  fb_token_t                                    out_push_token;
  logic                                         out_fifo_ready;
  logic                                         out_pop;

  logic                                         alu_valid;
  logic                                         alu_valid_out;
  logic           [     DATA_W-1:0]             alu_result;

  logic                                         issue_valid_q;
  logic                                         issue_pass_q;
  fb_token_t                                    issue_token_q;
  logic           [     DATA_W-1:0]             issue_b_q;
  logic           [     DATA_W-1:0]             mul_a_q;
  logic           [     DATA_W-1:0]             mul_b_q;
  logic           [ALU_LATENCY-1:0]             pass_valid_q;
  logic           [ALU_LATENCY-1:0]             pass_q;
  fb_token_t      [ALU_LATENCY-1:0]             pass_token_q;
  logic           [   CREDIT_W-1:0]             pending_q;
  logic                                         done_q;
  fb_unit_err_t                                 err_q;

  // input fifos
  for (genvar i = 0; i < N_IN; i++) begin : gen_in_fifo
    assign fifo_in_valid[i] = in_valid_i[i] && cfg_i.enable;
    assign in_ready_o[i] = fifo_in_ready[i] && cfg_i.enable;

    fb_fifo #(
        .WIDTH(TOKEN_W),
        .DEPTH(i == IN_B ? B_DEPTH : FIFO_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (fifo_in_valid[i]),
        .in_data_i  (in_token_i[i]),
        .in_ready_o (fifo_in_ready[i]),
        .out_valid_o(head_valid[i]),
        .out_data_o (head[i]),
        .out_ready_i(take),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // operand types
  assign float_a = cfg_i.a_type inside {VT_BF16, VT_FP32};
  assign float_b = cfg_i.b_type inside {VT_BF16, VT_FP32};
  assign int_mode = !float_a;
  assign type_mixed = float_a != float_b;

  function automatic logic [DATA_W-1:0] widen(fb_vtype_e vtype, fb_token_t token);
    logic [DATA_W-1:0] value;
    unique case (vtype)
      VT_BF16:  value = {token.data[HALF_W-1:0], HALF_W'(0)};
      VT_INT16: value = {{HALF_W{token.data[HALF_W-1]}}, token.data[HALF_W-1:0]};
      default:  value = token.data;
    endcase
    if (token.ctl == CTL_EMPTY) begin
      value = '0;
    end
    return value;
  endfunction

  assign operand[IN_A] = widen(cfg_i.a_type, head[IN_A]);
  assign operand[IN_B] = widen(cfg_i.b_type, head[IN_B]);
  for (genvar i = 0; i < N_IN; i++) begin : gen_element
    assign element[i] = head[i].ctl inside {CTL_DATA, CTL_EMPTY};
  end

  // streams without stops
  for (genvar i = 0; i < N_IN; i++) begin : gen_scalar
    fb_scalar_check u_scalar (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .flush_i  (flush_i),
        .element_i(take && element[i]),
        .stop_i   (take && fb_is_stop(head[i].ctl)),
        .done_i   (head_valid[i] && head[i].ctl == CTL_DONE),
        .error_o  (scalar_error[i])
    );
  end

  // issue
  // every pair gives one output token, so an issue holds one place in the output buffer
  assign out_pop = out_valid_o[0] && out_ready_i[0];
  assign credit_free = (pending_q < CREDIT_W'(OUT_DEPTH)) || out_pop;
  assign active = cfg_i.enable && !err_q.valid && !done_q;

  always_comb begin
    error_found = 1'b0;
    error_code  = SERR_NONE;
    if (type_mixed) begin
      error_found = 1'b1;
      error_code  = SERR_TYPE;
    end else if (head_valid[IN_A] && head[IN_A].ctl == CTL_RSVD ||
                 head_valid[IN_B] && head[IN_B].ctl == CTL_RSVD) begin
      error_found = 1'b1;
      error_code  = SERR_RESERVED;
    end else if (scalar_error != '0) begin
      error_found = 1'b1;
      error_code  = SERR_STOP;
    end else if (&head_valid && !(&element) && head[IN_A].ctl != head[IN_B].ctl) begin
      error_found = 1'b1;
      error_code  = SERR_STOP;
    end
  end

  assign take = active && !error_found && (&head_valid) && credit_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_pass_q <= 1'b0;
      pass_valid_q <= '0;
      pass_q <= '0;
      pending_q <= '0;
      done_q <= 1'b0;
      err_q <= '0;
    end else if (flush_i) begin
      issue_valid_q <= 1'b0;
      issue_pass_q <= 1'b0;
      pass_valid_q <= '0;
      pass_q <= '0;
      pending_q <= '0;
      done_q <= 1'b0;
      err_q <= '0;
    end else begin
      issue_valid_q <= take;
      pass_valid_q <= {pass_valid_q[ALU_LATENCY-2:0], issue_valid_q};
      pass_q <= {pass_q[ALU_LATENCY-2:0], issue_pass_q};
      if (take) begin
        issue_pass_q <= !element[IN_A];
      end
      pending_q <= pending_q + CREDIT_W'(take) - CREDIT_W'(out_pop);
      if (take && head[IN_A].ctl == CTL_DONE) begin
        done_q <= 1'b1;
      end
      if (cfg_i.enable && !err_q.valid && !done_q && error_found) begin
        err_q.valid <= 1'b1;
        err_q.code  <= error_code;
      end
    end
  end

  // the pass token rides in the a operand register
  always_ff @(posedge clk_i) begin
    if (take) begin
      issue_token_q.ctl <= head[IN_A].ctl;
      issue_token_q.data <= element[IN_A] ? operand[IN_A] : head[IN_A].data;
      issue_b_q <= operand[IN_B];
    end
    // the multiplier's own operand copy cuts the fan-out of the issue register
    if (take && cfg_i.op == OP_MUL) begin
      mul_a_q <= operand[IN_A];
      mul_b_q <= operand[IN_B];
    end
    pass_token_q <= {pass_token_q[ALU_LATENCY-2:0], issue_token_q};
  end

  // alu
  assign alu_valid = issue_valid_q && !issue_pass_q;

  fb_value_unit_alu #(
      .MUL_EN(1'b1)
  ) u_alu (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op_i   (cfg_i.op),
      .int_i  (int_mode),
      .valid_i(alu_valid),
      .a_i    (issue_token_q.data),
      .b_i    (issue_b_q),
      .mul_a_i(mul_a_q),
      .mul_b_i(mul_b_q),
      .valid_o(alu_valid_out),
      .res_o  (alu_result)
  );

  // output buffer
  assign out_push = pass_valid_q[ALU_LATENCY-1];
  assign out_push_token = pass_q[ALU_LATENCY-1] ? pass_token_q[ALU_LATENCY-1] : '{
          ctl: CTL_DATA,
          data: alu_result
      };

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
  `FB_ASSERT(out_push_has_room, out_push |-> out_fifo_ready)
  `FB_ASSERT(alu_in_step, out_push && !pass_q[ALU_LATENCY-1] |-> alu_valid_out)
  `FB_ASSERT(pending_bounded, pending_q <= CREDIT_W'(OUT_DEPTH))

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

`include "fb_assert.svh"

module fb_repeat
  import fb_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = IN_FIFO_DEPTH,
    parameter int unsigned REF_DEPTH = FIFO_DEPTH,
    localparam int unsigned N_IN = 2,
    localparam int unsigned N_OUT = 1
) (
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       flush_i,
    input  fb_repeat_cfg_t             cfg_i,
    input  logic           [ N_IN-1:0] in_valid_i,
    input  fb_token_t      [ N_IN-1:0] in_token_i,
    output logic           [ N_IN-1:0] in_ready_o,
    output logic           [N_OUT-1:0] out_valid_o,
    output fb_token_t      [N_OUT-1:0] out_token_o,
    input  logic           [N_OUT-1:0] out_ready_i,
    output fb_unit_err_t               err_o
);

  localparam int unsigned IN_REF = 0;
  localparam int unsigned IN_SIGNAL = 1;

  logic           [N_IN-1:0] fifo_in_valid;
  logic           [N_IN-1:0] fifo_in_ready;
  logic           [N_IN-1:0] head_valid;
  fb_token_t      [N_IN-1:0] head;
  logic           [N_IN-1:0] pop;

  fb_token_t                 ref_token;
  fb_token_t                 signal;
  logic                      ref_element;
  logic                      signal_element;
  logic                      active;
  logic                      out_room;
  logic                      emit;
  fb_token_t                 emit_token;
  logic                      error_found;
  fb_stream_err_e            error_code;
  logic           [N_IN-1:0] scalar_error;

  logic                      out_valid_q;
  fb_token_t                 out_token_q;
  logic                      done_q;
  logic                      done_d;
  fb_unit_err_t              err_q;

  // input fifos
  for (genvar i = 0; i < N_IN; i++) begin : gen_in_fifo
    assign fifo_in_valid[i] = in_valid_i[i] && cfg_i.enable;
    assign in_ready_o[i] = fifo_in_ready[i] && cfg_i.enable;

    fb_fifo #(
        .WIDTH(TOKEN_W),
        .DEPTH(i == IN_REF ? REF_DEPTH : FIFO_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (fifo_in_valid[i]),
        .in_data_i  (in_token_i[i]),
        .in_ready_o (fifo_in_ready[i]),
        .out_valid_o(head_valid[i]),
        .out_data_o (head[i]),
        .out_ready_i(pop[i]),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // streams without stops
  for (genvar i = 0; i < N_IN; i++) begin : gen_scalar
    fb_scalar_check u_scalar (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .flush_i  (flush_i),
        .element_i(pop[i] && head[i].ctl inside {CTL_DATA, CTL_EMPTY}),
        .stop_i   (pop[i] && fb_is_stop(head[i].ctl)),
        .done_i   (head_valid[i] && head[i].ctl == CTL_DONE),
        .error_o  (scalar_error[i])
    );
  end

  assign ref_token = head[IN_REF];
  assign signal = head[IN_SIGNAL];
  assign ref_element = ref_token.ctl inside {CTL_DATA, CTL_EMPTY};
  assign signal_element = signal.ctl inside {CTL_DATA, CTL_EMPTY};
  assign active = cfg_i.enable && !err_q.valid && !done_q;
  assign out_room = !out_valid_q || out_ready_i[0];

  // decision
  // every output token takes one signal token, the ref token leaves with the signal's stop
  always_comb begin
    pop = '0;
    emit = 1'b0;
    emit_token = signal;
    error_found = 1'b0;
    error_code = SERR_NONE;
    done_d = done_q;

    if (head_valid[IN_REF] && ref_token.ctl == CTL_RSVD ||
        head_valid[IN_SIGNAL] && signal.ctl == CTL_RSVD) begin
      error_found = 1'b1;
      error_code  = SERR_RESERVED;
    end else if (scalar_error != '0) begin
      error_found = 1'b1;
      error_code  = SERR_STOP;
    end else if (&head_valid) begin
      if (ref_element && signal_element) begin
        pop[IN_SIGNAL] = 1'b1;
        emit = 1'b1;
        emit_token = ref_token;
      end else if (ref_element && signal.ctl == CTL_S0) begin
        pop  = '1;
        emit = 1'b1;
      end else if (fb_is_stop(
              ref_token.ctl
          ) && ref_token.ctl != CTL_S3 && fb_is_stop(
              signal.ctl
          ) && fb_stop_level(
              signal.ctl
          ) == fb_stop_level(
              ref_token.ctl
          ) + 2'd1) begin
        pop  = '1;
        emit = 1'b1;
      end else if (ref_token.ctl == CTL_DONE && signal.ctl == CTL_DONE) begin
        pop = '1;
        emit = 1'b1;
        done_d = 1'b1;
      end else begin
        error_found = 1'b1;
        error_code  = SERR_STOP;
      end
    end

    if (!active || error_found || !out_room) begin
      pop = '0;
      emit = 1'b0;
      done_d = done_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_token_q <= '0;
      done_q <= 1'b0;
      err_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
      out_token_q <= '0;
      done_q <= 1'b0;
      err_q <= '0;
    end else begin
      if (emit) begin
        out_valid_q <= 1'b1;
        out_token_q <= emit_token;
      end else if (out_ready_i[0]) begin
        out_valid_q <= 1'b0;
      end
      done_q <= done_d;
      if (cfg_i.enable && !err_q.valid && !done_q && error_found) begin
        err_q.valid <= 1'b1;
        err_q.code  <= error_code;
      end
    end
  end

  assign out_valid_o[0] = out_valid_q;
  assign out_token_o[0] = out_token_q;
  assign err_o = err_q;

  // assertions
  `FB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FB_ASSERT(pop_needs_valid, (pop & ~head_valid) == '0)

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

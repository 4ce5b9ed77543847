`include "fb_assert.svh"

module fb_crd_drop
  import fb_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = IN_FIFO_DEPTH,
    localparam int unsigned N_IN = 2,
    localparam int unsigned N_OUT = 2
) (
    input  logic                     clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     flush_i,
    input  fb_drop_cfg_t             cfg_i,
    input  logic         [ N_IN-1:0] in_valid_i,
    input  fb_token_t    [ N_IN-1:0] in_token_i,
    output logic         [ N_IN-1:0] in_ready_o,
    output logic         [N_OUT-1:0] out_valid_o,
    output fb_token_t    [N_OUT-1:0] out_token_o,
    input  logic         [N_OUT-1:0] out_ready_i,
    output fb_unit_err_t             err_o
);

  localparam int unsigned OUTER = 0;
  localparam int unsigned INNER = 1;

  logic           [ N_IN-1:0] fifo_in_valid;
  logic           [ N_IN-1:0] fifo_in_ready;
  logic           [ N_IN-1:0] head_valid;
  fb_token_t      [ N_IN-1:0] head;
  logic           [ N_IN-1:0] pop;
  logic           [N_OUT-1:0] out_en;

  fb_ctl_e                    outer;
  fb_ctl_e                    inner;
  logic                       active;
  logic           [N_OUT-1:0] out_room;
  logic           [N_OUT-1:0] emit;
  logic                       error_found;
  fb_stream_err_e             error_code;
  logic           [ N_IN-1:0] scalar_error;

  logic           [N_OUT-1:0] out_valid_q;
  logic           [N_OUT-1:0] out_valid_d;
  fb_token_t      [N_OUT-1:0] out_token_q;
  fb_token_t      [N_OUT-1:0] out_token_d;
  logic                       in_fiber_q;
  logic                       in_fiber_d;
  logic                       done_q;
  logic                       done_d;
  fb_unit_err_t               err_q;

  // input fifos
  for (genvar i = 0; i < N_IN; i++) begin : gen_in_fifo
    assign fifo_in_valid[i] = in_valid_i[i] && cfg_i.enable;
    assign in_ready_o[i] = fifo_in_ready[i] && cfg_i.enable;

    fb_fifo #(
        .WIDTH(TOKEN_W),
        .DEPTH(FIFO_DEPTH)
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

  assign outer  = head[OUTER].ctl;
  assign inner  = head[INNER].ctl;
  assign out_en = {cfg_i.inner_en, cfg_i.outer_en};
  assign active = cfg_i.enable && !err_q.valid && !done_q;

  for (genvar k = 0; k < N_OUT; k++) begin : gen_room
    assign out_room[k] = !out_en[k] || !out_valid_q[k] || out_ready_i[k];
  end

  // decision
  // the first inner token decides: a bare S0 drops the outer coordinate with it, anything
  // else sends the coordinate and then passes the inner fiber up to its S0
  always_comb begin
    pop = '0;
    emit = '0;
    error_found = 1'b0;
    error_code = SERR_NONE;
    in_fiber_d = in_fiber_q;
    done_d = done_q;

    if (head_valid[INNER] && inner inside {CTL_EMPTY, CTL_RSVD} ||
        head_valid[OUTER] && outer inside {CTL_EMPTY, CTL_RSVD}) begin
      error_found = 1'b1;
      error_code  = SERR_RESERVED;
    end else if (scalar_error != '0) begin
      error_found = 1'b1;
      error_code  = SERR_STOP;
    end else if (in_fiber_q) begin
      if (head_valid[INNER]) begin
        if (inner == CTL_DATA) begin
          pop[INNER]  = 1'b1;
          emit[INNER] = 1'b1;
        end else if (inner == CTL_S0) begin
          pop[INNER]  = 1'b1;
          emit[INNER] = 1'b1;
          in_fiber_d  = 1'b0;
        end else begin
          error_found = 1'b1;
          error_code  = SERR_STOP;
        end
      end
    end else if (&head_valid) begin
      if (outer == CTL_DATA && inner == CTL_S0) begin
        pop = '1;
      end else if (outer == CTL_DATA && inner == CTL_DATA) begin
        pop = '1;
        emit = '1;
        in_fiber_d = 1'b1;
      end else if (fb_is_stop(
              outer
          ) && outer != CTL_S3 && fb_is_stop(
              inner
          ) && fb_stop_level(
              inner
          ) == fb_stop_level(
              outer
          ) + 2'd1) begin
        pop  = '1;
        emit = '1;
      end else if (outer == CTL_DONE && inner == CTL_DONE) begin
        pop = '1;
        emit = '1;
        done_d = 1'b1;
      end else begin
        error_found = 1'b1;
        error_code  = SERR_STOP;
      end
    end

    if (!active || error_found || ((emit & ~out_room) != '0)) begin
      pop = '0;
      emit = '0;
      in_fiber_d = in_fiber_q;
      done_d = done_q;
    end
  end

  // outputs
  always_comb begin
    out_valid_d = out_valid_q & ~out_ready_i;
    out_token_d = out_token_q;
    for (int k = 0; k < N_OUT; k++) begin
      if (emit[k] && out_en[k]) begin
        out_valid_d[k] = 1'b1;
        out_token_d[k] = head[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_token_q <= '0;
      in_fiber_q <= 1'b0;
      done_q <= 1'b0;
      err_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= '0;
      out_token_q <= '0;
      in_fiber_q <= 1'b0;
      done_q <= 1'b0;
      err_q <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      out_token_q <= out_token_d;
      in_fiber_q <= in_fiber_d;
      done_q <= done_d;
      if (cfg_i.enable && !err_q.valid && !done_q && error_found) begin
        err_q.valid <= 1'b1;
        err_q.code  <= error_code;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_token_o = out_token_q;
  assign err_o = err_q;

  // assertions
  `FB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FB_ASSERT(disabled_output_idle, (out_valid_o & ~out_en) == '0)
  `FB_ASSERT(pop_needs_valid, (pop & ~head_valid) == '0)

  // both outputs keep the order of their inputs, which only a checking unit downstream judges
  for (genvar k = 0; k < N_OUT; k++) begin : gen_out_check
    fb_stream_check #(
        .CRD_STREAM (1'b1),
        .CHECK_ORDER(1'b0)
    ) u_out_check (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(out_valid_o[k]),
        .ready_i(out_ready_i[k]),
        .token_i(out_token_o[k])
    );
  end

endmodule

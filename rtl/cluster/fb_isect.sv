`include "fb_assert.svh"

module fb_isect
  import fb_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = IN_FIFO_DEPTH,
    localparam int unsigned N_IN = 4,
    localparam int unsigned N_OUT = 3
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      flush_i,
    input  fb_isect_cfg_t             cfg_i,
    input  logic          [ N_IN-1:0] in_valid_i,
    input  fb_token_t     [ N_IN-1:0] in_token_i,
    output logic          [ N_IN-1:0] in_ready_o,
    output logic          [N_OUT-1:0] out_valid_o,
    output fb_token_t     [N_OUT-1:0] out_token_o,
    input  logic          [N_OUT-1:0] out_ready_i,
    output fb_unit_err_t              err_o
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned OUT_CRD = 0;
  localparam fb_token_t EMPTY_TOKEN = '{ctl: CTL_EMPTY, data: '0};

  logic           [ N_IN-1:0] input_used;
  logic           [ N_IN-1:0] fifo_in_valid;
  logic           [ N_IN-1:0] fifo_in_ready;
  logic           [ N_IN-1:0] head_valid;
  fb_token_t      [ N_IN-1:0] head;
  logic           [ N_IN-1:0] pop;
  logic           [N_OUT-1:0] out_en;
  logic           [SIDES-1:0] arrival_unordered;
  logic           [SIDES-1:0] head_unordered;

  fb_token_t      [SIDES-1:0] crd;
  fb_token_t      [SIDES-1:0] ref_token;
  logic           [SIDES-1:0] side_valid;
  logic           [SIDES-1:0] side_data;
  logic           [SIDES-1:0] side_reserved;
  logic           [SIDES-1:0] side_misaligned;
  logic           [SIDES-1:0] side_unordered;
  logic           [SIDES-1:0] side_take;
  logic           [SIDES-1:0] scalar_error;

  logic                       active;
  logic                       both_valid;
  logic                       crd_less;
  logic                       crd_greater;
  logic                       out_room;
  logic                       emit;
  fb_token_t      [N_OUT-1:0] emit_token;
  logic                       error_found;
  fb_stream_err_e             error_code;

  logic           [N_OUT-1:0] out_valid_q;
  logic           [N_OUT-1:0] out_valid_d;
  fb_token_t      [N_OUT-1:0] out_token_q;
  fb_token_t      [N_OUT-1:0] out_token_d;
  logic                       done_q;
  logic                       done_d;
  fb_unit_err_t               err_q;
  fb_unit_err_t               err_d;

  // input fifos
  // a ref input whose output is off is not read, its tokens are taken and dropped on arrival
  assign input_used = {cfg_i.ref1_en, 1'b1, cfg_i.ref0_en, 1'b1};
  assign out_en = {cfg_i.ref1_en, cfg_i.ref0_en, cfg_i.crd_en};

  for (genvar i = 0; i < N_IN; i++) begin : gen_in_fifo
    localparam bit CRD_INPUT = (i % 2) == 0;
    localparam int unsigned WIDTH = CRD_INPUT ? TOKEN_W + 1 : TOKEN_W;

    logic [WIDTH-1:0] fifo_in_data;
    logic [WIDTH-1:0] fifo_out_data;

    assign fifo_in_valid[i] = in_valid_i[i] && cfg_i.enable && input_used[i];
    assign in_ready_o[i] = cfg_i.enable && (fifo_in_ready[i] || !input_used[i]);

    // the order flag rides with its coordinate to keep the compare off the decision path
    if (CRD_INPUT) begin : gen_crd
      assign fifo_in_data = {arrival_unordered[i/2], in_token_i[i]};
      assign {head_unordered[i/2], head[i]} = fifo_out_data;
    end else begin : gen_ref
      assign fifo_in_data = in_token_i[i];
      assign head[i] = fifo_out_data;
    end

    fb_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (fifo_in_valid[i]),
        .in_data_i  (fifo_in_data),
        .in_ready_o (fifo_in_ready[i]),
        .out_valid_o(head_valid[i]),
        .out_data_o (fifo_out_data),
        .out_ready_i(pop[i]),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // coordinate order on arrival
  for (genvar s = 0; s < SIDES; s++) begin : gen_order
    fb_token_t arrival;
    logic arrival_push;
    logic in_fiber_q;
    logic [DATA_W-1:0] last_crd_q;

    assign arrival = in_token_i[2*s];
    assign arrival_push = fifo_in_valid[2*s] && fifo_in_ready[2*s];
    assign arrival_unordered[s] = (arrival.ctl == CTL_DATA) && in_fiber_q &&
        (arrival.data <= last_crd_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_fiber_q <= 1'b0;
        last_crd_q <= '0;
      end else if (flush_i) begin
        in_fiber_q <= 1'b0;
      end else if (arrival_push) begin
        in_fiber_q <= arrival.ctl == CTL_DATA;
        last_crd_q <= arrival.data;
      end
    end
  end

  // side decode
  for (genvar s = 0; s < SIDES; s++) begin : gen_side
    assign crd[s] = head[2*s];
    assign ref_token[s] = input_used[2*s+1] ? head[2*s+1] : EMPTY_TOKEN;
    assign side_valid[s] = head_valid[2*s] && (head_valid[2*s+1] || !input_used[2*s+1]);
    assign side_data[s] = crd[s].ctl == CTL_DATA;
    assign side_reserved[s] = (crd[s].ctl == CTL_EMPTY) || (crd[s].ctl == CTL_RSVD) ||
        (input_used[2*s+1] && (ref_token[s].ctl == CTL_RSVD));
    assign side_misaligned[s] = input_used[2*s+1] && (side_data[s] ?
        !(ref_token[s].ctl inside {CTL_DATA, CTL_EMPTY}) : ref_token[s].ctl != crd[s].ctl);
    assign side_unordered[s] = side_data[s] && head_unordered[s];
  end

  // sides without stops
  // A reference stream keeps the structure of its coordinates, so the coordinate input is
  // checked for the side.
  for (genvar s = 0; s < SIDES; s++) begin : gen_scalar
    fb_scalar_check u_scalar (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .flush_i  (flush_i),
        .element_i(side_take[s] && side_data[s]),
        .stop_i   (side_take[s] && fb_is_stop(crd[s].ctl)),
        .done_i   (side_valid[s] && crd[s].ctl == CTL_DONE),
        .error_o  (scalar_error[s])
    );
  end

  assign active = cfg_i.enable && !err_q.valid && !done_q;
  assign both_valid = &side_valid;
  assign crd_less = crd[0].data < crd[1].data;
  assign crd_greater = crd[0].data > crd[1].data;

  always_comb begin
    out_room = 1'b1;
    for (int k = 0; k < N_OUT; k++) begin
      if (out_en[k] && out_valid_q[k] && !out_ready_i[k]) begin
        out_room = 1'b0;
      end
    end
  end

  // decision
  always_comb begin
    side_take = '0;
    emit = 1'b0;
    emit_token[OUT_CRD] = crd[0];
    emit_token[1] = ref_token[0];
    emit_token[2] = ref_token[1];
    error_found = 1'b0;
    error_code = SERR_NONE;
    done_d = done_q;

    if (side_reserved[0] && side_valid[0] || side_reserved[1] && side_valid[1]) begin
      error_found = 1'b1;
      error_code  = SERR_RESERVED;
    end else if (side_misaligned[0] && side_valid[0] || side_misaligned[1] && side_valid[1] ||
                 scalar_error != '0) begin
      error_found = 1'b1;
      error_code  = SERR_STOP;
    end else if (side_unordered[0] && side_valid[0] || side_unordered[1] && side_valid[1]) begin
      error_found = 1'b1;
      error_code  = SERR_ORDER;
    end else if (both_valid) begin
      if (side_data[0] && side_data[1]) begin
        if (crd_less) begin
          side_take = 2'b01;
          emit = cfg_i.union_mode;
          emit_token[2] = EMPTY_TOKEN;
        end else if (crd_greater) begin
          side_take = 2'b10;
          emit = cfg_i.union_mode;
          emit_token[OUT_CRD] = crd[1];
          emit_token[1] = EMPTY_TOKEN;
        end else begin
          side_take = 2'b11;
          emit = 1'b1;
        end
      end else if (side_data[0]) begin
        side_take = 2'b01;
        emit = cfg_i.union_mode;
        emit_token[2] = EMPTY_TOKEN;
      end else if (side_data[1]) begin
        side_take = 2'b10;
        emit = cfg_i.union_mode;
        emit_token[OUT_CRD] = crd[1];
        emit_token[1] = EMPTY_TOKEN;
      end else if (crd[0].ctl == crd[1].ctl) begin
        // matching stops, or done on both sides
        side_take = 2'b11;
        emit = 1'b1;
        emit_token[1] = crd[0];
        emit_token[2] = crd[0];
        done_d = crd[0].ctl == CTL_DONE;
      end else begin
        error_found = 1'b1;
        error_code  = SERR_STOP;
      end
    end

    // a drop needs no output room
    if (!active || error_found || (emit && !out_room)) begin
      side_take = '0;
      emit = 1'b0;
      done_d = done_q;
    end
  end

  assign pop[0] = side_take[0];
  assign pop[1] = side_take[0] && input_used[1];
  assign pop[2] = side_take[1];
  assign pop[3] = side_take[1] && input_used[3];

  // outputs
  always_comb begin
    out_valid_d = out_valid_q & ~out_ready_i;
    out_token_d = out_token_q;
    if (emit) begin
      for (int k = 0; k < N_OUT; k++) begin
        if (out_en[k]) begin
          out_valid_d[k] = 1'b1;
          out_token_d[k] = emit_token[k];
        end
      end
    end
  end

  // errors
  always_comb begin
    err_d = err_q;
    if (cfg_i.enable && !err_q.valid && !done_q && error_found) begin
      err_d.valid = 1'b1;
      err_d.code  = error_code;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_token_q <= '0;
      done_q <= 1'b0;
      err_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= '0;
      out_token_q <= '0;
      done_q <= 1'b0;
      err_q <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      out_token_q <= out_token_d;
      done_q <= done_d;
      err_q <= err_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_token_o = out_token_q;
  assign err_o = err_q;

  // assertions
  `FB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FB_ASSERT(disabled_output_idle, (out_valid_o & ~out_en) == '0)
  `FB_ASSERT(take_needs_valid, !side_take[0] && !side_take[1] || both_valid)
  `FB_ASSERT(unordered_never_taken, (side_take & side_unordered) == '0)

  for (genvar k = 0; k < N_OUT; k++) begin : gen_out_check
    fb_stream_check #(
        .CRD_STREAM (k == OUT_CRD),
        .FLAT_SINGLE(1'b0)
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

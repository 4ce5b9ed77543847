`include "fb_assert.svh"

module fb_scanner_task
  import fb_pkg::*;
  import fb_scanner_pkg::*;
#(
    parameter int unsigned TASK_DEPTH   = 4,
    parameter int unsigned WORD_INDEX_W = DATA_W
) (
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              flush_i,
    input  fb_root_mode_e                     root_i,
    input  logic           [      DATA_W-1:0] dim_i,
    input  logic                              run_i,
    input  logic                              mode_bad_i,
    input  logic                              mode_lookup_i,
    input  logic                              mode_gather_i,
    input  logic                              mode_bv_i,
    input  task_kind_e                        data_kind_i,
    input  logic                              in_valid_i,
    input  fb_token_t                         in_token_i,
    output logic                              in_ready_o,
    output logic                              seg_cmd_valid_o,
    output logic           [WORD_INDEX_W-1:0] seg_cmd_first_o,
    output logic           [WORD_INDEX_W-1:0] seg_cmd_last_o,
    input  logic                              seg_cmd_ready_i,
    output fb_stream_err_e                    decode_err_o,
    output logic                              task_valid_o,
    output queued_task_t                      task_o,
    input  logic                              task_pop_i
);

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned QUARTER_W = DATA_W / 4;
  // a dense value index past these bounds lies outside every tile
  localparam int unsigned DENSE_REF_BITS = 14;
  localparam int unsigned DENSE_DIM_BITS = 18;

  typedef enum logic [1:0] {
    ROOT_SCAN = 2'd0,
    ROOT_END  = 2'd1,
    ROOT_IDLE = 2'd2
  } root_state_e;

  // input
  logic in_head_valid;
  fb_token_t in_head;
  logic in_pop;

  fb_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(IN_FIFO_DEPTH)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_token_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(in_head_valid),
      .out_data_o (in_head),
      .out_ready_i(in_pop),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // decode
  root_state_e root_state_q;
  root_state_e root_state_d;
  logic input_done_q;
  logic input_done_d;
  logic decode_valid;
  task_t decode_task;
  fb_stream_err_e decode_err;
  logic decode_fire;
  logic scalar_error;

  fb_scalar_check u_scalar (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .element_i(in_pop && in_head.ctl inside {CTL_DATA, CTL_EMPTY}),
      .stop_i   (in_pop && fb_is_stop(in_head.ctl)),
      .done_i   (in_head_valid && in_head.ctl == CTL_DONE),
      .error_o  (scalar_error)
  );

  always_comb begin
    logic [1:0] level;
    level = fb_stop_level(in_head.ctl);
    decode_valid = 1'b0;
    decode_err = SERR_NONE;
    decode_task = '0;
    decode_task.kind = data_kind_i;

    if (root_i == ROOT_ONCE) begin
      decode_valid = run_i && !mode_bad_i && (root_state_q != ROOT_IDLE);
      if (root_state_q == ROOT_END) begin
        decode_task.kind = TASK_DONE;
      end
    end else if (run_i && !mode_bad_i && in_head_valid && !input_done_q) begin
      decode_valid = 1'b1;
      unique case (in_head.ctl)
        CTL_DATA, CTL_EMPTY: begin
          if (root_i == ROOT_PER_TOKEN) begin
            decode_task.index = '0;
          end else begin
            // a gather row is the next one of the region, whatever the reference
            decode_task.index = mode_gather_i ? '0 : in_head.data;
            if (in_head.ctl == CTL_EMPTY) begin
              decode_task.kind = mode_lookup_i ? TASK_ZERO : TASK_EMPTY;
            end
          end
        end
        CTL_DONE: begin
          decode_task.kind = TASK_DONE;
          if (scalar_error) begin
            decode_valid = 1'b0;
            decode_err   = SERR_STOP;
          end
        end
        CTL_RSVD: begin
          decode_valid = 1'b0;
          decode_err   = SERR_RESERVED;
        end
        default: begin
          decode_task.kind = TASK_STOP;
          if (mode_lookup_i) begin
            decode_task.level = level;
          end else if (level == 2'd3) begin
            decode_valid = 1'b0;
            decode_err   = SERR_STOP;
          end else begin
            decode_task.level = level + 1'b1;
          end
        end
      endcase
    end
  end

  // segment pair words go to the fetcher as the ref is decoded
  assign seg_cmd_valid_o = decode_fire && (decode_task.kind == TASK_SCAN);
  assign seg_cmd_first_o = {1'b0, decode_task.index[DATA_W-1:1]};
  assign seg_cmd_last_o  = {1'b0, decode_task.index[DATA_W-1:1]} + decode_task.index[0];

  // decoded task register, then the dense multiply in three stages
  logic mul_advance;
  logic mul0_valid_q;
  task_t mul0_task_q;
  logic mul1_valid_q;
  task_t mul1_task_q;
  logic [HALF_W+QUARTER_W-1:0] mul1_low_a_q;
  logic [HALF_W+QUARTER_W-1:0] mul1_low_b_q;
  logic [HALF_W-1:0] mul1_cross_a_q;
  logic [QUARTER_W-1:0] mul1_cross_b_q;
  logic [HALF_W-1:0] mul1_cross_c_q;
  logic [QUARTER_W-1:0] mul1_cross_d_q;
  logic mul2_valid_q;
  task_t mul2_task_q;
  logic [DATA_W-1:0] mul2_low_q;
  logic [HALF_W-1:0] mul2_cross_q;
  logic mul3_valid_q;
  task_t mul3_task_q;
  logic [DATA_W-1:0] mul3_product_q;
  logic task_in_ready;

  assign mul_advance = run_i && (!mul3_valid_q || task_in_ready);
  assign decode_fire = decode_valid && mul_advance
      && (decode_task.kind != TASK_SCAN || seg_cmd_ready_i);
  assign in_pop = decode_fire && (root_i != ROOT_ONCE);

  always_comb begin
    root_state_d = root_state_q;
    input_done_d = input_done_q;
    if (decode_fire && root_i == ROOT_ONCE) begin
      root_state_d = (root_state_q == ROOT_SCAN) ? ROOT_END : ROOT_IDLE;
    end
    if (in_pop && decode_task.kind == TASK_DONE) begin
      input_done_d = 1'b1;
    end
    if (flush_i) begin
      root_state_d = ROOT_SCAN;
      input_done_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_state_q <= ROOT_SCAN;
      input_done_q <= 1'b0;
      mul0_valid_q <= 1'b0;
      mul1_valid_q <= 1'b0;
      mul2_valid_q <= 1'b0;
      mul3_valid_q <= 1'b0;
    end else begin
      root_state_q <= root_state_d;
      input_done_q <= input_done_d;
      if (flush_i) begin
        mul0_valid_q <= 1'b0;
        mul1_valid_q <= 1'b0;
        mul2_valid_q <= 1'b0;
        mul3_valid_q <= 1'b0;
      end else if (mul_advance) begin
        mul0_valid_q <= decode_fire;
        mul1_valid_q <= mul0_valid_q;
        mul2_valid_q <= mul1_valid_q;
        mul3_valid_q <= mul2_valid_q;
      end
    end
  end

  // A local copy of the dimension keeps the far configuration register off
  // the multiply. A task reaches the multiply two cycles after a start at the
  // earliest, when the copy has settled.
  localparam int unsigned BIT_INDEX_W = $clog2(BV_WORD_BITS);
  localparam int unsigned FIBER_WORD_W = $clog2(BV_DIM_MAX / BV_WORD_BITS) + 1;

  logic [DATA_W-1:0] dim_words;
  logic [DATA_W-1:0] dim_last_word;
  logic [DATA_W-1:0] stride_q;
  logic [DATA_W-1:0] span_q;

  // A bitvector fiber takes W = ceil(DIM / 64) words. Only 11 bits of W are
  // formed, to keep the path from the configuration short, because a DIM
  // above 65,536 fails the configuration check.
  assign dim_words = DATA_W'(dim_i[BIT_INDEX_W+:FIBER_WORD_W]
      + FIBER_WORD_W'(|dim_i[BIT_INDEX_W-1:0]));
  assign dim_last_word = DATA_W'(dim_i[BIT_INDEX_W+:FIBER_WORD_W]
      - FIBER_WORD_W'(dim_i[BIT_INDEX_W-1:0] == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stride_q <= '0;
      span_q   <= '0;
    end else begin
      stride_q <= mode_bv_i ? dim_words : dim_i;
      span_q   <= mode_bv_i ? dim_last_word : dim_i;
    end
  end

  `FB_ASSERT(stride_settled, mul0_valid_q |-> span_q == (mode_bv_i ? dim_last_word : dim_i))

  // The ref times dim product keeps its low 32 bits. A dense value index
  // beyond a tile is flagged here, since the high product bits are dropped.
  always_ff @(posedge clk_i) begin
    if (mul_advance) begin
      mul0_task_q <= decode_task;
      mul0_task_q.outside <= (|decode_task.index[DATA_W-1:DENSE_REF_BITS] && |dim_i)
          || (|dim_i[DATA_W-1:DENSE_DIM_BITS] && |decode_task.index);
      // The partial products are at most 16 x 8, because a whole 16 x 16
      // multiply does not fit one cycle at the slow corner.
      mul1_task_q <= mul0_task_q;
      mul1_low_a_q <= mul0_task_q.index[HALF_W-1:0] * stride_q[QUARTER_W-1:0];
      mul1_low_b_q <= mul0_task_q.index[HALF_W-1:0] * stride_q[HALF_W-1:QUARTER_W];
      mul1_cross_a_q <= HALF_W'(mul0_task_q.index[HALF_W-1:0] * stride_q[HALF_W+QUARTER_W-1:HALF_W]);
      mul1_cross_b_q <= QUARTER_W'(mul0_task_q.index[QUARTER_W-1:0]
          * stride_q[DATA_W-1:HALF_W+QUARTER_W]);
      mul1_cross_c_q <= HALF_W'(mul0_task_q.index[DATA_W-1:HALF_W] * stride_q[QUARTER_W-1:0]);
      mul1_cross_d_q <= QUARTER_W'(mul0_task_q.index[HALF_W+QUARTER_W-1:HALF_W]
          * stride_q[HALF_W-1:QUARTER_W]);

      // partial sums
      mul2_task_q <= mul1_task_q;
      mul2_low_q <= DATA_W'(mul1_low_a_q) + {mul1_low_b_q, QUARTER_W'(0)};
      mul2_cross_q <= mul1_cross_a_q + mul1_cross_c_q
          + {mul1_cross_b_q + mul1_cross_d_q, QUARTER_W'(0)};

      // product
      mul3_task_q <= mul2_task_q;
      mul3_product_q <= mul2_low_q + {mul2_cross_q, HALF_W'(0)};
      if (mul2_task_q.kind == TASK_RANGE) begin
        mul3_task_q.index <= mul2_low_q + {mul2_cross_q, HALF_W'(0)};
      end
    end
  end

  // task queue
  // The end of a range is added on the way in, so that no adder sits between
  // the queue head and the fiber register.
  queued_task_t task_push;

  assign task_push.work = mul3_task_q;
  assign task_push.base = mul3_product_q;
  assign task_push.range_end = {1'b0, mul3_product_q} + {1'b0, span_q};

  fb_fifo #(
      .WIDTH($bits(queued_task_t)),
      .DEPTH(TASK_DEPTH)
  ) u_task_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (mul3_valid_q && run_i),
      .in_data_i  (task_push),
      .in_ready_o (task_in_ready),
      .out_valid_o(task_valid_o),
      .out_data_o (task_o),
      .out_ready_i(task_pop_i),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign decode_err_o = decode_err;

  `FB_ASSERT(decode_clean, decode_fire |-> decode_err == SERR_NONE)

endmodule

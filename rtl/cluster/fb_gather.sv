`include "fb_assert.svh"

module fb_gather
  import fb_pkg::*;
#(
    parameter int unsigned GATHER_INPUT = 0
) (
    input  logic                                                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                flush_i,
    input  logic                                                start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // fill fields and reserved bits are not read here
    input  fb_rd_stream_cfg_t [RD_STREAMS-1:0]                  rd_stream_i,
    input  fb_region_cfg_t    [ NUM_TILES-1:0][NUM_REGIONS-1:0] region_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [ NUM_TILES-1:0][NUM_REGIONS-1:0] free_i,
    input  logic                                                in_valid_i,
    input  fb_token_t                                           in_token_i,
    output logic                                                in_ready_o,
    output logic                                                req_valid_o,
    output fb_gather_req_t                                      req_o,
    input  logic                                                req_ready_i,
    output logic                                                done_o,
    output fb_unit_err_t                                        err_o
);

  localparam int unsigned LINE_BYTES_LOG2 = 5;
  localparam int unsigned ROW_BYTES_W = 16;
  localparam int unsigned STRIDE_W = DATA_W - LINE_BYTES_LOG2;
  localparam int unsigned PRODUCT_W = DATA_W + STRIDE_W;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned HALVES = DATA_W / HALF_W;
  localparam int unsigned PIECE_W = 9;
  localparam int unsigned PIECES = STRIDE_W / PIECE_W;
  localparam int unsigned PARTIAL_W = HALF_W + PIECE_W;
  localparam int unsigned SUM_W = HALF_W + STRIDE_W;
  localparam int unsigned LIMIT_W = DATA_W + 1;
  localparam int unsigned COUNT_W = LINE_SIZE_W + 2;

  typedef struct packed {
    logic                   found;
    logic [RD_STREAM_W-1:0] index;
    fb_array_loc_t          dst;
    logic [AXI_ADDR_W-1:0]  base;
    logic [STRIDE_W-1:0]    stride;
  } stream_t;

  // the stream that reads this input
  // The configuration check allows one such stream at most. The selection is
  // registered every cycle from the active copy, which is steady during a job.
  stream_t                   stream_d;
  stream_t                   stream_q;
  logic    [     DATA_W-1:0] len;
  logic    [ROW_BYTES_W-1:0] row_bytes;

  always_comb begin
    stream_d = '0;
    len = '0;
    row_bytes = '0;
    for (int s = RD_STREAMS - 1; s >= 0; s--) begin
      if (rd_stream_i[s].kind == RD_GATHER
          && rd_stream_i[s].gather_src[0] == 1'(GATHER_INPUT)) begin
        stream_d.found = 1'b1;
        stream_d.index = RD_STREAM_W'(s);
        stream_d.dst = rd_stream_i[s].dst;
        stream_d.base = rd_stream_i[s].addr;
        stream_d.stride = rd_stream_i[s].stride[DATA_W-1:LINE_BYTES_LOG2];
        len = rd_stream_i[s].len;
        row_bytes = rd_stream_i[s].row_bytes;
      end
    end
  end

  // The last offset at which a row still fits the stream's length is
  // len - row_bytes, negative when no row fits. The subtraction works on the
  // registered selection, a cycle after it, because the selection alone fills
  // most of a cycle. The first row reaches the compare four cycles after its
  // reference is taken, so the limit is settled by then.
  logic [     DATA_W-1:0] len_q;
  logic [ROW_BYTES_W-1:0] row_bytes_q;
  logic [    LIMIT_W-1:0] limit_d;
  logic [    LIMIT_W-1:0] limit_q;
  logic [LINE_SIZE_W-1:0] row_lines_d;
  logic [LINE_SIZE_W-1:0] row_lines_q;
  logic [LINE_SIZE_W-1:0] size_d;
  logic [LINE_SIZE_W-1:0] size_q;

  assign limit_d = {1'b0, len_q} - LIMIT_W'(row_bytes_q);
  assign row_lines_d = row_bytes[ROW_BYTES_W-1:LINE_BYTES_LOG2];
  assign size_d = region_i[stream_q.dst.tile][stream_q.dst.region].size;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      len_q <= '0;
      row_bytes_q <= '0;
      limit_q <= '0;
      row_lines_q <= '0;
      size_q <= '0;
    end else begin
      stream_q <= stream_d;
      len_q <= len;
      row_bytes_q <= row_bytes;
      limit_q <= limit_d;
      row_lines_q <= row_lines_d;
      size_q <= size_d;
    end
  end

  // control
  logic clear;
  logic running;
  logic advance;
  logic take;
  logic enter;
  logic issue_valid;
  logic issue_ready;
  logic issue;
  logic leave;
  logic free;

  fb_unit_err_t err_d;
  fb_unit_err_t err_q;
  logic done_q;
  logic [COUNT_W-1:0] reserved_d;
  logic [COUNT_W-1:0] reserved_q;
  logic room_d;
  logic room_q;

  // pipeline: token, partial products, partial sums, product, checked row
  logic s1_valid_q;
  logic s1_done_q;
  logic [DATA_W-1:0] s1_ref_q;
  logic s2_valid_q;
  logic s2_done_q;
  logic [PARTIAL_W-1:0] s2_partial_q[HALVES][PIECES];
  logic s3_valid_q;
  logic s3_done_q;
  logic [SUM_W-1:0] s3_sum_q[HALVES];
  logic s4_valid_q;
  logic s4_done_q;
  logic [PRODUCT_W-1:0] s4_product_q;
  logic s5_valid_q;
  logic s5_done_q;
  logic s5_fail_q;
  logic [AXI_ADDR_W-1:0] s5_addr_q;

  assign clear = flush_i || start_i;
  assign running = stream_q.found && !err_q.valid;

  // A row leaves the last stage only with room in the region, and nothing
  // moves behind a row that waits, so references queue in arrival order.
  assign issue_valid = running && s5_valid_q && !s5_done_q && !s5_fail_q && room_q;
  assign issue = issue_valid && issue_ready;
  assign leave = issue || (running && s5_valid_q && s5_done_q);
  assign advance = !s5_valid_q || leave;

  assign in_ready_o = running && advance;
  assign take = in_valid_i && in_ready_o;
  assign enter = take && (in_token_i.ctl == CTL_DATA || in_token_i.ctl == CTL_DONE);

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (clear) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= enter;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  // stage payloads, not reset
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_done_q <= in_token_i.ctl == CTL_DONE;
      s1_ref_q  <= in_token_i.data;

      // The partial products are 16 x 9, because a 16 x 16 multiply does
      // not fit one cycle at the slow corner.
      s2_done_q <= s1_done_q;
      for (int h = 0; h < HALVES; h++) begin
        for (int p = 0; p < PIECES; p++) begin
          s2_partial_q[h][p] <= s1_ref_q[HALF_W*h+:HALF_W] * stream_q.stride[PIECE_W*p+:PIECE_W];
        end
      end

      // partial sums
      s3_done_q <= s2_done_q;
      for (int h = 0; h < HALVES; h++) begin
        s3_sum_q[h] <= SUM_W'(s2_partial_q[h][0]) + (SUM_W'(s2_partial_q[h][1]) << PIECE_W)
            + (SUM_W'(s2_partial_q[h][2]) << (2 * PIECE_W));
      end

      // product, ref x stride in units of 32 bytes
      s4_done_q <= s3_done_q;
      s4_product_q <= {s3_sum_q[1] + SUM_W'(s3_sum_q[0][SUM_W-1:HALF_W]), s3_sum_q[0][HALF_W-1:0]};

      // The row must end within the stream's length. An offset at or above
      // 2^32 always fails, so only the low product bits reach the compare.
      s5_done_q <= s4_done_q;
      s5_fail_q <= limit_q[LIMIT_W-1] || (|s4_product_q[PRODUCT_W-1:STRIDE_W])
          || {s4_product_q[STRIDE_W-1:0], LINE_BYTES_LOG2'(0)} > limit_q[DATA_W-1:0];
      s5_addr_q <= stream_q.base + AXI_ADDR_W'({s4_product_q[STRIDE_W-1:0], LINE_BYTES_LOG2'(0)});
    end
  end

  // request register
  // The request is held inverted, so that the registers' inverting outputs drive the cluster's
  // pins with no gate behind them.
  fb_gather_req_t issue_req;
  fb_gather_req_t issue_req_n;
  fb_gather_req_t req_n;

  assign issue_req.stream = stream_q.index;
  assign issue_req.addr   = s5_addr_q;
  assign issue_req_n      = ~issue_req;
  assign req_o            = ~req_n;

  fb_skid #(
      .WIDTH($bits(fb_gather_req_t))
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (issue_valid),
      .in_data_i  (issue_req_n),
      .in_ready_o (issue_ready),
      .out_valid_o(req_valid_o),
      .out_data_o (req_n),
      .out_ready_i(req_ready_i)
  );

  // room in the destination region, in lines
  // A row is reserved as it enters the request register and given back by
  // the scanner's free event. The room flag is registered for the next row,
  // so a free event counts from the following cycle.
  assign free = stream_q.found && free_i[stream_q.dst.tile][stream_q.dst.region];

  // The flush and start select between two finished room flags, so they stay
  // off the adders and reach only the last mux.
  logic [COUNT_W-1:0] reserved_next;

  always_comb begin
    reserved_next = reserved_q;
    if (issue) reserved_next = reserved_next + COUNT_W'(row_lines_q);
    if (free) reserved_next = reserved_next - COUNT_W'(row_lines_q);
    reserved_d = clear ? '0 : reserved_next;
    room_d = clear ? COUNT_W'(row_lines_q) <= COUNT_W'(size_q)
        : reserved_next + COUNT_W'(row_lines_q) <= COUNT_W'(size_q);
  end

  // references without stops
  logic scalar_error;

  fb_scalar_check u_scalar (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (clear),
      .element_i(take && in_token_i.ctl inside {CTL_DATA, CTL_EMPTY}),
      .stop_i   (take && fb_is_stop(in_token_i.ctl)),
      .done_i   (take && in_token_i.ctl == CTL_DONE),
      .error_o  (scalar_error)
  );

  // done and errors
  always_comb begin
    err_d = err_q;
    if (!err_q.valid && running) begin
      if (s5_valid_q && !s5_done_q && s5_fail_q) begin
        err_d.valid = 1'b1;
        err_d.code  = SERR_REGION;
      end else if (take && in_token_i.ctl == CTL_RSVD) begin
        err_d.valid = 1'b1;
        err_d.code  = SERR_RESERVED;
      end else if (scalar_error) begin
        err_d.valid = 1'b1;
        err_d.code  = SERR_STOP;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      room_q <= 1'b0;
      done_q <= 1'b0;
      err_q <= '0;
    end else begin
      reserved_q <= reserved_d;
      room_q <= room_d;
      if (clear) begin
        done_q <= 1'b0;
        err_q  <= '0;
      end else begin
        done_q <= done_q || (leave && s5_done_q);
        err_q  <= err_d;
      end
    end
  end

  // the input is done once its done has passed every row ahead of it to the dma
  assign done_o = done_q && !req_valid_o;
  assign err_o  = err_q;

  // assertions
`ifdef FB_ASSERTIONS_ON
  logic [COUNT_W-1:0] free_lines;
  logic               settled;

  assign free_lines = COUNT_W'(size_q) - reserved_q;
  assign settled = stream_q == stream_d && len_q == len && row_bytes_q == row_bytes
      && row_lines_q == row_lines_d && size_q == size_d;

  `FB_ASSERT_STABLE(req_stable, req_valid_o, req_ready_i || flush_i || start_i, req_o)
  `FB_ASSERT(config_settled, s1_valid_q |-> settled)
  `FB_ASSERT(limit_settled, s4_valid_q |-> limit_q == limit_d)
  `FB_ASSERT(free_not_negative, reserved_q <= COUNT_W'(size_q))
  `FB_ASSERT(free_within_size, free && !clear |-> reserved_q >= COUNT_W'(row_lines_q))
  `FB_ASSERT(room_exact, s5_valid_q |-> room_q == (free_lines >= COUNT_W'(row_lines_q)))
  `FB_ASSERT(issue_with_room, issue |-> reserved_q + COUNT_W'(row_lines_q) <= COUNT_W'(size_q))
  `FB_ASSERT_KNOWN(control_known, {in_ready_o, req_valid_o, done_o, err_o.valid})
`endif

endmodule

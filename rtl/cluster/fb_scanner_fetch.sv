`include "fb_assert.svh"

module fb_scanner_fetch
  import fb_pkg::*;
#(
    parameter int unsigned WORD_INDEX_W = 32,
    parameter int unsigned BUF_DEPTH = 8,
    parameter int unsigned CMD_DEPTH = 4
) (
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    flush_i,
    input  logic                    pop_i,
    input  logic                    defer_i,
    input  logic                    close_i,
    input  logic                    cut_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a cut leaves at most a buffer's worth outstanding
    input  logic [WORD_INDEX_W-1:0] cut_left_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    cmd_valid_i,
    input  logic [WORD_INDEX_W-1:0] cmd_first_i,
    input  logic [WORD_INDEX_W-1:0] cmd_last_i,
    output logic                    cmd_ready_o,
    output logic                    req_valid_o,
    output logic [ TILE_ADDR_W-1:0] req_offset_o,
    output logic                    req_pop_o,
    input  logic                    req_take_i,
    input  logic                    rsp_valid_i,
    input  logic [      WORD_W-1:0] rsp_data_i,
    input  logic                    rsp_err_i,
    output logic                    word_valid_o,
    output logic [      WORD_W-1:0] word_data_o,
    output logic                    word_err_o,
    input  logic                    word_pop_i,
    output logic                    range_err_o,
    output logic                    stuck_o
);

  localparam int unsigned CMD_W = 2 * WORD_INDEX_W;
  localparam int unsigned CREDIT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned AHEAD_W = $clog2(BUF_DEPTH + 3);

  logic cmd_valid;
  logic [CMD_W-1:0] cmd_data;
  logic cmd_pop;
  logic [WORD_INDEX_W-1:0] cmd_first;
  logic [WORD_INDEX_W-1:0] cmd_last;

  logic active_q;
  logic active_d;
  logic [WORD_INDEX_W-1:0] next_q;
  logic [WORD_INDEX_W-1:0] next_d;
  logic issued_valid_q;
  logic issued_valid_d;
  logic [WORD_INDEX_W-1:0] issued_q;
  logic [WORD_INDEX_W-1:0] issued_d;
  logic [CREDIT_W-1:0] reserved_q;
  logic [CREDIT_W-1:0] reserved_d;
  logic range_err_q;
  logic range_err_d;
  logic popping_q;
  logic popping_d;
  logic [AHEAD_W-1:0] ahead_q;
  logic [AHEAD_W-1:0] ahead_d;
  logic [CREDIT_W-1:0] drop_q;
  logic [CREDIT_W-1:0] drop_d;

  logic [WORD_INDEX_W-1:0] word;
  logic skip;
  logic outside;
  logic advance;
  logic last_word;
  logic word_take;
  logic buf_ready;
  logic abort;
  logic buf_valid;
  logic buf_pop;
  logic drop_pop;

  // word ranges
  fb_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (cmd_valid_i),
      .in_data_i  ({cmd_last_i, cmd_first_i}),
      .in_ready_o (cmd_ready_o),
      .out_valid_o(cmd_valid),
      .out_data_o (cmd_data),
      .out_ready_i(cmd_pop),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cmd_first = cmd_data[WORD_INDEX_W-1:0];
  assign cmd_last = cmd_data[CMD_W-1:WORD_INDEX_W];

  // range walk
  // A word equal to the last one issued is skipped: the consumer still holds it.
  // A deferring consumer holds no word across ranges, so it gets every word.
  assign word = active_q ? next_q : cmd_first;
  assign skip = issued_valid_q && (word == issued_q) && !defer_i;
  assign outside = |word[WORD_INDEX_W-1:TILE_ADDR_W];
  assign req_valid_o = cmd_valid
      && (popping_q || (!skip && !outside && (reserved_q != CREDIT_W'(BUF_DEPTH))));
  assign advance = cmd_valid && !popping_q && (skip || req_take_i);
  assign last_word = advance && (word == cmd_last);
  assign word_take = req_take_i && !popping_q;

  // A popping fetcher frees each range after its last word has been taken.
  // The pop covers the range's whole last line, because rows fill whole lines.
  assign req_pop_o = popping_q;
  assign req_offset_o = popping_q ? {cmd_last[TILE_ADDR_W-1:2], 2'b11} : word[TILE_ADDR_W-1:0];
  assign cmd_pop = pop_i ? (popping_q && req_take_i) : (last_word || abort);

  // A cut closes the oldest open range early. While that range is still being
  // issued it is dropped from the walk, and every word outstanding belongs to it.
  assign abort = cut_i && (ahead_q == '0) && !last_word;
  assign drop_pop = (drop_q != '0) && buf_valid;
  assign buf_pop = drop_pop || (word_pop_i && word_valid_o);
  assign word_valid_o = buf_valid && (drop_q == '0);
  assign stuck_o = cmd_valid && !popping_q && !skip && outside && (reserved_q == '0)
      && (drop_q == '0) && (ahead_q == '0);

  always_comb begin
    active_d = active_q;
    next_d = next_q;
    issued_valid_d = issued_valid_q;
    issued_d = issued_q;
    reserved_d = reserved_q;
    popping_d = popping_q;
    ahead_d = ahead_q;
    drop_d = drop_q;
    range_err_d = range_err_q || (cmd_valid && !popping_q && !skip && outside && !defer_i);

    if (advance || abort) begin
      active_d = !last_word && !abort;
      next_d   = word + 1'b1;
    end
    if (word_take) begin
      issued_valid_d = 1'b1;
      issued_d = word;
    end
    if (word_take && !buf_pop) begin
      reserved_d = reserved_q + 1'b1;
    end else if (!word_take && buf_pop) begin
      reserved_d = reserved_q - 1'b1;
    end

    // ranges issued in full and not yet closed
    if (defer_i && last_word && !(close_i && !abort)) begin
      ahead_d = ahead_q + 1'b1;
    end else if (!last_word && close_i && !abort) begin
      ahead_d = ahead_q - 1'b1;
    end

    if (drop_pop) begin
      drop_d = drop_q - 1'b1;
    end
    if (abort) begin
      drop_d = reserved_d;
    end else if (cut_i) begin
      drop_d = drop_d + CREDIT_W'(cut_left_i);
    end

    // the next range holds other words at the same offsets, so none is skipped
    if (last_word && pop_i) begin
      popping_d = 1'b1;
    end
    if (popping_q && req_take_i) begin
      popping_d = 1'b0;
      issued_valid_d = 1'b0;
    end

    if (flush_i) begin
      active_d = 1'b0;
      issued_valid_d = 1'b0;
      reserved_d = '0;
      range_err_d = 1'b0;
      popping_d = 1'b0;
      ahead_d = '0;
      drop_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      next_q <= '0;
      issued_valid_q <= 1'b0;
      issued_q <= '0;
      reserved_q <= '0;
      range_err_q <= 1'b0;
      popping_q <= 1'b0;
      ahead_q <= '0;
      drop_q <= '0;
    end else begin
      active_q <= active_d;
      next_q <= next_d;
      issued_valid_q <= issued_valid_d;
      issued_q <= issued_d;
      reserved_q <= reserved_d;
      range_err_q <= range_err_d;
      popping_q <= popping_d;
      ahead_q <= ahead_d;
      drop_q <= drop_d;
    end
  end

  assign range_err_o = range_err_q;

  // read data, room reserved at issue
  fb_fifo #(
      .WIDTH(WORD_W + 1),
      .DEPTH(BUF_DEPTH)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (rsp_valid_i),
      .in_data_i  ({rsp_err_i, rsp_data_i}),
      .in_ready_o (buf_ready),
      .out_valid_o(buf_valid),
      .out_data_o ({word_err_o, word_data_o}),
      .out_ready_i(buf_pop),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `FB_ASSERT(take_requested, req_take_i |-> req_valid_o)
  `FB_ASSERT(rsp_has_room, rsp_valid_i |-> buf_ready)
  `FB_ASSERT(range_ordered, cmd_valid |-> cmd_first <= cmd_last)
  `FB_ASSERT(credit_bounded, reserved_q <= CREDIT_W'(BUF_DEPTH))
  `FB_ASSERT(pop_only_popping, popping_q |-> pop_i)
  `FB_ASSERT(cut_needs_defer, close_i || cut_i |-> defer_i)
  `FB_ASSERT(cut_closes, cut_i |-> close_i)
  `FB_ASSERT(drop_bounded, drop_q <= reserved_q)
  `FB_ASSERT(close_has_range, close_i && !cut_i |-> ahead_q != '0 || last_word)

`ifdef FB_ASSERTIONS_ON
  // A pop frees exactly the range just read, after its last word and before
  // any word of the next range.
  logic [WORD_INDEX_W-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (flush_i || (popping_q && req_take_i)) begin
      taken_q <= '0;
    end else if (word_take) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  `FB_ASSERT(pop_after_range, popping_q && req_take_i |-> taken_q == cmd_last - cmd_first + 1'b1)
  `FB_ASSERT(range_before_pop, word_take && pop_i |-> taken_q == word - cmd_first)
`endif

endmodule

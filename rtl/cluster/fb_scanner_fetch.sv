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
    output logic                    word_valid_o,
    output logic [      WORD_W-1:0] word_data_o,
    input  logic                    word_pop_i,
    output logic                    range_err_o
);

  localparam int unsigned CMD_W = 2 * WORD_INDEX_W;
  localparam int unsigned CREDIT_W = $clog2(BUF_DEPTH + 1);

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

  logic [WORD_INDEX_W-1:0] word;
  logic skip;
  logic outside;
  logic advance;
  logic last_word;
  logic word_take;
  logic buf_ready;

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
  assign word = active_q ? next_q : cmd_first;
  assign skip = issued_valid_q && (word == issued_q);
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
  assign cmd_pop = pop_i ? (popping_q && req_take_i) : last_word;

  always_comb begin
    active_d = active_q;
    next_d = next_q;
    issued_valid_d = issued_valid_q;
    issued_d = issued_q;
    reserved_d = reserved_q;
    popping_d = popping_q;
    range_err_d = range_err_q || (cmd_valid && !popping_q && !skip && outside);

    if (advance) begin
      active_d = !last_word;
      next_d   = word + 1'b1;
    end
    if (word_take) begin
      issued_valid_d = 1'b1;
      issued_d = word;
    end
    if (word_take && !(word_pop_i && word_valid_o)) begin
      reserved_d = reserved_q + 1'b1;
    end else if (!word_take && word_pop_i && word_valid_o) begin
      reserved_d = reserved_q - 1'b1;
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
    end else begin
      active_q <= active_d;
      next_q <= next_d;
      issued_valid_q <= issued_valid_d;
      issued_q <= issued_d;
      reserved_q <= reserved_d;
      range_err_q <= range_err_d;
      popping_q <= popping_d;
    end
  end

  assign range_err_o = range_err_q;

  // read data, room reserved at issue
  fb_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(BUF_DEPTH)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (rsp_valid_i),
      .in_data_i  (rsp_data_i),
      .in_ready_o (buf_ready),
      .out_valid_o(word_valid_o),
      .out_data_o (word_data_o),
      .out_ready_i(word_pop_i),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `FB_ASSERT(take_requested, req_take_i |-> req_valid_o)
  `FB_ASSERT(rsp_has_room, rsp_valid_i |-> buf_ready)
  `FB_ASSERT(range_ordered, cmd_valid |-> cmd_first <= cmd_last)
  `FB_ASSERT(credit_bounded, reserved_q <= CREDIT_W'(BUF_DEPTH))
  `FB_ASSERT(pop_only_popping, popping_q |-> pop_i)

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

`include "fb_assert.svh"

module fb_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               flush_i,
    input  logic               in_valid_i,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               in_ready_o,
    output logic               out_valid_o,
    output logic [  WIDTH-1:0] out_data_o,
    input  logic               out_ready_i,
    output logic [COUNT_W-1:0] count_o
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] write_ptr_d;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] read_ptr_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic in_ready_q;
  logic in_ready_d;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_q;
  assign pop  = out_valid_o && out_ready_i;

  // pointers and count
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    count_d = count_q;
    if (push) begin
      write_ptr_d = (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d = '0;
      count_d = '0;
    end
  end

  // The ready is formed from the registered count, with the push as a late select, to keep a
  // push that depends on a grant off the count's adder.
  assign in_ready_d = flush_i || pop || (push ? (count_q != FULL_COUNT - 1'b1) : in_ready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      in_ready_q <= 1'b1;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      count_q <= count_d;
      in_ready_q <= in_ready_d;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o = in_ready_q;
  assign out_valid_o = count_q != '0;
  assign out_data_o = (32'(read_ptr_q) < DEPTH) ? storage_q[read_ptr_q] : '0;
  assign count_o = count_q;

  `FB_ASSERT_INIT(depth_positive, DEPTH >= 1)
  `FB_ASSERT(ready_exact, in_ready_q == (count_q != FULL_COUNT))
  `FB_ASSERT(no_overflow, !(in_valid_i && in_ready_o && count_q == FULL_COUNT))
  `FB_ASSERT(no_underflow, !(out_ready_i && out_valid_o && count_q == '0))
  `FB_ASSERT(out_stable, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                         (out_data_o))
  `FB_ASSERT_KNOWN(control_known, {in_valid_i, out_ready_i, flush_i})

endmodule

`include "fb_assert.svh"

module fb_merge_node
  import fb_pkg::*;
#(
    parameter  int unsigned DEPTH   = 6,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           flush_i,
    input  logic           int_i,
    input  logic           a_valid_i,
    input  fb_merge_elem_t a_elem_i,
    output logic           a_pop_o,
    input  logic           b_valid_i,
    input  fb_merge_elem_t b_elem_i,
    output logic           b_pop_o,
    output logic           out_valid_o,
    output fb_merge_elem_t out_elem_o,
    input  logic           out_pop_i
);

  // a decide stage, then two adder stages that keep results in order
  typedef struct packed {
    logic              valid;
    logic              last;
    logic              add;
    logic [DATA_W-1:0] crd;
    logic [DATA_W-1:0] first;
    logic [DATA_W-1:0] second;
  } stage_t;

  logic                         fire;
  logic                         take_a;
  logic                         take_b;
  logic           [COUNT_W-1:0] reserved_q;
  stage_t                       decide_q;
  stage_t                       align_q;
  stage_t                       sum_q;
  logic           [ DATA_W-1:0] int_sum_d;
  logic                         fp_valid;
  logic                         fp_valid_out;
  logic           [ DATA_W-1:0] fp_sum;
  logic                         push;
  fb_merge_elem_t               push_elem;
  logic                         fifo_ready;

  // the smaller coordinate leaves first and equal ones are added
  always_comb begin
    take_a = 1'b0;
    take_b = 1'b0;
    if (a_elem_i.last || b_elem_i.last) begin
      take_a = !a_elem_i.last || b_elem_i.last;
      take_b = !b_elem_i.last || a_elem_i.last;
    end else begin
      take_a = a_elem_i.crd <= b_elem_i.crd;
      take_b = b_elem_i.crd <= a_elem_i.crd;
    end
  end

  assign fire = a_valid_i && b_valid_i && reserved_q < COUNT_W'(DEPTH);
  assign a_pop_o = fire && take_a;
  assign b_pop_o = fire && take_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      decide_q <= '0;
      align_q <= '0;
      sum_q <= '0;
    end else if (flush_i) begin
      reserved_q <= '0;
      decide_q <= '0;
      align_q <= '0;
      sum_q <= '0;
    end else begin
      reserved_q <= reserved_q + COUNT_W'(fire) - COUNT_W'(out_pop_i);
      decide_q.valid <= fire;
      decide_q.last <= a_elem_i.last && b_elem_i.last;
      decide_q.add <= take_a && take_b && !a_elem_i.last;
      decide_q.crd <= take_a ? a_elem_i.crd : b_elem_i.crd;
      decide_q.first <= take_a ? a_elem_i.val : b_elem_i.val;
      decide_q.second <= b_elem_i.val;
      align_q <= decide_q;
      align_q.second <= int_sum_d;
      sum_q <= align_q;
    end
  end

  // the integer sum rides in the second operand's place
  assign int_sum_d = decide_q.first + decide_q.second;
  assign fp_valid  = decide_q.valid && decide_q.add && !int_i;

  fb_fp32_add u_add (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fp_valid),
      .a_i    (decide_q.first),
      .b_i    (decide_q.second),
      .valid_o(fp_valid_out),
      .sum_o  (fp_sum)
  );

  always_comb begin
    push = sum_q.valid;
    push_elem.last = sum_q.last;
    push_elem.crd = sum_q.crd;
    push_elem.val = sum_q.first;
    if (sum_q.add) begin
      push_elem.val = int_i ? sum_q.second : fp_sum;
    end
  end

  fb_fifo #(
      .WIDTH($bits(fb_merge_elem_t)),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (push),
      .in_data_i  (push_elem),
      .in_ready_o (fifo_ready),
      .out_valid_o(out_valid_o),
      .out_data_o (out_elem_o),
      .out_ready_i(out_pop_i),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is kept in reserved_q
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `FB_ASSERT(push_has_room, push |-> fifo_ready)
  `FB_ASSERT(reserved_bounded, reserved_q <= COUNT_W'(DEPTH))
  `FB_ASSERT(fp_in_step, sum_q.valid && sum_q.add && !int_i |-> fp_valid_out)
  `FB_ASSERT(pop_has_data, out_pop_i |-> out_valid_o)
  `FB_ASSERT(take_something, fire |-> take_a || take_b)

`ifdef FB_ASSERTIONS_ON
  // coordinates leave each node in increasing order within a pass
  logic              open_q;
  logic [DATA_W-1:0] last_crd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      last_crd_q <= '0;
    end else if (flush_i) begin
      open_q <= 1'b0;
    end else if (push) begin
      open_q <= !push_elem.last;
      last_crd_q <= push_elem.crd;
    end
  end

  `FB_ASSERT(increasing_out, push && open_q && !push_elem.last |-> push_elem.crd > last_crd_q)
`endif

endmodule

`include "fb_assert.svh"

module fb_dma_first #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned GROUP = 8,
    localparam int unsigned INDEX_W = $clog2(WIDTH),
    localparam int unsigned GROUPS = WIDTH / GROUP,
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned MEMBER_W = $clog2(GROUP)
) (
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [  WIDTH-1:0] req_i,
    output logic               found_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [  WIDTH-1:0] onehot_o
);

  logic [GROUPS-1:0] group_any;
  logic [GROUP_W-1:0] group_sel;
  logic [GROUP-1:0] member_req;
  logic [MEMBER_W-1:0] member_sel;

  // two-level tree: first group with a request, then first member in it
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |req_i[g*GROUP+:GROUP];
    end
  end

  always_comb begin
    group_sel = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_sel = GROUP_W'(g);
      end
    end
  end

  assign member_req = req_i[group_sel*GROUP+:GROUP];

  always_comb begin
    member_sel = '0;
    for (int m = GROUP - 1; m >= 0; m--) begin
      if (member_req[m]) begin
        member_sel = MEMBER_W'(m);
      end
    end
  end

  assign found_o = |group_any;
  assign index_o = {group_sel, member_sel};

  always_comb begin
    onehot_o = '0;
    onehot_o[index_o] = found_o;
  end

  `FB_ASSERT_INIT(width_split, (GROUPS * GROUP == WIDTH) && (GROUPS > 1) && (GROUP > 1))
  `FB_ASSERT_ONEHOT0(result_onehot, onehot_o)
  `FB_ASSERT(result_requested, (onehot_o & ~req_i) == '0)
  `FB_ASSERT(result_lowest, found_o |-> ((req_i & (onehot_o - 1'b1)) == '0))

endmodule

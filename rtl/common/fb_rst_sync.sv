`include "fb_assert.svh"

module fb_rst_sync (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  `FB_ASSERT(assert_follows, !rst_ni |=> !rst_no, clk_i, 1'b1)
  `FB_ASSERT(release_after_two, $rose(rst_no) |-> $past(rst_ni, 1) && $past(rst_ni, 2), clk_i, 1'b1)

endmodule

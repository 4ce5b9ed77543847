`include "fb_assert.svh"

module fb_cmd_wdog (
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        run_i,
    input  logic        progress_i,
    input  logic [31:0] limit_i,
    output logic        timeout_o
);

  logic [31:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (!run_i || progress_i) begin
      count_q <= '0;
    end else if (count_q != '1) begin
      count_q <= count_q + 32'd1;
    end
  end

  assign timeout_o = run_i && limit_i != '0 && count_q >= limit_i;

  `FB_ASSERT(idle_quiet, !run_i |-> !timeout_o)

endmodule

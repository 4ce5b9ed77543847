`include "fb_assert.svh"

module fb_scalar_check (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic flush_i,
    input  logic element_i,
    input  logic stop_i,
    input  logic done_i,
    output logic error_o
);

  logic stopped_q;
  logic element_q;
  logic several_q;

  // elements taken before the first stop, counted to two
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
      element_q <= 1'b0;
      several_q <= 1'b0;
    end else if (flush_i) begin
      stopped_q <= 1'b0;
      element_q <= 1'b0;
      several_q <= 1'b0;
    end else begin
      if (stop_i) stopped_q <= 1'b1;
      if (element_i) begin
        element_q <= 1'b1;
        several_q <= several_q || element_q;
      end
    end
  end

  // a done that closes a stream without stops and with two or more elements
  assign error_o = done_i && several_q && !stopped_q;

  `FB_ASSERT(one_token_a_cycle, !(element_i && stop_i))

endmodule

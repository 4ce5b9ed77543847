`include "fb_assert.svh"

module fb_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             flush_i,
    input  logic             in_valid_i,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             in_ready_o,
    output logic             out_valid_o,
    output logic [WIDTH-1:0] out_data_o,
    input  logic             out_ready_i
);

  logic out_valid_q;
  logic out_valid_d;
  logic [WIDTH-1:0] out_data_q;
  logic skid_valid_q;
  logic skid_valid_d;
  logic [WIDTH-1:0] skid_data_q;
  logic push;
  logic pop;
  logic out_load;

  // in_ready_o is the inverted skid valid flop
  assign push = in_valid_i && !skid_valid_q;
  assign pop = out_valid_q && out_ready_i;
  assign out_load = !out_valid_q || pop;

  always_comb begin
    out_valid_d  = out_valid_q;
    skid_valid_d = skid_valid_q;
    if (out_load) begin
      out_valid_d  = skid_valid_q || push;
      skid_valid_d = 1'b0;
    end else if (push) begin
      skid_valid_d = 1'b1;
    end
    if (flush_i) begin
      out_valid_d  = 1'b0;
      skid_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  // payload
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    // The empty skid register takes every input word, so that the output's ready, often a pin
    // of another unit, reaches only the output register's enable.
    if (!skid_valid_q) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  `FB_ASSERT(skid_implies_out, skid_valid_q |-> out_valid_q)
  `FB_ASSERT(out_stable, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                         (out_data_o))
  `FB_ASSERT_KNOWN(control_known, {in_valid_i, out_ready_i, flush_i})

endmodule

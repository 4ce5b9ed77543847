module fb_rr_arb_props #(
    parameter  int unsigned N      = 4,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         take_i
);

  logic [N-1:0] gnt;

  fb_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_i),
      .gnt_o (gnt),
      .take_i(take_i)
  );

  // grants taken by others while a request waits
  logic [N-1:0][WAIT_W-1:0] passed_q;
  logic [N-1:0]             granted_taken;

  for (genvar r = 0; r < N; r++) begin : gen_wait
    assign granted_taken[r] = gnt[r] && take_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[r] <= '0;
      end else if (!req_i[r] || granted_taken[r]) begin
        passed_q[r] <= '0;
      end else if (take_i && |gnt && passed_q[r] != WAIT_W'(N)) begin
        passed_q[r] <= passed_q[r] + 1'b1;
      end
    end

`ifdef FORMAL
    bounded_wait :
    assert property (@(posedge clk_i) !rst_ni || passed_q[r] < WAIT_W'(N));
    last_in_line :
    cover property (@(posedge clk_i) rst_ni && passed_q[r] == WAIT_W'(N - 1) && granted_taken[r]);
`endif
  end

`ifdef FORMAL
  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  grant_onehot :
  assert property (@(posedge clk_i) !rst_ni || (gnt & (gnt - 1'b1)) == '0);
  grant_requested :
  assert property (@(posedge clk_i) !rst_ni || (gnt & ~req_i) == '0);
  grant_when_request :
  assert property (@(posedge clk_i) !rst_ni || req_i == '0 || gnt != '0);
`endif

endmodule

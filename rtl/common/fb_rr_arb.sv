`include "fb_assert.svh"

module fb_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         take_i
);

  // priority mask: bit i set means requester i is at or past the pointer
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;
  logic masked_any;

  assign masked_req = req_i & mask_q;
  assign masked_any = |masked_req;

  always_comb begin
    masked_gnt = '0;
    plain_gnt  = '0;
    for (int i = 0; i < N; i++) begin
      if (masked_req[i] && !(|masked_gnt)) begin
        masked_gnt[i] = 1'b1;
      end
      if (req_i[i] && !(|plain_gnt)) begin
        plain_gnt[i] = 1'b1;
      end
    end
  end

  assign gnt_o = masked_any ? masked_gnt : plain_gnt;

  // next pointer: one past the granted requester
  always_comb begin
    mask_d = mask_q;
    if (take_i && |gnt_o) begin
      for (int i = 0; i < N; i++) begin
        mask_d[i] = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (gnt_o[j]) begin
            mask_d[i] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  `FB_ASSERT_ONEHOT0(grant_onehot, gnt_o)
  `FB_ASSERT(grant_requested, (gnt_o & ~req_i) == '0)
  `FB_ASSERT(grant_when_request, |req_i |-> |gnt_o)
  `FB_ASSERT_KNOWN(control_known, {req_i, take_i})

`ifdef FB_ASSERTIONS_ON
  // bounded wait: a waiting requester sees fewer than N grants taken by others
  localparam int unsigned WAIT_W = $clog2(N + 1);
  for (genvar g = 0; g < N; g++) begin : gen_wait
    logic [WAIT_W-1:0] passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= '0;
      end else if (!req_i[g] || (gnt_o[g] && take_i)) begin
        passed_q <= '0;
      end else if (take_i && !gnt_o[g] && passed_q != WAIT_W'(N)) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    `FB_ASSERT(bounded_wait, passed_q < WAIT_W'(N))
  end
`endif

endmodule

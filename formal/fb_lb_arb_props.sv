`include "fb_assert.svh"

module fb_lb_arb_props
  import fb_pkg::*;
#(
    localparam int unsigned WAIT_LIMIT = TILE_CLIENTS - 1,
    localparam int unsigned WAIT_W     = $clog2(TILE_CLIENTS + 1)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [TILE_CLIENTS-1:0] request_i
);

  // the tile port's arbiter, wired as the tile wires it: a grant is taken
  // whenever there is one
  logic [TILE_CLIENTS-1:0] grant;

  fb_rr_arb #(
      .N(TILE_CLIENTS)
  ) u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (request_i),
      .gnt_o (grant),
      .take_i(|grant)
  );

  // cycles each client has waited with its request up
  logic [TILE_CLIENTS-1:0][WAIT_W-1:0] wait_q;
  logic [TILE_CLIENTS-1:0]             waiting;

  for (genvar c = 0; c < TILE_CLIENTS; c++) begin : gen_wait
    assign waiting[c] = request_i[c] && !grant[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[c] <= '0;
      end else if (!waiting[c]) begin
        wait_q[c] <= '0;
      end else if (wait_q[c] != WAIT_W'(TILE_CLIENTS)) begin
        wait_q[c] <= wait_q[c] + 1'b1;
      end
    end

`ifdef FORMAL
    granted_in_time :
    assert property (@(posedge clk_i) !rst_ni || wait_q[c] <= WAIT_W'(WAIT_LIMIT));
    last_chance :
    assert property (@(posedge clk_i) !rst_ni || !request_i[c] || wait_q[c] != WAIT_W'(WAIT_LIMIT) || grant[c]);
    waits_longest :
    cover property (@(posedge clk_i) rst_ni && wait_q[c] == WAIT_W'(WAIT_LIMIT) && grant[c]);
`endif

    `FB_ASSERT(granted_in_time_sva, wait_q[c] <= WAIT_W'(WAIT_LIMIT))
    `FB_ASSERT(last_chance_sva, request_i[c] && wait_q[c] == WAIT_W'(WAIT_LIMIT) |-> grant[c])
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

  one_access :
  assert property (@(posedge clk_i) !rst_ni || (grant & (grant - 1'b1)) == '0);
  access_requested :
  assert property (@(posedge clk_i) !rst_ni || (grant & ~request_i) == '0);
  access_every_cycle :
  assert property (@(posedge clk_i) !rst_ni || request_i == '0 || grant != '0);
`endif

  `FB_ASSERT(one_access_sva, $onehot0(grant))
  `FB_ASSERT(access_requested_sva, (grant & ~request_i) == '0)
  `FB_ASSERT(access_every_cycle_sva, request_i != '0 |-> grant != '0)

endmodule

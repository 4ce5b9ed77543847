`include "fb_assert.svh"

module fb_ring_check
  import fb_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  fb_ring_shadow_t                                  own_i,
    input  fb_ring_shadow_t                                  below_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the link to the cluster above is this cluster's own
    input  fb_ring_shadow_t                                  above_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [RING_LANES-1:0][XBAR_SEL_W-1:0] inject_sel_i,
    input  logic            [RING_LANES-1:0]                 eject_routed_i,
    output fb_cluster_err_t                                  err_o
);

  localparam int unsigned INDEX_W = 16;
  localparam logic [7:0] CHECK_RING = 8'd14;

  function automatic logic sends(fb_lane_mode_e mode);
    return mode == LANE_PASS || mode == LANE_INJECT;
  endfunction

  function automatic logic receives(fb_lane_mode_e mode);
    return mode == LANE_PASS || mode == LANE_EJECT;
  endfunction

  // up lanes leave toward the cluster above, down lanes toward the one below
  logic [RING_LANES-1:0] lane_bad;

  always_comb begin
    for (int l = 0; l < RING_LANES; l++) begin
      automatic logic up = l < NUM_RING_LANES;
      automatic fb_lane_mode_e mode = own_i.lane[l];
      automatic fb_lane_mode_e next = up ? above_i.lane[l] : below_i.lane[l];
      automatic fb_lane_mode_e previous = up ? below_i.lane[l] : above_i.lane[l];
      automatic logic out_in_run = up ? own_i.link_up : below_i.link_up;
      automatic logic in_in_run = up ? below_i.link_up : own_i.link_up;
      lane_bad[l] = (sends(mode) && !(out_in_run && receives(next))) ||
          (receives(mode) && !(in_in_run && sends(previous))) ||
          (inject_sel_i[l] != XBAR_NONE && mode != LANE_INJECT) ||
          (eject_routed_i[l] && mode != LANE_EJECT);
    end
  end

  // first failing lane, registered because the neighbours' copies are far away
  fb_cluster_err_t err_d, err_q;

  always_comb begin
    err_d = '0;
    for (int l = RING_LANES - 1; l >= 0; l--) begin
      if (lane_bad[l]) begin
        err_d.valid  = 1'b1;
        err_d.status = STATUS_DESCRIPTOR;
        err_d.unit   = UNIT_RING;
        err_d.info   = {CHECK_RING, 24'(l) << INDEX_W};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (clear_i) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  `FB_ASSERT(clear_hides_err, clear_i |=> !err_q.valid)
  `FB_ASSERT_KNOWN(err_known, err_q.valid)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

`include "fb_assert.svh"

module fb_scanner_port
  import fb_pkg::*;
#(
    parameter int unsigned ARRAYS = 3,
    parameter int unsigned TAG_DEPTH = 8
) (
    input  logic                                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                       flush_i,
    input  logic         [ARRAYS-1:0]                  want_i,
    input  logic         [ARRAYS-1:0][TILE_ADDR_W-1:0] offset_i,
    input  logic         [ARRAYS-1:0]                  pop_i,
    input  logic         [ARRAYS-1:0][   REGION_W-1:0] region_i,
    output logic         [ARRAYS-1:0]                  take_o,
    output fb_tile_req_t                               tile_req_o,
    input  logic                                       tile_gnt_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read data goes straight to the fetchers
    input  fb_tile_rsp_t                               tile_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [ARRAYS-1:0]                  rsp_valid_o
);

  localparam int unsigned ARRAY_W = $clog2(ARRAYS);

  fb_tile_req_t req_q;
  fb_tile_req_t req_d;
  logic [ARRAY_W-1:0] owner;
  logic [ARRAY_W-1:0] tag_head;
  logic tag_ready;
  logic tag_valid;
  logic free;
  logic load;
  logic owner_pop;

  // lowest array first: segments, then coordinates, then values
  always_comb begin
    take_o = '0;
    owner  = '0;
    for (int a = ARRAYS - 1; a >= 0; a--) begin
      if (want_i[a]) begin
        owner = ARRAY_W'(a);
      end
    end
    free = !req_q.valid || tile_gnt_i;
    load = free && tag_ready && (|want_i);
    if (load) begin
      take_o[owner] = 1'b1;
    end
  end

  assign owner_pop = (32'(owner) < ARRAYS) && pop_i[owner];

  always_comb begin
    req_d = req_q;
    if (free) begin
      req_d.valid = load;
      req_d.op = owner_pop ? TILE_POP : TILE_READ;
      req_d.region = (32'(owner) < ARRAYS) ? region_i[owner] : '0;
      req_d.offset = (32'(owner) < ARRAYS) ? offset_i[owner] : '0;
      req_d.wdata = '0;
      req_d.job = '0;
    end
    if (flush_i) begin
      req_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_d;
    end
  end

  assign tile_req_o = req_q;

  // owner of every read in flight, in issue order; a pop has no response
  fb_fifo #(
      .WIDTH(ARRAY_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (load && !owner_pop),
      .in_data_i  (owner),
      .in_ready_o (tag_ready),
      .out_valid_o(tag_valid),
      .out_data_o (tag_head),
      .out_ready_i(tile_rsp_i.valid),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    rsp_valid_o = '0;
    rsp_valid_o[tag_head] = tile_rsp_i.valid;
  end

  `FB_ASSERT(rsp_expected, tile_rsp_i.valid |-> tag_valid)
  `FB_ASSERT(gnt_requested, tile_gnt_i |-> req_q.valid)
  `FB_ASSERT_STABLE(req_held, tile_req_o.valid, tile_gnt_i || flush_i, tile_req_o)

endmodule

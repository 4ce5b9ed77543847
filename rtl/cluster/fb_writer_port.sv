`include "fb_assert.svh"

module fb_writer_port
  import fb_pkg::*;
#(
    parameter int unsigned ARRAYS = 3
) (
    input  logic                                    clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    flush_i,
    input  logic         [ARRAYS-1:0]               ready_i,
    input  logic         [ARRAYS-1:0][  WORD_W-1:0] wdata_i,
    input  logic         [ARRAYS-1:0][REGION_W-1:0] region_i,
    output logic         [ARRAYS-1:0]               take_o,
    output fb_tile_req_t                            tile_req_o,
    input  logic                                    tile_gnt_i,
    output logic         [ARRAYS-1:0]               append_o,
    output logic                                    busy_o
);

  localparam int unsigned ARRAY_W = $clog2(ARRAYS);

  fb_tile_req_t req_q;
  fb_tile_req_t req_d;
  logic [ARRAY_W-1:0] owner;
  logic [ARRAY_W-1:0] owner_q;
  logic [ARRAY_W-1:0] owner_d;
  logic free;

  // lowest array first: segments, then coordinates, then values
  always_comb begin
    owner = '0;
    for (int a = ARRAYS - 1; a >= 0; a--) begin
      if (ready_i[a]) begin
        owner = ARRAY_W'(a);
      end
    end
    free = !req_q.valid || tile_gnt_i;
    take_o = '0;
    req_d = req_q;
    owner_d = owner_q;
    if (free) begin
      take_o[owner] = |ready_i;
      owner_d = owner;
      req_d.valid = |ready_i;
      req_d.op = TILE_APPEND;
      req_d.region = region_i[owner];
      req_d.offset = '0;
      req_d.wdata = wdata_i[owner];
      req_d.job = '0;
    end
    if (flush_i) begin
      req_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      owner_q <= '0;
    end else begin
      req_q   <= req_d;
      owner_q <= owner_d;
    end
  end

  // the grant appends the held word to its array's region
  always_comb begin
    append_o = '0;
    append_o[owner_q] = tile_gnt_i;
  end

  assign tile_req_o = req_q;
  assign busy_o = req_q.valid;

  `FB_ASSERT_STABLE(req_held, req_q.valid, tile_gnt_i || flush_i, req_q)
  `FB_ASSERT(gnt_requested, tile_gnt_i |-> req_q.valid)

endmodule

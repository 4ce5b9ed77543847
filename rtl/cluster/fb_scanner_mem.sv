`include "fb_assert.svh"

module fb_scanner_mem
  import fb_pkg::*;
#(
    parameter int unsigned ARRAYS = 3,
    parameter int unsigned WORD_INDEX_W = 32,
    parameter int unsigned SEG_BUF_DEPTH = 4,
    parameter int unsigned CRD_BUF_DEPTH = 8,
    parameter int unsigned VAL_BUF_DEPTH = 8
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  fb_array_loc_t [   ARRAYS-1:0]                   loc_i,
    input  logic          [   ARRAYS-1:0]                   pop_i,
    input  logic          [   ARRAYS-1:0]                   defer_i,
    input  logic          [   ARRAYS-1:0]                   close_i,
    input  logic          [   ARRAYS-1:0]                   cut_i,
    input  logic          [   ARRAYS-1:0][WORD_INDEX_W-1:0] cut_left_i,
    input  logic          [   ARRAYS-1:0]                   cmd_valid_i,
    input  logic          [   ARRAYS-1:0][WORD_INDEX_W-1:0] cmd_first_i,
    input  logic          [   ARRAYS-1:0][WORD_INDEX_W-1:0] cmd_last_i,
    output logic          [   ARRAYS-1:0]                   cmd_ready_o,
    output logic          [   ARRAYS-1:0]                   word_valid_o,
    output logic          [   ARRAYS-1:0][      WORD_W-1:0] word_data_o,
    output logic          [   ARRAYS-1:0]                   word_err_o,
    input  logic          [   ARRAYS-1:0]                   word_pop_i,
    output logic          [   ARRAYS-1:0]                   stuck_o,
    output logic                                            err_o,
    output fb_tile_req_t  [NUM_TILES-1:0]                   tile_req_o,
    input  logic          [NUM_TILES-1:0]                   tile_gnt_i,
    input  fb_tile_rsp_t  [NUM_TILES-1:0]                   tile_rsp_i
);

  logic [ARRAYS-1:0] fetch_req_valid;
  logic [ARRAYS-1:0][TILE_ADDR_W-1:0] fetch_req_offset;
  logic [ARRAYS-1:0] fetch_req_pop;
  logic [ARRAYS-1:0] fetch_take;
  logic [ARRAYS-1:0] fetch_rsp_valid;
  logic [ARRAYS-1:0][WORD_W-1:0] fetch_rsp_data;
  logic [ARRAYS-1:0] fetch_rsp_err;
  logic [ARRAYS-1:0] rsp_err;
  logic [ARRAYS-1:0] range_err;
  logic [NUM_TILES-1:0][ARRAYS-1:0] port_want;
  logic [NUM_TILES-1:0][ARRAYS-1:0] port_take;
  logic [NUM_TILES-1:0][ARRAYS-1:0] port_rsp_valid;
  logic [ARRAYS-1:0][REGION_W-1:0] array_region;

  // one fetcher per array
  for (genvar a = 0; a < ARRAYS; a++) begin : gen_fetch
    localparam int unsigned DEPTH = (a == ARRAY_SEG) ? SEG_BUF_DEPTH
        : ((a == ARRAY_CRD) ? CRD_BUF_DEPTH : VAL_BUF_DEPTH);

    fb_scanner_fetch #(
        .WORD_INDEX_W(WORD_INDEX_W),
        .BUF_DEPTH   (DEPTH)
    ) u_fetch (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .pop_i       (pop_i[a]),
        .defer_i     (defer_i[a]),
        .close_i     (close_i[a]),
        .cut_i       (cut_i[a]),
        .cut_left_i  (cut_left_i[a]),
        .cmd_valid_i (cmd_valid_i[a]),
        .cmd_first_i (cmd_first_i[a]),
        .cmd_last_i  (cmd_last_i[a]),
        .cmd_ready_o (cmd_ready_o[a]),
        .req_valid_o (fetch_req_valid[a]),
        .req_offset_o(fetch_req_offset[a]),
        .req_pop_o   (fetch_req_pop[a]),
        .req_take_i  (fetch_take[a]),
        .rsp_valid_i (fetch_rsp_valid[a]),
        .rsp_data_i  (fetch_rsp_data[a]),
        .rsp_err_i   (fetch_rsp_err[a]),
        .word_valid_o(word_valid_o[a]),
        .word_data_o (word_data_o[a]),
        .word_err_o  (word_err_o[a]),
        .word_pop_i  (word_pop_i[a]),
        .range_err_o (range_err[a]),
        .stuck_o     (stuck_o[a])
    );

    assign array_region[a] = loc_i[a].region;
    assign fetch_take[a] = port_take[loc_i[a].tile][a];
    assign fetch_rsp_valid[a] = port_rsp_valid[loc_i[a].tile][a];
    assign fetch_rsp_data[a] = tile_rsp_i[loc_i[a].tile].rdata;
    assign fetch_rsp_err[a] = tile_rsp_i[loc_i[a].tile].err;

    // a deferring fetcher keeps the error with its word, for the consumer to judge
    assign rsp_err[a] = fetch_rsp_valid[a] && fetch_rsp_err[a] && !defer_i[a];
  end

  // one request port per tile
  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_port
    for (genvar a = 0; a < ARRAYS; a++) begin : gen_want
      assign port_want[t][a] = fetch_req_valid[a] && (loc_i[a].tile == TILE_SEL_W'(t));
    end

    fb_scanner_port #(
        .ARRAYS(ARRAYS)
    ) u_port (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .want_i     (port_want[t]),
        .offset_i   (fetch_req_offset),
        .pop_i      (fetch_req_pop),
        .region_i   (array_region),
        .take_o     (port_take[t]),
        .tile_req_o (tile_req_o[t]),
        .tile_gnt_i (tile_gnt_i[t]),
        .tile_rsp_i (tile_rsp_i[t]),
        .rsp_valid_o(port_rsp_valid[t])
    );
  end

  assign err_o = (|rsp_err) || (|range_err);

  `FB_ASSERT(take_only_wanted, (fetch_take & ~fetch_req_valid) == '0)

endmodule

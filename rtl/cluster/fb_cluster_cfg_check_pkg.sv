package fb_cluster_cfg_check_pkg;
  import fb_pkg::*;

  // walk schedule
  localparam int unsigned WALK_STEPS = XBAR_DSTS;
  localparam int unsigned DONE_STEP = WALK_STEPS + 1;
  localparam int unsigned STEP_W = $clog2(DONE_STEP + 1);
  localparam int unsigned CASE_W = 3;
  localparam int unsigned CODE_W = 8;

  // finding groups in priority order, each keeping its first failing item
  typedef enum logic [4:0] {
    G_PAST_TILE,
    G_OVERLAP,
    G_INPUT,
    G_OUTPUT,
    G_ROUTE,
    G_FILL_LENGTH,
    G_FILL_REGION,
    G_WRITE_REGION,
    G_GATHER_STREAM,
    G_GATHER_INPUT,
    G_GATHER_REGION,
    G_GATHER_SCANNER,
    G_ENC_SCANNER,
    G_ENC_WRITER,
    G_ENC_REDUCER,
    G_ENC_REGION,
    G_ENC_RD,
    G_ENC_SOURCE,
    G_ENC_WR,
    G_OUT_REGION,
    G_OUT_WRITER,
    G_MERGE,
    G_SCANNER_ARRAY,
    G_WRITE_SOURCE,
    G_WRITE_SHARED,
    G_ARRAY_SHARED,
    G_WRITE_DRAIN,
    G_BITVECTOR,
    G_COUNT
  } group_e;

  localparam int unsigned GROUPS = int'(G_COUNT);

  typedef struct packed {
    logic              valid;
    logic [STEP_W-1:0] item;
    logic [CASE_W-1:0] detail;
  } record_t;

  function automatic logic [CODE_W-1:0] group_code(group_e group);
    unique case (group)
      G_PAST_TILE: return 8'd2;
      G_OVERLAP: return 8'd3;
      G_INPUT: return 8'd4;
      G_OUTPUT: return 8'd5;
      G_ROUTE: return 8'd6;
      G_FILL_LENGTH: return 8'd7;
      G_FILL_REGION: return 8'd8;
      G_WRITE_REGION: return 8'd9;
      G_GATHER_STREAM, G_GATHER_INPUT, G_GATHER_REGION, G_GATHER_SCANNER: return 8'd10;
      G_ENC_SCANNER, G_ENC_WRITER, G_ENC_REDUCER, G_ENC_REGION, G_ENC_RD, G_ENC_SOURCE, G_ENC_WR:
      return 8'd11;
      G_OUT_REGION, G_OUT_WRITER: return 8'd12;
      G_MERGE: return 8'd13;
      G_SCANNER_ARRAY: return 8'd15;
      G_WRITE_SOURCE: return 8'd16;
      G_WRITE_SHARED: return 8'd17;
      G_ARRAY_SHARED: return 8'd18;
      G_WRITE_DRAIN: return 8'd19;
      default: return 8'd20;
    endcase
  endfunction

  // the bitvector group records scanner u as item SCANNER_STEP + u, writer w as item w
  function automatic logic scanner_item(logic [STEP_W-1:0] item);
    return item >= STEP_W'(NUM_WRITERS);
  endfunction

  // region pair k of a tile, in the order (0, 1), (0, 2) .. (6, 7)
  function automatic logic [2*REGION_W-1:0] pair_of(logic [STEP_W-1:0] step);
    logic [2*REGION_W-1:0] pair;
    int unsigned n;
    pair = '0;
    n = 0;
    for (int a = 0; a < NUM_REGIONS; a++) begin
      for (int b = a + 1; b < NUM_REGIONS; b++) begin
        if (step == STEP_W'(n)) pair = {REGION_W'(a), REGION_W'(b)};
        n++;
      end
    end
    return pair;
  endfunction

endpackage

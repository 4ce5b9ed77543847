`include "fb_assert.svh"

module fb_cluster_cfg_check
  import fb_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  fb_scanner_cfg_t   [NUM_SCANNERS-1:0]                  scanner_i,
    input  fb_writer_cfg_t    [ NUM_WRITERS-1:0]                  writer_i,
    input  fb_isect_cfg_t     [  NUM_ISECTS-1:0]                  isect_i,
    input  fb_repeat_cfg_t    [ NUM_REPEATS-1:0]                  repeat_i,
    input  fb_drop_cfg_t                                          drop_i,
    input  fb_value_cfg_t     [  NUM_VALUES-1:0]                  value_i,
    input  fb_reducer_cfg_t   [NUM_REDUCERS-1:0]                  reducer_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the arithmetic type needs no check
    input  fb_merge_cfg_t                                         merge_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [   XBAR_DSTS-1:0][ XBAR_SEL_W-1:0] sel_i,
    input  fb_region_cfg_t    [   NUM_TILES-1:0][NUM_REGIONS-1:0] region_i,
    input  fb_rd_stream_cfg_t [  RD_STREAMS-1:0]                  rd_stream_i,
    input  fb_wr_stream_cfg_t [  WR_STREAMS-1:0]                  wr_stream_i,
    input  fb_lane_mode_e     [  RING_LANES-1:0]                  ring_i,
    output fb_cluster_err_t                                       err_o,
    output fb_cluster_err_t                                       scanner_err_o
);

  localparam int unsigned TILE_LINES = TILE_WORDS / LINE_WORDS;
  localparam int unsigned LINE_BYTES_LOG2 = 5;
  // a write burst is staged whole, so an array that can outgrow its region needs one
  localparam int unsigned OUTPUT_MIN_LINES = 8;
  localparam int unsigned WRITER_ARRAYS = 3;
  localparam int unsigned WIDE_PER_LINE_LOG2 = 3;
  localparam int unsigned NARROW_PER_LINE_LOG2 = 4;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned ROW_BYTES_W = 16;
  localparam int unsigned GATHER_LINES_W = DATA_W - WIDE_PER_LINE_LOG2 + 1;
  localparam int unsigned CODE_W = 8;

  // check codes, info[31:24]
  localparam logic [CODE_W-1:0] CHECK_REGION_PAST_TILE = 8'd2;
  localparam logic [CODE_W-1:0] CHECK_REGION_OVERLAP = 8'd3;
  localparam logic [CODE_W-1:0] CHECK_INPUT_UNROUTED = 8'd4;
  localparam logic [CODE_W-1:0] CHECK_OUTPUT_UNROUTED = 8'd5;
  localparam logic [CODE_W-1:0] CHECK_ROUTE = 8'd6;
  localparam logic [CODE_W-1:0] CHECK_FILL_LENGTH = 8'd7;
  localparam logic [CODE_W-1:0] CHECK_FILL_REGION = 8'd8;
  localparam logic [CODE_W-1:0] CHECK_WRITE_REGION = 8'd9;
  localparam logic [CODE_W-1:0] CHECK_GATHER = 8'd10;
  localparam logic [CODE_W-1:0] CHECK_ENCODING = 8'd11;
  localparam logic [CODE_W-1:0] CHECK_OUTPUT_REGION = 8'd12;
  localparam logic [CODE_W-1:0] CHECK_MERGE = 8'd13;

  // gather cases, info[23:16]
  localparam int unsigned GATHER_STREAM_CASES = 7;
  localparam int unsigned CASE_STREAM_REGION = 0;
  localparam int unsigned CASE_STREAM_ROW = 1;
  localparam int unsigned CASE_STREAM_STRIDE = 2;
  localparam int unsigned CASE_STREAM_RANGE = 3;
  localparam int unsigned CASE_STREAM_SHARED_SOURCE = 4;
  localparam int unsigned CASE_STREAM_SHARED_REGION = 5;
  localparam int unsigned CASE_STREAM_UNROUTED = 6;
  localparam int unsigned GATHER_REGION_CASES = 2;
  localparam int unsigned CASE_REGION_NOT_FILLED = 0;
  localparam int unsigned CASE_REGION_NOT_READ = 1;
  localparam int unsigned GATHER_SCANNER_CASES = 5;
  localparam int unsigned CASE_SCANNER_ROOT = 0;
  localparam int unsigned CASE_SCANNER_REGION = 1;
  localparam int unsigned CASE_SCANNER_ROW = 2;
  localparam int unsigned CASE_SCANNER_SHARED = 3;
  localparam int unsigned CASE_SCANNER_SOURCE = 4;

  // slot offsets, in priority order
  localparam int unsigned AT_PAST_TILE = 0;
  localparam int unsigned AT_OVERLAP = AT_PAST_TILE + NUM_TILES * NUM_REGIONS;
  localparam int unsigned AT_INPUT = AT_OVERLAP + NUM_TILES * NUM_REGIONS * NUM_REGIONS;
  localparam int unsigned AT_OUTPUT = AT_INPUT + XBAR_DSTS;
  localparam int unsigned AT_ROUTE = AT_OUTPUT + XBAR_SRCS;
  localparam int unsigned AT_FILL_LENGTH = AT_ROUTE + XBAR_DSTS;
  localparam int unsigned AT_FILL_REGION = AT_FILL_LENGTH + RD_STREAMS;
  localparam int unsigned AT_WRITE_REGION = AT_FILL_REGION + RD_STREAMS;
  localparam int unsigned AT_GATHER_STREAM = AT_WRITE_REGION + WR_STREAMS;
  localparam int unsigned AT_GATHER_INPUT = AT_GATHER_STREAM + RD_STREAMS * GATHER_STREAM_CASES;
  localparam int unsigned AT_GATHER_REGION = AT_GATHER_INPUT + NUM_GATHERS;
  localparam int unsigned AT_GATHER_SCANNER = AT_GATHER_REGION
      + NUM_TILES * NUM_REGIONS * GATHER_REGION_CASES;
  localparam int unsigned AT_ENC_SCANNER = AT_GATHER_SCANNER + NUM_SCANNERS * GATHER_SCANNER_CASES;
  localparam int unsigned AT_ENC_WRITER = AT_ENC_SCANNER + NUM_SCANNERS;
  localparam int unsigned AT_ENC_REDUCER = AT_ENC_WRITER + NUM_WRITERS;
  localparam int unsigned AT_ENC_REGION = AT_ENC_REDUCER + NUM_REDUCERS;
  localparam int unsigned AT_ENC_RD = AT_ENC_REGION + NUM_TILES * NUM_REGIONS;
  localparam int unsigned AT_ENC_SOURCE = AT_ENC_RD + RD_STREAMS;
  localparam int unsigned AT_ENC_WR = AT_ENC_SOURCE + RD_STREAMS;
  localparam int unsigned AT_OUT_REGION = AT_ENC_WR + WR_STREAMS;
  localparam int unsigned AT_OUT_WRITER = AT_OUT_REGION + NUM_TILES * NUM_REGIONS;
  localparam int unsigned AT_MERGE = AT_OUT_WRITER + NUM_WRITERS * WRITER_ARRAYS;
  localparam int unsigned SLOTS_USED = AT_MERGE + 1;
  localparam int unsigned LEVELS = $clog2(SLOTS_USED);
  localparam int unsigned SLOTS = 1 << LEVELS;

  typedef struct packed {
    logic                  valid;
    logic [CFG_UNIT_W-1:0] unit;
    logic [31:0]           info;
  } finding_t;

  function automatic finding_t finding(logic fail, logic [CFG_UNIT_W-1:0] unit,
                                       logic [CODE_W-1:0] code, int unsigned second,
                                       int unsigned first);
    finding_t result;
    result.valid = fail;
    result.unit  = unit;
    result.info  = {code, 24'((second << INDEX_W) + first)};
    return result;
  endfunction

  // routed sources
  logic [XBAR_SRCS-1:0] source_routed;
  logic [XBAR_DSTS-1:0] dst_unrouted;

  always_comb begin
    source_routed = '0;
    for (int d = 0; d < XBAR_DSTS; d++) begin
      dst_unrouted[d] = (sel_i[d] == XBAR_NONE);
      for (int s = 0; s < XBAR_SRCS; s++) begin
        if (sel_i[d] == XBAR_SEL_W'(s)) source_routed[s] = 1'b1;
      end
    end
  end

  // used inputs and enabled outputs of the enabled units
  logic [XBAR_DSTS-1:0]                 input_used;
  logic [XBAR_DSTS-1:0][CFG_UNIT_W-1:0] input_unit;
  logic [XBAR_DSTS-1:0][           1:0] input_port;
  logic [XBAR_SRCS-1:0]                 output_used;
  logic [XBAR_SRCS-1:0][CFG_UNIT_W-1:0] output_unit;
  logic [XBAR_SRCS-1:0][           1:0] output_port;

  always_comb begin
    input_used  = '0;
    input_unit  = '0;
    input_port  = '0;
    output_used = '0;
    output_unit = '0;
    output_port = '0;

    for (int u = 0; u < NUM_SCANNERS; u++) begin
      input_used[DST_SCANNER+u] = scanner_i[u].enable && scanner_i[u].root != ROOT_ONCE;
      input_unit[DST_SCANNER+u] = UNIT_SCANNER + CFG_UNIT_W'(u);
      output_used[SRC_SCANNER+2*u] = scanner_i[u].enable && scanner_i[u].out0_en;
      output_used[SRC_SCANNER+2*u+1] = scanner_i[u].enable && scanner_i[u].out1_en;
      for (int k = 0; k < 2; k++) begin
        output_unit[SRC_SCANNER+2*u+k] = UNIT_SCANNER + CFG_UNIT_W'(u);
        output_port[SRC_SCANNER+2*u+k] = 2'(k);
      end
    end

    for (int u = 0; u < NUM_WRITERS; u++) begin
      input_used[DST_WRITER+2*u]   = writer_i[u].enable && writer_i[u].mode != WRITE_DENSE;
      input_used[DST_WRITER+2*u+1] = writer_i[u].enable && writer_i[u].mode != WRITE_CRD;
      for (int k = 0; k < 2; k++) begin
        input_unit[DST_WRITER+2*u+k] = UNIT_WRITER + CFG_UNIT_W'(u);
        input_port[DST_WRITER+2*u+k] = 2'(k);
      end
    end

    for (int u = 0; u < NUM_ISECTS; u++) begin
      for (int k = 0; k < 4; k++) begin
        input_used[DST_ISECT+4*u+k] = isect_i[u].enable;
        input_unit[DST_ISECT+4*u+k] = UNIT_ISECT + CFG_UNIT_W'(u);
        input_port[DST_ISECT+4*u+k] = 2'(k);
      end
      output_used[SRC_ISECT+3*u]   = isect_i[u].enable && isect_i[u].crd_en;
      output_used[SRC_ISECT+3*u+1] = isect_i[u].enable && isect_i[u].ref0_en;
      output_used[SRC_ISECT+3*u+2] = isect_i[u].enable && isect_i[u].ref1_en;
      for (int k = 0; k < 3; k++) begin
        output_unit[SRC_ISECT+3*u+k] = UNIT_ISECT + CFG_UNIT_W'(u);
        output_port[SRC_ISECT+3*u+k] = 2'(k);
      end
    end

    for (int u = 0; u < NUM_REPEATS; u++) begin
      for (int k = 0; k < 2; k++) begin
        input_used[DST_REPEAT+2*u+k] = repeat_i[u].enable;
        input_unit[DST_REPEAT+2*u+k] = UNIT_REPEAT + CFG_UNIT_W'(u);
        input_port[DST_REPEAT+2*u+k] = 2'(k);
      end
      output_used[SRC_REPEAT+u] = repeat_i[u].enable;
      output_unit[SRC_REPEAT+u] = UNIT_REPEAT + CFG_UNIT_W'(u);
    end

    for (int k = 0; k < 2; k++) begin
      input_used[DST_DROP+k]  = drop_i.enable;
      input_unit[DST_DROP+k]  = UNIT_DROP;
      input_port[DST_DROP+k]  = 2'(k);
      output_unit[SRC_DROP+k] = UNIT_DROP;
      output_port[SRC_DROP+k] = 2'(k);
    end
    output_used[SRC_DROP]   = drop_i.enable && drop_i.outer_en;
    output_used[SRC_DROP+1] = drop_i.enable && drop_i.inner_en;

    for (int u = 0; u < NUM_VALUES; u++) begin
      for (int k = 0; k < 2; k++) begin
        input_used[DST_VALUE+2*u+k] = value_i[u].enable;
        input_unit[DST_VALUE+2*u+k] = UNIT_VALUE + CFG_UNIT_W'(u);
        input_port[DST_VALUE+2*u+k] = 2'(k);
      end
      output_used[SRC_VALUE+u] = value_i[u].enable;
      output_unit[SRC_VALUE+u] = UNIT_VALUE + CFG_UNIT_W'(u);
    end

    for (int u = 0; u < NUM_REDUCERS; u++) begin
      input_used[DST_REDUCER+u]  = reducer_i[u].enable;
      input_unit[DST_REDUCER+u]  = UNIT_REDUCER + CFG_UNIT_W'(u);
      output_used[SRC_REDUCER+u] = reducer_i[u].enable;
      output_unit[SRC_REDUCER+u] = UNIT_REDUCER + CFG_UNIT_W'(u);
    end

    for (int l = 0; l < RING_LANES; l++) begin
      input_used[DST_RING+l]  = ring_i[l] == LANE_INJECT;
      input_unit[DST_RING+l]  = UNIT_RING;
      output_used[SRC_RING+l] = ring_i[l] == LANE_EJECT;
      output_unit[SRC_RING+l] = UNIT_RING;
    end

    for (int k = 0; k < 2; k++) begin
      input_used[DST_MERGE+k]  = merge_i.enable;
      input_unit[DST_MERGE+k]  = UNIT_MERGE;
      input_port[DST_MERGE+k]  = 2'(k);
      output_unit[SRC_MERGE+k] = UNIT_MERGE;
      output_port[SRC_MERGE+k] = 2'(k);
    end
    output_used[SRC_MERGE]   = merge_i.enable && merge_i.crd_en;
    output_used[SRC_MERGE+1] = merge_i.enable && merge_i.val_en;
  end

  // gather streams, their inputs, regions and scanners
  logic [  RD_STREAMS-1:0]                                                    stream_gather;
  logic [  RD_STREAMS-1:0][          XBAR_SEL_W-1:0]                          stream_source;
  logic [NUM_SCANNERS-1:0]                                                    scanner_gather;
  logic [ NUM_GATHERS-1:0]                                                    input_read;
  logic [   NUM_TILES-1:0][         NUM_REGIONS-1:0]                          region_filled;
  logic [   NUM_TILES-1:0][         NUM_REGIONS-1:0]                          region_read;
  logic [  RD_STREAMS-1:0][ GATHER_STREAM_CASES-1:0]                          stream_fault;
  logic [   NUM_TILES-1:0][         NUM_REGIONS-1:0][GATHER_REGION_CASES-1:0] region_fault;
  logic [NUM_SCANNERS-1:0][GATHER_SCANNER_CASES-1:0]                          scanner_fault;

  always_comb begin
    for (int s = 0; s < RD_STREAMS; s++) begin
      stream_gather[s] = rd_stream_i[s].kind == RD_GATHER;
      stream_source[s] = sel_i[DST_GATHER+int'(rd_stream_i[s].gather_src[0])];
    end
    for (int u = 0; u < NUM_SCANNERS; u++) begin
      scanner_gather[u] = scanner_i[u].enable && scanner_i[u].mode == SCAN_GATHER;
    end

    input_read = '0;
    region_filled = '0;
    region_read = '0;
    for (int s = 0; s < RD_STREAMS; s++) begin
      automatic fb_array_loc_t dst = rd_stream_i[s].dst;
      if (stream_gather[s]) begin
        input_read[rd_stream_i[s].gather_src[0]] = 1'b1;
        region_filled[dst.tile][dst.region] = 1'b1;
      end
    end
    for (int u = 0; u < NUM_SCANNERS; u++) begin
      if (scanner_gather[u]) region_read[scanner_i[u].val.tile][scanner_i[u].val.region] = 1'b1;
    end

    // The address check needs only the low 32 bits added, because a length
    // below 2^32 can pass 2^48 only from an address whose upper bits are all ones.
    for (int s = 0; s < RD_STREAMS; s++) begin
      automatic fb_array_loc_t dst = rd_stream_i[s].dst;
      automatic fb_region_kind_e target_kind = region_i[dst.tile][dst.region].kind;
      automatic logic [LINE_SIZE_W-1:0] target_size = region_i[dst.tile][dst.region].size;
      automatic logic [ROW_BYTES_W-1:0] row_bytes = rd_stream_i[s].row_bytes;
      automatic
      logic [DATA_W:0]
      low_end = {1'b0, rd_stream_i[s].addr[DATA_W-1:0]} + {1'b0, rd_stream_i[s].len};
      automatic logic shared_source = 1'b0;
      automatic logic shared_region = 1'b0;
      for (int t = 0; t < s; t++) begin
        shared_source |= stream_gather[t]
            && rd_stream_i[t].gather_src[0] == rd_stream_i[s].gather_src[0];
        shared_region |= stream_gather[t] && rd_stream_i[t].dst == dst;
      end
      stream_fault[s][CASE_STREAM_REGION] = target_kind != REGION_GATHER;
      stream_fault[s][CASE_STREAM_ROW] = row_bytes == '0 || row_bytes[LINE_BYTES_LOG2-1:0] != '0
          || row_bytes > {target_size, LINE_BYTES_LOG2'(0)};
      stream_fault[s][CASE_STREAM_STRIDE] = rd_stream_i[s].stride[LINE_BYTES_LOG2-1:0] != '0;
      stream_fault[s][CASE_STREAM_RANGE] = (&rd_stream_i[s].addr[AXI_ADDR_W-1:DATA_W])
          && low_end[DATA_W] && low_end[DATA_W-1:0] != '0;
      stream_fault[s][CASE_STREAM_SHARED_SOURCE] = shared_source;
      stream_fault[s][CASE_STREAM_SHARED_REGION] = shared_region;
      stream_fault[s][CASE_STREAM_UNROUTED] = stream_source[s] == XBAR_NONE;
      stream_fault[s] &= {GATHER_STREAM_CASES{stream_gather[s]}};
    end

    for (int t = 0; t < NUM_TILES; t++) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        automatic logic gather_region = region_i[t][r].kind == REGION_GATHER;
        region_fault[t][r][CASE_REGION_NOT_FILLED] = gather_region && !region_filled[t][r];
        region_fault[t][r][CASE_REGION_NOT_READ]   = gather_region && !region_read[t][r];
      end
    end

    // a row is DIM values rounded up to whole lines
    for (int u = 0; u < NUM_SCANNERS; u++) begin
      automatic fb_array_loc_t val = scanner_i[u].val;
      automatic logic [DATA_W:0] dim = {1'b0, scanner_i[u].dim};
      automatic
      logic [GATHER_LINES_W-1:0]
      lines = scanner_i[u].val_wide
          ? GATHER_LINES_W'((dim + 7) >> WIDE_PER_LINE_LOG2)
          : GATHER_LINES_W'((dim + 15) >> NARROW_PER_LINE_LOG2);
      automatic logic row_differs = 1'b0;
      automatic logic source_differs = 1'b0;
      automatic logic shared = 1'b0;
      for (int s = 0; s < RD_STREAMS; s++) begin
        automatic logic [ROW_BYTES_W-1:0] row_bytes = rd_stream_i[s].row_bytes;
        automatic logic fills = stream_gather[s] && rd_stream_i[s].dst == val;
        row_differs |= fills && (row_bytes[LINE_BYTES_LOG2-1:0] != '0
            || GATHER_LINES_W'(row_bytes[ROW_BYTES_W-1:LINE_BYTES_LOG2]) != lines);
        source_differs |= fills && stream_source[s] != sel_i[DST_SCANNER+u];
      end
      for (int v = 0; v < u; v++) begin
        shared |= scanner_gather[v] && scanner_i[v].val == val;
      end
      scanner_fault[u][CASE_SCANNER_ROOT] = scanner_i[u].root != ROOT_OFF;
      scanner_fault[u][CASE_SCANNER_REGION] = region_i[val.tile][val.region].kind != REGION_GATHER;
      scanner_fault[u][CASE_SCANNER_ROW] = row_differs;
      scanner_fault[u][CASE_SCANNER_SHARED] = shared;
      scanner_fault[u][CASE_SCANNER_SOURCE] = source_differs;
      scanner_fault[u] &= {GATHER_SCANNER_CASES{scanner_gather[u]}};
    end
  end

  // findings in priority order
  finding_t slot[SLOTS];
  finding_t merge_finding;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) slot[i] = '0;

    for (int t = 0; t < NUM_TILES; t++) begin
      for (int a = 0; a < NUM_REGIONS; a++) begin
        automatic
        logic [LINE_SIZE_W:0]
        a_end = (LINE_SIZE_W + 1)'(region_i[t][a].base) + (LINE_SIZE_W + 1)'(region_i[t][a].size);
        automatic logic a_live = region_i[t][a].kind != REGION_OFF;
        slot[AT_PAST_TILE+t*NUM_REGIONS+a] = finding(
          a_live && a_end > (LINE_SIZE_W + 1)'(TILE_LINES),
          UNIT_TILE + CFG_UNIT_W'(t),
          CHECK_REGION_PAST_TILE,
          0,
          a
        );
        for (int b = a + 1; b < NUM_REGIONS; b++) begin
          automatic
          logic [LINE_SIZE_W:0]
          b_end = (LINE_SIZE_W + 1)'(region_i[t][b].base) + (LINE_SIZE_W + 1)'(region_i[t][b].size);
          automatic
          logic
          both_live = a_live && region_i[t][b].kind != REGION_OFF
              && region_i[t][a].size != '0 && region_i[t][b].size != '0;
          automatic
          logic
          meet = ((LINE_SIZE_W+1)'(region_i[t][a].base) < b_end)
              && ((LINE_SIZE_W+1)'(region_i[t][b].base) < a_end);
          slot[AT_OVERLAP+(t*NUM_REGIONS+a)*NUM_REGIONS+b] =
              finding(both_live && meet, UNIT_TILE + CFG_UNIT_W'(t), CHECK_REGION_OVERLAP, b, a);
        end
      end
    end

    for (int d = 0; d < XBAR_DSTS; d++) begin
      slot[AT_INPUT+d] = finding(
        input_used[d] && dst_unrouted[d],
        input_unit[d],
        CHECK_INPUT_UNROUTED,
        d,
        int'(input_port[d])
      );
      slot[AT_ROUTE+d] = finding(
        !dst_unrouted[d] && sel_i[d] >= XBAR_SEL_W'(XBAR_SRCS),
        UNIT_XBAR,
        CHECK_ROUTE,
        int'(sel_i[d]),
        d
      );
    end

    for (int s = 0; s < XBAR_SRCS; s++) begin
      slot[AT_OUTPUT+s] = finding(
        output_used[s] && !source_routed[s],
        output_unit[s],
        CHECK_OUTPUT_UNROUTED,
        s,
        int'(output_port[s])
      );
    end

    for (int s = 0; s < RD_STREAMS; s++) begin
      automatic fb_array_loc_t dst = rd_stream_i[s].dst;
      automatic fb_region_kind_e target_kind = region_i[dst.tile][dst.region].kind;
      automatic
      logic [31:0]
      region_bytes = 32'(region_i[dst.tile][dst.region].size) << LINE_BYTES_LOG2;
      automatic logic filling = rd_stream_i[s].kind == RD_FILL;
      slot[AT_FILL_LENGTH+s] = finding(filling && rd_stream_i[s].len > region_bytes, UNIT_RDSTREAM,
                                       CHECK_FILL_LENGTH, 0, s);
      slot[AT_FILL_REGION+s] =
          finding(filling && target_kind != REGION_INPUT, UNIT_RDSTREAM, CHECK_FILL_REGION, 0, s);
      slot[AT_ENC_RD+s] =
          finding(rd_stream_i[s].kind == fb_rd_kind_e'(2'd3), UNIT_RDSTREAM, CHECK_ENCODING, 0, s);
      slot[AT_ENC_SOURCE+s] =
          finding(rd_stream_i[s].gather_src[7:1] != '0, UNIT_RDSTREAM, CHECK_ENCODING, 1, s);
    end

    for (int s = 0; s < WR_STREAMS; s++) begin
      automatic fb_array_loc_t   src = wr_stream_i[s].src;
      automatic fb_region_kind_e source_kind = region_i[src.tile][src.region].kind;
      slot[AT_WRITE_REGION+s] = finding(
        wr_stream_i[s].enable && source_kind != REGION_OUTPUT,
        UNIT_WRSTREAM,
        CHECK_WRITE_REGION,
        0,
        s
      );
      slot[AT_ENC_WR+s] = finding(
        wr_stream_i[s].enable && wr_stream_i[s].array == fb_array_e'(2'd3),
        UNIT_WRSTREAM,
        CHECK_ENCODING,
        0,
        s
      );
    end

    for (int s = 0; s < RD_STREAMS; s++) begin
      for (int c = 0; c < GATHER_STREAM_CASES; c++) begin
        slot[AT_GATHER_STREAM+s*GATHER_STREAM_CASES+c] =
            finding(stream_fault[s][c], UNIT_RDSTREAM, CHECK_GATHER, c, s);
      end
    end
    for (int g = 0; g < NUM_GATHERS; g++) begin
      slot[AT_GATHER_INPUT+g] = finding(
        !dst_unrouted[DST_GATHER+g] && !input_read[g],
        UNIT_XBAR,
        CHECK_GATHER,
        int'(sel_i[DST_GATHER+g]),
        DST_GATHER + g
      );
    end
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        for (int c = 0; c < GATHER_REGION_CASES; c++) begin
          slot[AT_GATHER_REGION+(t*NUM_REGIONS+r)*GATHER_REGION_CASES+c] =
              finding(region_fault[t][r][c], UNIT_TILE + CFG_UNIT_W'(t), CHECK_GATHER, c, r);
        end
      end
    end
    for (int u = 0; u < NUM_SCANNERS; u++) begin
      for (int c = 0; c < GATHER_SCANNER_CASES; c++) begin
        slot[AT_GATHER_SCANNER+u*GATHER_SCANNER_CASES+c] =
            finding(scanner_fault[u][c], UNIT_SCANNER + CFG_UNIT_W'(u), CHECK_GATHER, c, 0);
      end
    end

    for (int u = 0; u < NUM_SCANNERS; u++) begin
      slot[AT_ENC_SCANNER+u] = finding(
        scanner_i[u].enable && (scanner_i[u].mode > SCAN_GATHER || scanner_i[u].root > ROOT_PER_TOKEN
                                || (scanner_i[u].mode == SCAN_LOOKUP && scanner_i[u].out0_en)),
        UNIT_SCANNER + CFG_UNIT_W'(u),
        CHECK_ENCODING,
        0,
        0
      );
    end
    for (int u = 0; u < NUM_WRITERS; u++) begin
      slot[AT_ENC_WRITER+u] = finding(
        writer_i[u].enable && writer_i[u].mode > WRITE_DENSE,
        UNIT_WRITER + CFG_UNIT_W'(u),
        CHECK_ENCODING,
        0,
        0
      );
    end
    for (int u = 0; u < NUM_REDUCERS; u++) begin
      slot[AT_ENC_REDUCER+u] = finding(
        reducer_i[u].enable && reducer_i[u].op == OP_MUL,
        UNIT_REDUCER + CFG_UNIT_W'(u),
        CHECK_ENCODING,
        0,
        0
      );
    end
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        slot[AT_ENC_REGION+t*NUM_REGIONS+r] = finding(
            region_i[t][r].kind > REGION_SPILL, UNIT_TILE + CFG_UNIT_W'(t), CHECK_ENCODING, 0, r);
      end
    end

    // output regions: not empty, writer arrays only there, room for a whole write burst
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        slot[AT_OUT_REGION+t*NUM_REGIONS+r] = finding(
          region_i[t][r].kind == REGION_OUTPUT && region_i[t][r].size == '0,
          UNIT_TILE + CFG_UNIT_W'(t),
          CHECK_OUTPUT_REGION,
          0,
          r
        );
      end
    end
    for (int u = 0; u < NUM_WRITERS; u++) begin
      automatic
      fb_array_loc_t [WRITER_ARRAYS-1:0]
      array_loc = {
        writer_i[u].val, writer_i[u].crd, writer_i[u].seg
      };
      automatic
      logic [WRITER_ARRAYS-1:0]
      array_used = {
        writer_i[u].mode != WRITE_CRD,
        writer_i[u].mode != WRITE_DENSE,
        writer_i[u].mode != WRITE_DENSE
      };
      automatic
      logic [WRITER_ARRAYS-1:0][31:0]
      array_cap = {
        writer_i[u].val_cap, writer_i[u].crd_cap, writer_i[u].seg_cap
      };
      automatic logic [WRITER_ARRAYS-1:0] array_narrow = {!writer_i[u].val_wide, 2'b00};
      for (int a = 0; a < WRITER_ARRAYS; a++) begin
        automatic
        fb_region_kind_e
        target_kind = region_i[array_loc[a].tile][array_loc[a].region].kind;
        automatic
        logic [LINE_SIZE_W-1:0]
        target_size = region_i[array_loc[a].tile][array_loc[a].region].size;
        automatic
        logic [31:0]
        held = array_narrow[a]
            ? 32'(target_size) << NARROW_PER_LINE_LOG2 : 32'(target_size) << WIDE_PER_LINE_LOG2;
        automatic
        logic
        too_small = target_size < LINE_SIZE_W'(OUTPUT_MIN_LINES) && array_cap[a] > held;
        slot[AT_OUT_WRITER+u*WRITER_ARRAYS+a] = finding(
          writer_i[u].enable && array_used[a] && (target_kind != REGION_OUTPUT || too_small),
          UNIT_WRITER + CFG_UNIT_W'(u),
          CHECK_OUTPUT_REGION,
          a,
          0
        );
      end
    end

    slot[AT_MERGE] = merge_finding;
  end

  // merge-accumulator: a row length in dense mode, a spill region in sorted mode
  always_comb begin
    fb_region_kind_e spill_kind;
    logic [LINE_SIZE_W-1:0] spill_size;
    logic bad_columns;
    logic bad_spill;
    spill_kind = region_i[merge_i.spill.tile][merge_i.spill.region].kind;
    spill_size = region_i[merge_i.spill.tile][merge_i.spill.region].size;
    bad_columns = merge_i.columns == '0 || merge_i.columns > 11'(MERGE_COLUMNS_MAX);
    bad_spill = spill_kind != REGION_SPILL || spill_size == '0;
    merge_finding = finding(
      merge_i.enable && (merge_i.mode == MERGE_DENSE ? bad_columns : bad_spill),
      UNIT_MERGE,
      CHECK_MERGE,
      0,
      int'(merge_i.spill)
    );
  end

  // The findings are registered ahead of the tree, because the region sums and
  // compares and the tree do not fit one cycle together. Most fields are
  // constants per slot, and synthesis drops those bits.
  finding_t slot_q[SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < SLOTS; i++) slot_q[i] <= '0;
    end else begin
      slot_q <= slot;
    end
  end

  // scanner arrays outside INPUT regions, reported after the ring checks of code 14
  localparam logic [CODE_W-1:0] CHECK_SCANNER_REGION = 8'd15;
  localparam int unsigned SCANNER_ARRAYS = 3;

  logic [NUM_SCANNERS-1:0][SCANNER_ARRAYS-1:0] scanner_array_bad;
  fb_cluster_err_t scanner_err_d;

  always_comb begin
    for (int u = 0; u < NUM_SCANNERS; u++) begin
      automatic
      fb_array_loc_t [SCANNER_ARRAYS-1:0]
      array_loc = {
        scanner_i[u].val, scanner_i[u].crd, scanner_i[u].seg
      };
      automatic logic reads_seg = scanner_i[u].mode inside {SCAN_COMPRESSED, SCAN_CMP_VALUE};
      automatic
      logic [SCANNER_ARRAYS-1:0]
      array_read = {
        scanner_i[u].mode inside {SCAN_CMP_VALUE, SCAN_DENSE_VAL, SCAN_LOOKUP}, reads_seg, reads_seg
      };
      for (int a = 0; a < SCANNER_ARRAYS; a++) begin
        scanner_array_bad[u][a] = scanner_i[u].enable && array_read[a]
            && region_i[array_loc[a].tile][array_loc[a].region].kind != REGION_INPUT;
      end
    end
  end

  always_comb begin
    scanner_err_d = '0;
    for (int u = NUM_SCANNERS - 1; u >= 0; u--) begin
      for (int a = SCANNER_ARRAYS - 1; a >= 0; a--) begin
        if (scanner_array_bad[u][a]) begin
          scanner_err_d.valid  = 1'b1;
          scanner_err_d.status = STATUS_DESCRIPTOR;
          scanner_err_d.unit   = UNIT_SCANNER + CFG_UNIT_W'(u);
          scanner_err_d.info   = {CHECK_SCANNER_REGION, 24'(a << INDEX_W)};
        end
      end
    end
  end

  // registered like the other findings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scanner_err_o <= '0;
    end else begin
      scanner_err_o <= scanner_err_d;
    end
  end

  // first finding, balanced tree
  // the tree is kept in heap order (node 1 the root, node SLOTS + i slot i) in an unpacked
  // array, so that a simulator indexes nodes directly instead of through a wide vector
  finding_t node[1:2*SLOTS-1];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) node[SLOTS+i] = slot_q[i];
    for (int i = SLOTS - 1; i > 0; i--) node[i] = node[2*i].valid ? node[2*i] : node[2*i+1];
  end

  `FB_ASSERT_INIT(slots_fit, SLOTS_USED <= SLOTS)

  always_comb begin
    err_o.valid  = node[1].valid;
    err_o.status = node[1].valid ? STATUS_DESCRIPTOR : STATUS_OK;
    err_o.unit   = node[1].unit;
    err_o.info   = node[1].info;
  end

endmodule

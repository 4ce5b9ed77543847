`include "fb_assert.svh"

module fb_cluster_cfg_check
  import fb_pkg::*;
  import fb_cluster_cfg_check_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  restart_i,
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
    output logic                                                  done_o,
    output logic              [  RING_LANES-1:0]                  eject_routed_o,
    output fb_cluster_err_t                                       err_o,
    output fb_cluster_err_t                                       late_err_o
);

  localparam int unsigned TILE_LINES = TILE_WORDS / LINE_WORDS;
  localparam int unsigned LINE_BYTES_LOG2 = 5;
  // a write burst is staged whole, so an array that can outgrow its region needs one
  localparam int unsigned OUTPUT_MIN_LINES = 8;
  localparam int unsigned WRITER_ARRAYS = 3;
  localparam int unsigned WRITER_ITEMS = NUM_WRITERS * WRITER_ARRAYS;
  localparam int unsigned SCANNER_ARRAYS = 3;
  localparam int unsigned WIDE_PER_LINE_LOG2 = 3;
  localparam int unsigned NARROW_PER_LINE_LOG2 = 4;
  localparam int unsigned ROW_BYTES_W = 16;
  localparam int unsigned GATHER_LINES_W = DATA_W - WIDE_PER_LINE_LOG2 + 1;

  // walk schedule
  localparam int unsigned REGION_PAIRS = NUM_REGIONS * (NUM_REGIONS - 1) / 2;
  localparam int unsigned WR_STREAM_W = $clog2(WR_STREAMS);
  localparam int unsigned SCANNER_STEP = 16;
  localparam int unsigned SRC_W = $clog2(XBAR_SRCS);

  // gather cases
  localparam int unsigned CASE_STREAM_REGION = 0;
  localparam int unsigned CASE_STREAM_ROW = 1;
  localparam int unsigned CASE_STREAM_STRIDE = 2;
  localparam int unsigned CASE_STREAM_RANGE = 3;
  localparam int unsigned CASE_STREAM_SHARED_SOURCE = 4;
  localparam int unsigned CASE_STREAM_SHARED_REGION = 5;
  localparam int unsigned CASE_STREAM_UNROUTED = 6;
  localparam int unsigned GATHER_STREAM_CASES = 7;
  localparam int unsigned CASE_REGION_NOT_FILLED = 0;
  localparam int unsigned CASE_REGION_NOT_READ = 1;
  localparam int unsigned GATHER_REGION_CASES = 2;
  localparam int unsigned CASE_SCANNER_ROOT = 0;
  localparam int unsigned CASE_SCANNER_REGION = 1;
  localparam int unsigned CASE_SCANNER_ROW = 2;
  localparam int unsigned CASE_SCANNER_SHARED = 3;
  localparam int unsigned CASE_SCANNER_SOURCE = 4;
  localparam int unsigned GATHER_SCANNER_CASES = 5;
  localparam int unsigned CASE_BITVECTOR_DIM = 0;
  localparam int unsigned CASE_BITVECTOR_DENSE = 1;

  function automatic logic [CASE_W-1:0] lowest(logic [7:0] cases);
    logic [CASE_W-1:0] first;
    first = '0;
    for (int c = 7; c >= 0; c--) begin
      if (cases[c]) first = CASE_W'(c);
    end
    return first;
  endfunction

  function automatic logic dim_bad(logic [DATA_W-1:0] dim);
    return dim == '0 || dim > DATA_W'(BV_DIM_MAX);
  endfunction

  // walk step, restarted by every write and clear
  logic [STEP_W-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_W'(DONE_STEP);
    end else if (restart_i) begin
      step_q <= '0;
    end else if (step_q != STEP_W'(DONE_STEP)) begin
      step_q <= step_q + 1'b1;
    end
  end

  // Items that need a region looked up through one of their own fields are checked a cycle
  // behind the step, with that region fetched into a register during the step itself. The
  // fetch of the first cycle after a restart reads the old copy and is never used.
  logic [STEP_W-1:0] item_q;
  logic item_live_q;
  fb_region_kind_e stream_kind_d, stream_kind_q;
  logic [LINE_SIZE_W-1:0] stream_size_d, stream_size_q;
  fb_region_kind_e write_kind_d, write_kind_q;
  fb_array_loc_t named_loc_d, named_loc_q;
  logic named_used_d, named_used_q;
  fb_region_kind_e array_kind_d, array_kind_q;
  logic [LINE_SIZE_W-1:0] array_size_d, array_size_q;
  fb_region_kind_e [SCANNER_ARRAYS-1:0] scanner_kind_d, scanner_kind_q;

  always_comb begin
    automatic fb_array_loc_t stream_dst = rd_stream_i[step_q[RD_STREAM_W-1:0]].dst;
    automatic fb_array_loc_t write_src = wr_stream_i[step_q[$clog2(WR_STREAMS)-1:0]].src;
    automatic logic named_writer = wr_stream_i[step_q[WR_STREAM_W-1:0]].writer[0];
    automatic fb_array_e named_array = wr_stream_i[step_q[WR_STREAM_W-1:0]].array;
    automatic logic w = step_q[2];
    automatic logic [1:0] u = step_q[1:0];
    automatic
    fb_array_loc_t
    array_loc = u == 2'd0 ? writer_i[w].seg : u == 2'd1 ? writer_i[w].crd : writer_i[w].val;
    automatic
    fb_array_loc_t [SCANNER_ARRAYS-1:0]
    scanner_loc = {
      scanner_i[u].val, scanner_i[u].crd, scanner_i[u].seg
    };

    stream_kind_d = region_i[stream_dst.tile][stream_dst.region].kind;
    stream_size_d = region_i[stream_dst.tile][stream_dst.region].size;
    write_kind_d  = region_i[write_src.tile][write_src.region].kind;
    array_kind_d  = region_i[array_loc.tile][array_loc.region].kind;
    array_size_d  = region_i[array_loc.tile][array_loc.region].size;
    for (int k = 0; k < SCANNER_ARRAYS; k++) begin
      scanner_kind_d[k] = region_i[scanner_loc[k].tile][scanner_loc[k].region].kind;
    end

    // location of the array that a write stream names
    named_loc_d = named_array == ARRAY_SEG ? writer_i[named_writer].seg
        : named_array == ARRAY_CRD ? writer_i[named_writer].crd : writer_i[named_writer].val;
    named_used_d = writer_i[named_writer].enable && (named_array == ARRAY_VAL ?
        writer_i[named_writer].mode != WRITE_CRD : writer_i[named_writer].mode != WRITE_DENSE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_q <= '0;
      item_live_q <= 1'b0;
      stream_kind_q <= REGION_OFF;
      stream_size_q <= '0;
      write_kind_q <= REGION_OFF;
      named_loc_q <= '0;
      named_used_q <= 1'b0;
      array_kind_q <= REGION_OFF;
      array_size_q <= '0;
      scanner_kind_q <= '0;
    end else begin
      item_q <= step_q;
      item_live_q <= !restart_i;
      stream_kind_q <= stream_kind_d;
      stream_size_q <= stream_size_d;
      write_kind_q <= write_kind_d;
      named_loc_q <= named_loc_d;
      named_used_q <= named_used_d;
      array_kind_q <= array_kind_d;
      array_size_q <= array_size_d;
      scanner_kind_q <= scanner_kind_d;
    end
  end

  // region pairs in the order of pair_of, counted rather than decoded from the step
  logic [REGION_W-1:0] pair_lower_q;
  logic [REGION_W-1:0] pair_upper_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_lower_q <= '0;
      pair_upper_q <= REGION_W'(1);
    end else if (restart_i) begin
      pair_lower_q <= '0;
      pair_upper_q <= REGION_W'(1);
    end else if (step_q < STEP_W'(REGION_PAIRS)) begin
      if (pair_upper_q == REGION_W'(NUM_REGIONS - 1)) begin
        pair_lower_q <= pair_lower_q + 1'b1;
        pair_upper_q <= pair_lower_q + REGION_W'(2);
      end else begin
        pair_upper_q <= pair_upper_q + 1'b1;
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

  fb_cluster_cfg_usage u_usage (
      .scanner_i    (scanner_i),
      .writer_i     (writer_i),
      .isect_i      (isect_i),
      .repeat_i     (repeat_i),
      .drop_i       (drop_i),
      .value_i      (value_i),
      .reducer_i    (reducer_i),
      .merge_i      (merge_i),
      .ring_i       (ring_i),
      .input_used_o (input_used),
      .input_unit_o (input_unit),
      .input_port_o (input_port),
      .output_used_o(output_used),
      .output_unit_o(output_unit),
      .output_port_o(output_port)
  );

  // gather streams and scanners
  logic [  RD_STREAMS-1:0]                     stream_gather;
  logic [  RD_STREAMS-1:0][    XBAR_SEL_W-1:0] stream_source;
  logic [NUM_SCANNERS-1:0]                     scanner_gather;
  logic [NUM_SCANNERS-1:0][GATHER_LINES_W-1:0] scanner_lines;
  logic [ NUM_GATHERS-1:0]                     input_read;

  always_comb begin
    input_read = '0;
    for (int s = 0; s < RD_STREAMS; s++) begin
      stream_gather[s] = rd_stream_i[s].kind == RD_GATHER;
      stream_source[s] = sel_i[DST_GATHER+int'(rd_stream_i[s].gather_src[0])];
      if (stream_gather[s]) input_read[rd_stream_i[s].gather_src[0]] = 1'b1;
    end

    // a row is DIM values rounded up to whole lines
    for (int u = 0; u < NUM_SCANNERS; u++) begin
      automatic logic [DATA_W:0] dim = {1'b0, scanner_i[u].dim};
      scanner_gather[u] = scanner_i[u].enable && scanner_i[u].mode == SCAN_GATHER;
      scanner_lines[u] = scanner_i[u].val_wide
          ? GATHER_LINES_W'((dim + 7) >> WIDE_PER_LINE_LOG2)
          : GATHER_LINES_W'((dim + 15) >> NARROW_PER_LINE_LOG2);
    end
  end

  // arrays that the enabled writers use, in the order of the findings
  logic          [WRITER_ITEMS-1:0] writer_array_used;
  fb_array_loc_t [WRITER_ITEMS-1:0] writer_array_loc;

  always_comb begin
    for (int w = 0; w < NUM_WRITERS; w++) begin
      automatic logic enable = writer_i[w].enable;
      automatic fb_write_mode_e mode = writer_i[w].mode;
      writer_array_used[WRITER_ARRAYS*w+0] = enable && mode != WRITE_DENSE;
      writer_array_used[WRITER_ARRAYS*w+1] = enable && mode != WRITE_DENSE;
      writer_array_used[WRITER_ARRAYS*w+2] = enable && mode != WRITE_CRD;
      writer_array_loc[WRITER_ARRAYS*w+0]  = writer_i[w].seg;
      writer_array_loc[WRITER_ARRAYS*w+1]  = writer_i[w].crd;
      writer_array_loc[WRITER_ARRAYS*w+2]  = writer_i[w].val;
    end
  end

  // per-step faults of each group, lowest case first
  logic [      GROUPS-1:0]             group_fault;
  logic [      GROUPS-1:0][CASE_W-1:0] group_case;
  logic [      GROUPS-1:0][STEP_W-1:0] group_item;
  logic [  RING_LANES-1:0]             eject_routed_d;
  logic [  RING_LANES-1:0]             eject_routed_q;
  logic [NUM_SCANNERS-1:0]             row_differs_d;
  logic [NUM_SCANNERS-1:0]             row_differs_q;
  logic [NUM_SCANNERS-1:0]             source_differs_d;
  logic [NUM_SCANNERS-1:0]             source_differs_q;

  // crossbar destinations and sources
  always_comb begin
    automatic logic [XBAR_SEL_W-1:0] dst = step_q < STEP_W'(XBAR_DSTS) ? step_q : '0;
    automatic logic [XBAR_SEL_W-1:0] selected = sel_i[dst];
    automatic logic dst_step = step_q < STEP_W'(XBAR_DSTS);
    automatic logic [SRC_W-1:0] src = step_q[SRC_W-1:0];
    automatic logic src_step = step_q < STEP_W'(XBAR_SRCS);
    automatic logic routed = 1'b0;
    automatic logic unread_gather = 1'b0;

    for (int d = 0; d < XBAR_DSTS; d++) begin
      if (sel_i[d] == XBAR_SEL_W'(src)) routed = 1'b1;
    end
    for (int g = 0; g < NUM_GATHERS; g++) begin
      if (dst == XBAR_SEL_W'(DST_GATHER + g) && !input_read[g]) unread_gather = 1'b1;
    end

    group_fault = '0;
    group_case = '0;
    group_item = {GROUPS{step_q}};
    group_fault[G_INPUT] = dst_step && input_used[dst] && selected == XBAR_NONE;
    group_fault[G_ROUTE] = dst_step && selected != XBAR_NONE && selected >= XBAR_SEL_W'(XBAR_SRCS);
    group_fault[G_GATHER_INPUT] = dst_step && selected != XBAR_NONE && unread_gather;
    group_fault[G_OUTPUT] = src_step && output_used[src] && !routed;

    eject_routed_d = eject_routed_q;
    for (int l = 0; l < RING_LANES; l++) begin
      if (src_step && src == SRC_W'(SRC_RING + l)) eject_routed_d[l] = routed;
    end

    // regions, one a step, and region pairs of all four tiles together
    begin
      automatic logic [TILE_SEL_W-1:0] tile = step_q[REGION_W+:TILE_SEL_W];
      automatic logic [REGION_W-1:0] r = step_q[REGION_W-1:0];
      automatic fb_region_cfg_t target = region_i[tile][r];
      automatic logic region_step = step_q < STEP_W'(NUM_TILES * NUM_REGIONS);
      automatic
      logic [LINE_SIZE_W:0]
      region_end = (LINE_SIZE_W + 1)'(target.base) + (LINE_SIZE_W + 1)'(target.size);
      automatic logic filled = 1'b0;
      automatic logic read = 1'b0;
      automatic logic [GATHER_REGION_CASES-1:0] gather_cases;
      automatic logic [REGION_W-1:0] a = pair_lower_q;
      automatic logic [REGION_W-1:0] b = pair_upper_q;
      automatic logic pair_step = step_q < STEP_W'(REGION_PAIRS);
      automatic logic [NUM_TILES-1:0] overlap;
      automatic logic [WRITER_ITEMS-1:0] placed;
      automatic logic shared_region = 1'b0;

      for (int s = 0; s < RD_STREAMS; s++) begin
        if (stream_gather[s] && rd_stream_i[s].dst.tile == tile && rd_stream_i[s].dst.region == r)
          filled = 1'b1;
      end
      for (int u = 0; u < NUM_SCANNERS; u++) begin
        if (scanner_gather[u] && scanner_i[u].val.tile == tile && scanner_i[u].val.region == r)
          read = 1'b1;
      end
      for (int k = 0; k < WRITER_ITEMS; k++) begin
        placed[k] = writer_array_used[k] && writer_array_loc[k].tile == tile
            && writer_array_loc[k].region == r;
      end
      for (int k = 0; k < WRITER_ITEMS; k++) begin
        for (int j = k + 1; j < WRITER_ITEMS; j++) begin
          if (placed[k] && placed[j]) shared_region = 1'b1;
        end
      end
      gather_cases[CASE_REGION_NOT_FILLED] = target.kind == REGION_GATHER && !filled;
      gather_cases[CASE_REGION_NOT_READ] = target.kind == REGION_GATHER && !read;

      group_fault[G_PAST_TILE] = region_step && target.kind != REGION_OFF
          && region_end > (LINE_SIZE_W + 1)'(TILE_LINES);
      group_fault[G_GATHER_REGION] = region_step && gather_cases != '0;
      group_case[G_GATHER_REGION] = lowest(8'(gather_cases));
      group_fault[G_ENC_REGION] = region_step && target.kind > REGION_SPILL;
      group_fault[G_OUT_REGION] = region_step && target.kind == REGION_OUTPUT && target.size == '0;
      group_fault[G_ARRAY_SHARED] = region_step && target.kind == REGION_OUTPUT && shared_region;

      for (int t = 0; t < NUM_TILES; t++) begin
        automatic fb_region_cfg_t lower = region_i[t][a];
        automatic fb_region_cfg_t upper = region_i[t][b];
        automatic
        logic [LINE_SIZE_W:0]
        lower_end = (LINE_SIZE_W + 1)'(lower.base) + (LINE_SIZE_W + 1)'(lower.size);
        automatic
        logic [LINE_SIZE_W:0]
        upper_end = (LINE_SIZE_W + 1)'(upper.base) + (LINE_SIZE_W + 1)'(upper.size);
        automatic
        logic
        both_live = lower.kind != REGION_OFF && upper.kind != REGION_OFF
            && lower.size != '0 && upper.size != '0;
        overlap[t] = pair_step && both_live && (LINE_SIZE_W + 1)'(lower.base) < upper_end
            && (LINE_SIZE_W + 1)'(upper.base) < lower_end;
      end
      group_fault[G_OVERLAP] = overlap != '0;
      group_case[G_OVERLAP]  = lowest(8'(overlap));
    end

    // read streams, one a step
    // The address check needs only the low 32 bits added, because a length
    // below 2^32 can pass 2^48 only from an address whose upper bits are all ones.
    begin
      automatic logic [RD_STREAM_W-1:0] s = item_q[RD_STREAM_W-1:0];
      automatic logic stream_step = item_live_q && item_q < STEP_W'(RD_STREAMS);
      automatic fb_rd_stream_cfg_t stream = rd_stream_i[s];
      automatic fb_region_kind_e target_kind = stream_kind_q;
      automatic logic [LINE_SIZE_W-1:0] target_size = stream_size_q;
      automatic logic [31:0] region_bytes = 32'(target_size) << LINE_BYTES_LOG2;
      automatic logic [ROW_BYTES_W-1:0] row_bytes = stream.row_bytes;
      automatic logic [DATA_W:0] low_end = {1'b0, stream.addr[DATA_W-1:0]} + {1'b0, stream.len};
      automatic logic filling = stream_step && stream.kind == RD_FILL;
      automatic logic gathering = stream_step && stream_gather[s];
      automatic logic [GATHER_STREAM_CASES-1:0] cases;
      automatic logic shared_source = 1'b0;
      automatic logic shared_region = 1'b0;

      for (int t = 0; t < RD_STREAMS; t++) begin
        if (RD_STREAM_W'(t) < s && stream_gather[t]) begin
          if (rd_stream_i[t].gather_src[0] == stream.gather_src[0]) shared_source = 1'b1;
          if (rd_stream_i[t].dst == stream.dst) shared_region = 1'b1;
        end
      end

      cases[CASE_STREAM_REGION] = target_kind != REGION_GATHER;
      cases[CASE_STREAM_ROW] = row_bytes == '0 || row_bytes[LINE_BYTES_LOG2-1:0] != '0
          || row_bytes > {target_size, LINE_BYTES_LOG2'(0)};
      cases[CASE_STREAM_STRIDE] = stream.stride[LINE_BYTES_LOG2-1:0] != '0;
      cases[CASE_STREAM_RANGE] = (&stream.addr[AXI_ADDR_W-1:DATA_W]) && low_end[DATA_W]
          && low_end[DATA_W-1:0] != '0;
      cases[CASE_STREAM_SHARED_SOURCE] = shared_source;
      cases[CASE_STREAM_SHARED_REGION] = shared_region;
      cases[CASE_STREAM_UNROUTED] = stream_source[s] == XBAR_NONE;

      group_fault[G_FILL_LENGTH] = filling && stream.len > region_bytes;
      group_fault[G_FILL_REGION] = filling && target_kind != REGION_INPUT;
      group_fault[G_GATHER_STREAM] = gathering && cases != '0;
      group_case[G_GATHER_STREAM] = lowest(8'(cases));
      group_fault[G_ENC_RD] = stream_step && stream.kind == fb_rd_kind_e'(2'd3);
      group_fault[G_ENC_SOURCE] = stream_step && stream.gather_src[7:1] != '0;
      group_item[G_FILL_LENGTH] = item_q;
      group_item[G_FILL_REGION] = item_q;
      group_item[G_GATHER_STREAM] = item_q;
      group_item[G_ENC_RD] = item_q;
      group_item[G_ENC_SOURCE] = item_q;

      // the stream that fills a GATHER scanner's region must match its row and reference source
      row_differs_d = row_differs_q;
      source_differs_d = source_differs_q;
      for (int u = 0; u < NUM_SCANNERS; u++) begin
        if (gathering && stream.dst == scanner_i[u].val) begin
          if (row_bytes[LINE_BYTES_LOG2-1:0] != '0
              || GATHER_LINES_W'(row_bytes[ROW_BYTES_W-1:LINE_BYTES_LOG2]) != scanner_lines[u]) begin
            row_differs_d[u] = 1'b1;
          end
          if (stream_source[s] != sel_i[DST_SCANNER+u]) source_differs_d[u] = 1'b1;
        end
      end
    end

    // write streams, writer arrays, and the units with one item each
    begin
      automatic logic [$clog2(WR_STREAMS)-1:0] s = item_q[$clog2(WR_STREAMS)-1:0];
      automatic logic stream_step = item_live_q && item_q < STEP_W'(WR_STREAMS);
      automatic logic stream_enable = wr_stream_i[s].enable;
      automatic logic stream_shared = 1'b0;
      automatic logic [WR_STREAM_W-1:0] first_namer = '0;
      automatic logic drained = 1'b0;
      automatic fb_region_kind_e source_kind = write_kind_q;
      automatic logic w = item_q[2];
      automatic logic [1:0] a = item_q[1:0];
      automatic
      logic
      array_step = item_live_q && item_q < STEP_W'(4 * NUM_WRITERS) && 32'(a) < WRITER_ARRAYS;
      automatic
      logic [31:0]
      cap = a == 2'd0 ? writer_i[w].seg_cap : a == 2'd1 ? writer_i[w].crd_cap : writer_i[w].val_cap;
      automatic fb_write_mode_e mode = writer_i[w].mode;
      automatic logic used = a == 2'd2 ? mode != WRITE_CRD : mode != WRITE_DENSE;
      automatic fb_region_kind_e target_kind = array_kind_q;
      automatic logic [LINE_SIZE_W-1:0] target_size = array_size_q;
      automatic
      logic [31:0]
      held = (a == 2'd2 && !writer_i[w].val_wide)
          ? 32'(target_size) << NARROW_PER_LINE_LOG2 : 32'(target_size) << WIDE_PER_LINE_LOG2;
      automatic logic too_small = target_size < LINE_SIZE_W'(OUTPUT_MIN_LINES) && cap > held;
      automatic logic outgrows = cap > held;
      automatic logic unit_step = step_q < STEP_W'(NUM_WRITERS);
      automatic
      fb_region_kind_e
      spill_kind = region_i[merge_i.spill.tile][merge_i.spill.region].kind;
      automatic
      logic [LINE_SIZE_W-1:0]
      spill_size = region_i[merge_i.spill.tile][merge_i.spill.region].size;
      automatic
      logic
      bad_columns = merge_i.columns == '0 || merge_i.columns > 11'(MERGE_COLUMNS_MAX);
      automatic logic bad_spill = spill_kind != REGION_SPILL || spill_size == '0;

      // the lowest stream below this one that names the same array
      for (int t = WR_STREAMS - 1; t >= 0; t--) begin
        if (WR_STREAM_W'(t) < s && wr_stream_i[t].enable
            && wr_stream_i[t].writer == wr_stream_i[s].writer
            && wr_stream_i[t].array == wr_stream_i[s].array) begin
          stream_shared = 1'b1;
          first_namer   = WR_STREAM_W'(t);
        end
      end
      for (int t = 0; t < WR_STREAMS; t++) begin
        if (wr_stream_i[t].enable && wr_stream_i[t].writer == 2'(w)
            && wr_stream_i[t].array == fb_array_e'(a)) begin
          drained = 1'b1;
        end
      end

      group_fault[G_WRITE_REGION] = stream_step && stream_enable && source_kind != REGION_OUTPUT;
      group_fault[G_WRITE_SOURCE] = stream_step && stream_enable
          && (wr_stream_i[s].src != named_loc_q || !named_used_q);
      group_fault[G_WRITE_SHARED] = stream_step && stream_enable && stream_shared;
      group_case[G_WRITE_SHARED] = CASE_W'(first_namer);
      group_fault[G_ENC_WR] = stream_step && stream_enable
          && wr_stream_i[s].array == fb_array_e'(2'd3);
      group_fault[G_OUT_WRITER] = array_step && writer_i[w].enable && used
          && (target_kind != REGION_OUTPUT || too_small);
      group_fault[G_WRITE_DRAIN] = array_step && used && writer_i[w].enable && outgrows && !drained;
      group_fault[G_ENC_WRITER] = unit_step && writer_i[step_q[0]].enable
          && writer_i[step_q[0]].mode > WRITE_DENSE;
      if (unit_step && writer_i[step_q[0]].enable && writer_i[step_q[0]].mask) begin
        group_fault[G_BITVECTOR] = dim_bad(writer_i[step_q[0]].dim) ||
            writer_i[step_q[0]].mode == WRITE_DENSE;
        group_case[G_BITVECTOR] = dim_bad(writer_i[step_q[0]].dim) ? CASE_W'(CASE_BITVECTOR_DIM) :
            CASE_W'(CASE_BITVECTOR_DENSE);
      end
      group_fault[G_ENC_REDUCER] = unit_step && reducer_i[step_q[0]].enable
          && reducer_i[step_q[0]].op == OP_MUL;
      group_fault[G_MERGE] = step_q == '0 && merge_i.enable
          && (merge_i.mode == MERGE_DENSE ? bad_columns : bad_spill);
      group_item[G_WRITE_REGION] = item_q;
      group_item[G_ENC_WR] = item_q;
      group_item[G_OUT_WRITER] = item_q;
      group_item[G_WRITE_SOURCE] = item_q;
      group_item[G_WRITE_SHARED] = item_q;
      group_item[G_WRITE_DRAIN] = item_q;
    end

    // scanners, after the read streams have set their row and source summaries
    begin
      automatic logic [1:0] u = item_q[1:0];
      automatic
      logic
      scanner_step = item_live_q
          && item_q[STEP_W-1:2] == (STEP_W - 2)'(SCANNER_STEP / NUM_SCANNERS);
      automatic logic [GATHER_SCANNER_CASES-1:0] cases;
      automatic logic shared = 1'b0;
      automatic
      logic
      reads_seg = scanner_i[u].mode inside {SCAN_COMPRESSED, SCAN_CMP_VALUE, SCAN_BITVECTOR,
                                            SCAN_BV_VALUE};
      automatic
      logic
      reads_val = scanner_i[u].mode inside {SCAN_CMP_VALUE, SCAN_DENSE_VAL, SCAN_LOOKUP,
                                            SCAN_BV_VALUE};
      automatic logic [SCANNER_ARRAYS-1:0] array_read = {reads_val, reads_seg, reads_seg};
      automatic logic bitvector = scanner_i[u].mode inside {SCAN_BITVECTOR, SCAN_BV_VALUE};
      automatic logic [SCANNER_ARRAYS-1:0] array_bad;

      for (int v = 0; v < NUM_SCANNERS; v++) begin
        if (2'(v) < u && scanner_gather[v] && scanner_i[v].val == scanner_i[u].val) shared = 1'b1;
      end
      cases[CASE_SCANNER_ROOT] = scanner_i[u].root != ROOT_OFF;
      cases[CASE_SCANNER_REGION] = scanner_kind_q[2] != REGION_GATHER;
      cases[CASE_SCANNER_ROW] = row_differs_q[u];
      cases[CASE_SCANNER_SHARED] = shared;
      cases[CASE_SCANNER_SOURCE] = source_differs_q[u];

      for (int k = 0; k < SCANNER_ARRAYS; k++) begin
        array_bad[k] = scanner_i[u].enable && array_read[k] && scanner_kind_q[k] != REGION_INPUT;
      end

      group_fault[G_GATHER_SCANNER] = scanner_step && scanner_gather[u] && cases != '0;
      group_case[G_GATHER_SCANNER] = lowest(8'(cases));
      group_fault[G_ENC_SCANNER] = scanner_step && scanner_i[u].enable
          && (scanner_i[u].root > ROOT_PER_TOKEN
              || (scanner_i[u].mode == SCAN_LOOKUP && scanner_i[u].out0_en));
      group_fault[G_SCANNER_ARRAY] = scanner_step && array_bad != '0;
      group_case[G_SCANNER_ARRAY] = lowest(8'(array_bad));
      group_item[G_GATHER_SCANNER] = item_q;
      group_item[G_ENC_SCANNER] = item_q;
      if (scanner_step && scanner_i[u].enable && bitvector && dim_bad(scanner_i[u].dim)) begin
        group_fault[G_BITVECTOR] = 1'b1;
        group_case[G_BITVECTOR]  = CASE_W'(CASE_BITVECTOR_DIM);
        group_item[G_BITVECTOR]  = item_q;
      end
      group_item[G_SCANNER_ARRAY] = item_q;
    end
  end

  // first failing item of each group
  // Region pairs keep the lowest tile. The bitvector group reports scanners ahead of writers,
  // although the walk takes the writers first, so a scanner item replaces a writer's.
  record_t [GROUPS-1:0] record_d;
  record_t [GROUPS-1:0] record_q;

  logic scanner_found;
  logic scanner_held;

  assign scanner_found = scanner_item(group_item[G_BITVECTOR]);
  assign scanner_held  = scanner_item(record_q[G_BITVECTOR].item);

  always_comb begin
    record_d = record_q;
    for (int g = 0; g < GROUPS; g++) begin
      automatic logic lower_tile = g == int'(G_OVERLAP) && group_case[g] < record_q[g].detail;
      automatic logic scanner_first = g == int'(G_BITVECTOR) && scanner_found && !scanner_held;
      if (group_fault[g] && (!record_q[g].valid || lower_tile || scanner_first)) begin
        record_d[g].valid  = 1'b1;
        record_d[g].item   = group_item[g];
        record_d[g].detail = group_case[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      eject_routed_q <= '0;
      row_differs_q <= '0;
      source_differs_q <= '0;
    end else if (restart_i) begin
      record_q <= '0;
      eject_routed_q <= '0;
      row_differs_q <= '0;
      source_differs_q <= '0;
    end else begin
      record_q <= record_d;
      eject_routed_q <= eject_routed_d;
      row_differs_q <= row_differs_d;
      source_differs_q <= source_differs_d;
    end
  end

  // lowest group with a record, registered once the walk is over
  fb_cluster_cfg_report u_report (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (step_q == STEP_W'(WALK_STEPS)),
      .record_i     (record_q),
      .input_unit_i (input_unit),
      .input_port_i (input_port),
      .output_unit_i(output_unit),
      .output_port_i(output_port),
      .sel_i        (sel_i),
      .spill_i      (merge_i.spill),
      .err_o        (err_o),
      .late_err_o   (late_err_o)
  );

  assign done_o = step_q == STEP_W'(DONE_STEP);
  assign eject_routed_o = eject_routed_q;

  `FB_ASSERT_INIT(latency_as_specified, DONE_STEP + 1 == SHADOW_CHECK_CYCLES)
  `FB_ASSERT_INIT(pairs_in_walk, REGION_PAIRS <= WALK_STEPS)
  `FB_ASSERT_INIT(scanners_after_streams, SCANNER_STEP >= RD_STREAMS)
  `FB_ASSERT_INIT(scanners_in_walk, SCANNER_STEP + NUM_SCANNERS < WALK_STEPS)

`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  `FB_ASSERT(step_in_range, step_q <= STEP_W'(DONE_STEP))
  `FB_ASSERT(pair_counted,
             step_q < STEP_W'(REGION_PAIRS) |-> {pair_lower_q, pair_upper_q} == pair_of(step_q))
  `FB_ASSERT(restart_starts_walk, restart_i |=> step_q == '0 && record_q == '0)
  `FB_ASSERT(record_kept, !restart_i && record_q[G_INPUT].valid |=> $stable(record_q[G_INPUT]))
  `FB_ASSERT(records_only_while_walking, step_q >= STEP_W'(WALK_STEPS) && !restart_i |=> $stable
                                         (record_q))
  `FB_ASSERT_KNOWN(done_known, done_o)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module tb_cluster;
  import fb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned JOB_CYCLES = 20000;
  // a write at the port to the finding at the port: control tree, walk, output register
  localparam int unsigned SHADOW_PORT_CYCLES = CTL_LATENCY + SHADOW_CHECK_CYCLES + 1;
  localparam int unsigned IN_LINES = 16;
  localparam int unsigned OUT_LINES = 16;
  localparam int unsigned OUT_BASE = 64;
  localparam int unsigned OUT_REGION = 4;
  localparam int unsigned CAP = OUT_LINES * LINE_WORDS * 2;

  // checks of the shadow copy, info[31:24]
  localparam int unsigned CHECK_ADDRESS = 1;
  localparam int unsigned CHECK_REGION_PAST_TILE = 2;
  localparam int unsigned CHECK_REGION_OVERLAP = 3;
  localparam int unsigned CHECK_INPUT_UNROUTED = 4;
  localparam int unsigned CHECK_OUTPUT_UNROUTED = 5;
  localparam int unsigned CHECK_ROUTE = 6;
  localparam int unsigned CHECK_FILL_LENGTH = 7;
  localparam int unsigned CHECK_WRITE_REGION = 9;
  localparam int unsigned CHECK_GATHER = 10;
  localparam int unsigned CHECK_ENCODING = 11;
  localparam int unsigned CHECK_OUTPUT_REGION = 12;
  localparam int unsigned CHECK_MERGE = 13;
  localparam int unsigned CHECK_RING = 14;
  localparam int unsigned CHECK_SCANNER_REGION = 15;
  localparam int unsigned CHECK_WRITE_SOURCE = 16;
  localparam int unsigned CHECK_WRITE_SHARED = 17;
  localparam int unsigned CHECK_ARRAY_SHARED = 18;
  localparam int unsigned CHECK_WRITE_DRAIN = 19;
  localparam int unsigned CHECK_BITVECTOR = 20;

  // input arrays: tile, region
  typedef enum int unsigned {
    B_I_SEG,
    B_I_CRD,
    B_K_SEG,
    B_K_CRD,
    B_K_VAL,
    C_J_SEG,
    C_J_CRD,
    C_K_SEG,
    C_K_CRD,
    C_K_VAL,
    INPUTS
  } input_e;

  // output arrays
  typedef enum int unsigned {
    X_I_SEG,
    X_I_CRD,
    X_J_SEG,
    X_J_CRD,
    X_VAL,
    OUTPUTS
  } output_e;

  function automatic int unsigned input_tile(input_e a);
    case (a)
      B_I_SEG, B_I_CRD, B_K_SEG: return 0;
      B_K_CRD, B_K_VAL: return 1;
      C_J_SEG, C_J_CRD, C_K_SEG: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic int unsigned input_region(input_e a);
    case (a)
      B_I_SEG, B_K_CRD, C_J_SEG, C_K_CRD: return 0;
      B_I_CRD, B_K_VAL, C_J_CRD, C_K_VAL: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic int unsigned output_tile(output_e a);
    case (a)
      X_I_SEG, X_I_CRD: return 0;
      X_J_SEG: return 1;
      X_J_CRD: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic int unsigned output_region(output_e a);
    return (a == X_I_CRD) ? OUT_REGION + 1 : OUT_REGION;
  endfunction

  function automatic logic [CFG_ADDR_W-1:0] cfg_addr(int unsigned unit, int unsigned register);
    return {CFG_UNIT_W'(unit), CFG_REG_W'(register)};
  endfunction

  function automatic logic [31:0] loc_word(int unsigned tile, int unsigned region);
    return 32'(tile) | (32'(region) << 2);
  endfunction

  // exact bf16 and fp32 values through doubles
  function automatic real fp32_to_real(logic [31:0] bits);
    logic [63:0] wide;
    if (bits[30:0] == '0) return 0.0;
    wide = {bits[31], 11'(int'(bits[30:23]) - 127 + 1023), bits[22:0], 29'd0};
    return $bitstoreal(wide);
  endfunction

  function automatic logic [31:0] real_to_fp32(real value);
    logic [63:0] wide;
    if (value == 0.0) return 32'd0;
    wide = $realtobits(value);
    return {wide[63], 8'(int'(wide[62:52]) - 1023 + 127), wide[51:29]};
  endfunction

  // one inner-product example: B (rows x depth) and C transposed (cols x depth)
  class ip_example;
    logic [31:0] array[INPUTS][$];
    int unsigned elem_bits[INPUTS];
    logic [31:0] expected[OUTPUTS][$];

    function new(int unsigned rows, int unsigned cols, int unsigned depth, int unsigned pct);
      logic [15:0] table_bf16[12] = '{
          16'h3F80,
          16'h4000,
          16'h4040,
          16'h3F00,
          16'h3FC0,
          16'hBF80,
          16'hC000,
          16'h3E80,
          16'hBF00,
          16'h4080,
          16'hC040,
          16'h3F40
      };
      logic [15:0] b[][];
      logic [15:0] c[][];
      int unsigned stored_b[$];
      int unsigned stored_c[$];
      b = new[rows];
      c = new[cols];
      for (int i = 0; i < rows; i++) begin
        b[i] = new[depth];
        for (int k = 0; k < depth; k++)
        b[i][k] = ($urandom_range(99) < pct) ? table_bf16[$urandom_range(11)] : 16'h0;
      end
      for (int j = 0; j < cols; j++) begin
        c[j] = new[depth];
        for (int k = 0; k < depth; k++)
        c[j][k] = ($urandom_range(99) < pct) ? table_bf16[$urandom_range(11)] : 16'h0;
      end
      // row 1 of B stays stored with an empty fiber, other empty rows are left out
      for (int i = 0; i < rows; i++) begin
        automatic int unsigned nnz = 0;
        for (int k = 0; k < depth; k++) if (b[i][k] != 0) nnz++;
        if (nnz != 0 || i == 1) stored_b.push_back(i);
        if (i == 1) for (int k = 0; k < depth; k++) b[i][k] = 16'h0;
      end
      for (int j = 0; j < cols; j++) begin
        automatic int unsigned nnz = 0;
        for (int k = 0; k < depth; k++) if (c[j][k] != 0) nnz++;
        if (nnz != 0) stored_c.push_back(j);
      end
      for (int a = 0; a < INPUTS; a++) elem_bits[a] = 32;
      elem_bits[B_K_VAL] = 16;
      elem_bits[C_K_VAL] = 16;

      // two compressed levels each
      array[B_I_SEG] = '{0, stored_b.size()};
      array[B_K_SEG].push_back(0);
      foreach (stored_b[n]) begin
        array[B_I_CRD].push_back(stored_b[n]);
        for (int k = 0; k < depth; k++) begin
          if (b[stored_b[n]][k] != 0) begin
            array[B_K_CRD].push_back(k);
            array[B_K_VAL].push_back(32'(b[stored_b[n]][k]));
          end
        end
        array[B_K_SEG].push_back(array[B_K_CRD].size());
      end
      array[C_J_SEG] = '{0, stored_c.size()};
      array[C_K_SEG].push_back(0);
      foreach (stored_c[n]) begin
        array[C_J_CRD].push_back(stored_c[n]);
        for (int k = 0; k < depth; k++) begin
          if (c[stored_c[n]][k] != 0) begin
            array[C_K_CRD].push_back(k);
            array[C_K_VAL].push_back(32'(c[stored_c[n]][k]));
          end
        end
        array[C_K_SEG].push_back(array[C_K_CRD].size());
      end

      // product, written as two compressed levels
      expected[X_I_SEG] = '{0, stored_b.size()};
      expected[X_J_SEG].push_back(0);
      foreach (stored_b[n]) begin
        automatic int unsigned i = stored_b[n];
        expected[X_I_CRD].push_back(i);
        foreach (stored_c[m]) begin
          automatic int unsigned j = stored_c[m];
          automatic logic hit = 1'b0;
          automatic real sum = 0.0;
          for (int k = 0; k < depth; k++) begin
            if (b[i][k] != 0 && c[j][k] != 0) begin
              hit = 1'b1;
              sum += fp32_to_real({b[i][k], 16'h0}) * fp32_to_real({c[j][k], 16'h0});
            end
          end
          if (hit) begin
            expected[X_J_CRD].push_back(j);
            expected[X_VAL].push_back(real_to_fp32(sum));
          end
        end
        expected[X_J_SEG].push_back(expected[X_J_CRD].size());
      end
    endfunction

    // whole beats of 64-bit words
    function void words(input_e a, ref logic [WORD_W-1:0] result[$]);
      automatic int unsigned per_word = WORD_W / elem_bits[a];
      automatic int unsigned count = (array[a].size() + per_word - 1) / per_word;
      result.delete();
      count = (count + LINE_WORDS - 1) / LINE_WORDS * LINE_WORDS;
      if (count == 0) count = LINE_WORDS;
      for (int w = 0; w < count; w++) begin
        automatic logic [WORD_W-1:0] word = '0;
        for (int e = 0; e < per_word; e++) begin
          automatic int unsigned n = w * per_word + e;
          if (n < array[a].size()) begin
            if (elem_bits[a] == 16) word[16*e+:16] = array[a][n][15:0];
            else word[32*e+:32] = array[a][n];
          end
        end
        result.push_back(word);
      end
    endfunction
  endclass

  // dut
  logic                                     clk;
  logic                                     rst_n;
  fb_cfg_wr_t                               cfg_wr;
  logic                                     cfg_clear;
  logic                                     cfg_start;
  logic                                     link_up;
  fb_ring_shadow_t                          ring_above;
  logic                                     flush;
  logic              [      JOB_W-1:0]      job;
  fb_cluster_err_t                          shadow_err;
  logic                                     sinks_done;
  fb_cluster_err_t                          err;
  logic                                     active;
  fb_stream_table_t                         stream_table;
  fb_array_count_t   [NUM_WRITERS-1:0][2:0] array_count;
  fb_tile_fill_t     [  NUM_TILES-1:0]      fill_port;
  logic              [  NUM_TILES-1:0]      fill_credit;
  fb_tile_pop_t      [  NUM_TILES-1:0]      drain_port;
  logic              [  NUM_TILES-1:0]      drain_credit;
  fb_tile_rsp_t      [  NUM_TILES-1:0]      drain_rsp;
  logic              [NUM_GATHERS-1:0]      gather_valid;
  fb_gather_req_t    [NUM_GATHERS-1:0]      gather_req;
  logic              [NUM_GATHERS-1:0]      gather_ready;

  fb_cluster dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_wr_i      (cfg_wr),
      .cfg_clear_i   (cfg_clear),
      .cfg_start_i   (cfg_start),
      .flush_i       (flush),
      .job_i         (job),
      .shadow_err_o  (shadow_err),
      .sinks_done_o  (sinks_done),
      .err_o         (err),
      .active_o      (active),
      .table_o       (stream_table),
      .array_count_o (array_count),
      .fill_i        (fill_port),
      .fill_credit_o (fill_credit),
      .drain_i       (drain_port),
      .drain_credit_o(drain_credit),
      .drain_rsp_o   (drain_rsp),
      .gather_valid_o(gather_valid),
      .gather_req_o  (gather_req),
      .gather_ready_i(gather_ready),
      .link_up_i     (link_up),
      .ring_below_i  ('0),
      .ring_above_i  (ring_above),
      .ring_shadow_o (),
      .arrive_valid_i('0),
      .arrive_token_i('0),
      .arrive_ready_o(),
      .depart_valid_o(),
      .depart_token_o(),
      .depart_ready_i('0)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // fill and drain ports, a word or pop sent against each of the tile's credits
  fb_tile_req_t              fill_queue  [NUM_TILES][$];
  fb_tile_req_t              drain_queue [NUM_TILES][$];
  logic         [WORD_W-1:0] drained     [NUM_TILES][$];
  int unsigned               fill_out    [NUM_TILES];
  int unsigned               drain_out   [NUM_TILES];
  int unsigned               cycle;
  int unsigned               errors;
  int unsigned               moved;
  int unsigned               last_change;

  // flush and start as the units and the DMA see them, after the cluster's control tree
  logic [CTL_LATENCY-1:0] flush_pipe;
  logic [CTL_LATENCY-1:0] start_pipe;
  logic                   flush_unit;
  logic                   start_unit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pipe <= '0;
      start_pipe <= '0;
    end else begin
      flush_pipe <= {flush_pipe[CTL_LATENCY-2:0], flush};
      start_pipe <= {start_pipe[CTL_LATENCY-2:0], cfg_start};
    end
  end

  assign flush_unit = flush_pipe[CTL_LATENCY-1];
  assign start_unit = start_pipe[CTL_LATENCY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      moved <= 0;
      last_change <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cfg_wr.valid || cfg_clear) last_change <= cycle;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_cluster: watchdog at cycle %0d", cycle);
      if (active) moved <= moved + 1;
      // the tiles drop their queues and owed credits at the flush of the units
      for (int t = 0; t < NUM_TILES; t++) begin
        if (flush_unit) begin
          fill_out[t]  = 0;
          drain_out[t] = 0;
        end else begin
          fill_out[t]  = fill_out[t] + int'(fill_port[t].valid) - int'(fill_credit[t]);
          drain_out[t] = drain_out[t] + int'(drain_port[t].valid) - int'(drain_credit[t]);
        end
        if (drain_rsp[t].valid) begin
          if (drain_rsp[t].err) $error("tb_cluster: drain response error on tile %0d", t);
          drained[t].push_back(drain_rsp[t].rdata);
        end
      end
      // the dma drops a flushed job's queued fills
      if (flush_unit) begin
        for (int t = 0; t < NUM_TILES; t++) fill_queue[t].delete();
      end
    end
  end

  always @(negedge clk) begin
    for (int t = 0; t < NUM_TILES; t++) begin
      fill_port[t]  <= '0;
      drain_port[t] <= '0;
      if (!rst_n) begin
        fill_out[t]  = 0;
        drain_out[t] = 0;
      end else begin
        if (fill_queue[t].size() != 0 && fill_out[t] < TILE_PORT_DEPTH) begin
          fb_tile_req_t req;
          req = fill_queue[t].pop_front();
          fill_port[t] <= '{valid: 1'b1, region: req.region, wdata: req.wdata, job: req.job};
        end
        if (drain_queue[t].size() != 0 && drain_out[t] < TILE_PORT_DEPTH) begin
          fb_tile_req_t req;
          req = drain_queue[t].pop_front();
          drain_port[t] <= '{valid: 1'b1, region: req.region, job: req.job};
        end
      end
    end
  end

  // gather requests and the GATHER scanner's free events
  // The free events are driven from here, standing in for the scanners that
  // read the gathered rows. A free is given for a request already seen, up to
  // free_limit, at random gaps.
  logic           [NUM_TILES-1:0][NUM_REGIONS-1:0] free_event;
  fb_gather_req_t                                  gathered       [NUM_GATHERS] [$];
  int unsigned                                     gather_accepted[NUM_GATHERS];
  int unsigned                                     gather_freed   [NUM_GATHERS];
  int unsigned                                     free_limit     [NUM_GATHERS];
  int unsigned                                     free_tile      [NUM_GATHERS];
  int unsigned                                     free_region    [NUM_GATHERS];
  logic                                            ready_random;

  initial force dut.tile_gather_free = free_event;

  // tokens taken at the gather inputs, for the rate check
  int unsigned gather_takes[NUM_GATHERS];
  int unsigned gather_first_take[NUM_GATHERS];
  int unsigned gather_last_take[NUM_GATHERS];

  always @(posedge clk) begin
    for (int g = 0; g < NUM_GATHERS; g++) begin
      if (start_unit) begin
        gather_takes[g] <= 0;
      end else if (dut.dst_valid[DST_GATHER+g] && dut.dst_ready[DST_GATHER+g]) begin
        if (gather_takes[g] == 0) gather_first_take[g] <= cycle;
        gather_last_take[g] <= cycle;
        gather_takes[g] <= gather_takes[g] + 1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GATHERS; g++) gather_accepted[g] <= 0;
    end else begin
      for (int g = 0; g < NUM_GATHERS; g++) begin
        if (gather_valid[g] && gather_ready[g]) begin
          gathered[g].push_back(gather_req[g]);
          gather_accepted[g] <= gather_accepted[g] + 1;
        end
      end
      if (flush_unit) begin
        for (int g = 0; g < NUM_GATHERS; g++) gather_accepted[g] <= 0;
      end
    end
  end

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_event   <= '0;
      gather_ready <= '1;
      for (int g = 0; g < NUM_GATHERS; g++) gather_freed[g] <= 0;
    end else begin
      automatic logic [NUM_TILES-1:0][NUM_REGIONS-1:0] next_event = '0;
      for (int g = 0; g < NUM_GATHERS; g++) begin
        if (flush_unit) begin
          gather_freed[g] <= 0;
        end else if (gather_freed[g] < gather_accepted[g] && gather_freed[g] < free_limit[g]
                     && $urandom_range(
                1
            ) == 1) begin
          next_event[free_tile[g]][free_region[g]] = 1'b1;
          gather_freed[g] <= gather_freed[g] + 1;
        end
      end
      free_event   <= next_event;
      gather_ready <= ready_random ? 2'($urandom_range(3)) : '1;
    end
  end

`ifdef TB_TRACE
  always @(posedge clk) begin
    if (flush || cfg_start) $display("%0d flush %0b start %0b", cycle, flush, cfg_start);
    for (int d = 0; d < XBAR_DSTS; d++) begin
      if (dut.dst_valid[d] && dut.dst_ready[d]) begin
        $display("%0d dst %0d ctl %0d data %h", cycle, d, dut.dst_token[d].ctl,
                 dut.dst_token[d].data);
      end
    end
  end
`endif

  // stimulus helpers, all at the falling edge
  task automatic cfg_write(int unsigned unit, int unsigned register, logic [31:0] data);
    @(negedge clk);
    cfg_wr.valid = 1'b1;
    cfg_wr.addr  = cfg_addr(unit, register);
    cfg_wr.data  = data;
    @(negedge clk);
    cfg_wr = '0;
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // nothing may be reported until the walk after the last write or clear has ended
  task automatic expect_shadow(string name, logic valid, int unsigned unit, int unsigned code,
                               int unsigned second, int unsigned first);
    @(negedge clk);
    while (cycle < last_change + SHADOW_PORT_CYCLES) begin
      // the earlier finding stays at the port until the write has passed the control tree
      if (cycle > last_change + CTL_LATENCY + 1 && shadow_err.valid !== 1'b0) begin
        $error("tb_cluster: %s: shadow error %0b %0d cycles after the last write", name,
               shadow_err.valid, cycle - last_change);
        errors++;
      end
      @(negedge clk);
    end
    if (shadow_err.valid !== valid
        || (valid && (shadow_err.status != STATUS_DESCRIPTOR || shadow_err.unit != CFG_UNIT_W'(unit)
                      || shadow_err.info != {8'(code), 8'(second), 16'(first)}))) begin
      $error("tb_cluster: %s: shadow error %0b unit %0d info %h, expected %0b unit %0d info %h",
             name, shadow_err.valid, shadow_err.unit, shadow_err.info, valid, unit, {
             8'(code), 8'(second), 16'(first)});
      errors++;
    end
  endtask

  // A write or clear at the shadow in cycle W shows nothing in cycle W + 41 and the final
  // finding in W + 42. The ports add the control tree before and the output register after.
  localparam int unsigned FINDINGS_FINAL = CTL_LATENCY + 42 + 1;

  task automatic expect_final_cycle(string name, int unsigned unit, int unsigned code,
                                    int unsigned second, int unsigned first);
    @(negedge clk);
    while (cycle < last_change + FINDINGS_FINAL - 1) @(negedge clk);
    if (cycle != last_change + FINDINGS_FINAL - 1 || shadow_err.valid !== 1'b0) begin
      $error("tb_cluster: %s: shadow error %0b in cycle W + %0d, expected none in W + %0d", name,
             shadow_err.valid, cycle - last_change, FINDINGS_FINAL - 1);
      errors++;
    end
    @(negedge clk);
    if (shadow_err.valid !== 1'b1 || shadow_err.unit != CFG_UNIT_W'(unit)
        || shadow_err.info != {8'(code), 8'(second), 16'(first)}) begin
      $error("tb_cluster: %s: shadow error %0b unit %0d info %h in W + %0d, expected %0d %h", name,
             shadow_err.valid, shadow_err.unit, shadow_err.info, cycle - last_change, unit, {
             8'(code), 8'(second), 16'(first)});
      errors++;
    end
  endtask

  task automatic write_stream(int unsigned s, logic enable, int unsigned writer, fb_array_e array,
                              int unsigned tile, int unsigned r);
    cfg_write(UNIT_WRSTREAM, 4 * s + 2,
              32'(enable) | (writer << 1) | (32'(array) << 2) | (tile << 4) | (r << 6));
  endtask

  task automatic route(int unsigned dst, int unsigned src);
    cfg_write(UNIT_XBAR, dst, src);
  endtask

  task automatic region(int unsigned tile, int unsigned r, int unsigned base, int unsigned lines,
                        fb_region_kind_e kind);
    cfg_write(UNIT_TILE + tile, 2 * r, base);
    cfg_write(UNIT_TILE + tile, 2 * r + 1, (32'(kind) << 16) | lines);
  endtask

  // the inner-product mapping of one cluster
  task automatic load_inner_product(ip_example e);
    logic [WORD_W-1:0] w[$];
    pulse(cfg_clear);

    // scanners: Bi, Cj, Bk, Ck
    cfg_write(UNIT_SCANNER + 0, SCAN_REG_CTRL,
              1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
    cfg_write(UNIT_SCANNER + 0, SCAN_REG_SEG, loc_word(input_tile(B_I_SEG), input_region(B_I_SEG)));
    cfg_write(UNIT_SCANNER + 0, SCAN_REG_CRD, loc_word(input_tile(B_I_CRD), input_region(B_I_CRD)));
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CTRL,
              1 | (SCAN_COMPRESSED << 1) | (ROOT_PER_TOKEN << 4) | (1 << 6) | (1 << 7));
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_SEG, loc_word(input_tile(C_J_SEG), input_region(C_J_SEG)));
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CRD, loc_word(input_tile(C_J_CRD), input_region(C_J_CRD)));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_SEG, loc_word(input_tile(B_K_SEG), input_region(B_K_SEG)));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CRD, loc_word(input_tile(B_K_CRD), input_region(B_K_CRD)));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_VAL, loc_word(input_tile(B_K_VAL), input_region(B_K_VAL)));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_SEG, loc_word(input_tile(C_K_SEG), input_region(C_K_SEG)));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CRD, loc_word(input_tile(C_K_CRD), input_region(C_K_CRD)));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_VAL, loc_word(input_tile(C_K_VAL), input_region(C_K_VAL)));

    // the rest of the graph
    cfg_write(UNIT_ISECT, 0, 1 | (1 << 2) | (1 << 3) | (1 << 4));
    cfg_write(UNIT_REPEAT, 0, 1);
    cfg_write(UNIT_DROP, 0, 1 | (1 << 1));
    cfg_write(UNIT_VALUE, 0, 1 | (OP_MUL << 1) | (VT_BF16 << 3) | (VT_BF16 << 5));
    cfg_write(UNIT_REDUCER, 0, 1 | (OP_ADD << 1));

    // writers: X level i, then X level j with values
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CTRL, 1 | (WRITE_CRD << 1));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_SEG, loc_word(output_tile(X_I_SEG), output_region(X_I_SEG)
              ));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD, loc_word(output_tile(X_I_CRD), output_region(X_I_CRD)
              ));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_SEG_CAP, CAP);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD_CAP, CAP);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (WRITE_CRD_VAL << 1) | (1 << 3));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_SEG, loc_word(output_tile(X_J_SEG), output_region(X_J_SEG)
              ));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CRD, loc_word(output_tile(X_J_CRD), output_region(X_J_CRD)
              ));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_VAL, loc_word(output_tile(X_VAL), output_region(X_VAL)));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_SEG_CAP, CAP);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CRD_CAP, CAP);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_VAL_CAP, CAP);

    // routes
    route(DST_WRITER + 0, SRC_SCANNER + 0);
    route(DST_SCANNER + 1, SRC_SCANNER + 1);
    route(DST_REPEAT + 0, SRC_SCANNER + 1);
    route(DST_REPEAT + 1, SRC_SCANNER + 2);
    route(DST_DROP + 0, SRC_SCANNER + 2);
    route(DST_SCANNER + 3, SRC_SCANNER + 3);
    route(DST_SCANNER + 2, SRC_REPEAT + 0);
    route(DST_ISECT + 0, SRC_SCANNER + 4);
    route(DST_ISECT + 1, SRC_SCANNER + 5);
    route(DST_ISECT + 2, SRC_SCANNER + 6);
    route(DST_ISECT + 3, SRC_SCANNER + 7);
    route(DST_DROP + 1, SRC_ISECT + 0);
    route(DST_VALUE + 0, SRC_ISECT + 1);
    route(DST_VALUE + 1, SRC_ISECT + 2);
    route(DST_REDUCER + 0, SRC_VALUE + 0);
    route(DST_WRITER + 3, SRC_REDUCER + 0);
    route(DST_WRITER + 2, SRC_DROP + 0);

    // regions and streams
    for (int a = 0; a < INPUTS; a++) begin
      e.words(input_e'(a), w);
      region(input_tile(input_e'(a)), input_region(input_e'(a)), IN_LINES * input_region(input_e'(a)
             ), IN_LINES, REGION_INPUT);
      cfg_write(UNIT_RDSTREAM, 8 * a + 0, 32'h1000_0000 + 32'h100 * a);
      cfg_write(UNIT_RDSTREAM, 8 * a + 1, 32'h0000_00AB);
      cfg_write(UNIT_RDSTREAM, 8 * a + 2, 8 * w.size());
      cfg_write(UNIT_RDSTREAM, 8 * a + 3, RD_FILL | (input_tile(input_e'(a)) << 2) | (input_region(
                input_e'(a)) << 4));
    end
    for (int a = 0; a < OUTPUTS; a++) begin
      automatic int unsigned writer = (a == X_I_SEG || a == X_I_CRD) ? 0 : 1;
      automatic
      int unsigned
      kind = (a == X_I_SEG || a == X_J_SEG) ? ARRAY_SEG : (a == X_VAL) ? ARRAY_VAL : ARRAY_CRD;
      region(output_tile(output_e'(a)), output_region(output_e'(a)),
             OUT_BASE + OUT_LINES * (output_region(output_e'(a)) - OUT_REGION), OUT_LINES,
             REGION_OUTPUT);
      cfg_write(UNIT_WRSTREAM, 4 * a + 0, 32'h2000_0000 + 32'h1000 * a);
      cfg_write(UNIT_WRSTREAM, 4 * a + 2, 1 | (writer << 1) | (kind << 2) | (output_tile(
                output_e'(a)) << 4) | (output_region(output_e'(a)) << 6));
    end
    cfg_write(UNIT_CLUSTER, 0, 32'b011);
  endtask

  task automatic queue_fill(ip_example e, logic [JOB_W-1:0] fill_job);
    logic [WORD_W-1:0] w[$];
    for (int a = 0; a < INPUTS; a++) begin
      e.words(input_e'(a), w);
      foreach (w[n]) begin
        automatic fb_tile_req_t req = '0;
        req.valid = 1'b1;
        req.op = TILE_APPEND;
        req.region = REGION_W'(input_region(input_e'(a)));
        req.wdata = w[n];
        req.job = fill_job;
        fill_queue[input_tile(input_e'(a))].push_back(req);
      end
    end
  endtask

  // the table port, gathered into the tables it copies; a start at the port begins a new copy
  fb_rd_stream_cfg_t [RD_STREAMS-1:0] rd_stream;
  fb_wr_stream_cfg_t [WR_STREAMS-1:0] wr_stream;
  int unsigned table_entries = 0;

  always @(posedge clk) begin
    if (!rst_n || cfg_start) begin
      rd_stream = '0;
      wr_stream = '0;
      table_entries = 0;
    end
    if (rst_n && stream_table.valid) begin
      if (32'(stream_table.index) != table_entries) begin
        $error("tb_cluster: table entry %0d sent as entry %0d", table_entries, stream_table.index);
        errors++;
      end
      rd_stream[stream_table.index].kind = stream_table.rd.kind;
      rd_stream[stream_table.index].dst = stream_table.rd.dst;
      rd_stream[stream_table.index].addr = stream_table.rd.addr;
      rd_stream[stream_table.index].len = stream_table.rd.len;
      rd_stream[stream_table.index].row_bytes = stream_table.rd.row_bytes;
      if (stream_table.wr_valid != (32'(stream_table.index) < WR_STREAMS)) begin
        $error("tb_cluster: write entry flag wrong at entry %0d", stream_table.index);
        errors++;
      end
      if (stream_table.wr_valid) wr_stream[stream_table.index[2:0]] = stream_table.wr;
      table_entries++;
    end
  end

  // the copy takes one entry a cycle, all of it within RD_STREAMS cycles of the first
  task automatic check_tables(ip_example e);
    logic [WORD_W-1:0] w[$];
    int unsigned waited = 0;
    while (table_entries < RD_STREAMS) begin
      @(negedge clk);
      if (++waited > RD_STREAMS + CTL_LATENCY + 4) begin
        $error("tb_cluster: %0d table entries copied in %0d cycles", table_entries, waited);
        errors++;
        break;
      end
    end
    repeat (4) @(negedge clk);
    if (table_entries != RD_STREAMS) begin
      $error("tb_cluster: %0d table entries copied for one start", table_entries);
      errors++;
    end
    for (int a = 0; a < INPUTS; a++) begin
      e.words(input_e'(a), w);
      if (rd_stream[a].kind != RD_FILL || rd_stream[a].len != 8 * w.size()
          || rd_stream[a].addr != {16'h00AB, 32'h1000_0000 + 32'h100 * a}
          || rd_stream[a].dst.tile != 2'(input_tile(
              input_e'(a)
          )) || rd_stream[a].dst.region != 3'(input_region(
              input_e'(a)
          ))) begin
        $error("tb_cluster: read stream %0d table wrong", a);
        errors++;
      end
    end
    for (int a = 0; a < OUTPUTS; a++) begin
      if (!wr_stream[a].enable || wr_stream[a].src.tile != 2'(output_tile(output_e'(a)))) begin
        $error("tb_cluster: write stream %0d table wrong", a);
        errors++;
      end
    end
    for (int a = INPUTS; a < RD_STREAMS; a++) begin
      if (rd_stream[a] != '0) begin
        $error("tb_cluster: read stream %0d not idle", a);
        errors++;
      end
    end
  endtask

  task automatic wait_sinks(string name);
    int unsigned waited = 0;
    while (!sinks_done) begin
      @(negedge clk);
      waited++;
      if (err.valid) begin
        $fatal(1, "tb_cluster: %s: stream error status %0d unit %0d info %h", name, err.status,
               err.unit, err.info);
      end
      if (waited > JOB_CYCLES)
        $fatal(1, "tb_cluster: %s: sinks not done in %0d cycles", name, waited);
    end
  endtask

  function automatic fb_array_count_t output_count(output_e a);
    case (a)
      X_I_SEG: return array_count[0][ARRAY_SEG];
      X_I_CRD: return array_count[0][ARRAY_CRD];
      X_J_SEG: return array_count[1][ARRAY_SEG];
      X_J_CRD: return array_count[1][ARRAY_CRD];
      default: return array_count[1][ARRAY_VAL];
    endcase
  endfunction

  task automatic drain_and_compare(string name, ip_example e);
    $display("tb_cluster: %s: X has %0d rows and %0d nonzeros", name, e.expected[X_I_CRD].size(),
             e.expected[X_J_CRD].size());
    for (int a = 0; a < OUTPUTS; a++) begin
      automatic output_e         array = output_e'(a);
      automatic fb_array_count_t count = output_count(array);
      automatic int unsigned     t = output_tile(array);
      automatic int unsigned     want = e.expected[array].size();
      automatic int unsigned     word_count = (want * 4 + 7) / 8;
      automatic int unsigned     waited = 0;
      if (!count.final_count || count.elements != want || count.elem_bytes != 3'd4) begin
        $error(
            "tb_cluster: %s: array %s count %0d final %0b bytes %0d, expected %0d final 1 bytes 4",
            name, array.name(), count.elements, count.final_count, count.elem_bytes, want);
        errors++;
      end
      drained[t].delete();
      for (int n = 0; n < word_count; n++) begin
        automatic fb_tile_req_t req = '0;
        req.valid = 1'b1;
        req.op = TILE_POP;
        req.region = REGION_W'(output_region(array));
        drain_queue[t].push_back(req);
      end
      while (drained[t].size() < word_count) begin
        @(negedge clk);
        if (++waited > 1000) $fatal(1, "tb_cluster: %s: drain of %s stuck", name, array.name());
      end
      for (int n = 0; n < want; n++) begin
        automatic logic [31:0] got = drained[t][n/2][32*(n%2)+:32];
        if (got !== e.expected[array][n]) begin
          $error("tb_cluster: %s: %s[%0d] = %h, expected %h", name, array.name(), n, got,
                 e.expected[array][n]);
          errors++;
        end
      end
    end
  endtask

  // back once the tables are active, the tiles hold the job number and sinks done is current
  task automatic start_job(logic [JOB_W-1:0] number);
    @(negedge clk);
    cfg_start = 1'b1;
    job = number;
    @(negedge clk);
    cfg_start = 1'b0;
    repeat (CTL_LATENCY + 2) @(negedge clk);
  endtask

  // gather jobs
  // Scanners 0 and 1 walk root fibers whose coordinates serve as the
  // references, and a union of the two puts EMPTY tokens between them. The
  // union's reference outputs feed DMA gather inputs 0 and 1.
  localparam int unsigned GATHER_SEG_REGION[NUM_GATHERS] = '{0, 2};
  localparam int unsigned GATHER_CRD_REGION[NUM_GATHERS] = '{1, 3};
  localparam int unsigned GATHER_STREAM[NUM_GATHERS] = '{3, 9};
  localparam int unsigned GATHER_TILE[NUM_GATHERS] = '{1, 2};
  localparam int unsigned GATHER_REGION[NUM_GATHERS] = '{2, 5};
  localparam int unsigned GATHER_BASE_LINE[NUM_GATHERS] = '{0, 100};
  localparam longint unsigned GATHER_ADDR[NUM_GATHERS] = '{64'h00AB_0000_1000, 64'h0012_3456_7800};
  localparam longint unsigned BOUNDARY_REF = 64'h02AA_AAA7;
  localparam longint unsigned BOUNDARY_LEN = BOUNDARY_REF * 96 + 64;

  typedef struct {
    logic [31:0]     refs[$];
    longint unsigned len;
    int unsigned     row_bytes;
    longint unsigned stride;
    int unsigned     region_lines;
  } gather_input_t;

  gather_input_t gather_input[NUM_GATHERS];

  task automatic queue_entries(int unsigned tile, int unsigned r, logic [31:0] entries[$],
                               logic [JOB_W-1:0] fill_job);
    int unsigned words = (entries.size() + 1) / 2;
    words = (words + LINE_WORDS - 1) / LINE_WORDS * LINE_WORDS;
    if (words == 0) words = LINE_WORDS;
    for (int w = 0; w < words; w++) begin
      automatic fb_tile_req_t req = '0;
      req.valid = 1'b1;
      req.op = TILE_APPEND;
      req.region = REGION_W'(r);
      req.job = fill_job;
      for (int e = 0; e < 2; e++) begin
        if (2 * w + e < entries.size()) req.wdata[32*e+:32] = entries[2*w+e];
      end
      fill_queue[tile].push_back(req);
    end
  endtask

  task automatic load_gather_job();
    pulse(cfg_clear);
    for (int g = 0; g < NUM_GATHERS; g++) begin
      automatic int unsigned s = GATHER_STREAM[g];
      region(0, GATHER_SEG_REGION[g], IN_LINES * GATHER_SEG_REGION[g], IN_LINES, REGION_INPUT);
      region(0, GATHER_CRD_REGION[g], IN_LINES * GATHER_CRD_REGION[g], IN_LINES, REGION_INPUT);
      cfg_write(UNIT_SCANNER + g, SCAN_REG_CTRL,
                1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6));
      cfg_write(UNIT_SCANNER + g, SCAN_REG_SEG, loc_word(0, GATHER_SEG_REGION[g]));
      cfg_write(UNIT_SCANNER + g, SCAN_REG_CRD, loc_word(0, GATHER_CRD_REGION[g]));
      route(DST_ISECT + 2 * g, SRC_SCANNER + 2 * g);
      route(DST_ISECT + 2 * g + 1, SRC_SCANNER + 2 * g);
      route(DST_GATHER + g, SRC_ISECT + 1 + g);
      region(GATHER_TILE[g], GATHER_REGION[g], GATHER_BASE_LINE[g], gather_input[g].region_lines,
             REGION_GATHER);
      cfg_write(UNIT_RDSTREAM, 8 * s + 0, GATHER_ADDR[g][31:0]);
      cfg_write(UNIT_RDSTREAM, 8 * s + 1, 32'(GATHER_ADDR[g][47:32]));
      cfg_write(UNIT_RDSTREAM, 8 * s + 2, gather_input[g].len[31:0]);
      cfg_write(UNIT_RDSTREAM, 8 * s + 3,
                RD_GATHER | (GATHER_TILE[g] << 2) | (GATHER_REGION[g] << 4));
      cfg_write(UNIT_RDSTREAM, 8 * s + 4, g);
      cfg_write(UNIT_RDSTREAM, 8 * s + 5, gather_input[g].row_bytes);
      cfg_write(UNIT_RDSTREAM, 8 * s + 6, gather_input[g].stride[31:0]);
      free_tile[g]   = GATHER_TILE[g];
      free_region[g] = GATHER_REGION[g];
    end
    cfg_write(UNIT_ISECT, 0, 1 | (1 << 1) | (1 << 3) | (1 << 4));
    cfg_write(UNIT_CLUSTER, 0, 32'b100);
  endtask

  task automatic start_gather_job(logic [JOB_W-1:0] number);
    for (int g = 0; g < NUM_GATHERS; g++) gathered[g].delete();
    start_job(number);
    for (int g = 0; g < NUM_GATHERS; g++) begin
      automatic logic [31:0] seg[$] = '{0, gather_input[g].refs.size()};
      queue_entries(0, GATHER_SEG_REGION[g], seg, number);
      queue_entries(0, GATHER_CRD_REGION[g], gather_input[g].refs, number);
    end
  endtask

  // rows expected from a reference list, up to the first that does not fit
  function automatic int unsigned rows_before_error(int unsigned g);
    for (int n = 0; n < gather_input[g].refs.size(); n++) begin
      automatic longint unsigned offset = 64'(gather_input[g].refs[n]) * gather_input[g].stride;
      if (offset + gather_input[g].row_bytes > gather_input[g].len) return n;
    end
    return gather_input[g].refs.size();
  endfunction

  task automatic wait_gathered(string name, int unsigned g, int unsigned count);
    int unsigned waited = 0;
    while (gathered[g].size() < count) begin
      @(negedge clk);
      if (++waited > JOB_CYCLES) begin
        $fatal(1, "tb_cluster: %s: %0d of %0d rows on gather input %0d", name, gathered[g].size(),
               count, g);
      end
    end
  endtask

  task automatic check_gathered(string name, int unsigned g, int unsigned count);
    $display("tb_cluster: %s: %0d rows on gather input %0d", name, gathered[g].size(), g);
    if (gathered[g].size() != count) begin
      $error("tb_cluster: %s: %0d rows on gather input %0d, expected %0d", name,
             gathered[g].size(), g, count);
      errors++;
    end
    for (int n = 0; n < gathered[g].size() && n < count; n++) begin
      automatic
      longint unsigned
      want = GATHER_ADDR[g] + 64'(gather_input[g].refs[n]) * gather_input[g].stride;
      if (gathered[g][n].stream != RD_STREAM_W'(GATHER_STREAM[g])
          || gathered[g][n].addr != want[AXI_ADDR_W-1:0]) begin
        $error("tb_cluster: %s: gather input %0d row %0d stream %0d address %h, expected %0d %h",
               name, g, n, gathered[g][n].stream, gathered[g][n].addr, GATHER_STREAM[g],
               want[AXI_ADDR_W-1:0]);
        errors++;
      end
    end
  endtask

  task automatic expect_gather_error(string name);
    int unsigned waited = 0;
    while (!err.valid) begin
      @(negedge clk);
      if (++waited > JOB_CYCLES) $fatal(1, "tb_cluster: %s: no stream error", name);
    end
    if (err.status != STATUS_STREAM || err.unit != UNIT_RDSTREAM || err.info != 32'(SERR_REGION))
    begin
      $error("tb_cluster: %s: error status %0d unit %0d info %h, expected %0d %0d %h", name,
             err.status, err.unit, err.info, STATUS_STREAM, UNIT_RDSTREAM, SERR_REGION);
      errors++;
    end
  endtask

  // Gather input 0 is driven here, because no unit may emit a stream without stops of two
  // elements.
  task automatic drive_gather(fb_token_t tokens[$]);
    foreach (tokens[i]) begin
      force dut.gen_gather[0].u_gather.in_valid_i = 1'b1;
      force dut.gen_gather[0].u_gather.in_token_i = tokens[i];
      do @(posedge clk); while (!dut.gen_gather[0].u_gather.in_ready_o && !err.valid);
      @(negedge clk);
      if (err.valid) break;
    end
    force dut.gen_gather[0].u_gather.in_valid_i = 1'b0;
  endtask

  task automatic case_gather_scalar(fb_token_t tokens[$], int unsigned rows, logic expect_error,
                                    logic [JOB_W-1:0] number, string name);
    int unsigned wanted = rows;
    load_gather_job();
    for (int g = 0; g < NUM_GATHERS; g++) gathered[g].delete();
    start_job(number);
    drive_gather(tokens);
    repeat (50) @(negedge clk);

    // the error stops the rows still in the front end's pipeline
    if (expect_error && gathered[0].size() <= rows) wanted = gathered[0].size();
    check_gathered(name, 0, wanted);
    if (expect_error) begin
      if (!err.valid || err.status != STATUS_STREAM || err.unit != UNIT_RDSTREAM
          || err.info != 32'(SERR_STOP) || dut.gather_done[0]) begin
        $error("tb_cluster: %s: error %0b status %0d unit %0d info %h done %0b", name, err.valid,
               err.status, err.unit, err.info, dut.gather_done[0]);
        errors++;
      end
    end else if (err.valid || !dut.gather_done[0]) begin
      $error("tb_cluster: %s: error %0b info %h, done %0b", name, err.valid, err.info,
             dut.gather_done[0]);
      errors++;
    end
    release dut.gen_gather[0].u_gather.in_valid_i;
    release dut.gen_gather[0].u_gather.in_token_i;
    pulse(flush);
  endtask

  // gathered forms of SpMM and SDDMM, shadow copy only
  localparam int unsigned SPMM_COLUMNS = 64;
  localparam int unsigned SPMM_ROW_BYTES = 128;
  localparam int unsigned SPMM_STREAM = 6;
  localparam int unsigned SDDMM_DEPTH = 100;
  localparam int unsigned SDDMM_ROW_BYTES = 224;
  localparam int unsigned GATHER_LINES = 32;

  task automatic input_array(int unsigned unit, int unsigned register, int unsigned tile,
                             int unsigned r);
    region(tile, r, IN_LINES * r, IN_LINES, REGION_INPUT);
    cfg_write(unit, register, loc_word(tile, r));
  endtask

  task automatic gather_stream(int unsigned s, int unsigned source, int unsigned tile,
                               int unsigned r, int unsigned row_bytes, int unsigned stride);
    cfg_write(UNIT_RDSTREAM, 8 * s + 0, 32'h4000_0000 + 32'h0100_0000 * s);
    cfg_write(UNIT_RDSTREAM, 8 * s + 1, 32'h0000_0012);
    cfg_write(UNIT_RDSTREAM, 8 * s + 2, 32'h0010_0000);
    cfg_write(UNIT_RDSTREAM, 8 * s + 3, RD_GATHER | (tile << 2) | (r << 4));
    cfg_write(UNIT_RDSTREAM, 8 * s + 4, source);
    cfg_write(UNIT_RDSTREAM, 8 * s + 5, row_bytes);
    cfg_write(UNIT_RDSTREAM, 8 * s + 6, stride);
  endtask

  task automatic output_writers(logic writer1_dense);
    region(0, 4, 64, 16, REGION_OUTPUT);
    region(0, 5, 80, 16, REGION_OUTPUT);
    region(1, 4, 64, 16, REGION_OUTPUT);
    region(1, 5, 80, 16, REGION_OUTPUT);
    region(1, 6, 96, 16, REGION_OUTPUT);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CTRL, 1 | (WRITE_CRD << 1));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_SEG, loc_word(0, 4));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD, loc_word(0, 5));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL,
              1 | ((writer1_dense ? WRITE_DENSE : WRITE_CRD_VAL) << 1) | (1 << 3));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_SEG, loc_word(1, 4));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CRD, loc_word(1, 5));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_VAL, loc_word(1, 6));
    for (int w = 0; w < NUM_WRITERS; w++) begin
      cfg_write(UNIT_WRITER + w, WRITER_REG_SEG_CAP, CAP);
      cfg_write(UNIT_WRITER + w, WRITER_REG_CRD_CAP, CAP);
      cfg_write(UNIT_WRITER + w, WRITER_REG_VAL_CAP, CAP);
    end
  endtask

  // C's rows (64 BF16 values, four lines) gathered into tile 3 region 2
  task automatic load_gathered_spmm();
    pulse(cfg_clear);
    cfg_write(UNIT_SCANNER + 0, SCAN_REG_CTRL,
              1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
    input_array(UNIT_SCANNER + 0, SCAN_REG_SEG, 2, 0);
    input_array(UNIT_SCANNER + 0, SCAN_REG_CRD, 2, 1);
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CTRL, 1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    input_array(UNIT_SCANNER + 1, SCAN_REG_SEG, 2, 2);
    input_array(UNIT_SCANNER + 1, SCAN_REG_CRD, 2, 3);
    input_array(UNIT_SCANNER + 1, SCAN_REG_VAL, 2, 4);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 1 | (SCAN_GATHER << 1) | (1 << 6) | (1 << 7));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_VAL, loc_word(3, 2));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_DIM, SPMM_COLUMNS);
    region(3, 2, 0, GATHER_LINES, REGION_GATHER);
    gather_stream(SPMM_STREAM, 0, 3, 2, SPMM_ROW_BYTES, SPMM_ROW_BYTES);
    cfg_write(UNIT_REPEAT, 0, 1);
    cfg_write(UNIT_VALUE, 0, 1 | (OP_MUL << 1) | (VT_BF16 << 3) | (VT_BF16 << 5));
    cfg_write(UNIT_MERGE, 0, 1 | (MERGE_DENSE << 1) | (SPMM_COLUMNS << 3) | (1 << 15));
    output_writers(1'b1);
    route(DST_WRITER + 0, SRC_SCANNER + 0);
    route(DST_SCANNER + 1, SRC_SCANNER + 1);
    route(DST_SCANNER + 2, SRC_SCANNER + 2);
    route(DST_GATHER + 0, SRC_SCANNER + 2);
    route(DST_REPEAT + 0, SRC_SCANNER + 3);
    route(DST_REPEAT + 1, SRC_SCANNER + 4);
    route(DST_MERGE + 0, SRC_SCANNER + 4);
    route(DST_VALUE + 1, SRC_SCANNER + 5);
    route(DST_VALUE + 0, SRC_REPEAT + 0);
    route(DST_MERGE + 1, SRC_VALUE + 0);
    route(DST_WRITER + 3, SRC_MERGE + 1);
    cfg_write(UNIT_CLUSTER, 0, 32'b111);
  endtask

  // rows of A and B (100 BF16 values, rounded up to seven lines) in tile 3 regions 2 and 3
  task automatic load_gathered_sddmm();
    pulse(cfg_clear);
    cfg_write(UNIT_SCANNER + 0, SCAN_REG_CTRL,
              1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
    input_array(UNIT_SCANNER + 0, SCAN_REG_SEG, 2, 0);
    input_array(UNIT_SCANNER + 0, SCAN_REG_CRD, 2, 1);
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CTRL, 1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    input_array(UNIT_SCANNER + 1, SCAN_REG_SEG, 2, 2);
    input_array(UNIT_SCANNER + 1, SCAN_REG_CRD, 2, 3);
    input_array(UNIT_SCANNER + 1, SCAN_REG_VAL, 2, 4);
    for (int u = 2; u < 4; u++) begin
      cfg_write(UNIT_SCANNER + u, SCAN_REG_CTRL, 1 | (SCAN_GATHER << 1) | (1 << 7));
      cfg_write(UNIT_SCANNER + u, SCAN_REG_VAL, loc_word(3, u));
      cfg_write(UNIT_SCANNER + u, SCAN_REG_DIM, SDDMM_DEPTH);
      region(3, u, GATHER_LINES * (u - 2), GATHER_LINES, REGION_GATHER);
    end
    gather_stream(4, 0, 3, 2, SDDMM_ROW_BYTES, 32'h800);
    gather_stream(11, 1, 3, 3, SDDMM_ROW_BYTES, 32'h800);
    cfg_write(UNIT_REPEAT, 0, 1);
    cfg_write(UNIT_VALUE + 0, 0, 1 | (OP_MUL << 1) | (VT_BF16 << 3) | (VT_BF16 << 5));
    cfg_write(UNIT_REDUCER + 0, 0, 1 | (OP_ADD << 1));
    cfg_write(UNIT_VALUE + 1, 0, 1 | (OP_MUL << 1) | (VT_FP32 << 3) | (VT_BF16 << 5));
    output_writers(1'b0);
    route(DST_WRITER + 0, SRC_SCANNER + 0);
    route(DST_REPEAT + 0, SRC_SCANNER + 0);
    route(DST_SCANNER + 1, SRC_SCANNER + 1);
    route(DST_REPEAT + 1, SRC_SCANNER + 2);
    route(DST_SCANNER + 3, SRC_SCANNER + 2);
    route(DST_WRITER + 2, SRC_SCANNER + 2);
    route(DST_GATHER + 1, SRC_SCANNER + 2);
    route(DST_VALUE + 3, SRC_SCANNER + 3);
    route(DST_SCANNER + 2, SRC_REPEAT + 0);
    route(DST_GATHER + 0, SRC_REPEAT + 0);
    route(DST_VALUE + 0, SRC_SCANNER + 5);
    route(DST_VALUE + 1, SRC_SCANNER + 7);
    route(DST_REDUCER + 0, SRC_VALUE + 0);
    route(DST_VALUE + 2, SRC_REDUCER + 0);
    route(DST_WRITER + 3, SRC_VALUE + 1);
    cfg_write(UNIT_CLUSTER, 0, 32'b111);
  endtask

  // two arrays of writer 0 in one tile, drained on the writer's reported count
  // Scanner 0 gives the row references and scanner 1 the rows' coordinates, which writer 0
  // writes into tile 0: the segment array into an output region of eight lines, the coordinate
  // array into a second one. The stand-in picks bursts on the reported count as the DMA does,
  // but takes a coordinate burst first and holds each segment burst back until its region has
  // been full for a while, so a pop that waited for its word would stop the drain.
  localparam int unsigned TWO_ROWS = 100;
  localparam int unsigned TWO_ROW_LENGTH = 3;
  localparam int unsigned TWO_SEG_REGION = 4;
  localparam int unsigned TWO_SEG_LINES = 8;
  localparam int unsigned TWO_CRD_LINES = 16;
  localparam int unsigned TWO_ENGINE_BURSTS = 2;
  localparam int unsigned TWO_HOLD_CYCLES = 16;
  localparam int unsigned TWO_QUIET_CYCLES = 2000;

  task automatic input_entries(int unsigned stream, int unsigned tile, int unsigned r,
                               int unsigned base, int unsigned lines, logic [31:0] entries[$]);
    automatic int unsigned words = ((entries.size() + 1) / 2 + LINE_WORDS - 1) / LINE_WORDS
        * LINE_WORDS;
    region(tile, r, base, lines, REGION_INPUT);
    cfg_write(UNIT_RDSTREAM, 8 * stream + 0, 32'h1000_0000 + 32'h1000 * stream);
    cfg_write(UNIT_RDSTREAM, 8 * stream + 2, 8 * words);
    cfg_write(UNIT_RDSTREAM, 8 * stream + 3, RD_FILL | (tile << 2) | (r << 4));
  endtask

  task automatic fill_entries(int unsigned tile, int unsigned r, logic [31:0] entries[$],
                              logic [JOB_W-1:0] fill_job);
    automatic int unsigned words = ((entries.size() + 1) / 2 + LINE_WORDS - 1) / LINE_WORDS
        * LINE_WORDS;
    for (int w = 0; w < words; w++) begin
      automatic fb_tile_req_t req = '0;
      req.valid = 1'b1;
      req.op = TILE_APPEND;
      req.region = REGION_W'(r);
      req.job = fill_job;
      for (int e = 0; e < 2; e++) begin
        if (2 * w + e < entries.size()) req.wdata[32*e+:32] = entries[2*w+e];
      end
      fill_queue[tile].push_back(req);
    end
  endtask

  task automatic drain_two_arrays(int unsigned lead, int unsigned offset, logic [JOB_W-1:0] number);
    automatic string name = $sformatf(
        "two arrays in one tile, first row of %0d, coordinates at beat %0d", TWO_ROW_LENGTH + lead,
        offset);
    logic [31:0] row_seg[$];
    logic [31:0] row_crd[$];
    logic [31:0] col_seg[$];
    logic [31:0] col_crd[$];
    logic [31:0] got[2][$];
    int unsigned written[2];
    int unsigned addr[2];
    int unsigned burst_end[$];
    int unsigned owner[$];
    int unsigned taken;
    int unsigned back;
    int unsigned quiet;
    int unsigned waits;
    int unsigned full_cycles;
    int unsigned appended[2];
    bit stopped;

    // one root fiber of all rows, then each row's coordinates
    row_seg = '{0, TWO_ROWS};
    col_seg = '{0};
    for (int r = 0; r < TWO_ROWS; r++) begin
      row_crd.push_back(r);
      for (int j = 0; j < TWO_ROW_LENGTH + (r == 0 ? lead : 0); j++) begin
        col_crd.push_back(4 * j + r % 4);
      end
      col_seg.push_back(col_crd.size());
    end

    pulse(cfg_clear);
    cfg_write(UNIT_SCANNER + 0, SCAN_REG_CTRL,
              1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 7));
    cfg_write(UNIT_SCANNER + 0, SCAN_REG_SEG, loc_word(1, 0));
    cfg_write(UNIT_SCANNER + 0, SCAN_REG_CRD, loc_word(1, 1));
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CTRL, 1 | (SCAN_COMPRESSED << 1) | (1 << 6));
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_SEG, loc_word(2, 0));
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CRD, loc_word(2, 1));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CTRL, 1 | (WRITE_CRD << 1));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_SEG, loc_word(0, TWO_SEG_REGION));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD, loc_word(0, TWO_SEG_REGION + 1));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_SEG_CAP, 1000);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD_CAP, 1000);
    route(DST_SCANNER + 1, SRC_SCANNER + 1);
    route(DST_WRITER + 0, SRC_SCANNER + 2);
    input_entries(0, 1, 0, 0, 16, row_seg);
    input_entries(1, 1, 1, 16, 16, row_crd);
    input_entries(2, 2, 0, 0, 16, col_seg);
    input_entries(3, 2, 1, 16, 48, col_crd);
    region(0, TWO_SEG_REGION, 0, TWO_SEG_LINES, REGION_OUTPUT);
    region(0, TWO_SEG_REGION + 1, TWO_SEG_LINES, TWO_CRD_LINES, REGION_OUTPUT);
    for (int a = 0; a < 2; a++) begin
      cfg_write(UNIT_WRSTREAM, 4 * a + 0, 32'h3000_0000 + 32'h1_0000 * a + 32 * a * offset);
      cfg_write(UNIT_WRSTREAM, 4 * a + 2, 1 | (a << 2) | ((TWO_SEG_REGION + a) << 6));
    end
    cfg_write(UNIT_CLUSTER, 0, 32'b001);
    expect_shadow(name, 1'b0, 0, 0, 0, 0);

    start_job(number);
    fill_entries(1, 0, row_seg, number);
    fill_entries(1, 1, row_crd, number);
    fill_entries(2, 0, col_seg, number);
    fill_entries(2, 1, col_crd, number);

    // the stand-in's pick and the drain engine of tile 0, one burst picked a cycle
    drained[0].delete();
    written = '{0, 0};
    addr = '{0, offset};
    taken = 0;
    back = 0;
    quiet = 0;
    waits = 0;
    full_cycles = 0;
    appended = '{0, 0};
    stopped = 1'b0;
    forever begin
      automatic bit picked = 1'b0;
      automatic bit finished = 1'b1;
      @(negedge clk);
      while (burst_end.size() != 0 && burst_end[0] <= drained[0].size()) begin
        void'(burst_end.pop_front());
      end
      if (dut.gen_tile[0].u_tile.drain_head_valid
          && dut.gen_tile[0].u_tile.empty[dut.gen_tile[0].u_tile.drain_head.region]) begin
        waits++;
      end
      full_cycles = dut.gen_tile[0].u_tile.full[TWO_SEG_REGION] ? full_cycles + 1 : 0;

      // the reported count, a cycle behind the tile's grants, covers only appended words
      for (int a = 0; a < 2; a++) begin
        if (array_count[0][a].elements > 2 * appended[a]) begin
          $error("tb_cluster: %s: array %0d count %0d ahead of its %0d appended words", name, a,
                 array_count[0][a].elements, appended[a]);
          errors++;
        end
      end
      if (dut.gen_tile[0].u_tile.gnt_o[CLIENT_WRITER0]) begin
        appended[dut.gen_tile[0].u_tile.req_i[CLIENT_WRITER0].region - TWO_SEG_REGION]++;
      end

      // coordinates first, segments only once their region has been full for a while or the
      // count is final
      for (int p = 0; p < 2; p++) begin
        automatic int unsigned a = (p == 0) ? ARRAY_CRD : ARRAY_SEG;
        automatic fb_array_count_t count = array_count[0][a];
        automatic int unsigned bytes = 4 * count.elements;
        automatic int unsigned total = bytes / 32 + int'(count.final_count && bytes % 32 != 0);
        automatic int unsigned left = total - written[a];
        automatic int unsigned boundary = 8 - addr[a] % 8;
        automatic int unsigned beats = (left < boundary) ? left : boundary;
        automatic int unsigned words = 4 * beats;
        if (!count.final_count || left != 0) finished = 1'b0;
        if (picked || burst_end.size() >= TWO_ENGINE_BURSTS || left == 0) continue;
        if (!count.final_count && left < boundary) continue;
        if (a == ARRAY_SEG && !count.final_count && full_cycles < TWO_HOLD_CYCLES) continue;
        if (count.final_count && beats == left && bytes % 32 != 0) begin
          words = 4 * (beats - 1) + (bytes % 32 + 7) / 8;
        end
        for (int n = 0; n < words; n++) begin
          automatic fb_tile_req_t req = '0;
          req.valid = 1'b1;
          req.op = TILE_POP;
          req.region = REGION_W'(TWO_SEG_REGION + a);
          req.job = number;
          drain_queue[0].push_back(req);
          owner.push_back(a);
        end
        taken += words;
        burst_end.push_back(taken);
        written[a] += beats;
        addr[a] += beats;
        picked = 1'b1;
      end

      if (finished && burst_end.size() == 0) break;
      quiet = (picked || drained[0].size() != back) ? 0 : quiet + 1;
      back = drained[0].size();
      if (quiet > TWO_QUIET_CYCLES) begin
        $error("tb_cluster: %s: the drain stopped with %0d of %0d words back", name, back, taken);
        errors++;
        stopped = 1'b1;
        break;
      end
    end

    // the words in pop order, each to its array
    if (!stopped) begin
      wait_sinks(name);
      foreach (drained[0][n]) begin
        for (int e = 0; e < 2; e++) got[owner[n]].push_back(drained[0][n][32*e+:32]);
      end
      for (int a = 0; a < 2; a++) begin
        automatic logic [31:0] want[$] = (a == ARRAY_SEG) ? col_seg : col_crd;
        if (array_count[0][a].elements != want.size() || got[a].size() < want.size()) begin
          $error("tb_cluster: %s: array %0d has %0d elements and %0d drained, expected %0d",
                 name, a, array_count[0][a].elements, got[a].size(), want.size());
          errors++;
          continue;
        end
        foreach (want[n]) begin
          if (got[a][n] !== want[n]) begin
            $error("tb_cluster: %s: array %0d entry %0d is %h, expected %h", name, a, n,
                   got[a][n], want[n]);
            errors++;
            break;
          end
        end
      end
    end
    $display("tb_cluster: %s: %0d words drained, %0d cycles with a pop waiting at the head",
             name, drained[0].size(), waits);
    pulse(flush);
    drain_queue[0].delete();
    repeat (4) @(negedge clk);
  endtask

  ip_example first;
  ip_example second;
  ip_example third;

  initial begin
    int unsigned moved_before;
    rst_n = 1'b0;
    cfg_wr = '0;
    cfg_clear = 1'b0;
    cfg_start = 1'b0;
    flush = 1'b0;
    link_up = 1'b0;
    ring_above = '0;
    job = '0;
    ready_random = 1'b0;
    for (int g = 0; g < NUM_GATHERS; g++) free_limit[g] = 0;
    errors = 0;
    first  = new(5, 4, 12, 40);
    second = new(7, 6, 16, 60);
    third  = new(6, 5, 14, 35);
    repeat (4) @(negedge clk);
    // the idle configuration counts as done already in reset
    if (sinks_done !== 1'b1) begin
      $error("tb_cluster: sinks done %b in reset", sinks_done);
      errors++;
    end
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // an idle configuration has no sink, which counts as done
    if (!sinks_done || err.valid || shadow_err.valid) begin
      $error("tb_cluster: not idle after reset");
      errors++;
    end

    // shadow checks, each final a fixed number of cycles after the last write
    pulse(cfg_clear);
    region(0, 0, 0, 8, REGION_INPUT);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 1 | (SCAN_CMP_VALUE << 1));
    expect_shadow("unrouted input", 1'b1, UNIT_SCANNER + 2, CHECK_INPUT_UNROUTED, DST_SCANNER + 2,
                  0);
    route(DST_SCANNER + 2, SRC_REPEAT + 0);
    expect_shadow("routed input", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 1 | (SCAN_CMP_VALUE << 1) | (1 << 7));
    expect_shadow("unrouted output", 1'b1, UNIT_SCANNER + 2, CHECK_OUTPUT_UNROUTED, SRC_SCANNER + 5,
                  1);
    pulse(cfg_clear);
    expect_shadow("clear", 1'b0, 0, 0, 0, 0);
    cfg_write(30, 0, 32'h1);
    expect_shadow("unknown address", 1'b1, 30, CHECK_ADDRESS, 0, (30 << CFG_REG_W));
    region(1, 0, 0, 8, REGION_INPUT);
    expect_shadow("address error kept", 1'b1, 30, CHECK_ADDRESS, 0, (30 << CFG_REG_W));
    pulse(cfg_clear);
    region(1, 0, 0, 8, REGION_INPUT);
    region(1, 3, 4, 8, REGION_INPUT);
    expect_shadow("overlap", 1'b1, UNIT_TILE + 1, CHECK_REGION_OVERLAP, 3, 0);
    pulse(cfg_clear);
    region(1, 0, 0, 8, REGION_INPUT);
    region(1, 3, 8, 8, REGION_INPUT);
    expect_shadow("adjacent regions", 1'b0, 0, 0, 0, 0);
    pulse(cfg_clear);
    region(1, 0, 8, 8, REGION_INPUT);
    region(1, 3, 0, 8, REGION_INPUT);
    expect_shadow("adjacent regions, lower one second", 1'b0, 0, 0, 0, 0);
    pulse(cfg_clear);
    region(0, 2, 0, 1, REGION_INPUT);
    cfg_write(UNIT_RDSTREAM, 8 * 5 + 2, 33);
    cfg_write(UNIT_RDSTREAM, 8 * 5 + 3, RD_FILL | (0 << 2) | (2 << 4));
    expect_shadow("fill length", 1'b1, UNIT_RDSTREAM, CHECK_FILL_LENGTH, 0, 5);
    cfg_write(UNIT_RDSTREAM, 8 * 5 + 2, 32);
    expect_shadow("fill fits", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRSTREAM, 4 * 2 + 2, 1 | (0 << 4) | (2 << 6));
    expect_shadow("write stream from an input region", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_REGION, 0,
                  2);
    pulse(cfg_clear);
    cfg_write(UNIT_REDUCER + 1, 0, 1 | (OP_MUL << 1));
    route(DST_REDUCER + 1, SRC_VALUE + 1);
    route(DST_WRITER + 3, SRC_REDUCER + 1);
    expect_shadow("reducer multiply", 1'b1, UNIT_REDUCER + 1, CHECK_ENCODING, 0, 0);
    route(DST_RING + 2, SRC_SCANNER + 0);
    @(negedge clk);
    expect_shadow("ring lane behind a lower code", 1'b1, UNIT_REDUCER + 1, CHECK_ENCODING, 0, 0);
    pulse(cfg_clear);
    cfg_write(UNIT_MERGE, 0, 1);
    expect_shadow("merge without inputs", 1'b1, UNIT_MERGE, CHECK_INPUT_UNROUTED, DST_MERGE, 0);
    route(DST_MERGE, SRC_SCANNER + 0);
    route(DST_MERGE + 1, SRC_SCANNER + 1);
    expect_shadow("merge without a spill region", 1'b1, UNIT_MERGE, CHECK_MERGE, 0, 0);
    pulse(cfg_clear);

    // scanner arrays that the mode reads must lie in INPUT regions
    region(1, 0, 32, 8, REGION_INPUT);
    region(1, 2, 0, 16, REGION_SPILL);
    cfg_write(UNIT_MERGE, 0, 1);
    cfg_write(UNIT_MERGE, 1, (2 << 2) | 1);
    route(DST_MERGE, SRC_SCANNER + 0);
    route(DST_MERGE + 1, SRC_SCANNER + 1);
    expect_shadow("merge with a spill region", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_SEG, (0 << 2) | 1);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CRD, (2 << 2) | 1);
    expect_shadow("scanner array in the spill region", 1'b1, UNIT_SCANNER + 3, CHECK_SCANNER_REGION,
                  1, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_DENSE << 1) | (ROOT_ONCE << 4));
    expect_shadow("dense scanner reads no array", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_DENSE_VAL << 1) | (ROOT_ONCE << 4));
    expect_shadow("dense values from an idle region", 1'b1, UNIT_SCANNER + 3, CHECK_SCANNER_REGION,
                  2, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_VAL, (0 << 2) | 1);
    expect_shadow("dense values from an input region", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_LOOKUP << 1) | (ROOT_ONCE << 4));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_VAL, (2 << 2) | 1);
    expect_shadow("lookup in the spill region", 1'b1, UNIT_SCANNER + 3, CHECK_SCANNER_REGION, 2, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 0);
    expect_shadow("disabled scanner", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_LOOKUP << 1) | (ROOT_ONCE << 4));
    route(DST_RING + 2, SRC_SCANNER + 0);
    @(negedge clk);
    expect_shadow("ring lane ahead of a scanner array", 1'b1, UNIT_RING, CHECK_RING, 2, 0);
    pulse(cfg_clear);
    route(DST_SCANNER + 1, 35);
    expect_shadow("route from past the sources", 1'b1, UNIT_XBAR, CHECK_ROUTE, 35, DST_SCANNER + 1);
    pulse(cfg_clear);

    // bitvector scanners and mask writers
    region(1, 0, 32, 8, REGION_INPUT);
    region(1, 1, 40, 8, REGION_INPUT);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_BITVECTOR << 1) | (ROOT_ONCE << 4));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_SEG, loc_word(1, 0));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CRD, loc_word(1, 1));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, 70);
    expect_shadow("bitvector scanner", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, BV_DIM_MAX);
    expect_shadow("bitvector scanner of the largest DIM", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, BV_DIM_MAX + 1);
    expect_shadow("bitvector scanner past the largest DIM", 1'b1, UNIT_SCANNER + 3, CHECK_BITVECTOR,
                  0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, 0);
    expect_shadow("bitvector scanner of DIM 0", 1'b1, UNIT_SCANNER + 3, CHECK_BITVECTOR, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CRD, loc_word(1, 2));
    expect_shadow("mask array outside an input region", 1'b1, UNIT_SCANNER + 3,
                  CHECK_SCANNER_REGION, 1, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CRD, loc_word(1, 1));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_BV_VALUE << 1) | (ROOT_ONCE << 4));
    expect_shadow("bitvector values outside an input region", 1'b1, UNIT_SCANNER + 3,
                  CHECK_SCANNER_REGION, 2, 0);
    region(1, 2, 48, 8, REGION_INPUT);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_VAL, loc_word(1, 2));
    expect_shadow("bitvector values of DIM 0", 1'b1, UNIT_SCANNER + 3, CHECK_BITVECTOR, 0, 0);
    route(DST_SCANNER + 3, SRC_REPEAT + 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_BV_VALUE << 1) | (3 << 4));
    expect_shadow("reserved root ahead of DIM 0", 1'b1, UNIT_SCANNER + 3, CHECK_ENCODING, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, (SCAN_BV_VALUE << 1) | (ROOT_ONCE << 4));
    expect_shadow("disabled bitvector scanner of DIM 0", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_BV_VALUE << 1) | (ROOT_ONCE << 4));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, 4096);
    expect_shadow("bitvector values", 1'b0, 0, 0, 0, 0);

    // writer 0 stores a mask level
    region(2, 0, 0, 8, REGION_OUTPUT);
    region(2, 1, 8, 8, REGION_OUTPUT);
    region(2, 2, 16, 8, REGION_OUTPUT);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CTRL, 1 | (WRITE_CRD_VAL << 1) | (1 << 4));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_SEG, loc_word(2, 0));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD, loc_word(2, 1));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_VAL, loc_word(2, 2));
    cfg_write(UNIT_WRITER + 0, WRITER_REG_SEG_CAP, 60);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD_CAP, 60);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_VAL_CAP, 60);
    route(DST_WRITER + 0, SRC_REPEAT + 0);
    route(DST_WRITER + 1, SRC_REPEAT + 1);
    expect_shadow("mask writer of DIM 0", 1'b1, UNIT_WRITER + 0, CHECK_BITVECTOR, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_DIM, 70);
    expect_shadow("mask writer", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_DIM, BV_DIM_MAX + 1);
    expect_shadow("mask writer past the largest DIM", 1'b1, UNIT_WRITER + 0, CHECK_BITVECTOR, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_DIM, BV_DIM_MAX);
    expect_shadow("mask writer of the largest DIM", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CTRL, 1 | (WRITE_DENSE << 1) | (1 << 4));
    expect_shadow("dense mask writer", 1'b1, UNIT_WRITER + 0, CHECK_BITVECTOR, 1, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_DIM, 0);
    expect_shadow("dense mask writer of DIM 0", 1'b1, UNIT_WRITER + 0, CHECK_BITVECTOR, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CTRL, 1 | (WRITE_DENSE << 1));
    expect_shadow("dense writer of DIM 0 without a mask", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CTRL, (WRITE_CRD << 1) | (1 << 4));
    expect_shadow("disabled mask writer of DIM 0", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CTRL, 1 | (WRITE_CRD << 1) | (1 << 4));
    expect_shadow("coordinate mask writer of DIM 0", 1'b1, UNIT_WRITER + 0, CHECK_BITVECTOR, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD, loc_word(1, 1));
    expect_shadow("mask array outside an output region", 1'b1, UNIT_WRITER + 0,
                  CHECK_OUTPUT_REGION, 1, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD, loc_word(2, 1));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, 0);
    expect_shadow("scanner ahead of the writer", 1'b1, UNIT_SCANNER + 3, CHECK_BITVECTOR, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (3 << 4) | (SCAN_BITVECTOR << 1));
    expect_shadow("reserved root ahead of both", 1'b1, UNIT_SCANNER + 3, CHECK_ENCODING, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_BITVECTOR << 1) | (ROOT_ONCE << 4));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (WRITE_CRD_VAL << 1) | (1 << 4));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_SEG, loc_word(3, 0));
    route(DST_WRITER + 2, SRC_REPEAT + 0);
    route(DST_WRITER + 3, SRC_REPEAT + 1);
    expect_shadow("writer 1 arrays ahead of the bitvector units", 1'b1, UNIT_WRITER + 1,
                  CHECK_OUTPUT_REGION, 0, 0);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 0);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_DIM, 5);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, 64);
    expect_shadow("writer 0 after the scanner", 1'b1, UNIT_WRITER + 0, CHECK_BITVECTOR, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_DIM, 1);
    expect_shadow("bitvector units accepted", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_DIM + 1, 5);
    expect_shadow("writer register past DIM", 1'b1, UNIT_WRITER + 1, CHECK_ADDRESS, 0,
                  ((UNIT_WRITER + 1) << CFG_REG_W) | (WRITER_REG_DIM + 1));
    pulse(cfg_clear);
    expect_shadow("clear after the bitvector checks", 1'b0, 0, 0, 0, 0);

    // this cluster has no neighbour in its run
    route(DST_RING + 2, SRC_SCANNER + 0);
    @(negedge clk);
    expect_shadow("route to an idle lane", 1'b1, UNIT_RING, CHECK_RING, 2, 0);
    cfg_write(UNIT_RING, 2, LANE_INJECT);
    @(negedge clk);
    expect_shadow("inject out of the run", 1'b1, UNIT_RING, CHECK_RING, 2, 0);
    pulse(cfg_clear);
    cfg_write(UNIT_RING, 6, LANE_EJECT);
    expect_shadow("unrouted eject", 1'b1, UNIT_RING, CHECK_OUTPUT_UNROUTED, SRC_RING + 6, 0);
    cfg_write(UNIT_RING, 6, LANE_OFF);
    cfg_write(UNIT_RING, 8, LANE_PASS);
    expect_shadow("ring write past the lanes", 1'b1, UNIT_RING, CHECK_ADDRESS, 0,
                  (UNIT_RING << CFG_REG_W) | 8);
    pulse(cfg_clear);
    @(negedge clk);
    expect_shadow("clear after ring writes", 1'b0, 0, 0, 0, 0);

    // the link up lies in the run and the neighbour above ejects lane 2, as its registered
    // copy of that neighbour's lanes must show
    ring_above.lane[2] = LANE_EJECT;
    link_up = 1'b1;
    pulse(cfg_clear);
    link_up = 1'b0;
    route(DST_RING + 2, SRC_SCANNER + 0);
    cfg_write(UNIT_RING, 2, LANE_INJECT);
    expect_shadow("inject to the neighbour above", 1'b0, 0, 0, 0, 0);
    // input register, ring check register, output register
    ring_above = '0;
    repeat (3) @(negedge clk);
    expect_shadow("neighbour above stops ejecting", 1'b1, UNIT_RING, CHECK_RING, 2, 0);
    pulse(cfg_clear);
    @(negedge clk);
    expect_shadow("clear after the neighbour test", 1'b0, 0, 0, 0, 0);

    // gathered SpMM and SDDMM pass, and each gather case on top of them fails with code 10
    load_gathered_spmm();
    expect_shadow("gathered SpMM", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 3, RD_GATHER | (2 << 2) | (0 << 4));
    expect_shadow("gather stream into an input region", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 0,
                  SPMM_STREAM);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 3, RD_GATHER | (3 << 2) | (2 << 4));
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 5, 0);
    expect_shadow("gather row of 0 bytes", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 1, SPMM_STREAM);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 5, SPMM_ROW_BYTES + 16);
    expect_shadow("gather row not whole lines", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 1, SPMM_STREAM);
    region(3, 2, 0, 3, REGION_GATHER);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 5, SPMM_ROW_BYTES);
    expect_shadow("gather row above its region", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 1, SPMM_STREAM);
    region(3, 2, 0, 4, REGION_GATHER);
    expect_shadow("gather region of one row", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 6, 32'h90);
    expect_shadow("gather stride not whole lines", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 2,
                  SPMM_STREAM);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 6, 0);
    expect_shadow("gather stride of 0", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 0, 32'hFFFF_FF00);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 1, 32'h0000_FFFF);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 2, 32'h100);
    expect_shadow("gather array ends at 2^48", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 2, 32'h101);
    expect_shadow("gather array past 2^48", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 3, SPMM_STREAM);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 1, 32'h0000_FFFE);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 2, 32'hFFFF_FFFF);
    expect_shadow("gather array below 2^48", 1'b0, 0, 0, 0, 0);
    region(3, 5, 64, 8, REGION_GATHER);
    gather_stream(13, 0, 3, 5, SPMM_ROW_BYTES, 0);
    expect_shadow("two gather streams on one input", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 4, 13);
    gather_stream(13, 1, 3, 2, SPMM_ROW_BYTES, 0);
    expect_shadow("two gather streams into one region", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 5, 13);
    gather_stream(13, 1, 3, 5, SPMM_ROW_BYTES, 0);
    route(DST_GATHER + 1, SRC_SCANNER + 2);
    expect_shadow("gather region that no scanner reads", 1'b1, UNIT_TILE + 3, CHECK_GATHER, 1, 5);
    cfg_write(UNIT_RDSTREAM, 8 * 13 + 3, RD_OFF);
    route(DST_GATHER + 1, XBAR_NONE);
    expect_shadow("gather region that no stream fills", 1'b1, UNIT_TILE + 3, CHECK_GATHER, 0, 5);
    region(3, 5, 64, 8, REGION_OFF);
    route(DST_GATHER + 1, SRC_SCANNER + 2);
    expect_shadow("gather input that no stream reads", 1'b1, UNIT_XBAR, CHECK_GATHER,
                  SRC_SCANNER + 2, DST_GATHER + 1);
    route(DST_GATHER + 1, XBAR_NONE);
    route(DST_GATHER + 0, XBAR_NONE);
    expect_shadow("gather stream with an unrouted input", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 6,
                  SPMM_STREAM);
    route(DST_GATHER + 0, SRC_SCANNER + 2);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 4, 1);
    expect_shadow("gather stream on the unrouted input", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 6,
                  SPMM_STREAM);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 4, 0);
    route(DST_SCANNER + 2, SRC_SCANNER + 3);
    expect_shadow("gather scanner fed from another source", 1'b1, UNIT_SCANNER + 2, CHECK_GATHER, 4,
                  0);
    route(DST_SCANNER + 2, SRC_SCANNER + 2);
    expect_shadow("gather scanner fed like its stream", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL,
              1 | (SCAN_GATHER << 1) | (ROOT_PER_TOKEN << 4) | (1 << 6) | (1 << 7));
    expect_shadow("gather scanner with a root mode", 1'b1, UNIT_SCANNER + 2, CHECK_GATHER, 0, 0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 1 | (SCAN_GATHER << 1) | (1 << 6) | (1 << 7));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_DIM, SPMM_COLUMNS + 1);
    expect_shadow("gather scanner row of five lines", 1'b1, UNIT_SCANNER + 2, CHECK_GATHER, 2, 0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_DIM, SPMM_COLUMNS - 15);
    expect_shadow("gather scanner row rounded up", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL,
              1 | (SCAN_GATHER << 1) | (1 << 6) | (1 << 7) | (1 << 8));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_DIM, SPMM_COLUMNS / 2);
    expect_shadow("gather scanner with wide values", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_DIM, SPMM_COLUMNS / 2 + 1);
    expect_shadow("gather scanner wide row of five lines", 1'b1, UNIT_SCANNER + 2, CHECK_GATHER, 2,
                  0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_DIM, 32'hFFFF_FFFF);
    expect_shadow("gather scanner row past 32 bits", 1'b1, UNIT_SCANNER + 2, CHECK_GATHER, 2, 0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 1 | (SCAN_GATHER << 1) | (1 << 6) | (1 << 7));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_DIM, SPMM_COLUMNS);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 1 | (SCAN_GATHER << 1));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_VAL, loc_word(2, 4));
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, SPMM_COLUMNS);
    route(DST_SCANNER + 3, SRC_SCANNER + 2);
    expect_shadow("gather scanner on an input region", 1'b1, UNIT_SCANNER + 3, CHECK_GATHER, 1, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_VAL, loc_word(3, 2));
    expect_shadow("two gather scanners on one region", 1'b1, UNIT_SCANNER + 3, CHECK_GATHER, 3, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_CTRL, 0);
    route(DST_SCANNER + 3, XBAR_NONE);
    expect_shadow("gathered SpMM again", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_RDSTREAM, 8 * SPMM_STREAM + 4, 32'h2);
    expect_shadow("gather source reserved bits", 1'b1, UNIT_RDSTREAM, CHECK_ENCODING, 1,
                  SPMM_STREAM);
    load_gathered_sddmm();
    expect_shadow("gathered SDDMM", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, SDDMM_DEPTH + 12);
    expect_shadow("SDDMM depth rounded up to seven lines", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, SDDMM_DEPTH + 13);
    expect_shadow("SDDMM row past its stream's", 1'b1, UNIT_SCANNER + 3, CHECK_GATHER, 2, 0);
    cfg_write(UNIT_SCANNER + 3, SCAN_REG_DIM, SDDMM_DEPTH);
    route(DST_SCANNER + 3, SRC_REPEAT + 0);
    expect_shadow("SDDMM scanner fed from the other input's source", 1'b1, UNIT_SCANNER + 3,
                  CHECK_GATHER, 4, 0);
    route(DST_SCANNER + 3, SRC_SCANNER + 2);
    cfg_write(UNIT_RDSTREAM, 8 * 4 + 4, 1);
    cfg_write(UNIT_RDSTREAM, 8 * 11 + 4, 0);
    expect_shadow("SDDMM streams on swapped gather inputs", 1'b1, UNIT_SCANNER + 2, CHECK_GATHER, 4,
                  0);
    cfg_write(UNIT_RDSTREAM, 8 * 4 + 4, 0);
    cfg_write(UNIT_RDSTREAM, 8 * 11 + 4, 1);
    expect_shadow("gathered SDDMM again", 1'b0, 0, 0, 0, 0);
    route(DST_GATHER + 1, XBAR_NONE);
    expect_shadow("SDDMM second stream unrouted", 1'b1, UNIT_RDSTREAM, CHECK_GATHER, 6, 11);
    pulse(cfg_clear);
    expect_shadow("clear after gather checks", 1'b0, 0, 0, 0, 0);

    // items that the walk meets out of the order of the findings table
    pulse(cfg_clear);
    region(1, 0, 0, 8, REGION_INPUT);
    region(1, 1, 4, 8, REGION_INPUT);
    region(0, 6, 100, 8, REGION_INPUT);
    region(0, 7, 104, 8, REGION_INPUT);
    expect_shadow("overlaps in tile 1 (0, 1) and tile 0 (6, 7)", 1'b1, UNIT_TILE + 0,
                  CHECK_REGION_OVERLAP, 7, 6);
    region(1, 5, 200, 8, REGION_INPUT);
    region(1, 6, 204, 8, REGION_INPUT);
    region(0, 4, 300, 8, REGION_INPUT);
    region(0, 5, 304, 8, REGION_INPUT);
    expect_shadow("first pair of the lowest tile", 1'b1, UNIT_TILE + 0, CHECK_REGION_OVERLAP, 5, 4);
    pulse(cfg_clear);
    cfg_write(UNIT_REDUCER + 0, 0, 1 | (OP_MUL << 1));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (3 << 1));
    route(DST_REDUCER + 0, SRC_VALUE + 1);
    route(DST_WRITER + 2, SRC_REDUCER + 0);
    route(DST_WRITER + 3, SRC_VALUE + 1);
    expect_shadow("writer mode 3 ahead of a reducer multiply", 1'b1, UNIT_WRITER + 1,
                  CHECK_ENCODING, 0, 0);

    // a GATHER region at step 2, ahead of the stream that fills it and the scanner that reads it
    pulse(cfg_clear);
    region(0, 2, 0, GATHER_LINES, REGION_GATHER);
    gather_stream(9, 0, 0, 2, SPMM_ROW_BYTES, SPMM_ROW_BYTES);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 1 | (SCAN_GATHER << 1));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_VAL, loc_word(0, 2));
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_DIM, SPMM_COLUMNS);
    route(DST_SCANNER + 2, SRC_SCANNER + 0);
    route(DST_GATHER + 0, SRC_SCANNER + 0);
    expect_shadow("gather region ahead of its stream and scanner", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_RDSTREAM, 8 * 9 + 3, RD_OFF | (0 << 2) | (2 << 4));
    route(DST_GATHER + 0, XBAR_NONE);
    expect_shadow("early gather region not filled", 1'b1, UNIT_TILE + 0, CHECK_GATHER, 0, 2);
    cfg_write(UNIT_RDSTREAM, 8 * 9 + 3, RD_GATHER | (0 << 2) | (2 << 4));
    route(DST_GATHER + 0, SRC_SCANNER + 0);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 0);
    route(DST_SCANNER + 2, XBAR_NONE);
    expect_shadow("early gather region not read", 1'b1, UNIT_TILE + 0, CHECK_GATHER, 1, 2);
    cfg_write(UNIT_SCANNER + 2, SCAN_REG_CTRL, 1 | (SCAN_GATHER << 1));
    route(DST_SCANNER + 2, SRC_SCANNER + 0);
    expect_shadow("early gather region again", 1'b0, 0, 0, 0, 0);
    route(DST_GATHER + 1, SRC_SCANNER + 1);
    expect_shadow("gather input 39 that no stream reads", 1'b1, UNIT_XBAR, CHECK_GATHER,
                  SRC_SCANNER + 1, DST_GATHER + 1);
    route(DST_GATHER + 1, SRC_SCANNER + 0);
    cfg_write(UNIT_RDSTREAM, 8 * 9 + 4, 1);
    expect_shadow("gather input 38 that no stream reads", 1'b1, UNIT_XBAR, CHECK_GATHER,
                  SRC_SCANNER + 0, DST_GATHER + 0);
    route(DST_GATHER + 0, XBAR_NONE);
    expect_shadow("early gather region on input 39", 1'b0, 0, 0, 0, 0);

    // faults at the first and the last step of the walk
    pulse(cfg_clear);
    region(0, 0, 1020, 8, REGION_INPUT);
    expect_final_cycle("fault at step 0", UNIT_TILE + 0, CHECK_REGION_PAST_TILE, 0, 0);
    pulse(cfg_clear);
    route(DST_GATHER + 1, 35);
    expect_final_cycle("fault at step 39", UNIT_XBAR, CHECK_ROUTE, 35, DST_GATHER + 1);

    // two loads back to back, each with its own fault, the second also in the middle of a walk
    pulse(cfg_clear);
    region(1, 0, 0, 8, REGION_INPUT);
    region(1, 3, 4, 8, REGION_INPUT);
    expect_shadow("first load of two", 1'b1, UNIT_TILE + 1, CHECK_REGION_OVERLAP, 3, 0);
    pulse(cfg_clear);
    region(0, 2, 0, 1, REGION_INPUT);
    cfg_write(UNIT_RDSTREAM, 8 * 6 + 2, 33);
    cfg_write(UNIT_RDSTREAM, 8 * 6 + 3, RD_FILL | (0 << 2) | (2 << 4));
    expect_shadow("second load of two", 1'b1, UNIT_RDSTREAM, CHECK_FILL_LENGTH, 0, 6);
    pulse(cfg_clear);
    region(2, 5, 1020, 8, REGION_OUTPUT);
    region(2, 6, 0, 0, REGION_OUTPUT);
    repeat (30) @(negedge clk);
    pulse(cfg_clear);
    cfg_write(UNIT_WRSTREAM, 4 * 3 + 2, 1 | (0 << 4) | (2 << 6));
    expect_shadow("load over a walk in progress", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_REGION, 0, 3);

    // a reset and a flush in the middle of a walk, each followed at once by a clean load
    pulse(cfg_clear);
    region(3, 1, 1000, 100, REGION_INPUT);
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CTRL, 1 | (SCAN_DENSE << 1));
    repeat (15) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    if (shadow_err.valid !== 1'b0) begin
      $error("tb_cluster: shadow error right after a reset in the middle of a walk");
      errors++;
    end
    pulse(cfg_clear);
    region(3, 1, 0, 100, REGION_INPUT);
    route(DST_SCANNER + 1, SRC_REPEAT + 1);
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CTRL, 1 | (SCAN_DENSE << 1));
    expect_shadow("clean load after a reset", 1'b0, 0, 0, 0, 0);
    pulse(cfg_clear);
    region(3, 1, 1000, 100, REGION_INPUT);
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CTRL, 1 | (SCAN_DENSE << 1));
    repeat (10) @(negedge clk);
    pulse(flush);
    pulse(cfg_clear);
    region(3, 1, 0, 100, REGION_INPUT);
    route(DST_SCANNER + 1, SRC_REPEAT + 1);
    cfg_write(UNIT_SCANNER + 1, SCAN_REG_CTRL, 1 | (SCAN_DENSE << 1));
    expect_shadow("clean load after a flush", 1'b0, 0, 0, 0, 0);
    pulse(cfg_clear);
    region(3, 1, 1000, 100, REGION_INPUT);
    repeat (10) @(negedge clk);
    pulse(flush);
    expect_shadow("flush leaves the walk", 1'b1, UNIT_TILE + 3, CHECK_REGION_PAST_TILE, 0, 1);
    pulse(cfg_clear);
    expect_shadow("clear after the walk tests", 1'b0, 0, 0, 0, 0);

    // write stream placements on the inner-product mapping, whose streams 0 to 4 drain X_I_SEG,
    // X_I_CRD, X_J_SEG, X_J_CRD and X_VAL from regions 4 and 5 of tile 0 and region 4 of tiles
    // 1 to 3
    load_inner_product(first);
    expect_shadow("inner product placement", 1'b0, 0, 0, 0, 0);
    write_stream(3, 1'b1, 1, ARRAY_CRD, 0, OUT_REGION + 1);
    expect_shadow("stream from another array's region", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_SOURCE, 0,
                  3);
    write_stream(1, 1'b1, 0, ARRAY_CRD, 0, OUT_REGION);
    expect_shadow("two streams from other arrays' regions", 1'b1, UNIT_WRSTREAM,
                  CHECK_WRITE_SOURCE, 0, 1);
    write_stream(1, 1'b1, 0, ARRAY_CRD, 0, OUT_REGION + 1);
    write_stream(3, 1'b1, 1, ARRAY_CRD, 2, 0);
    expect_shadow("stream from an input region", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_REGION, 0, 3);
    write_stream(3, 1'b1, 1, ARRAY_SEG, 2, OUT_REGION);
    expect_shadow("stream named after the other array", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_SOURCE,
                  0, 3);
    write_stream(3, 1'b1, 1, ARRAY_CRD, 2, OUT_REGION);

    // streams on arrays that their writer does not use, each at the array's own location
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (WRITE_CRD << 1) | (1 << 3));
    expect_shadow("stream on the values of a coordinate writer", 1'b1, UNIT_WRSTREAM,
                  CHECK_WRITE_SOURCE, 0, 4);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (WRITE_DENSE << 1) | (1 << 3));
    expect_shadow("stream on the segments of a dense writer", 1'b1, UNIT_WRSTREAM,
                  CHECK_WRITE_SOURCE, 0, 2);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 0);
    expect_shadow("streams of a disabled writer from its regions", 1'b1, UNIT_WRSTREAM,
                  CHECK_WRITE_SOURCE, 0, 2);
    write_stream(2, 1'b0, 1, ARRAY_SEG, 1, OUT_REGION);
    write_stream(3, 1'b0, 1, ARRAY_CRD, 2, OUT_REGION);
    write_stream(4, 1'b0, 1, ARRAY_VAL, 2, OUT_REGION);
    expect_shadow("disabled streams of a disabled writer", 1'b0, 0, 0, 0, 0);
    write_stream(2, 1'b1, 1, ARRAY_SEG, 1, OUT_REGION);
    write_stream(3, 1'b1, 1, ARRAY_CRD, 2, OUT_REGION);
    write_stream(4, 1'b1, 1, ARRAY_VAL, 3, OUT_REGION);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (WRITE_CRD_VAL << 1) | (1 << 3));
    expect_shadow("inner product placement again", 1'b0, 0, 0, 0, 0);

    // a second and a third stream on one array
    write_stream(7, 1'b1, 1, ARRAY_VAL, 3, OUT_REGION);
    expect_shadow("second stream on the values", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_SHARED, 4, 7);
    write_stream(6, 1'b1, 1, ARRAY_VAL, 3, OUT_REGION);
    expect_shadow("third stream on the values", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_SHARED, 4, 6);
    write_stream(4, 1'b0, 1, ARRAY_VAL, 3, OUT_REGION);
    expect_shadow("two higher streams on the values", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_SHARED, 6,
                  7);
    write_stream(6, 1'b0, 1, ARRAY_VAL, 3, OUT_REGION);
    expect_shadow("values drained by stream 7 alone", 1'b0, 0, 0, 0, 0);
    write_stream(5, 1'b1, 1, ARRAY_VAL, 0, OUT_REGION);
    expect_shadow("second stream from another region", 1'b1, UNIT_WRSTREAM, CHECK_WRITE_SOURCE, 0,
                  5);
    write_stream(5, 1'b1, 0, ARRAY_VAL, 0, OUT_REGION);
    expect_shadow("stream on an array that writer 0 does not use", 1'b1, UNIT_WRSTREAM,
                  CHECK_WRITE_SOURCE, 0, 5);
    write_stream(5, 1'b0, 0, ARRAY_VAL, 0, OUT_REGION);
    write_stream(7, 1'b0, 1, ARRAY_VAL, 3, OUT_REGION);
    write_stream(4, 1'b1, 1, ARRAY_VAL, 3, OUT_REGION);
    route(DST_RING + 2, SRC_SCANNER + 0);
    write_stream(6, 1'b1, 0, ARRAY_SEG, 0, OUT_REGION);
    @(negedge clk);
    expect_shadow("ring lane ahead of a second stream", 1'b1, UNIT_RING, CHECK_RING, 2, 0);
    route(DST_RING + 2, XBAR_NONE);
    write_stream(6, 1'b0, 0, ARRAY_SEG, 0, OUT_REGION);
    @(negedge clk);
    expect_shadow("inner product placement once more", 1'b0, 0, 0, 0, 0);

    // two used arrays in one region, of one writer and of both
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CRD, loc_word(3, OUT_REGION));
    write_stream(3, 1'b1, 1, ARRAY_CRD, 3, OUT_REGION);
    expect_shadow("values and coordinates in one region", 1'b1, UNIT_TILE + 3, CHECK_ARRAY_SHARED,
                  0, OUT_REGION);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_SEG, loc_word(1, OUT_REGION));
    write_stream(0, 1'b1, 0, ARRAY_SEG, 1, OUT_REGION);
    expect_shadow("arrays of both writers in one region", 1'b1, UNIT_TILE + 1, CHECK_ARRAY_SHARED,
                  0, OUT_REGION);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CRD, loc_word(2, OUT_REGION));
    write_stream(3, 1'b1, 1, ARRAY_CRD, 2, OUT_REGION);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (WRITE_DENSE << 1) | (1 << 3));
    write_stream(2, 1'b0, 1, ARRAY_SEG, 1, OUT_REGION);
    write_stream(3, 1'b0, 1, ARRAY_CRD, 2, OUT_REGION);
    expect_shadow("unused segment array of a dense writer beside a used one", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_VAL, loc_word(1, OUT_REGION));
    write_stream(4, 1'b1, 1, ARRAY_VAL, 1, OUT_REGION);
    expect_shadow("dense values beside a used segment array", 1'b1, UNIT_TILE + 1,
                  CHECK_ARRAY_SHARED, 0, OUT_REGION);
    region(1, OUT_REGION, OUT_BASE, 0, REGION_OUTPUT);
    expect_shadow("shared output region of size 0", 1'b1, UNIT_TILE + 1, CHECK_OUTPUT_REGION, 0,
                  OUT_REGION);
    load_inner_product(first);
    expect_shadow("inner product placement reloaded", 1'b0, 0, 0, 0, 0);

    // an array that can outgrow its region needs a stream
    cfg_write(UNIT_WRITER + 1, WRITER_REG_VAL_CAP, CAP + 1);
    expect_shadow("values past their region with a stream", 1'b0, 0, 0, 0, 0);
    write_stream(4, 1'b0, 1, ARRAY_VAL, 3, OUT_REGION);
    expect_shadow("values past their region without a stream", 1'b1, UNIT_WRITER + 1,
                  CHECK_WRITE_DRAIN, 2, 0);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (WRITE_CRD_VAL << 1));
    expect_shadow("narrow values that fit their region", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_VAL_CAP, 2 * CAP + 1);
    expect_shadow("narrow values past their region", 1'b1, UNIT_WRITER + 1, CHECK_WRITE_DRAIN, 2,
                  0);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_CTRL, 1 | (WRITE_CRD_VAL << 1) | (1 << 3));
    cfg_write(UNIT_WRITER + 1, WRITER_REG_VAL_CAP, CAP);
    expect_shadow("values that fit their region without a stream", 1'b0, 0, 0, 0, 0);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD_CAP, CAP + 1);
    cfg_write(UNIT_WRITER + 1, WRITER_REG_VAL_CAP, CAP + 1);
    write_stream(1, 1'b1, 0, ARRAY_SEG, 0, OUT_REGION + 1);
    expect_shadow("stream on the wrong array ahead of the undrained ones", 1'b1, UNIT_WRSTREAM,
                  CHECK_WRITE_SOURCE, 0, 1);
    write_stream(1, 1'b1, 0, ARRAY_SEG, 0, OUT_REGION);
    expect_shadow("second stream ahead of the undrained arrays", 1'b1, UNIT_WRSTREAM,
                  CHECK_WRITE_SHARED, 0, 1);
    write_stream(1, 1'b0, 0, ARRAY_CRD, 0, OUT_REGION + 1);
    expect_shadow("undrained arrays of both writers", 1'b1, UNIT_WRITER + 0, CHECK_WRITE_DRAIN, 1,
                  0);
    region(0, OUT_REGION + 1, OUT_BASE + OUT_LINES, 4, REGION_OUTPUT);
    expect_shadow("undrained array in a region under eight lines", 1'b1, UNIT_WRITER + 0,
                  CHECK_OUTPUT_REGION, 1, 0);
    region(0, OUT_REGION + 1, OUT_BASE + OUT_LINES, OUT_LINES, REGION_OUTPUT);
    cfg_write(UNIT_WRITER + 0, WRITER_REG_CRD_CAP, CAP);
    expect_final_cycle("undrained values at step 7", UNIT_WRITER + 1, CHECK_WRITE_DRAIN, 2, 0);
    pulse(cfg_clear);
    expect_shadow("clear after the placement checks", 1'b0, 0, 0, 0, 0);

    // first job, run to the end
    load_inner_product(first);
    @(negedge clk);
    expect_shadow("first job loaded", 1'b0, 0, 0, 0, 0);
    start_job(1);
    check_tables(first);
    queue_fill(first, 1);
    wait_sinks("first job");
    drain_and_compare("first job", first);
    pulse(flush);

    // second job: load the next job behind it, then flush in mid-job and start at once
    load_inner_product(second);
    start_job(2);
    queue_fill(second, 2);
    load_inner_product(third);
    expect_shadow("third job loaded", 1'b0, 0, 0, 0, 0);
    repeat (40) @(negedge clk);
    moved_before = moved;
    if (sinks_done) begin
      $error("tb_cluster: second job finished before its flush");
      errors++;
    end
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    cfg_start = 1'b1;
    job = 3;
    @(negedge clk);
    cfg_start = 1'b0;
    repeat (CTL_LATENCY + 2) @(negedge clk);
    if (err.valid || sinks_done) begin
      $error("tb_cluster: state left after the flush");
      errors++;
    end

    // late fills of the flushed job reach the tiles and must be dropped
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int n = 0; n < LINE_WORDS; n++) begin
        automatic fb_tile_req_t req = '0;
        req.valid = 1'b1;
        req.op = TILE_APPEND;
        req.region = '0;
        req.wdata = {WORD_W / 4{16'hDEAD}};
        req.job = 2;
        fill_queue[t].push_back(req);
      end
    end
    check_tables(third);
    queue_fill(third, 3);
    wait_sinks("third job");
    drain_and_compare("third job", third);
    pulse(flush);

    // the lower array's region full while the higher array's burst drains, at every word
    // offset of the coordinates against their burst boundaries
    for (int offset = 0; offset < 8; offset++) begin
      for (int lead = 0; lead < 8; lead += 2) drain_two_arrays(lead, offset, JOB_W'(4 + lead));
    end

    // gather rows: references 0 to the last that fits the stream's length, with
    // EMPTY tokens and stops between them, through both inputs
    gather_input[0].refs = '{0, 3, 32'h155, 32'h1_0000, 32'(BOUNDARY_REF)};
    gather_input[0].len = BOUNDARY_LEN;
    gather_input[0].row_bytes = 64;
    gather_input[0].stride = 96;
    gather_input[0].region_lines = 4;
    gather_input[1].refs = '{0, 2, 5, 32'h155, 32'h7FF};
    gather_input[1].len = 64'hFFFF_FFFF;
    gather_input[1].row_bytes = 128;
    gather_input[1].stride = 64'h0020_0000;
    gather_input[1].region_lines = 16;
    load_gather_job();
    for (int g = 0; g < NUM_GATHERS; g++) free_limit[g] = '1;
    ready_random = 1'b1;
    start_gather_job(4);
    wait_sinks("gather rows");
    for (int g = 0; g < NUM_GATHERS; g++) check_gathered("gather rows", g, 5);
    ready_random = 1'b0;
    pulse(flush);

    // a region of two rows: the third waits for a free event, and one free gives one row
    free_limit[0] = 0;
    start_gather_job(5);
    wait_gathered("room", 0, 2);
    repeat (100) @(negedge clk);
    if (gathered[0].size() != 2 || sinks_done) begin
      $error("tb_cluster: room: %0d rows without a free event, sinks done %0b", gathered[0].size(),
             sinks_done);
      errors++;
    end
    free_limit[0] = 1;
    wait_gathered("room", 0, 3);
    repeat (100) @(negedge clk);
    if (gathered[0].size() != 3) begin
      $error("tb_cluster: room: %0d rows after one free event", gathered[0].size());
      errors++;
    end

    // a flush with rows reserved leaves the next job the whole region
    pulse(flush);
    repeat (CTL_LATENCY) @(negedge clk);
    if (gather_valid != '0) begin
      $error("tb_cluster: gather request left after the flush");
      errors++;
    end
    free_limit[0] = '1;
    start_gather_job(6);
    wait_sinks("gather after a flush");
    for (int g = 0; g < NUM_GATHERS; g++) check_gathered("gather after a flush", g, 5);
    pulse(flush);

    // with room for every row, the front ends take the union's tokens as they come
    gather_input[0].region_lines = 32;
    gather_input[1].region_lines = 32;
    load_gather_job();
    start_gather_job(9);
    wait_sinks("gather rate");
    for (int g = 0; g < NUM_GATHERS; g++) begin
      $display("tb_cluster: gather rate: input %0d took %0d tokens in %0d cycles", g,
               gather_takes[g], gather_last_take[g] - gather_first_take[g] + 1);
      if (gather_takes[g] != 10 || gather_last_take[g] - gather_first_take[g] + 1 != 10) begin
        $error("tb_cluster: gather rate: input %0d took tokens with bubbles", g);
        errors++;
      end
      check_gathered("gather rate", g, 5);
    end
    pulse(flush);
    gather_input[0].region_lines = 4;
    gather_input[1].region_lines = 16;

    // a row one byte past the stream's length
    gather_input[0].len = BOUNDARY_LEN - 1;
    load_gather_job();
    start_gather_job(7);
    expect_gather_error("row past the length");
    repeat (50) @(negedge clk);
    check_gathered("row past the length", 0, rows_before_error(0));
    pulse(flush);

    // an offset at or above 2^32, whose low bits would fit
    gather_input[0].len = BOUNDARY_LEN;
    gather_input[1].refs = '{0, 2, 5};
    gather_input[1].row_bytes = 32;
    gather_input[1].stride = 64'hFFFF_FFE0;
    load_gather_job();
    start_gather_job(8);
    expect_gather_error("offset past 32 bits");
    repeat (50) @(negedge clk);
    check_gathered("offset past 32 bits", 1, rows_before_error(1));
    if (rows_before_error(1) != 1) begin
      $error("tb_cluster: offset past 32 bits: the case has %0d rows ahead of the error",
             rows_before_error(1));
      errors++;
    end
    pulse(flush);

    // a gather input without stops: one reference reads its row, a second is SERR_STOP at the
    // done, and no more than the two rows are requested
    gather_input[0].refs = '{3, 5};
    gather_input[0].region_lines = 8;
    case_gather_scalar('{'{ctl: CTL_DATA, data: 3}, '{ctl: CTL_DONE, data: 0}}, 1, 1'b0, 10,
                       "gather of one reference");
    case_gather_scalar(
        '{'{ctl: CTL_DATA, data: 3}, '{ctl: CTL_DATA, data: 5}, '{ctl: CTL_DONE, data: 0}}, 2,
        1'b1, 11, "gather of two references");

    if (moved_before == 0) begin
      $error("tb_cluster: no crossbar activity seen");
      errors++;
    end
    repeat (4) @(negedge clk);
    if (errors != 0) $fatal(1, "tb_cluster: %0d errors", errors);
    $display("PASS tb_cluster");
    $finish;
  end

endmodule

`timescale 1ns / 1ps

module tb_merge;
  import fb_pkg::*;
  import fb_model_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam longint unsigned CASE_CYCLES = 400_000;
  localparam int unsigned SPILL_TILE = 2;
  localparam int unsigned SPILL_REGION = 5;
  localparam int unsigned SPILL_BASE = 256;
  localparam int unsigned READ_REGION = 0;
  localparam int unsigned READ_WORDS = 64;
  localparam int unsigned CLIENT_READER = 0;

  typedef fb_token_t tokq_t[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  function automatic void fail(string msg);
    $display("Error: %s", msg);
    errors++;
  endfunction

  // unit under test
  fb_merge_cfg_t cfg;
  logic [LINE_SIZE_W-1:0] spill_size;
  logic [1:0] in_valid;
  fb_token_t [1:0] in_token;
  logic [1:0] in_ready;
  logic [1:0] out_valid;
  fb_token_t [1:0] out_token;
  logic [1:0] out_ready;
  fb_unit_err_t err;
  fb_tile_req_t [NUM_TILES-1:0] merge_req;
  logic [NUM_TILES-1:0] merge_gnt;
  fb_tile_rsp_t [NUM_TILES-1:0] merge_rsp;

  fb_merge_acc u_merge (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .cfg_i       (cfg),
      .spill_size_i(spill_size),
      .in_valid_i  (in_valid),
      .in_token_i  (in_token),
      .in_ready_o  (in_ready),
      .out_valid_o (out_valid),
      .out_token_o (out_token),
      .out_ready_i (out_ready),
      .err_o       (err),
      .tile_req_o  (merge_req),
      .tile_gnt_i  (merge_gnt),
      .tile_rsp_i  (merge_rsp)
  );

  // tiles
  fb_region_cfg_t [NUM_REGIONS-1:0] region_cfg[NUM_TILES];
  fb_tile_req_t [TILE_LOCAL_CLIENTS-1:0] tile_req[NUM_TILES];
  fb_tile_req_t [TILE_LOCAL_CLIENTS-1:0] tb_req[NUM_TILES];
  logic [TILE_LOCAL_CLIENTS-1:0] tile_gnt[NUM_TILES];
  fb_tile_rsp_t [TILE_LOCAL_CLIENTS-1:0] tile_rsp[NUM_TILES];
  fb_tile_fill_t fill_port[NUM_TILES];
  logic fill_credit[NUM_TILES];

  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_tile
    always_comb begin
      tile_req[t] = tb_req[t];
      tile_req[t][CLIENT_MERGE] = merge_req[t];
    end

    assign merge_gnt[t] = tile_gnt[t][CLIENT_MERGE];
    assign merge_rsp[t] = tile_rsp[t][CLIENT_MERGE];

    fb_lb_tile u_tile (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .flush_i (flush),
        .job_i   ('0),
        .region_i(region_cfg[t]),
        .req_i   (tile_req[t]),
        .gnt_o   (tile_gnt[t]),
        .rsp_o   (tile_rsp[t]),
        .fill_i  (fill_port[t]),
        .fill_credit_o(fill_credit[t]),
        .drain_i ('0),
        /* verilator lint_off PINCONNECTEMPTY */
        .drain_credit_o(),
        .drain_rsp_o(),
        .gather_free_o()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // input drivers; restart drops the token on offer and starts the new queue at once
  tokq_t in_q[2];
  int unsigned in_gap_pct = 0;
  bit restart[2];
  longint unsigned first_elem_cycle;
  longint unsigned last_elem_cycle;
  longint unsigned elems_taken;
  longint unsigned s1_cycle;
  longint unsigned s1_cycles[$];

  for (genvar k = 0; k < 2; k++) begin : gen_drive
    initial begin
      in_valid[k] = 1'b0;
      in_token[k] = '0;
      restart[k]  = 1'b0;
      forever begin
        bit hold;
        @(posedge clk);
        hold = in_valid[k] && !in_ready[k];
        if (restart[k]) begin
          hold = 1'b0;
          restart[k] = 1'b0;
        end else if (in_valid[k] && in_ready[k] && in_q[k].size() > 0) begin
          void'(in_q[k].pop_front());
        end
        if (!hold) begin
          if (in_q[k].size() > 0 && $urandom_range(99, 0) >= in_gap_pct) begin
            in_valid[k] <= 1'b1;
            in_token[k] <= in_q[k][0];
          end else begin
            in_valid[k] <= 1'b0;
          end
        end
      end
    end
  end

  // element rate of the inputs
  always @(posedge clk) begin
    if (&(in_valid & in_ready) && !flush) begin
      if (in_token[0].ctl == CTL_S1) begin
        s1_cycle <= cycle;
        s1_cycles.push_back(cycle);
      end
      if (in_token[0].ctl == CTL_DATA) begin
        if (elems_taken == 0) first_elem_cycle <= cycle;
        last_elem_cycle <= cycle;
        elems_taken <= elems_taken + 1;
      end
    end
  end

  // outputs: random ready per output, with long stalls
  tokq_t got[2];
  longint unsigned got_cycle[2][$];
  int unsigned ready_pct[2] = '{100, 100};
  int unsigned stall_pct = 0;
  int unsigned stall_max = 0;

  for (genvar k = 0; k < 2; k++) begin : gen_out
    initial begin
      static int unsigned stall = 0;
      out_ready[k] = 1'b1;
      forever begin
        @(posedge clk);
        if (out_valid[k] && out_ready[k]) begin
          got[k].push_back(out_token[k]);
          got_cycle[k].push_back(cycle);
        end
        if (stall > 0) begin
          stall--;
          out_ready[k] <= 1'b0;
        end else if (stall_max > 0 && $urandom_range(999, 0) < stall_pct) begin
          stall = $urandom_range(stall_max, 1);
          out_ready[k] <= 1'b0;
        end else begin
          out_ready[k] <= $urandom_range(99, 0) < ready_pct[k];
        end
      end
    end
  end

  // spill writes, checked against the model after each case
  fb_spill_write_t spill_got[$];

  always @(posedge clk) begin
    for (int t = 0; t < NUM_TILES; t++) begin
      if (merge_req[t].valid && merge_gnt[t] && !flush) begin
        if (t != SPILL_TILE || merge_req[t].region != SPILL_REGION) begin
          fail($sformatf("merge request on tile %0d region %0d", t, merge_req[t].region));
        end
        if (merge_req[t].op == TILE_WRITE) begin
          spill_got.push_back('{offset: merge_req[t].offset, word: merge_req[t].wdata});
        end else if (merge_req[t].op != TILE_READ) begin
          fail($sformatf("merge tile op %0d", merge_req[t].op));
        end
      end
      if (merge_rsp[t].valid && merge_rsp[t].err) begin
        fail("merge spill read answered with an error");
      end
    end
  end

  // second client on the spill tile: fills a small input region once, then reads it over and over
  bit reader_on = 1'b0;

  initial begin
    static int unsigned filled = 0;
    static int unsigned sent = 0;
    static int unsigned offset = 0;
    for (int t = 0; t < NUM_TILES; t++) begin
      tb_req[t] = '0;
      fill_port[t] = '0;
    end
    forever begin
      @(posedge clk);
      // a flush clears the tile's fill pointer and queue, so the region is filled again
      if (!rst_n || flush) begin
        filled = 0;
        sent = 0;
        fill_port[SPILL_TILE] <= '0;
        tb_req[SPILL_TILE][CLIENT_READER] <= '0;
        continue;
      end
      // each credit stands for a word written
      if (fill_credit[SPILL_TILE]) filled++;
      if (fill_port[SPILL_TILE].valid) sent++;
      fill_port[SPILL_TILE] <= '{
          valid: sent < READ_WORDS && sent - filled < TILE_PORT_DEPTH,
          region: REGION_W'(READ_REGION),
          wdata: 64'(sent) * 64'h0101_0101,
          job: '0
      };
      if (tb_req[SPILL_TILE][CLIENT_READER].valid && tile_gnt[SPILL_TILE][CLIENT_READER]) begin
        offset = (offset + 1) % READ_WORDS;
      end
      tb_req[SPILL_TILE][CLIENT_READER] <= '{
          valid: reader_on && filled == READ_WORDS && !flush,
          op: TILE_READ,
          region: REGION_W'(READ_REGION),
          offset: TILE_ADDR_W'(offset),
          wdata: '0,
          job: '0
      };
    end
  end

  // stimulus

  function automatic fb_token_t tok(fb_ctl_e ctl, logic [31:0] data = '0);
    return fb_tok(ctl, data);
  endfunction

  localparam logic [31:0] FP_SPECIAL[12] = '{
      32'h8000_0000,
      32'h0000_0000,
      32'h0000_0001,
      32'h807F_FFFF,
      32'h0040_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'h7F80_0001,
      32'hFFC1_2345,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF
  };

  // value kinds: moderate FP32, FP32 with special values, small INT32, INT32 near the wrap
  typedef enum int {
    VAL_FP,
    VAL_FP_SPECIAL,
    VAL_INT,
    VAL_INT_WRAP
  } val_kind_e;

  function automatic logic [31:0] draw_value(val_kind_e kind);
    case (kind)
      VAL_FP:  return {1'($urandom()), 8'($urandom_range(140, 110)), 23'($urandom())};
      VAL_FP_SPECIAL: begin
        if ($urandom_range(99, 0) < 25) return FP_SPECIAL[$urandom_range(11, 0)];
        if ($urandom_range(99, 0) < 15) return {1'($urandom()), 8'd0, 23'($urandom())};
        if ($urandom_range(99, 0) < 10)
          return {1'($urandom()), 8'($urandom_range(254, 250)), 23'($urandom())};
        return {1'($urandom()), 8'($urandom_range(140, 110)), 23'($urandom())};
      end
      VAL_INT: return 32'($signed($urandom_range(2000, 0)) - 1000);
      default: begin
        if ($urandom_range(1, 0)) return 32'h7FFF_FF00 + 32'($urandom_range(255, 0));
        return 32'h8000_0000 + 32'($urandom_range(255, 0));
      end
    endcase
  endfunction

  // sorted distinct coordinates from [low, low + span)
  function automatic void draw_coords(longint unsigned low, longint unsigned span, int unsigned len,
                                      output logic [31:0] crds[$]);
    longint unsigned c;
    longint unsigned left;
    crds = {};
    if (len > span) len = int'(span);
    c = low;
    left = span;
    for (int unsigned i = 0; i < len; i++) begin
      longint unsigned room = left - (len - i);
      longint unsigned reach = 2 * room / (len - i);
      longint unsigned skip;
      if (reach > room) reach = room;
      skip = (reach == 0) ? 0 : longint'($urandom_range(int'(reach), 0));
      c += skip;
      left -= skip;
      crds.push_back(32'(c));
      c++;
      left--;
    end
    if (len > 0 && low + span == 64'h1_0000_0000 && $urandom_range(1, 0))
      crds[len-1] = 32'hFFFF_FFFF;
  endfunction

  class merge_case;
    rand int unsigned groups;
    rand int unsigned fibers_max;
    rand int unsigned len_max;
    rand int unsigned span;
    rand int unsigned empty_pct;
    rand int unsigned upper_pct;
    rand bit          shared;
    rand bit          top;
    rand bit          dense;
    rand int unsigned columns_pick;
    rand val_kind_e   kind;
    rand int unsigned spill_lines;

    tokq_t            crd;
    tokq_t            val;
    fb_merge_cfg_t    cfg;
    int unsigned      big_group;

    constraint c_shape {
      groups inside {[1 : 12]};
      fibers_max inside {[0 : 20]};
      len_max inside {[0 : 70]};
      span inside {[1 : 400]};
      empty_pct inside {[0 : 40]};
      upper_pct inside {[0 : 30]};
      columns_pick inside {[0 : 5]};
      spill_lines inside {[2 : 512]};
      kind inside {VAL_FP, VAL_FP_SPECIAL, VAL_INT, VAL_INT_WRAP};
    }

    function void post_randomize();
      int unsigned columns;
      cfg = '0;
      cfg.enable = 1'b1;
      cfg.mode = dense ? MERGE_DENSE : MERGE_SORTED;
      cfg.int_mode = kind inside {VAL_INT, VAL_INT_WRAP};
      case (columns_pick)
        0: columns = 64;
        1: columns = 128;
        2: columns = 512;
        3: columns = 1024;
        4: columns = 1;
        default: columns = $urandom_range(1024, 1);
      endcase
      cfg.columns = 11'(columns);
      cfg.crd_en  = $urandom_range(9, 0) != 0;
      cfg.val_en  = !cfg.crd_en || $urandom_range(9, 0) != 0;
      cfg.spill   = '{region: REGION_W'(SPILL_REGION), tile: TILE_SEL_W'(SPILL_TILE)};
      build(columns);
    endfunction

    function void add_group(int unsigned fibers, int unsigned columns);
      logic [31:0] common[$];
      longint unsigned low;
      longint unsigned width = dense ? columns : span;
      low = (top && !dense) ? (64'h1_0000_0000 - width) : 0;
      if (shared) draw_coords(low, width, $urandom_range(len_max, 1), common);
      for (int unsigned f = 0; f < fibers; f++) begin
        logic [31:0] crds[$];
        if ($urandom_range(99, 0) < empty_pct) crds = {};
        else if (shared) crds = common;
        else draw_coords(low, width, $urandom_range(len_max, 0), crds);
        foreach (crds[i]) begin
          crd.push_back(tok(CTL_DATA, crds[i]));
          val.push_back(($urandom_range(99, 0) < 3) ? tok(CTL_EMPTY) : tok(
                        CTL_DATA, draw_value(kind)));
        end
        crd.push_back(tok(CTL_S0));
        val.push_back(tok(CTL_S0));
      end
      crd.push_back(tok(CTL_S1));
      val.push_back(tok(CTL_S1));
    endfunction

    function void build(int unsigned columns);
      crd = {};
      val = {};
      for (int unsigned g = 0; g < groups; g++) begin
        int unsigned fibers = $urandom_range(fibers_max, 0);
        if (g == 0 && big_group > 0) fibers = big_group;
        add_group(fibers, columns);
        if ($urandom_range(99, 0) < upper_pct) begin
          crd.push_back(tok(CTL_S2));
          val.push_back(tok(CTL_S2));
          if ($urandom_range(3, 0) == 0) begin
            crd.push_back(tok(CTL_S3));
            val.push_back(tok(CTL_S3));
          end
        end
      end
      crd.push_back(tok(CTL_S2));
      val.push_back(tok(CTL_S2));
      crd.push_back(tok(CTL_DONE));
      val.push_back(tok(CTL_DONE));
    endfunction
  endclass

  // cover points
  int unsigned cov_group_9;
  int unsigned cov_group_64;
  int unsigned cov_group_300;
  int unsigned cov_empty_group;
  int unsigned cov_full_tree;
  int unsigned cov_cut;
  int unsigned cov_wrap;
  int unsigned cov_edge;
  int unsigned cov_serr[8];
  int unsigned cov_columns[4];
  int unsigned cov_flush_spill;
  int unsigned cov_flush_row;
  int unsigned cov_top_crd;
  int unsigned cov_leaf_hits[9];
  int unsigned cov_bank_full_end;
  int unsigned cov_long_fiber;
  int unsigned cov_dense_close[4];
  int unsigned cov_tile_wait;
  int unsigned cov_word_pair;
  int unsigned cov_flush_dense[4];

  always @(posedge clk) begin
    if (merge_req[SPILL_TILE].valid && !merge_gnt[SPILL_TILE]) cov_tile_wait++;
  end

  fb_model_merge model = new();

  function automatic void note_cover(fb_merge_cfg_t c, tokq_t crd);
    int unsigned fibers = 0;
    bit elems = 0;
    foreach (crd[i]) begin
      // both columns of one word in consecutive pairs
      if (c.mode == MERGE_DENSE && i > 0 && crd[i].ctl == CTL_DATA && crd[i-1].ctl == CTL_DATA &&
          crd[i].data[0] && crd[i-1].data == crd[i].data - 1)
        cov_word_pair++;
      if (crd[i].ctl == CTL_DATA && crd[i].data == 32'hFFFF_FFFF) cov_top_crd++;
      if (crd[i].ctl == CTL_DATA) elems = 1;
      if (crd[i].ctl == CTL_S0) fibers++;
      if (crd[i].ctl == CTL_S1) begin
        if (c.mode == MERGE_SORTED && fibers >= 9 && fibers < 64) cov_group_9++;
        if (c.mode == MERGE_SORTED && fibers >= 64 && fibers < 300) cov_group_64++;
        if (c.mode == MERGE_SORTED && fibers >= 300) cov_group_300++;
        if (!elems) cov_empty_group++;
        fibers = 0;
        elems  = 0;
      end
    end
    if (c.mode == MERGE_DENSE) begin
      case (c.columns)
        64: cov_columns[0]++;
        128: cov_columns[1]++;
        512: cov_columns[2]++;
        1024: cov_columns[3]++;
        default: ;
      endcase
    end
  endfunction

  task automatic do_flush();
    @(negedge clk);
    flush = 1'b1;
    in_q[0] = {};
    in_q[1] = {};
    restart[0] = 1'b1;
    restart[1] = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    got[0] = {};
    got[1] = {};
    got_cycle[0] = {};
    got_cycle[1] = {};
    spill_got = {};
    elems_taken = 0;
  endtask

  function automatic void compare(string name, tokq_t g, tokq_t e, bit prefix);
    if (prefix ? g.size() > e.size() : g.size() != e.size()) begin
      fail($sformatf("%s: %0d tokens, expected %0d", name, g.size(), e.size()));
    end
    for (int i = 0; i < g.size() && i < e.size(); i++) begin
      if (g[i] !== e[i]) begin
        fail($sformatf(
             "%s: token %0d is %s, expected %s", name, i, fb_tok_str(g[i]), fb_tok_str(e[i])));
        break;
      end
    end
  endfunction

  function automatic void compare_spill(string name, bit prefix);
    if (prefix ? spill_got.size() > model.spill_log.size() : spill_got.size() != model.spill_log.size()) begin
      fail($sformatf(
           "%s: %0d spill writes, expected %0d", name, spill_got.size(), model.spill_log.size()));
    end
    foreach (spill_got[i]) begin
      if (i >= model.spill_log.size()) break;
      if (spill_got[i].offset != model.spill_log[i].offset || spill_got[i].word !== model.spill_log[i].word) begin
        fail($sformatf(
             "%s: spill write %0d at %0d word %h, expected at %0d word %h",
             name,
             i,
             spill_got[i].offset,
             spill_got[i].word,
             model.spill_log[i].offset,
             model.spill_log[i].word
             ));
        break;
      end
    end
  endfunction

  // loads a case; the caller waits and checks
  task automatic start_case(fb_merge_cfg_t c, int unsigned lines, input tokq_t crd,
                            input tokq_t val, output tokq_t exp_crd, output tokq_t exp_val);
    model.cfg = c;
    model.spill_lines = lines;
    model.run(null, crd, val, exp_crd, exp_val);
    cov_full_tree += model.full_tree_crds;
    cov_cut += model.cut_fibers;
    cov_wrap += model.spill_wraps;
    cov_edge += model.spill_edge_ends;
    foreach (cov_leaf_hits[i]) cov_leaf_hits[i] += model.leaf_hits[i];
    cov_bank_full_end += model.bank_full_ends;
    cov_long_fiber += model.long_fibers;
    foreach (cov_dense_close[i]) cov_dense_close[i] += model.dense_close[i];
    note_cover(c, crd);
    @(negedge clk);
    cfg = c;
    spill_size = LINE_SIZE_W'(lines);
    region_cfg[SPILL_TILE][SPILL_REGION] = '{
        kind: REGION_SPILL,
        base: LINE_ADDR_W'(SPILL_BASE),
        size: LINE_SIZE_W'(lines)
    };
    in_q[0] = crd;
    in_q[1] = val;
  endtask

  // runs one case to its done or its stream error, then flushes
  task automatic run_case(string name, fb_merge_cfg_t c, int unsigned lines, tokq_t crd,
                          tokq_t val);
    tokq_t exp_crd;
    tokq_t exp_val;
    start_case(c, lines, crd, val, exp_crd, exp_val);
    finish_case(name, crd.size(), exp_crd, exp_val);
  endtask

  // waits for the case loaded by start_case, checks it against the model, then flushes
  task automatic finish_case(string name, int unsigned pairs, tokq_t exp_crd, tokq_t exp_val);
    longint unsigned start = cycle;
    bit expect_err = model.serr != SERR_NONE;
    while (cycle - start < CASE_CYCLES) begin
      @(posedge clk);
      if (err.valid) break;
      if (!expect_err && got[0].size() >= exp_crd.size() && got[1].size() >= exp_val.size()) break;
    end
    repeat (30) @(posedge clk);
    if (cycle - start >= CASE_CYCLES)
      fail($sformatf("%s: no end after %0d cycles", name, CASE_CYCLES));
    if (expect_err) begin
      cov_serr[model.serr]++;
      if (!err.valid || err.code != model.serr) begin
        fail($sformatf(
             "%s: stream error %0d (valid %0b), expected %0d at pair %0d",
             name,
             err.code,
             err.valid,
             model.serr,
             model.err_pair
             ));
      end
    end else if (err.valid) begin
      fail($sformatf("%s: unexpected stream error %0d", name, err.code));
    end
    compare({name, " crd"}, got[0], exp_crd, expect_err);
    compare({name, " val"}, got[1], exp_val, expect_err);
    compare_spill(name, expect_err);
    $display("case %s: %0d pairs, %0d tokens out, %0d passes, %0d spills, error %0d, %0d cycles",
             name, pairs, exp_crd.size() > exp_val.size() ? exp_crd.size() : exp_val.size(),
             model.passes, model.spills, model.serr, cycle - start);
    do_flush();
  endtask

  function automatic fb_merge_cfg_t merge_config(fb_merge_mode_e mode, bit int_mode,
                                                 int unsigned columns = 0);
    fb_merge_cfg_t c = '0;
    c.enable = 1'b1;
    c.mode = mode;
    c.int_mode = int_mode;
    c.columns = 11'(columns);
    c.crd_en = 1'b1;
    c.val_en = 1'b1;
    c.spill = '{region: REGION_W'(SPILL_REGION), tile: TILE_SEL_W'(SPILL_TILE)};
    return c;
  endfunction

  // appends one fiber of the given coordinates with values from a counter
  function automatic void put_fiber(ref tokq_t crd, ref tokq_t val, input logic [31:0] crds[$],
                                    input logic [31:0] base);
    foreach (crds[i]) begin
      crd.push_back(tok(CTL_DATA, crds[i]));
      val.push_back(tok(CTL_DATA, base + 32'(i)));
    end
    crd.push_back(tok(CTL_S0));
    val.push_back(tok(CTL_S0));
  endfunction

  function automatic void put_stop(ref tokq_t crd, ref tokq_t val, input fb_ctl_e ctl);
    crd.push_back(tok(ctl));
    val.push_back(tok(ctl));
  endfunction

  function automatic void put_pair(ref tokq_t crd, ref tokq_t val, input fb_token_t c,
                                   input fb_token_t v);
    crd.push_back(c);
    val.push_back(v);
  endfunction

  function automatic void range_crds(int unsigned first, int unsigned count, int unsigned step,
                                     output logic [31:0] crds[$]);
    crds = {};
    for (int unsigned i = 0; i < count; i++) crds.push_back(32'(first + i * step));
  endfunction

  // directed cases

  task automatic case_examples();
    fb_merge_cfg_t c = merge_config(MERGE_SORTED, 1'b1);
    tokq_t crd;
    tokq_t val;
    logic [31:0] xs[$];

    // the specification's sorted examples, INT32 values a to e = 1 to 5
    crd = {
      tok(CTL_DATA, 1),
      tok(CTL_DATA, 4),
      tok(CTL_S0),
      tok(CTL_DATA, 2),
      tok(CTL_DATA, 4),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_DONE)
    };
    val = {
      tok(CTL_DATA, 1),
      tok(CTL_DATA, 2),
      tok(CTL_S0),
      tok(CTL_DATA, 3),
      tok(CTL_DATA, 4),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_DONE)
    };
    run_case("example_add", c, 8, crd, val);
    crd = {tok(CTL_S1), tok(CTL_DATA, 3), tok(CTL_S0), tok(CTL_S1), tok(CTL_S2), tok(CTL_DONE)};
    val = {tok(CTL_S1), tok(CTL_DATA, 5), tok(CTL_S0), tok(CTL_S1), tok(CTL_S2), tok(CTL_DONE)};
    run_case("example_empty_group", c, 8, crd, val);
    crd = {
      tok(CTL_S0), tok(CTL_S0), tok(CTL_S1), tok(CTL_S1), tok(CTL_S2), tok(CTL_S2), tok(CTL_DONE)
    };
    run_case("example_stops", c, 8, crd, crd);
    crd = {
      tok(CTL_DATA, 32'hFFFF_FFFF),
      tok(CTL_S0),
      tok(CTL_DATA, 0),
      tok(CTL_DATA, 32'hFFFF_FFFF),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_DONE)
    };
    val = {
      tok(CTL_DATA, 1),
      tok(CTL_S0),
      tok(CTL_DATA, 2),
      tok(CTL_DATA, 3),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_DONE)
    };
    run_case("example_max_crd", c, 8, crd, val);
    c.int_mode = 1'b0;
    crd = {
      tok(CTL_DATA, 5),
      tok(CTL_S0),
      tok(CTL_S0),
      tok(CTL_DATA, 5),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_DONE)
    };
    val = {
      tok(CTL_DATA, 32'h8000_0000),
      tok(CTL_S0),
      tok(CTL_S0),
      tok(CTL_EMPTY),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_DONE)
    };
    run_case("example_neg_zero_empty", c, 8, crd, val);
    crd = {tok(CTL_DONE)};
    run_case("example_done", c, 8, crd, crd);

    // a lone -0 keeps its sign
    crd = {tok(CTL_DATA, 9), tok(CTL_S0), tok(CTL_S1), tok(CTL_DONE)};
    val = {tok(CTL_DATA, 32'h8000_0000), tok(CTL_S0), tok(CTL_S1), tok(CTL_DONE)};
    run_case("lone_neg_zero", c, 8, crd, val);

    // the dense example with columns = 4
    c = merge_config(MERGE_DENSE, 1'b1, 4);
    crd = {
      tok(CTL_DATA, 0),
      tok(CTL_DATA, 2),
      tok(CTL_S0),
      tok(CTL_DATA, 2),
      tok(CTL_DATA, 3),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_S1),
      tok(CTL_DATA, 1),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_S2),
      tok(CTL_DONE)
    };
    val = {
      tok(CTL_DATA, 10),
      tok(CTL_DATA, 20),
      tok(CTL_S0),
      tok(CTL_DATA, 30),
      tok(CTL_DATA, 40),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_S1),
      tok(CTL_DATA, 50),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_S2),
      tok(CTL_DONE)
    };
    run_case("example_dense", c, 8, crd, val);

    // a column updated again two and three pairs later
    c   = merge_config(MERGE_DENSE, 1'b0, 8);
    crd = {};
    val = {};
    put_fiber(crd, val, '{5}, 32'h3F80_0000);
    put_fiber(crd, val, '{5}, 32'h4000_0000);
    put_fiber(crd, val, '{4, 5}, 32'h4040_0000);
    put_fiber(crd, val, '{5}, 32'hBF80_0000);
    put_fiber(crd, val, '{3, 4, 5}, 32'h0000_0001);
    put_fiber(crd, val, '{5, 7}, 32'h8000_0000);
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("dense_close_updates", c, 8, crd, val);

    // eight leaves holding the same coordinates, then nine
    c = merge_config(MERGE_SORTED, 1'b0);
    for (int n = 8; n <= 9; n++) begin
      crd = {};
      val = {};
      range_crds(0, 40, 1, xs);
      xs.push_back(32'hFFFF_FFFF);
      for (int f = 0; f < n; f++) put_fiber(crd, val, xs, 32'h3F80_0000 + 32'(f << 16));
      put_stop(crd, val, CTL_S1);
      put_stop(crd, val, CTL_DONE);
      run_case($sformatf("equal_%0d_leaves", n), c, 64, crd, val);
    end
  endtask

  task automatic case_errors();
    fb_merge_cfg_t c = merge_config(MERGE_SORTED, 1'b1);
    fb_merge_cfg_t d = merge_config(MERGE_DENSE, 1'b1, 64);
    tokq_t crd;
    tokq_t val;
    logic [31:0] xs[$];
    fb_token_t one = tok(CTL_DATA, 1);

    run_case("err_empty_crd", c, 8, {one, tok(CTL_EMPTY)}, {one, one});
    run_case("err_rsvd_crd", c, 8, {one, tok(CTL_RSVD)}, {one, tok(CTL_S0)});
    run_case("err_rsvd_val", c, 8, {one, tok(CTL_S0)}, {one, tok(CTL_RSVD)});
    run_case("err_rsvd_first", c, 8, {tok(CTL_RSVD)}, {tok(CTL_RSVD)});
    run_case("err_pair_data_stop", c, 8, {one, tok(CTL_DATA, 2)}, {one, tok(CTL_S0)});
    run_case("err_pair_stop_data", c, 8, {one, tok(CTL_S0)}, {one, one});
    run_case("err_pair_levels", c, 8, {one, tok(CTL_S0), tok(CTL_S1)}, {
             one, tok(CTL_S0), tok(CTL_S2)});
    run_case("err_pair_done", c, 8, {tok(CTL_DONE)}, {tok(CTL_S0)});
    run_case("err_pair_example", c, 8, {tok(CTL_DATA, 3), tok(CTL_S0), tok(CTL_S1), tok(CTL_DONE)},
             {tok(CTL_DATA, 3), tok(CTL_S1), tok(CTL_S1), tok(CTL_DONE)});
    run_case("err_order_equal", c, 8, {tok(CTL_DATA, 3), tok(CTL_DATA, 3)}, {one, one});
    run_case("err_order_down", c, 8, {tok(CTL_DATA, 32'hFFFF_FFFF), tok(CTL_DATA, 0)}, {one, one});
    run_case("err_stop_s1_in_fiber", c, 8, {one, tok(CTL_S1)}, {one, tok(CTL_S1)});
    run_case("err_stop_s2_in_group", c, 8, {one, tok(CTL_S0), tok(CTL_S2)}, {
             one, tok(CTL_S0), tok(CTL_S2)});
    run_case("err_stop_s3_after_s0", c, 8, {tok(CTL_S0), tok(CTL_S3)}, {tok(CTL_S0), tok(CTL_S3)});
    run_case("err_stop_done_in_group", c, 8, {one, tok(CTL_S0), tok(CTL_DONE)}, {
             one, tok(CTL_S0), tok(CTL_DONE)});
    run_case("err_region", d, 8, {tok(CTL_DATA, 63), tok(CTL_S0), tok(CTL_DATA, 64)}, {
             one, tok(CTL_S0), one});
    run_case("err_region_first", d, 8, {tok(CTL_DATA, 70), tok(CTL_DATA, 70)}, {one, one});
    run_case("err_order_in_row", d, 8, {tok(CTL_DATA, 63), tok(CTL_DATA, 63)}, {one, one});
    d.columns = 11'd1;
    run_case("err_region_one_column", d, 8, {tok(CTL_DATA, 0), tok(CTL_S0), tok(CTL_DATA, 1)}, {
             one, tok(CTL_S0), one});

    // errors after groups that leave whole
    crd = {};
    val = {};
    range_crds(0, 30, 2, xs);
    for (int f = 0; f < 3; f++) put_fiber(crd, val, xs, 100 * f);
    put_stop(crd, val, CTL_S1);
    put_pair(crd, val, tok(CTL_DATA, 5), tok(CTL_S0));
    run_case("err_pair_after_group", c, 8, crd, val);

    // spill past the room: a region of 4 lines holds 16 words
    crd = {};
    val = {};
    for (int f = 0; f < 9; f++) begin
      range_crds(f * 3, 20, 1, xs);
      put_fiber(crd, val, xs, f);
    end
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("err_overflow_first", c, 4, crd, val);

    // second spill past C - n: 8 words, spills of 6 then 6
    crd = {};
    val = {};
    range_crds(0, 6, 1, xs);
    for (int f = 0; f < 16; f++) put_fiber(crd, val, xs, f);
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("err_overflow_second", c, 2, crd, val);

    // inputs without stops: a group needs its stops, so one element is SERR_STOP too
    d.columns = 11'd64;
    run_scalar("scalar_one_element", c, {tok(CTL_DATA, 3), tok(CTL_DONE)}, {one, tok(CTL_DONE)});
    run_scalar("scalar_two_elements", c, {tok(CTL_DATA, 3), tok(CTL_DATA, 5), tok(CTL_DONE)}, {
               one, tok(CTL_EMPTY), tok(CTL_DONE)});
    run_scalar("scalar_one_element_dense", d, {tok(CTL_DATA, 3), tok(CTL_DONE)}, {one, tok(CTL_DONE)
               });
    run_scalar("scalar_two_elements_dense", d, {tok(CTL_DATA, 3), tok(CTL_DATA, 5), tok(CTL_DONE)},
               {one, one, tok(CTL_DONE)});
  endtask

  task automatic run_scalar(string name, fb_merge_cfg_t c, tokq_t crd, tokq_t val);
    tokq_t exp_crd;
    tokq_t exp_val;
    longint unsigned start;
    start_case(c, 8, crd, val, exp_crd, exp_val);
    start = cycle;
    while (!err.valid && cycle - start < 2000) @(posedge clk);
    repeat (30) @(posedge clk);
    for (int k = 0; k < 2; k++) begin
      foreach (got[k][i]) begin
        if (got[k][i].ctl == CTL_DONE) fail($sformatf("%s: output %0d passed a done", name, k));
      end
    end
    if (model.serr != SERR_STOP) fail($sformatf("%s: model gives error %0d", name, model.serr));
    finish_case(name, crd.size(), exp_crd, exp_val);
  endtask

  // spills that end at the region's last word, and spills that wrap
  task automatic case_spill_edges();
    fb_merge_cfg_t c = merge_config(MERGE_SORTED, 1'b0);
    tokq_t crd;
    tokq_t val;
    logic [31:0] xs[$];

    // 16 lines hold 64 words: a first spill of exactly 64, then the last fiber
    crd = {};
    val = {};
    for (int f = 0; f < 8; f++) begin
      range_crds(f, 8, 8, xs);
      put_fiber(crd, val, xs, 32'h4000_0000 + 32'(f << 12));
    end
    range_crds(0, 64, 1, xs);
    put_fiber(crd, val, xs, 32'h3F00_0000);
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("spill_fills_region", c, 16, crd, val);

    // spills of 32 words: the second ends at the edge, the third starts at word 0
    crd = {};
    val = {};
    range_crds(0, 32, 1, xs);
    for (int f = 0; f < 30; f++) put_fiber(crd, val, xs, 32'h3F80_0000 + 32'(f << 8));
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("spill_edge_then_wrap", c, 16, crd, val);

    // spills of 24 words in a region of 64: the third wraps
    crd = {};
    val = {};
    range_crds(100, 24, 3, xs);
    for (int f = 0; f < 40; f++) put_fiber(crd, val, xs, 32'h4100_0000 + 32'(f << 10));
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_S2);
    put_stop(crd, val, CTL_DONE);
    run_case("spill_wrap", c, 16, crd, val);

    // a pass cut at 512 stored elements, the cut fiber continuing in the next pass
    crd = {};
    val = {};
    range_crds(0, 300, 1, xs);
    put_fiber(crd, val, xs, 32'h3F80_0000);
    range_crds(1, 400, 2, xs);
    put_fiber(crd, val, xs, 32'h4080_0000);
    range_crds(5, 200, 3, xs);
    put_fiber(crd, val, xs, 32'h4000_0000);
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("bank_full_cut", c, 512, crd, val);

    // one fiber longer than a bank
    crd = {};
    val = {};
    range_crds(7, 1500, 1, xs);
    put_fiber(crd, val, xs, 32'h3F00_0000);
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("fiber_past_bank", c, 512, crd, val);
  endtask

  // large groups: 9, 64 and 300 fibers of random length
  task automatic case_big_groups();
    int unsigned sizes[4] = '{9, 64, 300, 333};
    foreach (sizes[i]) begin
      merge_case mc = new();
      mc.big_group = sizes[i];
      if (!mc.randomize() with {
            dense == 0;
            groups inside {[1 : 3]};
            len_max inside {[1 : 64]};
            span inside {[64 : 400]};
            spill_lines == 512;
          }) begin
        fail("randomize failed");
      end
      mc.cfg.crd_en = 1'b1;
      mc.cfg.val_en = 1'b1;
      run_case($sformatf("group_%0d", sizes[i]), mc.cfg, mc.spill_lines, mc.crd, mc.val);
    end
  endtask

  // INT32 sums that wrap, and FP32 sums that overflow to infinity
  task automatic case_overflow_values();
    tokq_t crd;
    tokq_t val;
    fb_merge_cfg_t c = merge_config(MERGE_SORTED, 1'b1);
    for (int f = 0; f < 10; f++) begin
      put_pair(crd, val, tok(CTL_DATA, 4), tok(CTL_DATA, 32'h7FFF_FFF0 + 32'(f)));
      put_pair(crd, val, tok(CTL_DATA, 6), tok(CTL_DATA, 32'h8000_0001));
      put_stop(crd, val, CTL_S0);
    end
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("int_wrap", c, 8, crd, val);
    c.int_mode = 1'b0;
    crd = {};
    val = {};
    for (int f = 0; f < 10; f++) begin
      logic [31:0] other = (f == 3) ? 32'h7F80_0000 : (f == 5) ? 32'hFF80_0000 : 32'h0000_0003;
      put_pair(crd, val, tok(CTL_DATA, 4), tok(CTL_DATA, 32'h7F7F_FFF0 + 32'(f)));
      put_pair(crd, val, tok(CTL_DATA, 6), tok(CTL_DATA, other));
      put_stop(crd, val, CTL_S0);
    end
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    run_case("fp_inf_nan", c, 8, crd, val);
  endtask

  task automatic case_dense_columns();
    int unsigned cols[4] = '{64, 128, 512, 1024};
    foreach (cols[i]) begin
      merge_case   mc = new();
      int unsigned pick = i;
      if (!mc.randomize() with {
            dense == 1;
            columns_pick == pick;
            groups inside {[2 : 5]};
          }) begin
        fail("randomize failed");
      end
      run_case($sformatf("dense_%0d", cols[i]), mc.cfg, 8, mc.crd, mc.val);
    end
  endtask

  // flush while a spill is written, and while a dense row leaves, each followed at once by a group
  task automatic case_flushes();
    fb_merge_cfg_t c = merge_config(MERGE_SORTED, 1'b0);
    tokq_t crd;
    tokq_t val;
    tokq_t exp_crd;
    tokq_t exp_val;
    logic [31:0] xs[$];
    longint unsigned start;

    range_crds(0, 200, 1, xs);
    for (int f = 0; f < 40; f++) put_fiber(crd, val, xs, 32'h3F80_0000 + 32'(f));
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    start_case(c, 256, crd, val, exp_crd, exp_val);
    start = cycle;
    while (spill_got.size() < 60 && cycle - start < CASE_CYCLES) @(posedge clk);
    if (spill_got.size() < 60) fail("flush_spill: no spill seen");
    else cov_flush_spill++;
    do_flush_then("flush_spill");

    c   = merge_config(MERGE_DENSE, 1'b0, 1024);
    crd = {};
    val = {};
    range_crds(3, 100, 7, xs);
    put_fiber(crd, val, xs, 32'h3F80_0000);
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    ready_pct = '{60, 60};
    start_case(c, 8, crd, val, exp_crd, exp_val);
    start = cycle;
    while (got[1].size() < 300 && cycle - start < CASE_CYCLES) @(posedge clk);
    if (got[1].size() < 300) fail("flush_row: no row seen");
    else cov_flush_row++;
    do_flush_then("flush_row");
    ready_pct = '{100, 100};
  endtask

  // flush, and in the very next cycle a new random case
  task automatic do_flush_then(string name);
    merge_case mc = new();
    tokq_t exp_crd;
    tokq_t exp_val;
    longint unsigned start;
    if (!mc.randomize() with {
          groups inside {[1 : 3]};
          spill_lines inside {[64 : 512]};
        }) begin
      fail("randomize failed");
    end
    model.cfg = mc.cfg;
    model.spill_lines = mc.spill_lines;
    model.run(null, mc.crd, mc.val, exp_crd, exp_val);
    @(negedge clk);
    flush = 1'b1;
    restart[0] = 1'b1;
    restart[1] = 1'b1;
    in_q[0] = mc.crd;
    in_q[1] = mc.val;
    cfg = mc.cfg;
    spill_size = LINE_SIZE_W'(mc.spill_lines);
    region_cfg[SPILL_TILE][SPILL_REGION].size = LINE_SIZE_W'(mc.spill_lines);
    @(negedge clk);
    flush = 1'b0;
    got[0] = {};
    got[1] = {};
    spill_got = {};
    start = cycle;
    while (cycle - start < CASE_CYCLES && !err.valid &&
           (got[0].size() < exp_crd.size() || got[1].size() < exp_val.size())) begin
      @(posedge clk);
    end
    repeat (30) @(posedge clk);
    if (err.valid != (model.serr != SERR_NONE) || (err.valid && err.code != model.serr)) begin
      fail($sformatf(
           "%s: stream error %0d (valid %0b), expected %0d", name, err.code, err.valid, model.serr
           ));
    end
    compare({name, " crd"}, got[0], exp_crd, model.serr != SERR_NONE);
    compare({name, " val"}, got[1], exp_val, model.serr != SERR_NONE);
    compare_spill(name, model.serr != SERR_NONE);
    $display("case %s: new case after the flush, %0d tokens out", name, got[1].size());
    do_flush();
  endtask

  // random cases with random backpressure
  task automatic case_random(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      merge_case mc = new();
      if (!mc.randomize()) fail("randomize failed");
      ready_pct[0] = $urandom_range(100, 30);
      ready_pct[1] = $urandom_range(100, 30);
      in_gap_pct = $urandom_range(3, 0) == 0 ? $urandom_range(60, 0) : 0;
      stall_pct = $urandom_range(3, 0) == 0 ? 2 : 0;
      stall_max = $urandom_range(3, 0) == 0 ? 3000 : 40;
      reader_on = $urandom_range(1, 0);
      run_case($sformatf("random_%0d", i), mc.cfg, mc.spill_lines, mc.crd, mc.val);
    end
    ready_pct  = '{100, 100};
    in_gap_pct = 0;
    stall_pct  = 0;
    stall_max  = 0;
    reader_on  = 1'b0;
  endtask

  // dense rows, double-buffered

  // appends groups of one fiber each
  function automatic void put_group(ref tokq_t crd, ref tokq_t val, input logic [31:0] crds[$],
                                    input logic [31:0] base);
    put_fiber(crd, val, crds, base);
    put_stop(crd, val, CTL_S1);
  endfunction

  task automatic case_dense_double();
    fb_merge_cfg_t c;
    tokq_t crd;
    tokq_t val;
    logic [31:0] xs[$];

    // back-to-back groups of one pair, in both value kinds
    for (int k = 0; k < 2; k++) begin
      c   = merge_config(MERGE_DENSE, k == 0, 64);
      crd = {};
      val = {};
      for (int g = 0; g < 30; g++) begin
        put_pair(crd, val, tok(CTL_DATA, 32'($urandom_range(63, 0))), tok(
                 CTL_DATA, draw_value(k == 0 ? VAL_INT_WRAP : VAL_FP_SPECIAL)));
        put_stop(crd, val, CTL_S0);
        put_stop(crd, val, CTL_S1);
      end
      put_stop(crd, val, CTL_S2);
      put_stop(crd, val, CTL_DONE);
      run_case($sformatf("dense_one_pair_%0d", k), c, 8, crd, val);
    end

    // empty groups: bare S1, empty fibers only, and groups between
    c   = merge_config(MERGE_DENSE, 1'b1, 128);
    crd = {};
    val = {};
    for (int g = 0; g < 24; g++) begin
      case (g % 4)
        0: put_stop(crd, val, CTL_S1);
        1: begin
          put_stop(crd, val, CTL_S0);
          put_stop(crd, val, CTL_S0);
          put_stop(crd, val, CTL_S1);
        end
        2: begin
          range_crds(g, 5, 7, xs);
          put_group(crd, val, xs, 32'(g * 100));
        end
        default: begin
          put_stop(crd, val, CTL_S1);
          put_stop(crd, val, CTL_S2);
        end
      endcase
    end
    put_stop(crd, val, CTL_DONE);
    run_case("dense_empty_groups", c, 8, crd, val);

    // long and short rows in turn
    c   = merge_config(MERGE_DENSE, 1'b0, 512);
    crd = {};
    val = {};
    for (int g = 0; g < 8; g++) begin
      if (g % 2 == 0) begin
        for (int f = 0; f < 6; f++) begin
          range_crds(f, 100, 5, xs);
          put_fiber(crd, val, xs, 32'h3F80_0000 + 32'(g << 12) + 32'(f << 8));
        end
        put_stop(crd, val, CTL_S1);
      end else begin
        put_group(crd, val, '{32'(g * 60 + 1)}, 32'h4000_0000 + 32'(g));
      end
    end
    put_stop(crd, val, CTL_DONE);
    run_case("dense_long_short", c, 8, crd, val);

    // both columns of a word in consecutive pairs, and one word updated 1 to 5 pairs apart
    for (int k = 0; k < 2; k++) begin
      c   = merge_config(MERGE_DENSE, k == 0, 256);
      crd = {};
      val = {};
      for (int g = 0; g < 3; g++) begin
        for (int f = 0; f < 4; f++) begin
          range_crds(0, 256, 1, xs);
          put_fiber(crd, val, xs, 32'h3F80_0000 + 32'(f << 10));
        end
        for (int gap = 0; gap < 4; gap++) begin
          int unsigned w = 2 * (gap + 10 * g);
          put_fiber(crd, val, '{w}, 32'h4040_0000 + 32'(gap));
          for (int e = 0; e < gap; e++) put_stop(crd, val, CTL_S0);
          put_fiber(crd, val, '{w + 1}, 32'h4080_0000 + 32'(gap));
          put_fiber(crd, val, '{w}, 32'h40A0_0000 + 32'(gap));
          for (int e = 0; e < gap; e++) put_stop(crd, val, CTL_S0);
          put_fiber(crd, val, '{w, w + 1, w + 2, w + 3}, 32'h40C0_0000 + 32'(gap));
        end
        put_stop(crd, val, CTL_S1);
      end
      put_stop(crd, val, CTL_DONE);
      if (k == 0) begin
        foreach (val[i]) if (val[i].ctl == CTL_DATA) val[i].data = draw_value(VAL_INT_WRAP);
      end else begin
        foreach (val[i]) if (val[i].ctl == CTL_DATA) val[i].data = draw_value(VAL_FP_SPECIAL);
      end
      run_case($sformatf("dense_same_word_%0d", k), c, 8, crd, val);
    end

    // output stalls while the next groups accumulate
    for (int k = 0; k < 3; k++) begin
      merge_case mc = new();
      if (!mc.randomize() with {
            dense == 1;
            groups inside {[8 : 12]};
            fibers_max inside {[1 : 6]};
            columns_pick inside {[0 : 2]};
          }) begin
        fail("randomize failed");
      end
      mc.cfg.crd_en = 1'b1;
      mc.cfg.val_en = 1'b1;
      ready_pct = '{40, 70};
      stall_pct = 3;
      stall_max = 300;
      run_case($sformatf("dense_backpressure_%0d", k), mc.cfg, 8, mc.crd, mc.val);
    end
    ready_pct = '{100, 100};
    stall_pct = 0;
    stall_max = 0;
  endtask

  // flush with a bank half accumulated, a row half emitted, both, and both banks closed, each
  // followed in the next cycle by groups in both banks that touch other columns
  task automatic case_dense_flushes();
    fb_merge_cfg_t c = merge_config(MERGE_DENSE, 1'b1, 1024);
    tokq_t crd;
    tokq_t val;
    tokq_t exp_crd;
    tokq_t exp_val;
    logic [31:0] xs[$];
    longint unsigned start;
    string names[4] = '{"half_accumulated", "half_emitted", "both_half", "both_closed"};

    for (int k = 0; k < 4; k++) begin
      crd = {};
      val = {};
      case (k)
        0: begin
          range_crds(1, 600, 1, xs);
          put_group(crd, val, xs, 32'd1000);
        end
        1: begin
          range_crds(0, 300, 3, xs);
          put_group(crd, val, xs, 32'd2000);
        end
        2: begin
          range_crds(0, 200, 5, xs);
          put_group(crd, val, xs, 32'd3000);
          range_crds(2, 600, 1, xs);
          put_group(crd, val, xs, 32'd4000);
        end
        default: begin
          for (int g = 0; g < 3; g++)
          put_group(crd, val, '{32'(10 * g + 3), 32'(10 * g + 4)}, 32'(5000 + g));
        end
      endcase
      put_stop(crd, val, CTL_DONE);
      if (k == 3) ready_pct = '{20, 20};
      start_case(c, 8, crd, val, exp_crd, exp_val);
      start = cycle;
      case (k)
        0: begin
          while (elems_taken < 300 && cycle - start < CASE_CYCLES) @(posedge clk);
          if (elems_taken >= 300 && got[1].size() == 0) cov_flush_dense[k]++;
        end
        1: begin
          while (got[1].size() < 400 && cycle - start < CASE_CYCLES) @(posedge clk);
          if (got[1].size() >= 400 && got[1].size() < 1024) cov_flush_dense[k]++;
        end
        2: begin
          while (got[1].size() < 300 && cycle - start < CASE_CYCLES) @(posedge clk);
          if (got[1].size() >= 300 && elems_taken > 200 && elems_taken < 800) cov_flush_dense[k]++;
        end
        default: begin
          while (got[1].size() < 30 && cycle - start < CASE_CYCLES) @(posedge clk);
          // the next group closed behind a row that leaves at a fifth of the rate, the last waiting
          // the input FIFOs take the waiting group's tokens, so the banks are looked at directly
          if (got[1].size() >= 30 && got[1].size() < 1024 && u_merge.u_dense.full_q == 2'b11)
            cov_flush_dense[k]++;
        end
      endcase
      ready_pct = '{100, 100};
      crd = {};
      val = {};
      for (int g = 0; g < 3; g++) begin
        range_crds(700 + g, 40, 7, xs);
        put_group(crd, val, xs, 32'(9000 + g * 64));
      end
      put_stop(crd, val, CTL_S2);
      put_stop(crd, val, CTL_DONE);
      flush_into({"dense_flush_", names[k]}, c, crd, val);
    end
  endtask

  // flush, and in the very next cycle the given case
  task automatic flush_into(string name, fb_merge_cfg_t c, tokq_t crd, tokq_t val);
    tokq_t exp_crd;
    tokq_t exp_val;
    model.cfg = c;
    model.spill_lines = 8;
    model.run(null, crd, val, exp_crd, exp_val);
    @(negedge clk);
    flush = 1'b1;
    restart[0] = 1'b1;
    restart[1] = 1'b1;
    in_q[0] = crd;
    in_q[1] = val;
    cfg = c;
    @(negedge clk);
    flush = 1'b0;
    got[0] = {};
    got[1] = {};
    got_cycle[0] = {};
    got_cycle[1] = {};
    spill_got = {};
    elems_taken = 0;
    finish_case(name, crd.size(), exp_crd, exp_val);
  endtask

  // steady cycles per group of one fiber of n elements, a row of A with one nonzero
  real dense_row_cycles[2];

  task automatic case_dense_rows();
    int unsigned widths[2] = '{64, 512};
    foreach (widths[w]) begin
      fb_merge_cfg_t c = merge_config(MERGE_DENSE, 1'b0, widths[w]);
      tokq_t crd;
      tokq_t val;
      tokq_t exp_crd;
      tokq_t exp_val;
      logic [31:0] xs[$];
      longint unsigned start;
      int unsigned groups = 40;
      crd = {};
      val = {};
      range_crds(0, widths[w], 1, xs);
      for (int g = 0; g < groups; g++) put_group(crd, val, xs, 32'h3F80_0000 + 32'(g << 12));
      put_stop(crd, val, CTL_DONE);
      s1_cycles = {};
      start_case(c, 8, crd, val, exp_crd, exp_val);
      start = cycle;
      while (got[1].size() < exp_val.size() && cycle - start < CASE_CYCLES && !err.valid)
      @(posedge clk);
      compare($sformatf("dense_rows_%0d crd", widths[w]), got[0], exp_crd, 1'b0);
      compare($sformatf("dense_rows_%0d val", widths[w]), got[1], exp_val, 1'b0);
      if (s1_cycles.size() != groups) begin
        fail($sformatf("dense_rows_%0d: %0d S1 taken", widths[w], s1_cycles.size()));
        dense_row_cycles[w] = 0.0;
      end else begin
        dense_row_cycles[w] = real'(s1_cycles[groups-1] - s1_cycles[7]) / real'(groups - 8);
      end
      $display("MEASURE merge_dense_row_cycles_n%0d=%0.2f", widths[w], dense_row_cycles[w]);
      // a group of one fiber of n elements is n + 2 pairs, which the two banks take back to back
      if (dense_row_cycles[w] > real'(widths[w] + 2))
        fail($sformatf(
             "dense rows of %0d take %0.2f cycles, more than %0d",
             widths[w],
             dense_row_cycles[w],
             widths[w] + 2
             ));
      do_flush();
    end
  endtask

  // rates: eight full leaves with the output ready, and dense updates
  real crd_rate;
  real dense_rate;

  task automatic case_rates();
    fb_merge_cfg_t c = merge_config(MERGE_SORTED, 1'b1);
    tokq_t crd;
    tokq_t val;
    tokq_t exp_crd;
    tokq_t exp_val;
    logic [31:0] xs[$];
    longint unsigned start;
    longint unsigned first;
    longint unsigned last;
    int unsigned group_crds = 0;
    int unsigned seen = 0;

    // eight interleaved fibers of 64, so every leaf stays full until the pass ends
    for (int g = 0; g < 6; g++) begin
      for (int f = 0; f < 8; f++) begin
        range_crds(f, 64, 8, xs);
        put_fiber(crd, val, xs, 32'(g * 1000 + f * 100));
      end
      put_stop(crd, val, CTL_S1);
    end
    put_stop(crd, val, CTL_S2);
    put_stop(crd, val, CTL_DONE);
    start_case(c, 8, crd, val, exp_crd, exp_val);
    start = cycle;
    while (got[0].size() < exp_crd.size() && cycle - start < CASE_CYCLES && !err.valid)
      @(posedge clk);
    compare("rate_sorted crd", got[0], exp_crd, 1'b0);
    compare("rate_sorted val", got[1], exp_val, 1'b0);

    // cycles per coordinate over the last group, the leaves full
    for (int i = got[0].size() - 1; i >= 0; i--) begin
      if (got[0][i].ctl == CTL_DATA) begin
        if (seen == 0) last = got_cycle[0][i];
        first = got_cycle[0][i];
        seen++;
      end else if (got[0][i].ctl == CTL_S0 && seen > 0) begin
        break;
      end
    end
    crd_rate = (seen > 1) ? real'(seen - 1) / real'(last - first) : 0.0;
    $display("MEASURE merge_crd_rate=%0.3f", crd_rate);
    if (crd_rate < 0.99)
      fail($sformatf("merge output rate %0.3f below one coordinate a cycle", crd_rate));
    do_flush();

    // first coordinate of a lone group, the tree idle
    crd = {};
    val = {};
    for (int f = 0; f < 8; f++) begin
      range_crds(f, 16, 8, xs);
      put_fiber(crd, val, xs, 32'(f));
    end
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    start_case(c, 8, crd, val, exp_crd, exp_val);
    start = cycle;
    while (got[0].size() < exp_crd.size() && cycle - start < CASE_CYCLES && !err.valid)
      @(posedge clk);
    compare("latency_sorted crd", got[0], exp_crd, 1'b0);
    $display("MEASURE merge_first_latency=%0d", got_cycle[0][0] - s1_cycle);
    if (got_cycle[0][0] - s1_cycle > 24) fail("first coordinate later than 24 cycles after the S1");
    do_flush();

    // dense: long fibers that revisit the same columns
    c   = merge_config(MERGE_DENSE, 1'b0, 1024);
    crd = {};
    val = {};
    for (int f = 0; f < 6; f++) begin
      range_crds(f % 2, 500, 2, xs);
      put_fiber(crd, val, xs, 32'h3F80_0000 + 32'(f << 4));
    end
    put_stop(crd, val, CTL_S1);
    put_stop(crd, val, CTL_DONE);
    start_case(c, 8, crd, val, exp_crd, exp_val);
    start = cycle;
    while (got[1].size() < exp_val.size() && cycle - start < CASE_CYCLES && !err.valid)
      @(posedge clk);
    compare("rate_dense crd", got[0], exp_crd, 1'b0);
    compare("rate_dense val", got[1], exp_val, 1'b0);
    dense_rate = (elems_taken > 1) ? real'(elems_taken - 1) / real'(last_elem_cycle - first_elem_cycle) : 0.0;
    $display("MEASURE merge_dense_rate=%0.3f", dense_rate);
    if (dense_rate < 0.98) fail($sformatf("dense update rate %0.3f below one a cycle", dense_rate));
    $display("MEASURE merge_dense_first_latency=%0d", got_cycle[1][0] - s1_cycle);
    if (got_cycle[1][0] - s1_cycle > 12)
      fail("first dense value later than 12 cycles after the S1");
    do_flush();
  endtask

  // no output, error or tile request while in reset; input ready is left out, because the
  // block resets as a whole and the specification constrains only its own ports then
  always @(posedge clk) begin
    if (!rst_n && cycle > 2 && (out_valid !== '0 || err.valid !== 1'b0 ||
                                merge_req[SPILL_TILE].valid !== 1'b0)) begin
      fail($sformatf(
           "an output is valid during reset: out_valid %b err %b tile %b at %0d",
           out_valid,
           err.valid,
           merge_req[SPILL_TILE].valid,
           cycle
           ));
    end
  end

  // reset in mid-traffic, with the next case offered during the reset and taken after it
  task automatic case_reset();
    merge_case mc = new();
    tokq_t exp_crd;
    tokq_t exp_val;
    if (!mc.randomize() with {
          dense == 0;
          groups inside {[3 : 6]};
          fibers_max inside {[9 : 20]};
          len_max inside {[20 : 70]};
          spill_lines == 512;
        }) begin
      fail("randomize failed");
    end
    in_q[0] = mc.crd;
    in_q[1] = mc.val;
    cfg = mc.cfg;
    spill_size = LINE_SIZE_W'(mc.spill_lines);
    region_cfg[SPILL_TILE][SPILL_REGION].size = LINE_SIZE_W'(mc.spill_lines);
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    in_q[0] = {};
    in_q[1] = {};
    restart[0] = 1'b1;
    restart[1] = 1'b1;
    start_case(mc.cfg, mc.spill_lines, mc.crd, mc.val, exp_crd, exp_val);
    @(negedge clk);
    got[0] = {};
    got[1] = {};
    spill_got = {};
    rst_n = 1'b1;
    finish_case("after_reset", mc.crd.size(), exp_crd, exp_val);
  endtask

  initial begin
    cfg = '0;
    spill_size = '0;
    elems_taken = 0;
    for (int t = 0; t < NUM_TILES; t++) region_cfg[t] = '0;
    region_cfg[SPILL_TILE][READ_REGION] = '{
        kind: REGION_INPUT,
        base: '0,
        size: LINE_SIZE_W'(READ_WORDS / LINE_WORDS)
    };
    region_cfg[SPILL_TILE][SPILL_REGION] = '{
        kind: REGION_SPILL,
        base: LINE_ADDR_W'(SPILL_BASE),
        size: 8
    };
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (80) @(posedge clk);

    case_examples();
    case_errors();
    case_spill_edges();
    case_overflow_values();
    case_dense_columns();
    case_big_groups();
    case_rates();
    case_flushes();
    case_dense_double();
    case_dense_flushes();
    case_dense_rows();
    case_reset();
    case_random(60);

    $display(
        "cover: groups of 9+ %0d, 64+ %0d, 300+ %0d, empty groups %0d, eight-leaf coordinates %0d",
        cov_group_9, cov_group_64, cov_group_300, cov_empty_group, cov_full_tree);
    $display(
        "cover: cut fibers %0d, spill wraps %0d, spills ending at the edge %0d, coordinate max %0d",
        cov_cut, cov_wrap, cov_edge, cov_top_crd);
    $display("cover: dense columns 64/128/512/1024 %0d %0d %0d %0d, flush in spill %0d, in row %0d",
             cov_columns[0], cov_columns[1], cov_columns[2], cov_columns[3], cov_flush_spill,
             cov_flush_row);
    $display("cover: stream errors 1..7 %0d %0d %0d %0d %0d %0d %0d", cov_serr[1], cov_serr[2],
             cov_serr[3], cov_serr[4], cov_serr[5], cov_serr[6], cov_serr[7]);
    $display("cover: coordinates held by 1..8 leaves %0d %0d %0d %0d %0d %0d %0d %0d",
             cov_leaf_hits[1], cov_leaf_hits[2], cov_leaf_hits[3], cov_leaf_hits[4],
             cov_leaf_hits[5], cov_leaf_hits[6], cov_leaf_hits[7], cov_leaf_hits[8]);
    $display(
        "cover: bank full at a fiber end %0d, fibers past a bank %0d, dense updates 2 and 3 apart %0d %0d, spill waits %0d",
        cov_bank_full_end, cov_long_fiber, cov_dense_close[2], cov_dense_close[3], cov_tile_wait);
    $display(
        "cover: dense word pairs %0d, flushes half accumulated %0d, half emitted %0d, both %0d, both closed %0d",
        cov_word_pair, cov_flush_dense[0], cov_flush_dense[1], cov_flush_dense[2],
        cov_flush_dense[3]);
    if (cov_word_pair == 0) fail("no dense word pair was run");
    foreach (cov_flush_dense[i])
    if (cov_flush_dense[i] == 0) fail($sformatf("dense flush %0d missed its state", i));
    for (int n = 1; n <= 8; n++)
    if (cov_leaf_hits[n] == 0) fail($sformatf("no coordinate held by %0d leaves", n));
    if (cov_bank_full_end == 0 || cov_long_fiber == 0 || cov_dense_close[2] == 0 ||
        cov_dense_close[3] == 0 || cov_tile_wait == 0) begin
      fail("a cover point was not hit");
    end
    if (cov_group_9 == 0 || cov_group_64 == 0 || cov_group_300 == 0 || cov_empty_group == 0 ||
        cov_full_tree == 0 || cov_cut == 0 || cov_wrap == 0 || cov_edge == 0 || cov_top_crd == 0 ||
        cov_flush_spill == 0 || cov_flush_row == 0) begin
      fail("a cover point was not hit");
    end
    foreach (cov_columns[i]) if (cov_columns[i] == 0) fail("a dense row length was not run");
    for (int e = 1; e < 8; e++) begin
      if (e != int'(SERR_TYPE) && cov_serr[e] == 0)
        fail($sformatf("stream error %0d was not run", e));
    end
    if (errors > 0) begin
      $fatal(1, "FAIL tb_merge: %0d errors", errors);
    end
    $display("PASS tb_merge");
    $finish;
  end
endmodule

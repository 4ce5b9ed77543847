module tb_scanner;
  import fb_pkg::*;

  localparam int unsigned SCANNERS = 2;
  localparam int unsigned CLIENT_READER = 2;
  localparam longint unsigned WATCHDOG_CYCLES = 400000;
  localparam longint unsigned CASE_CYCLES = 80000;

  typedef struct {
    int unsigned       region;
    logic [WORD_W-1:0] word;
    logic [JOB_W-1:0]  job;
  } fill_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic [JOB_W-1:0] job = 4'd3;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // tiles
  fb_region_cfg_t [NUM_REGIONS-1:0] region_cfg[NUM_TILES];
  fb_tile_req_t [TILE_LOCAL_CLIENTS-1:0] tile_req[NUM_TILES];
  fb_tile_req_t [TILE_LOCAL_CLIENTS-1:0] tb_req[NUM_TILES];
  logic [TILE_LOCAL_CLIENTS-1:0] tile_gnt[NUM_TILES];
  fb_tile_rsp_t [TILE_LOCAL_CLIENTS-1:0] tile_rsp[NUM_TILES];
  fb_tile_fill_t fill_port[NUM_TILES];
  logic fill_credit[NUM_TILES];
  fb_tile_pop_t drain_port[NUM_TILES];
  logic drain_credit[NUM_TILES];
  fb_tile_rsp_t drain_rsp[NUM_TILES];
  logic [NUM_REGIONS-1:0] gather_free[NUM_TILES];

  // units
  fb_scanner_cfg_t scan_cfg[SCANNERS];
  logic scan_in_valid[SCANNERS];
  fb_token_t scan_in_token[SCANNERS];
  logic scan_in_ready[SCANNERS];
  logic [1:0] scan_out_valid[SCANNERS];
  fb_token_t [1:0] scan_out_token[SCANNERS];
  logic [1:0] scan_out_ready[SCANNERS];
  fb_unit_err_t scan_err[SCANNERS];
  fb_tile_req_t [NUM_TILES-1:0] scan_req[SCANNERS];
  logic [NUM_TILES-1:0] scan_gnt[SCANNERS];
  fb_tile_rsp_t [NUM_TILES-1:0] scan_rsp[SCANNERS];

  fb_writer_cfg_t wr_cfg;
  logic [1:0] wr_in_valid;
  fb_token_t [1:0] wr_in_token;
  logic [1:0] wr_in_ready;
  fb_unit_err_t wr_err;
  fb_tile_req_t [NUM_TILES-1:0] wr_req;
  logic [NUM_TILES-1:0] wr_gnt;
  fb_tile_rsp_t [NUM_TILES-1:0] wr_rsp;
  fb_array_count_t [2:0] wr_count;
  logic wr_done;

  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_tile
    always_comb begin
      tile_req[t] = tb_req[t];
      for (int s = 0; s < SCANNERS; s++) begin
        tile_req[t][CLIENT_SCANNER0+s] = scan_req[s][t];
      end
      tile_req[t][CLIENT_WRITER0] = wr_req[t];
    end

    fb_lb_tile u_tile (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .flush_i (flush),
        .job_i   (job),
        .region_i(region_cfg[t]),
        .req_i   (tile_req[t]),
        .gnt_o   (tile_gnt[t]),
        .rsp_o   (tile_rsp[t]),
        .fill_i  (fill_port[t]),
        .fill_credit_o(fill_credit[t]),
        .drain_i (drain_port[t]),
        .drain_credit_o(drain_credit[t]),
        .drain_rsp_o(drain_rsp[t]),
        .gather_free_o(gather_free[t])
    );

    assign wr_gnt[t] = tile_gnt[t][CLIENT_WRITER0];
    assign wr_rsp[t] = tile_rsp[t][CLIENT_WRITER0];
  end

  for (genvar s = 0; s < SCANNERS; s++) begin : gen_scan
    for (genvar t = 0; t < NUM_TILES; t++) begin : gen_link
      assign scan_gnt[s][t] = tile_gnt[t][CLIENT_SCANNER0+s];
      assign scan_rsp[s][t] = tile_rsp[t][CLIENT_SCANNER0+s];
    end

    fb_scanner u_scanner (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .cfg_i      (scan_cfg[s]),
        .in_valid_i (scan_in_valid[s]),
        .in_token_i (scan_in_token[s]),
        .in_ready_o (scan_in_ready[s]),
        .out_valid_o(scan_out_valid[s]),
        .out_token_o(scan_out_token[s]),
        .out_ready_i(scan_out_ready[s]),
        .err_o      (scan_err[s]),
        .tile_req_o (scan_req[s]),
        .tile_gnt_i (scan_gnt[s]),
        .tile_rsp_i (scan_rsp[s])
    );
  end

  fb_writer u_writer (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .flush_i   (flush),
      .cfg_i     (wr_cfg),
      .in_valid_i(wr_in_valid),
      .in_token_i(wr_in_token),
      .in_ready_o(wr_in_ready),
      .err_o     (wr_err),
      .tile_req_o(wr_req),
      .tile_gnt_i(wr_gnt),
      .tile_rsp_i(wr_rsp),
      .count_o   (wr_count),
      .done_o    (wr_done)
  );

  // fill port: sends queued words in order against the tile's credits, with random gaps
  fill_item_t fill_q[NUM_TILES][$];
  int unsigned fill_gap_max = 4;

  // second reader: reads a filled range over and over
  logic reader_on[NUM_TILES];
  int unsigned reader_region[NUM_TILES];
  int unsigned reader_words[NUM_TILES];
  int unsigned reader_grants[NUM_TILES];

  // drain port: pops a region a given number of times against the tile's credits
  int unsigned drain_region[NUM_TILES];
  int unsigned drain_left[NUM_TILES];
  int unsigned drain_gap_max = 0;
  logic [WORD_W-1:0] drain_words[NUM_TILES][$];

  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_clients
    initial begin
      int unsigned gap;
      int unsigned offset;
      int unsigned fill_out;
      int unsigned drain_out;
      fill_item_t  item;
      gap = 0;
      offset = 0;
      fill_out = 0;
      drain_out = 0;
      reader_on[t] = 1'b0;
      reader_grants[t] = 0;
      drain_left[t] = 0;
      tb_req[t] = '0;
      fill_port[t] = '0;
      drain_port[t] = '0;
      forever begin
        @(posedge clk);
        // the flush drops what the tile queues hold and the credits on their way back
        if (flush) begin
          fill_out = 0;
          drain_out = 0;
        end else begin
          fill_out = fill_out + int'(fill_port[t].valid) - int'(fill_credit[t]);
          drain_out = drain_out + int'(drain_port[t].valid) - int'(drain_credit[t]);
          if (drain_credit[t]) drain_left[t]--;
        end
        // fill
        fill_port[t].valid <= 1'b0;
        if (gap > 0) begin
          gap--;
        end else if (fill_q[t].size() > 0 && fill_out < TILE_PORT_DEPTH && !flush) begin
          item = fill_q[t].pop_front();
          fill_port[t] <= '{
              valid: 1'b1,
              region: REGION_W'(item.region),
              wdata: item.word,
              job: item.job
          };
          gap = $urandom_range(fill_gap_max, 0);
        end
        // reader
        if (tb_req[t][CLIENT_READER].valid && tile_gnt[t][CLIENT_READER]) begin
          reader_grants[t]++;
          offset = (offset + 1 >= reader_words[t]) ? 0 : offset + 1;
        end
        if (!tb_req[t][CLIENT_READER].valid || tile_gnt[t][CLIENT_READER]) begin
          tb_req[t][CLIENT_READER] <= '{
              valid: reader_on[t],
              op: TILE_READ,
              region: REGION_W'(reader_region[t]),
              offset: TILE_ADDR_W'(offset),
              wdata: '0,
              job: '0
          };
        end
        // drain
        if (drain_rsp[t].valid) begin
          drain_words[t].push_back(drain_rsp[t].rdata);
        end
        drain_port[t].valid <= 1'b0;
        if (!flush && drain_left[t] > drain_out && drain_out < TILE_PORT_DEPTH
            && $urandom_range(drain_gap_max, 0) == 0) begin
          drain_port[t] <= '{valid: 1'b1, region: REGION_W'(drain_region[t]), job: '0};
        end
      end
    end
  end

  // free events of GATHER regions
  int unsigned free_count[NUM_TILES][NUM_REGIONS];

  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_free
    initial begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        free_count[t][r] = 0;
      end
      forever begin
        @(posedge clk);
        for (int r = 0; r < NUM_REGIONS; r++) begin
          if (gather_free[t][r] === 1'b1) begin
            free_count[t][r]++;
          end
        end
      end
    end
  end

  // scanner stream drivers and monitors
  fb_token_t scan_in_q[SCANNERS][$];
  fb_token_t scan_got[SCANNERS][2][$];
  int unsigned in_gap_pct = 30;
  int unsigned ready_pct = 70;

  for (genvar s = 0; s < SCANNERS; s++) begin : gen_scan_tb
    initial begin
      scan_in_valid[s]  = 1'b0;
      scan_in_token[s]  = '0;
      scan_out_ready[s] = '0;
      forever begin
        @(posedge clk);
        for (int o = 0; o < 2; o++) begin
          if (scan_out_valid[s][o] && scan_out_ready[s][o]) begin
            scan_got[s][o].push_back(scan_out_token[s][o]);
          end
          scan_out_ready[s][o] <= ($urandom_range(99, 0) < ready_pct);
        end
        if (scan_in_valid[s] && scan_in_ready[s] && scan_in_q[s].size() > 0) begin
          void'(scan_in_q[s].pop_front());
        end
        if (!scan_in_valid[s] || scan_in_ready[s]) begin
          if (scan_in_q[s].size() > 0 && $urandom_range(99, 0) >= in_gap_pct) begin
            scan_in_valid[s] <= 1'b1;
            scan_in_token[s] <= scan_in_q[s][0];
          end else begin
            scan_in_valid[s] <= 1'b0;
          end
        end
        if (flush) begin
          scan_in_valid[s] <= 1'b0;
        end
      end
    end
  end

  // writer stream drivers
  fb_token_t wr_in_q[2][$];

  initial begin
    wr_in_valid = '0;
    wr_in_token = '0;
    forever begin
      @(posedge clk);
      for (int i = 0; i < 2; i++) begin
        logic taken;
        taken = wr_in_valid[i] && wr_in_ready[i];
        // a flush can empty the queue under a token in flight
        if (taken && wr_in_q[i].size() > 0) begin
          void'(wr_in_q[i].pop_front());
        end
        if (!wr_in_valid[i] || wr_in_ready[i]) begin
          if (wr_in_q[i].size() > 0 && $urandom_range(99, 0) >= in_gap_pct) begin
            wr_in_valid[i] <= 1'b1;
            wr_in_token[i] <= wr_in_q[i][0];
          end else begin
            wr_in_valid[i] <= 1'b0;
          end
        end
        if (flush) begin
          wr_in_valid[i] <= 1'b0;
        end
      end
    end
  end

  // arrays of the level under test, per scanner
  int unsigned seg_a[SCANNERS][$];
  int unsigned crd_a[SCANNERS][$];
  int unsigned val_a[SCANNERS][$];
  logic [WORD_W-1:0] mask_a[SCANNERS][$];

  function automatic fb_token_t tok(fb_ctl_e ctl, int unsigned data = 0);
    fb_token_t token;
    token.ctl  = ctl;
    token.data = data;
    return token;
  endfunction

  function automatic fb_array_loc_t at(int unsigned tile, int unsigned region);
    fb_array_loc_t loc;
    loc.tile   = TILE_SEL_W'(tile);
    loc.region = REGION_W'(region);
    return loc;
  endfunction

  // entries into words, padded to whole lines
  function automatic void pack(input int unsigned entries[$], input int unsigned bits,
                               output logic [WORD_W-1:0] words[$]);
    int unsigned per_word;
    logic [WORD_W-1:0] word;
    per_word = WORD_W / bits;
    words = {};
    word = '0;
    for (int i = 0; i < entries.size(); i++) begin
      if (bits == 16) begin
        word[(i%per_word)*16+:16] = entries[i][15:0];
      end else begin
        word[(i%per_word)*32+:32] = entries[i];
      end
      if (i % per_word == per_word - 1 || i == entries.size() - 1) begin
        words.push_back(word);
        word = '0;
      end
    end
    while (words.size() % LINE_WORDS != 0 || words.size() == 0) begin
      words.push_back('0);
    end
  endfunction

  // region of exactly the array's lines, filled by the fill client
  function automatic void place(input int unsigned tile, input int unsigned region,
                                input int unsigned base, input int unsigned entries[$],
                                input int unsigned bits, input int unsigned extra_lines = 0);
    logic [WORD_W-1:0] words[$];
    pack(entries, bits, words);
    region_cfg[tile][region] = '{
        kind: REGION_INPUT,
        base: LINE_ADDR_W'(base),
        size: LINE_SIZE_W'(words.size() / LINE_WORDS + extra_lines)
    };
    for (int i = 0; i < words.size(); i++) begin
      fill_q[tile].push_back('{region: region, word: words[i], job: job});
    end
  endfunction

  function automatic int unsigned lines_of(input int unsigned entries, input int unsigned bits);
    int unsigned words;
    words = (entries * bits + WORD_W - 1) / WORD_W;
    if (words == 0) begin
      words = 1;
    end
    return (words + LINE_WORDS - 1) / LINE_WORDS;
  endfunction

  // random compressed level: n fibers, total a multiple of 8 so the last
  // fiber ends exactly at the region's last word
  function automatic void make_level(input int s, input int unsigned fibers,
                                     input int unsigned max_len, input int unsigned min_len,
                                     input bit wide);
    int unsigned total;
    seg_a[s] = {0};
    crd_a[s] = {};
    val_a[s] = {};
    total = 0;
    for (int f = 0; f < fibers; f++) begin
      int unsigned len;
      int unsigned c;
      len = $urandom_range(max_len, min_len);
      if ($urandom_range(3, 0) == 0 && min_len == 0) begin
        len = 0;
      end
      if (f == fibers - 1) begin
        while ((total + len) % 8 != 0 || total + len == 0) begin
          len++;
        end
      end
      c = $urandom_range(3, 0);
      for (int i = 0; i < len; i++) begin
        if (i == len - 1 && f % 5 == 2) begin
          c = 32'hFFFF_FFFF;
        end
        crd_a[s].push_back(c);
        c = c + 1 + $urandom_range(6, 0);
      end
      total += len;
      seg_a[s].push_back(total);
    end
    for (int i = 0; i < total; i++) begin
      val_a[s].push_back(wide ? $urandom() : $urandom_range(32'hFFFF, 0));
    end
  endfunction

  // nested input stream of refs: groups of fibers, with empty refs
  function automatic void make_refs(input int unsigned limit, input int unsigned groups,
                                    output fb_token_t refs[$]);
    refs = {};
    for (int g = 0; g < groups; g++) begin
      int unsigned inner;
      inner = $urandom_range(3, 0);
      for (int f = 0; f < inner; f++) begin
        int unsigned count;
        count = $urandom_range(4, 0);
        for (int i = 0; i < count; i++) begin
          if ($urandom_range(7, 0) == 0) begin
            refs.push_back(tok(CTL_EMPTY));
          end else begin
            refs.push_back(tok(CTL_DATA, $urandom_range(limit - 1, 0)));
          end
        end
        refs.push_back(tok(CTL_S0));
      end
      refs.push_back(tok(CTL_S1));
    end
    refs.push_back(tok(CTL_DONE));
  endfunction

  // reference model of the scanner output streams
  function automatic void model(input int s, input fb_scanner_cfg_t cfg, input fb_token_t ins[$],
                                output fb_token_t exp0[$], output fb_token_t exp1[$]);
    fb_token_t stream[$];
    bit lookup;
    bit values;
    int unsigned row;
    lookup = cfg.mode == SCAN_LOOKUP;
    values = cfg.mode inside {SCAN_DENSE_VAL, SCAN_GATHER};
    row = 0;
    exp0 = {};
    exp1 = {};
    stream = ins;
    if (cfg.root == ROOT_ONCE) begin
      stream = {tok(CTL_DATA, 0), tok(CTL_DONE)};
    end
    foreach (stream[k]) begin
      fb_token_t t;
      int unsigned r;
      bit empty;
      t = stream[k];
      r = (cfg.root == ROOT_OFF) ? t.data : 0;
      empty = (t.ctl == CTL_EMPTY) && (cfg.root == ROOT_OFF);
      if (t.ctl == CTL_DATA || t.ctl == CTL_EMPTY) begin
        if (lookup) begin
          exp1.push_back(tok(CTL_DATA, empty ? 0 : val_a[s][r]));
        end else begin
          if (!empty) begin
            if (cfg.mode inside {SCAN_BITVECTOR, SCAN_BV_VALUE}) begin
              int unsigned words;
              int unsigned n;
              int unsigned k;
              words = (cfg.dim + WORD_W - 1) / WORD_W;
              n = (seg_a[s][r+1] > seg_a[s][r]) ? seg_a[s][r+1] - seg_a[s][r] : 0;
              k = 0;
              for (int unsigned w = 0; w < words && k < n; w++) begin
                for (int unsigned i = 0; i < WORD_W && k < n; i++) begin
                  if (mask_a[s][r*words+w][i]) begin
                    exp0.push_back(tok(CTL_DATA, w * WORD_W + i));
                    exp1.push_back(tok(CTL_DATA, cfg.mode == SCAN_BV_VALUE
                                       ? val_a[s][seg_a[s][r]+k] : seg_a[s][r] + k));
                    k++;
                  end
                end
              end
            end else if (cfg.mode inside {SCAN_COMPRESSED, SCAN_CMP_VALUE}) begin
              for (int unsigned p = seg_a[s][r]; p < seg_a[s][r+1]; p++) begin
                exp0.push_back(tok(CTL_DATA, crd_a[s][p]));
                exp1.push_back(tok(CTL_DATA, cfg.mode == SCAN_CMP_VALUE ? val_a[s][p] : p));
              end
            end else begin
              // a GATHER ref takes the next row of its region, whatever its value
              for (int unsigned i = 0; i < cfg.dim; i++) begin
                int unsigned position;
                position = (cfg.mode == SCAN_GATHER ? row : r) * cfg.dim + i;
                exp0.push_back(tok(CTL_DATA, i));
                exp1.push_back(tok(CTL_DATA, values ? val_a[s][position] : position));
              end
              row++;
            end
          end
          exp0.push_back(tok(CTL_S0));
          exp1.push_back(tok(CTL_S0));
        end
      end else if (t.ctl == CTL_DONE) begin
        if (!lookup) begin
          exp0.push_back(t);
        end
        exp1.push_back(t);
      end else begin
        if (lookup) begin
          exp1.push_back(t);
        end else begin
          exp0.push_back(tok(fb_stop(fb_stop_level(t.ctl) + 2'd1)));
          exp1.push_back(tok(fb_stop(fb_stop_level(t.ctl) + 2'd1)));
        end
      end
    end
  endfunction

  task automatic do_flush();
    @(posedge clk);
    for (int s = 0; s < SCANNERS; s++) begin
      scan_cfg[s] <= '0;
      scan_in_q[s]   = {};
      scan_got[s][0] = {};
      scan_got[s][1] = {};
    end
    wr_cfg <= '0;
    wr_in_q[0] = {};
    wr_in_q[1] = {};
    for (int t = 0; t < NUM_TILES; t++) begin
      reader_on[t] = 1'b0;
      drain_left[t] = 0;
      fill_q[t] = {};
    end
    repeat (12) @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    for (int t = 0; t < NUM_TILES; t++) begin
      region_cfg[t] <= '0;
      drain_words[t] = {};
    end
    for (int s = 0; s < SCANNERS; s++) begin
      scan_got[s][0] = {};
      scan_got[s][1] = {};
    end
    @(posedge clk);
  endtask

  function automatic string show(fb_token_t t);
    if (t.ctl == CTL_DATA) begin
      return $sformatf("%0h", t.data);
    end
    if (t.ctl == CTL_EMPTY) begin
      return "E";
    end
    if (t.ctl == CTL_DONE) begin
      return "D";
    end
    return $sformatf("S%0d", fb_stop_level(t.ctl));
  endfunction

  function automatic void compare(input string name, input fb_token_t got[$],
                                  input fb_token_t exp[$]);
    if (got.size() != exp.size()) begin
      $error("%s: %0d tokens, expected %0d", name, got.size(), exp.size());
      errors++;
    end
    for (int i = 0; i < got.size() && i < exp.size(); i++) begin
      if (got[i] !== exp[i]) begin
        $error("%s: token %0d is %s, expected %s", name, i, show(got[i]), show(exp[i]));
        errors++;
        break;
      end
    end
  endfunction

  // start a scanner and check both outputs against the model
  task automatic run_scan(input int s, input string name, input fb_scanner_cfg_t cfg,
                          input fb_token_t ins[$]);
    fb_token_t exp0[$];
    fb_token_t exp1[$];
    longint unsigned start;
    model(s, cfg, ins, exp0, exp1);
    if (cfg.root != ROOT_ONCE) begin
      scan_in_q[s] = ins;
    end
    scan_cfg[s] <= cfg;
    start = cycle;
    while (((cfg.out0_en && scan_got[s][0].size() < exp0.size())
            || (cfg.out1_en && scan_got[s][1].size() < exp1.size()))
           && cycle - start < CASE_CYCLES && !scan_err[s].valid) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (scan_err[s].valid) begin
      $error("%s: unexpected stream error %0d", name, scan_err[s].code);
      errors++;
    end
    if (!cfg.out0_en) begin
      exp0 = {};
    end
    if (!cfg.out1_en) begin
      exp1 = {};
    end
    compare({name, " out0"}, scan_got[s][0], exp0);
    compare({name, " out1"}, scan_got[s][1], exp1);
    $display("case %s: %0d/%0d tokens, %0d cycles", name, exp0.size(), exp1.size(), cycle - start);
  endtask

  // start a scanner and wait for a given stream error
  task automatic run_scan_err(input int s, input string name, input fb_scanner_cfg_t cfg,
                              input fb_token_t ins[$], input fb_stream_err_e code);
    longint unsigned start;
    scan_in_q[s] = ins;
    scan_cfg[s] <= cfg;
    start = cycle;
    while (!scan_err[s].valid && cycle - start < 2000) begin
      @(posedge clk);
    end
    if (!scan_err[s].valid || scan_err[s].code != code) begin
      $error("%s: error %0d (valid %0b), expected %0d", name, scan_err[s].code, scan_err[s].valid,
             code);
      errors++;
    end
    $display("case %s: stream error %0d", name, scan_err[s].code);
  endtask

  function automatic fb_scanner_cfg_t scan_config(fb_scan_mode_e mode, fb_root_mode_e root,
                                                  bit wide, fb_array_loc_t seg, fb_array_loc_t crd,
                                                  fb_array_loc_t val, int unsigned dim);
    scan_config = '{
        enable: 1'b1,
        mode: mode,
        root: root,
        out0_en: 1'b1,
        out1_en: 1'b1,
        val_wide: wide,
        seg: seg,
        crd: crd,
        val: val,
        dim: dim
    };
  endfunction

  // compressed modes with arrays in the given tiles
  task automatic case_compressed(input string name, input fb_scan_mode_e mode, input bit wide,
                                 input int unsigned seg_tile, input int unsigned crd_tile,
                                 input int unsigned val_tile);
    fb_token_t refs[$];
    int unsigned fibers;
    fibers = 24;
    make_level(0, fibers, 12, 0, wide);
    place(seg_tile, 0, 0, seg_a[0], 32);
    // appends of another job are dropped
    for (int i = 0; i < 3; i++) begin
      fill_q[crd_tile].push_back('{region: 1, word: 64'hDEAD_BEEF_0BAD_F00D, job: job + 1'b1});
    end
    place(crd_tile, 1, 100, crd_a[0], 32);
    place(val_tile, 2, 400, val_a[0], wide ? 32 : 16);
    make_refs(fibers, 6, refs);
    // back-to-back empty refs and the last fiber
    refs.push_front(tok(CTL_S0));
    refs.push_front(tok(CTL_DATA, fibers - 1));
    refs.push_front(tok(CTL_EMPTY));
    refs.push_front(tok(CTL_EMPTY));
    run_scan(0, name, scan_config(
             mode, ROOT_OFF, wide, at(seg_tile, 0), at(crd_tile, 1), at(val_tile, 2), 0), refs);
  endtask

  task automatic case_dense(input string name, input fb_scan_mode_e mode, input bit wide,
                            input int unsigned dim, input int unsigned rows);
    fb_token_t refs[$];
    val_a[0] = {};
    for (int i = 0; i < rows * dim; i++) begin
      val_a[0].push_back(wide ? $urandom() : $urandom_range(32'hFFFF, 0));
    end
    if (mode == SCAN_DENSE_VAL) begin
      place(3, 5, 8, val_a[0], wide ? 32 : 16);
    end
    make_refs(rows, 5, refs);
    run_scan(0, name, scan_config(mode, ROOT_OFF, wide, at(0, 0), at(0, 1), at(3, 5), dim), refs);
  endtask

  // writer checks
  function automatic void unpack(input logic [WORD_W-1:0] words[$], input int unsigned bits,
                                 input int unsigned count, output int unsigned entries[$]);
    int unsigned per_word;
    per_word = WORD_W / bits;
    entries  = {};
    for (int i = 0; i < count; i++) begin
      logic [WORD_W-1:0] word;
      word = words[i/per_word];
      entries.push_back(bits == 16 ? 32'(word[(i%per_word)*16+:16]) : word[(i%per_word)*32+:32]);
    end
  endfunction

  function automatic void check_array(input string name, input int unsigned tile,
                                      input int unsigned bits, input int unsigned exp[$],
                                      input int unsigned count);
    int unsigned got[$];
    int unsigned words;
    words = (exp.size() * bits + WORD_W - 1) / WORD_W;
    if (count != exp.size()) begin
      $error("%s: count %0d, expected %0d", name, count, exp.size());
      errors++;
    end
    if (drain_words[tile].size() != words) begin
      $error("%s: %0d words drained, expected %0d", name, drain_words[tile].size(), words);
      errors++;
      return;
    end
    unpack(drain_words[tile], bits, exp.size(), got);
    for (int i = 0; i < exp.size(); i++) begin
      if (got[i] != exp[i]) begin
        $error("%s: entry %0d is %0h, expected %0h", name, i, got[i], exp[i]);
        errors++;
        return;
      end
    end
    // unused entries of the last word are zero
    for (int i = exp.size(); i < words * (WORD_W / bits); i++) begin
      logic [WORD_W-1:0] word;
      word = drain_words[tile][i/(WORD_W/bits)];
      if ((bits == 16 ? 32'(word[(i%4)*16+:16]) : word[(i%2)*32+:32]) != 0) begin
        $error("%s: padding entry %0d not zero", name, i);
        errors++;
        return;
      end
    end
  endfunction

  // writer level from a coordinate stream of the given fibers, values alongside
  task automatic case_writer(input string name, input fb_write_mode_e mode, input bit wide,
                             input int unsigned out_lines, input int unsigned drain_gap);
    int unsigned seg[$];
    int unsigned crd[$];
    int unsigned val[$];
    int unsigned bits;
    fb_token_t crd_stream[$];
    fb_token_t val_stream[$];
    longint unsigned start;
    bits = wide ? 32 : 16;
    seg  = {0};
    for (int g = 0; g < 4; g++) begin
      int unsigned fibers;
      fibers = $urandom_range(4, 0);
      for (int f = 0; f < fibers; f++) begin
        int unsigned len;
        int unsigned c;
        len = ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(9, 1);
        c   = $urandom_range(5, 0);
        for (int i = 0; i < len; i++) begin
          int unsigned v;
          v = wide ? $urandom() : $urandom_range(32'hFFFF, 0);
          crd.push_back(c);
          crd_stream.push_back(tok(CTL_DATA, c));
          if ($urandom_range(9, 0) == 0) begin
            val_stream.push_back(tok(CTL_EMPTY));
            v = 0;
          end else begin
            val_stream.push_back(tok(CTL_DATA, v));
          end
          val.push_back(v);
          c = c + 1 + $urandom_range(100, 0);
        end
        seg.push_back(crd.size());
        crd_stream.push_back(tok(CTL_S0));
        val_stream.push_back(tok(CTL_S0));
      end
      crd_stream.push_back(tok(CTL_S1));
      val_stream.push_back(tok(CTL_S1));
    end
    crd_stream.push_back(tok(CTL_DONE));
    val_stream.push_back(tok(CTL_DONE));

    for (int a = 0; a < 3; a++) begin
      region_cfg[a][a+1] <= '{
          kind: REGION_OUTPUT,
          base: LINE_ADDR_W'(16 * a + 3),
          size: LINE_SIZE_W'(out_lines)
      };
      drain_region[a] = a + 1;
    end
    drain_left[0] = mode == WRITE_DENSE ? 0 : (seg.size() * 32 + WORD_W - 1) / WORD_W;
    drain_left[1] = mode == WRITE_DENSE ? 0 : (crd.size() * 32 + WORD_W - 1) / WORD_W;
    drain_left[2] = mode == WRITE_CRD ? 0 : (val.size() * bits + WORD_W - 1) / WORD_W;
    drain_gap_max = drain_gap;
    if (mode != WRITE_DENSE) begin
      wr_in_q[0] = crd_stream;
    end
    if (mode != WRITE_CRD) begin
      wr_in_q[1] = val_stream;
    end
    @(posedge clk);
    wr_cfg <= '{
        enable: 1'b1,
        mode: mode,
        val_wide: wide,
        seg: at(0, 1),
        crd: at(1, 2),
        val: at(2, 3),
        seg_cap: 1000,
        crd_cap: 1000,
        val_cap: 1000,
        mask: 1'b0,
        dim: 0
    };
    start = cycle;
    while ((!wr_done || drain_left[0] + drain_left[1] + drain_left[2] != 0)
           && cycle - start < CASE_CYCLES && !wr_err.valid) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    if (!wr_done || wr_err.valid) begin
      $error("%s: done %0b, error %0b code %0d", name, wr_done, wr_err.valid, wr_err.code);
      errors++;
    end
    for (int a = 0; a < 3; a++) begin
      if (!wr_count[a].final_count) begin
        $error("%s: array %0d count not final", name, a);
        errors++;
      end
    end
    if (mode != WRITE_DENSE) begin
      check_array({name, " seg"}, 0, 32, seg, wr_count[ARRAY_SEG].elements);
      check_array({name, " crd"}, 1, 32, crd, wr_count[ARRAY_CRD].elements);
    end
    if (mode != WRITE_CRD) begin
      check_array({name, " val"}, 2, bits, val, wr_count[ARRAY_VAL].elements);
      if (int'(wr_count[ARRAY_VAL].elem_bytes) != bits / 8) begin
        $error("%s: val elem_bytes %0d", name, wr_count[ARRAY_VAL].elem_bytes);
        errors++;
      end
    end
    $display("case %s: %0d coordinates, %0d fibers, %0d cycles", name, crd.size(), seg.size() - 1,
             cycle - start);
  endtask

  task automatic case_writer_err(input string name, input fb_token_t crd_stream[$],
                                 input fb_token_t val_stream[$], input int unsigned crd_cap,
                                 input fb_stream_err_e code);
    longint unsigned start;
    for (int a = 0; a < 3; a++) begin
      region_cfg[a][a+1] <= '{
          kind: REGION_OUTPUT,
          base: LINE_ADDR_W'(16 * a + 3),
          size: LINE_SIZE_W'(8)
      };
    end
    wr_in_q[0] = crd_stream;
    wr_in_q[1] = val_stream;
    @(posedge clk);
    wr_cfg <= '{
        enable: 1'b1,
        mode: WRITE_CRD_VAL,
        val_wide: 1'b0,
        seg: at(0, 1),
        crd: at(1, 2),
        val: at(2, 3),
        seg_cap: 1000,
        crd_cap: crd_cap,
        val_cap: 1000,
        mask: 1'b0,
        dim: 0
    };
    start = cycle;
    while (!wr_err.valid && cycle - start < 2000) begin
      @(posedge clk);
    end
    if (!wr_err.valid || wr_err.code != code) begin
      $error("%s: error %0d (valid %0b), expected %0d", name, wr_err.code, wr_err.valid, code);
      errors++;
    end
    if (wr_done) begin
      $error("%s: done after an error", name);
      errors++;
    end
    $display("case %s: stream error %0d", name, wr_err.code);
  endtask

  // One-line regions whose drain is held until the writer stalls on the coordinate region, which
  // fills first. The writer must stop at exactly the four words it holds, and every held word must
  // drain unchanged once the drain is released.
  task automatic case_writer_held_drain();
    int unsigned lengths[3] = '{16, 12, 12};
    int unsigned seg[$];
    int unsigned crd[$];
    int unsigned val[$];
    int unsigned crd_held;
    int unsigned val_held;
    longint unsigned start;
    seg = {0};
    foreach (lengths[f]) begin
      for (int i = 0; i < lengths[f]; i++) begin
        crd.push_back(3 * i + f);
        val.push_back(16'hA000 + 16'h100 * f + i);
        wr_in_q[0].push_back(tok(CTL_DATA, crd[$]));
        wr_in_q[1].push_back(tok(CTL_DATA, val[$]));
      end
      seg.push_back(crd.size());
      wr_in_q[0].push_back(tok(CTL_S0));
      wr_in_q[1].push_back(tok(CTL_S0));
    end
    for (int i = 0; i < 2; i++) begin
      wr_in_q[i].push_back(tok(CTL_S1));
      wr_in_q[i].push_back(tok(CTL_DONE));
    end

    for (int a = 0; a < 3; a++) begin
      region_cfg[a][a+1] <= '{
          kind: REGION_OUTPUT,
          base: LINE_ADDR_W'(16 * a + 3),
          size: LINE_SIZE_W'(1)
      };
      drain_region[a] = a + 1;
      drain_left[a] = 0;
    end
    drain_gap_max = 0;
    @(posedge clk);
    wr_cfg <= '{
        enable: 1'b1,
        mode: WRITE_CRD_VAL,
        val_wide: 1'b0,
        seg: at(0, 1),
        crd: at(1, 2),
        val: at(2, 3),
        seg_cap: 1000,
        crd_cap: 1000,
        val_cap: 1000,
        mask: 1'b0,
        dim: 0
    };

    // drain held
    start = cycle;
    repeat (300) @(posedge clk);
    crd_held = wr_count[ARRAY_CRD].elements;
    val_held = wr_count[ARRAY_VAL].elements;
    if (wr_done || wr_err.valid || crd_held != 8 || val_held > 16) begin
      $error("writer_held_drain: %0d coordinates and %0d values appended, done %0b, error %0b",
             crd_held, val_held, wr_done, wr_err.valid);
      errors++;
    end

    // drain released
    drain_left[0] = (seg.size() * 32 + WORD_W - 1) / WORD_W;
    drain_left[1] = (crd.size() * 32 + WORD_W - 1) / WORD_W;
    drain_left[2] = (val.size() * 16 + WORD_W - 1) / WORD_W;
    while ((!wr_done || drain_left[0] + drain_left[1] + drain_left[2] != 0)
           && cycle - start < CASE_CYCLES && !wr_err.valid) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    if (!wr_done || wr_err.valid) begin
      $error("writer_held_drain: done %0b, error %0b code %0d", wr_done, wr_err.valid, wr_err.code);
      errors++;
    end
    check_array("writer_held_drain seg", 0, 32, seg, wr_count[ARRAY_SEG].elements);
    check_array("writer_held_drain crd", 1, 32, crd, wr_count[ARRAY_CRD].elements);
    check_array("writer_held_drain val", 2, 16, val, wr_count[ARRAY_VAL].elements);
    $display("case writer_held_drain: %0d coordinates and %0d values held, %0d cycles", crd_held,
             val_held, cycle - start);
  endtask

  // bitvector writer: expected arrays from the coordinate stream, a mask word is entries 2w, 2w + 1
  function automatic void mask_model(input int unsigned dim, input fb_token_t crd_stream[$],
                                     output int unsigned seg[$], output int unsigned mask[$],
                                     output int unsigned val[$]);
    int unsigned words;
    logic [WORD_W-1:0] fiber[];
    int unsigned count;
    words = (dim + BV_WORD_BITS - 1) / BV_WORD_BITS;
    fiber = new[words];
    foreach (fiber[w]) fiber[w] = '0;
    seg = {0};
    mask = {};
    val = {};
    count = 0;
    foreach (crd_stream[k]) begin
      if (crd_stream[k].ctl == CTL_DATA) begin
        fiber[crd_stream[k].data/BV_WORD_BITS][crd_stream[k].data%BV_WORD_BITS] = 1'b1;
        val.push_back(mask_value(crd_stream[k].data));
        count++;
      end else if (crd_stream[k].ctl == CTL_S0) begin
        foreach (fiber[w]) begin
          mask.push_back(fiber[w][31:0]);
          mask.push_back(fiber[w][63:32]);
          fiber[w] = '0;
        end
        seg.push_back(count);
      end
    end
  endfunction

  function automatic int unsigned mask_value(int unsigned c);
    return (c * 7 + 3) & 32'hFFFF;
  endfunction

  // the value stream follows the coordinates token for token
  function automatic void mask_values(input fb_token_t crd_stream[$], output fb_token_t vals[$]);
    vals = {};
    foreach (crd_stream[k]) begin
      vals.push_back(crd_stream[k].ctl == CTL_DATA
                     ? tok(CTL_DATA, mask_value(crd_stream[k].data)) : crd_stream[k]);
    end
  endfunction

  // fibers of random coordinates below dim, closed by S0, in groups closed by S1
  function automatic void mask_fibers(input int unsigned dim, input int unsigned fibers,
                                      input int unsigned max_step, output fb_token_t stream[$]);
    stream = {};
    for (int f = 0; f < fibers; f++) begin
      longint unsigned c;
      c = $urandom_range(max_step, 0);
      while (c < dim && $urandom_range(7, 0) != 0) begin
        stream.push_back(tok(CTL_DATA, 32'(c)));
        c = c + 1 + $urandom_range(max_step, 0);
      end
      stream.push_back(tok(CTL_S0));
      if (f % 3 == 2) stream.push_back(tok(CTL_S1));
    end
    stream.push_back(tok(CTL_DONE));
  endfunction

  function automatic fb_writer_cfg_t mask_config(input fb_write_mode_e mode, input int unsigned dim,
                                                 input int unsigned crd_cap);
    fb_writer_cfg_t cfg;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.mode = mode;
    cfg.mask = 1'b1;
    cfg.seg = at(0, 1);
    cfg.crd = at(1, 2);
    cfg.val = at(2, 3);
    cfg.seg_cap = 100000;
    cfg.crd_cap = crd_cap;
    cfg.val_cap = 100000;
    cfg.dim = dim;
    return cfg;
  endfunction

  task automatic place_mask_regions(input int unsigned lines);
    for (int a = 0; a < 3; a++) begin
      region_cfg[a][a+1] <= '{
          kind: REGION_OUTPUT,
          base: LINE_ADDR_W'(16 * a + 3),
          size: LINE_SIZE_W'(lines)
      };
      drain_region[a] = a + 1;
    end
  endtask

  task automatic case_writer_mask(input string name, input fb_write_mode_e mode,
                                  input int unsigned dim, input fb_token_t crd_stream[$]);
    int unsigned seg[$];
    int unsigned mask[$];
    int unsigned val[$];
    fb_token_t val_stream[$];
    longint unsigned start;
    int unsigned grants;
    mask_model(dim, crd_stream, seg, mask, val);
    mask_values(crd_stream, val_stream);
    place_mask_regions(16);
    drain_left[0] = (seg.size() + 1) / 2;
    drain_left[1] = mask.size() / 2;
    drain_left[2] = mode == WRITE_CRD ? 0 : (val.size() + 3) / 4;
    drain_gap_max = 1;
    wr_in_q[0] = crd_stream;
    if (mode == WRITE_CRD_VAL) begin
      wr_in_q[1] = val_stream;
    end
    @(posedge clk);
    wr_cfg <= mask_config(mode, dim, 1000000);
    start = cycle;
    grants = 0;
    // the count of the cycle after a grant covers the granted word
    while ((!wr_done || drain_left[0] + drain_left[1] + drain_left[2] != 0)
           && cycle - start < CASE_CYCLES && !wr_err.valid) begin
      @(posedge clk);
      if (wr_count[ARRAY_CRD].elements != 2 * grants) begin
        $error("%s: mask count %0d after %0d words appended", name, wr_count[ARRAY_CRD].elements,
               grants);
        errors++;
      end
      if (wr_gnt[1]) grants++;
    end
    repeat (8) @(posedge clk);
    if (!wr_done || wr_err.valid) begin
      $error("%s: done %0b, error %0b code %0d", name, wr_done, wr_err.valid, wr_err.code);
      errors++;
    end
    check_array({name, " seg"}, 0, 32, seg, wr_count[ARRAY_SEG].elements);
    check_array({name, " mask"}, 1, 32, mask, wr_count[ARRAY_CRD].elements);
    if (mode == WRITE_CRD_VAL) begin
      check_array({name, " val"}, 2, 16, val, wr_count[ARRAY_VAL].elements);
    end
    $display("case %s: DIM %0d, %0d coordinates, %0d fibers, %0d mask entries, %0d cycles", name,
             dim, val.size(), seg.size() - 1, mask.size(), cycle - start);
  endtask

  task automatic case_writer_mask_err(input string name, input int unsigned dim,
                                      input fb_token_t crd_stream[$], input int unsigned crd_cap,
                                      input fb_stream_err_e code);
    longint unsigned start;
    place_mask_regions(16);
    wr_in_q[0] = crd_stream;
    @(posedge clk);
    wr_cfg <= mask_config(WRITE_CRD, dim, crd_cap);
    start = cycle;
    while (!wr_err.valid && !wr_done && cycle - start < 5000) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (!wr_err.valid || wr_err.code != code) begin
      $error("%s: error %0d (valid %0b), expected %0d", name, wr_err.code, wr_err.valid, code);
      errors++;
    end
    if (wr_done) begin
      $error("%s: done after an error", name);
      errors++;
    end
    $display("case %s: stream error %0d", name, wr_err.code);
  endtask

  // rates with no other client on the mask tile: coordinates in one word, then zero words of a
  // fiber of DIM 65,536 whose only coordinate is its last, before and while the region drains
  task automatic measure_writer_mask(output real crd_rate, output real burst_rate,
                                     output real drain_rate);
    fb_token_t stream[$];
    longint unsigned first;
    longint unsigned last;
    int unsigned pops;
    int unsigned words;
    longint unsigned word_cycle[$];
    in_gap_pct = 0;
    stream = {};
    for (int c = 0; c < 4096; c++) stream.push_back(tok(CTL_DATA, c));
    stream.push_back(tok(CTL_S0));
    stream.push_back(tok(CTL_DONE));
    place_mask_regions(64);
    drain_left[0] = 1;
    drain_left[1] = 64;
    drain_gap_max = 0;
    wr_in_q[0] = stream;
    @(posedge clk);
    wr_cfg <= mask_config(WRITE_CRD, 4096, 1000000);
    pops = 0;
    first = 0;
    last = 0;
    while (!wr_done && !wr_err.valid) begin
      @(posedge clk);
      if (u_writer.head_pop[0] && u_writer.head[0].ctl == CTL_DATA) begin
        if (pops == 0) first = cycle;
        last = cycle;
        pops++;
      end
    end
    crd_rate = real'(pops) / real'(last - first + 1);
    do_flush();

    stream = {tok(CTL_DATA, BV_DIM_MAX - 1), tok(CTL_S0), tok(CTL_DONE)};
    place_mask_regions(16);
    drain_left[0] = 1;
    drain_left[1] = 0;
    drain_gap_max = 0;
    wr_in_q[0] = stream;
    @(posedge clk);
    wr_cfg <= mask_config(WRITE_CRD, BV_DIM_MAX, 1000000);
    word_cycle = {};
    while (!wr_done && !wr_err.valid && cycle < WATCHDOG_CYCLES - 1000) begin
      @(posedge clk);
      if (u_writer.append[ARRAY_CRD]) word_cycle.push_back(cycle);
      // the write stream drains once it counts a burst of 32 words
      if (word_cycle.size() == 32 && drain_left[1] == 0) begin
        drain_left[1] = BV_DIM_MAX / BV_WORD_BITS;
      end
    end
    while (drain_left[1] != 0 && cycle < WATCHDOG_CYCLES - 1000) @(posedge clk);
    repeat (20) @(posedge clk);
    words = word_cycle.size();
    if (words != BV_DIM_MAX / BV_WORD_BITS || drain_words[1].size() != words
        || drain_words[1][words-1] != {1'b1, 63'b0} || wr_err.valid) begin
      $error("writer_mask_rate: %0d words appended, %0d drained, error %0b", words,
             drain_words[1].size(), wr_err.valid);
      errors++;
      burst_rate = 0.0;
      drain_rate = 0.0;
    end else begin
      burst_rate = 31.0 / real'(word_cycle[31] - word_cycle[0]);
      drain_rate = 256.0 / real'(word_cycle[767] - word_cycle[511]);
    end
    in_gap_pct = 30;
    do_flush();
  endtask

  // a scanner input without stops: one reference scans, two are SERR_STOP with no done out
  task automatic case_scan_scalar();
    fb_scanner_cfg_t cfg;
    make_level(0, 10, 8, 1, 1'b0);
    cfg = scan_config(SCAN_CMP_VALUE, ROOT_OFF, 1'b0, at(0, 0), at(0, 1), at(0, 2), 0);
    place_scalar_level();
    run_scan(0, "scalar_ref", cfg, {tok(CTL_DATA, 3), tok(CTL_DONE)});
    do_flush();
    place_scalar_level();
    run_scan_err(0, "scalar_two_refs", cfg, {tok(CTL_DATA, 3), tok(CTL_EMPTY), tok(CTL_DONE)},
                 SERR_STOP);
    check_no_done("scalar_two_refs", 0);
    do_flush();
    cfg = scan_config(SCAN_LOOKUP, ROOT_OFF, 1'b0, at(0, 0), at(0, 1), at(0, 2), 0);
    cfg.out0_en = 1'b0;
    place_scalar_level();
    run_scan(0, "scalar_lookup", cfg, {tok(CTL_DATA, 5), tok(CTL_DONE)});
    do_flush();
    place_scalar_level();
    run_scan_err(0, "scalar_two_lookups", cfg, {tok(CTL_DATA, 5), tok(CTL_DATA, 6), tok(CTL_DONE)},
                 SERR_STOP);
    check_no_done("scalar_two_lookups", 0);
    do_flush();
    cfg = scan_config(SCAN_COMPRESSED, ROOT_PER_TOKEN, 1'b0, at(0, 0), at(0, 1), at(0, 2), 0);
    place_scalar_level();
    run_scan(0, "scalar_root_per_token", cfg, {tok(CTL_DATA, 9), tok(CTL_DONE)});
    do_flush();
    place_scalar_level();
    run_scan_err(0, "scalar_root_two_tokens", cfg, {tok(CTL_EMPTY), tok(CTL_DATA, 9), tok(CTL_DONE)
                 }, SERR_STOP);
    check_no_done("scalar_root_two_tokens", 0);
    do_flush();
  endtask

  // a flush clears the regions, so the level is placed again before each case
  task automatic place_scalar_level();
    place(0, 0, 0, seg_a[0], 32);
    place(0, 1, 10, crd_a[0], 32);
    place(0, 2, 40, val_a[0], 16);
  endtask

  task automatic check_no_done(input string name, input int s);
    repeat (30) @(posedge clk);
    for (int o = 0; o < 2; o++) begin
      foreach (scan_got[s][o][i]) begin
        if (scan_got[s][o][i].ctl == CTL_DONE) begin
          $error("%s: output %0d passed a done after its stream error", name, o);
          errors++;
        end
      end
    end
  endtask

  // a writer level without stops: one element is written, two are SERR_STOP and no done
  task automatic case_writer_scalar(input string name, input fb_write_mode_e mode,
                                    input fb_token_t crd_stream[$], input fb_token_t val_stream[$],
                                    input bit expect_error);
    longint unsigned start;
    int unsigned elements;
    for (int a = 0; a < 3; a++) begin
      region_cfg[a][a+1] <= '{
          kind: REGION_OUTPUT,
          base: LINE_ADDR_W'(16 * a + 3),
          size: LINE_SIZE_W'(8)
      };
    end
    wr_in_q[0] = crd_stream;
    wr_in_q[1] = val_stream;
    @(posedge clk);
    wr_cfg <= '{
        enable: 1'b1,
        mode: mode,
        val_wide: 1'b1,
        seg: at(0, 1),
        crd: at(1, 2),
        val: at(2, 3),
        seg_cap: 1000,
        crd_cap: 1000,
        val_cap: 1000,
        mask: 1'b0,
        dim: 0
    };
    start = cycle;
    while (!wr_err.valid && !wr_done && cycle - start < 2000) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (expect_error) begin
      if (!wr_err.valid || wr_err.code != SERR_STOP) begin
        $error("%s: error %0d (valid %0b), expected %0d", name, wr_err.code, wr_err.valid,
               SERR_STOP);
        errors++;
      end
      if (wr_done) begin
        $error("%s: done after an error", name);
        errors++;
      end
    end else begin
      if (!wr_done || wr_err.valid) begin
        $error("%s: done %0b, error %0b code %0d", name, wr_done, wr_err.valid, wr_err.code);
        errors++;
      end
      elements = (mode == WRITE_DENSE) ? wr_count[ARRAY_VAL].elements
          : wr_count[ARRAY_CRD].elements;
      if (elements != 1 || (mode != WRITE_DENSE && wr_count[ARRAY_SEG].elements != 1)) begin
        $error("%s: %0d elements and %0d segment entries, expected 1 and 1", name, elements,
               wr_count[ARRAY_SEG].elements);
        errors++;
      end
    end
    $display("case %s: done %0b, stream error %0b code %0d", name, wr_done, wr_err.valid,
             wr_err.code);
  endtask

  // an enabled writer in a mode it does not support reports SERR_TYPE and writes nothing
  task automatic case_writer_bad_mode();
    longint unsigned start;
    wr_in_q[0] = {tok(CTL_DATA, 1), tok(CTL_S0), tok(CTL_DONE)};
    wr_in_q[1] = {tok(CTL_DATA, 1), tok(CTL_S0), tok(CTL_DONE)};
    @(posedge clk);
    wr_cfg <= '{
        enable: 1'b1,
        mode: fb_write_mode_e'(2'd3),
        val_wide: 1'b0,
        seg: at(0, 1),
        crd: at(1, 2),
        val: at(2, 3),
        seg_cap: 1000,
        crd_cap: 1000,
        val_cap: 1000,
        mask: 1'b0,
        dim: 0
    };
    start = cycle;
    while (!wr_err.valid && cycle - start < 200) begin
      @(posedge clk);
    end
    if (!wr_err.valid || wr_err.code != SERR_TYPE) begin
      $error("writer_bad_mode: error %0d (valid %0b), expected %0d", wr_err.code, wr_err.valid,
             SERR_TYPE);
      errors++;
    end
    if (wr_done) begin
      $error("writer_bad_mode: done after an error");
      errors++;
    end
    $display("case writer_bad_mode: stream error %0d", wr_err.code);
  endtask

  // bitvector level of the given shapes: 0 random with empty fibers, 1 two set bits in every
  // word, 2 one set bit or none in every word with one in the last, 3 all ones
  function automatic void make_bv_level(input int s, input int unsigned dim,
                                        input int unsigned fibers, input int unsigned shape,
                                        input bit wide);
    int unsigned words;
    int unsigned total;
    words = (dim + WORD_W - 1) / WORD_W;
    seg_a[s] = {0};
    mask_a[s] = {};
    val_a[s] = {};
    total = 0;
    for (int f = 0; f < fibers; f++) begin
      int unsigned density;
      density = $urandom_range(3, 0);
      for (int w = 0; w < words; w++) begin
        logic [WORD_W-1:0] word;
        int unsigned valid_bits;
        valid_bits = (w == words - 1) ? dim - w * WORD_W : WORD_W;
        word = '0;
        unique case (shape)
          0: begin
            for (int i = 0; i < valid_bits; i++) begin
              if (density != 0 && $urandom_range(dim > 128 ? 31 : 7, 0) < density) begin
                word[i] = 1'b1;
              end
            end
          end
          1: begin
            word[$urandom_range(valid_bits / 2 - 1, 0)] = 1'b1;
            word[$urandom_range(valid_bits - 1, valid_bits / 2)] = 1'b1;
          end
          2: begin
            if (w == words - 1 || $urandom_range(1, 0) == 0) begin
              word[$urandom_range(valid_bits - 1, 0)] = 1'b1;
            end
          end
          default: begin
            for (int i = 0; i < valid_bits; i++) begin
              word[i] = 1'b1;
            end
          end
        endcase
        total += $countones(word);
        mask_a[s].push_back(word);
      end
      seg_a[s].push_back(total);
    end
    for (int i = 0; i < total; i++) begin
      val_a[s].push_back(wide ? $urandom() : $urandom_range(32'hFFFF, 0));
    end
  endfunction

  // the first count mask words, two entries each, in a region of just their lines
  function automatic void place_mask(input int s, input int unsigned tile,
                                     input int unsigned region, input int unsigned base,
                                     input int unsigned count);
    int unsigned entries[$];
    entries = {};
    for (int w = 0; w < count; w++) begin
      entries.push_back(mask_a[s][w][31:0]);
      entries.push_back(mask_a[s][w][63:32]);
    end
    place(tile, region, base, entries, 32);
  endfunction

  // one bitvector level: segments in tile 1, mask in tile 0, values in tile 2
  task automatic case_bv(input string name, input fb_scan_mode_e mode, input int unsigned dim,
                         input fb_token_t refs[$], input fb_root_mode_e root = ROOT_OFF);
    place(1, 0, 0, seg_a[0], 32);
    place_mask(0, 0, 1, 100, mask_a[0].size());
    place(2, 2, 300, val_a[0], 16);
    run_scan(0, name, scan_config(mode, root, 1'b0, at(1, 0), at(0, 1), at(2, 2), dim), refs);
  endtask

  task automatic case_bv_err(input string name, input int unsigned dim, input fb_token_t refs[$],
                             input int unsigned mask_words);
    place(1, 0, 0, seg_a[0], 32);
    place_mask(0, 0, 1, 100, mask_words);
    run_scan_err(0, name, scan_config(SCAN_BITVECTOR, ROOT_OFF, 1'b0, at(1, 0), at(0, 1), at(2, 2),
                                      dim), refs, SERR_REGION);
  endtask

  // a level of fibers with the given single coordinates, -1 for an empty fiber
  function automatic void make_bv_fibers(input int s, input int unsigned dim, input int crds[]);
    int unsigned words;
    words = (dim + WORD_W - 1) / WORD_W;
    seg_a[s] = {0};
    mask_a[s] = {};
    val_a[s] = {};
    foreach (crds[f]) begin
      for (int w = 0; w < words; w++) begin
        mask_a[s].push_back('0);
      end
      if (crds[f] >= 0) begin
        mask_a[s][f*words+crds[f]/WORD_W][crds[f]%WORD_W] = 1'b1;
        val_a[s].push_back($urandom_range(32'hFFFF, 0));
      end
      seg_a[s].push_back(val_a[s].size());
    end
  endfunction

  function automatic void all_refs(input int unsigned fibers, output fb_token_t refs[$]);
    refs = {};
    for (int f = 0; f < fibers; f++) begin
      refs.push_back(tok(CTL_DATA, f));
    end
    refs.push_back(tok(CTL_S0));
    refs.push_back(tok(CTL_DONE));
  endfunction

  // bitvector rates: segments in tile 1, mask in tile 0 with a second reader on it, values in
  // tile 2; gives coordinates and mask words a cycle, alone or beside the reader
  task automatic measure_bv(input string name, input fb_scan_mode_e mode, input int unsigned dim,
                            input int unsigned fibers, input int unsigned shape, input bit reader,
                            output real crd_rate, output real word_rate,
                            output longint unsigned cycles);
    fb_token_t refs[$];
    fb_token_t exp0[$];
    fb_token_t exp1[$];
    fb_scanner_cfg_t cfg;
    longint unsigned start;
    longint unsigned stop;
    int unsigned coordinates;
    make_bv_level(0, dim, fibers, shape, 1'b0);
    place(1, 0, 0, seg_a[0], 32);
    place_mask(0, 0, 1, 0, mask_a[0].size());
    place(2, 2, 0, val_a[0], 16);
    while (fill_q[0].size() != 0 || fill_q[1].size() != 0 || fill_q[2].size() != 0) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    all_refs(fibers, refs);
    reader_region[0] = 1;
    reader_words[0] = 64;
    reader_on[0] = reader;
    reader_grants[0] = 0;
    repeat (4) @(posedge clk);
    cfg = scan_config(mode, ROOT_OFF, 1'b0, at(1, 0), at(0, 1), at(2, 2), dim);
    model(0, cfg, refs, exp0, exp1);
    coordinates = exp0.size() - fibers - 2;
    in_gap_pct = 0;
    ready_pct = 100;
    scan_in_q[0] = refs;
    scan_cfg[0] <= cfg;
    start = cycle;
    // the last fiber's S0 ends the count
    while (scan_got[0][0].size() < exp0.size() - 2 && cycle - start < CASE_CYCLES) begin
      @(posedge clk);
    end
    stop = cycle;
    reader_on[0] = 1'b0;
    repeat (20) @(posedge clk);
    compare({name, " out0"}, scan_got[0][0], exp0);
    compare({name, " out1"}, scan_got[0][1], exp1);
    if (scan_err[0].valid) begin
      $error("%s: unexpected stream error %0d", name, scan_err[0].code);
      errors++;
    end
    cycles = stop - start;
    crd_rate = real'(coordinates) / real'(cycles);
    word_rate = real'(mask_a[0].size()) / real'(cycles);
    $display("case %s: %0d coordinates, %0d mask words in %0d cycles, reader granted %0d times",
             name, coordinates, mask_a[0].size(), cycles, reader_grants[0]);
    in_gap_pct = 30;
    ready_pct  = 70;
  endtask

  // rate with a second reader on the coordinate tile; values, when scanned, sit in tile 2
  task automatic measure(input string name, input bit random_refs, input int unsigned seg_tile,
                         output real rate, input int unsigned len = 16,
                         input int unsigned fibers = 128,
                         input fb_scan_mode_e mode = SCAN_COMPRESSED);
    fb_token_t refs[$];
    longint unsigned start;
    longint unsigned stop;
    int unsigned coordinates;
    fb_token_t exp0[$];
    fb_token_t exp1[$];
    fb_scanner_cfg_t cfg;
    make_level(0, fibers, len, len, 1'b0);
    place(seg_tile, 0, 0, seg_a[0], 32);
    place(0, 1, 200, crd_a[0], 32);
    if (mode == SCAN_CMP_VALUE) begin
      place(2, 2, 0, val_a[0], 16);
    end
    // wait for the fill before the clock starts
    while (fill_q[0].size() != 0 || fill_q[seg_tile].size() != 0 || fill_q[2].size() != 0) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    for (int f = 0; f < fibers; f++) begin
      refs.push_back(tok(CTL_DATA, random_refs ? $urandom_range(fibers - 1, 0) : f));
    end
    refs.push_back(tok(CTL_S0));
    refs.push_back(tok(CTL_DONE));
    reader_region[0] = 1;
    reader_words[0] = 64;
    reader_on[0] = 1'b1;
    reader_grants[0] = 0;
    repeat (4) @(posedge clk);
    cfg = scan_config(mode, ROOT_OFF, 1'b0, at(seg_tile, 0), at(0, 1), at(2, 2), 0);
    model(0, cfg, refs, exp0, exp1);
    coordinates = exp0.size() - fibers - 2;
    in_gap_pct = 0;
    ready_pct = 100;
    scan_in_q[0] = refs;
    scan_cfg[0] <= cfg;
    start = cycle;
    while (scan_got[0][0].size() < exp0.size() && cycle - start < CASE_CYCLES) begin
      @(posedge clk);
    end
    stop = cycle;
    reader_on[0] = 1'b0;
    repeat (10) @(posedge clk);
    compare({name, " out0"}, scan_got[0][0], exp0);
    compare({name, " out1"}, scan_got[0][1], exp1);
    rate = real'(coordinates) / real'(stop - start);
    $display("case %s: %0d coordinates in %0d cycles, reader granted %0d times", name, coordinates,
             stop - start, reader_grants[0]);
    in_gap_pct = 30;
    ready_pct  = 70;
  endtask

  // flush while a scan, its fill and a second reader are running
  task automatic abrupt_flush();
    @(posedge clk);
    flush <= 1'b1;
    for (int s = 0; s < SCANNERS; s++) begin
      scan_in_q[s] = {};
    end
    for (int t = 0; t < NUM_TILES; t++) begin
      reader_on[t] = 1'b0;
      fill_q[t] = {};
    end
    @(posedge clk);
    flush <= 1'b0;
    for (int s = 0; s < SCANNERS; s++) begin
      scan_cfg[s] <= '0;
    end
    for (int t = 0; t < NUM_TILES; t++) begin
      region_cfg[t] <= '0;
    end
    repeat (20) @(posedge clk);
    for (int s = 0; s < SCANNERS; s++) begin
      scan_got[s][0] = {};
      scan_got[s][1] = {};
    end
  endtask

  // one access of the merge client, with the response cycle checked
  task automatic merge_access(input fb_tile_op_e op, input int unsigned offset,
                              input logic [WORD_W-1:0] wdata, output logic [WORD_W-1:0] rdata,
                              output logic err);
    longint unsigned granted;
    tb_req[3][CLIENT_MERGE] <= '{
        valid: 1'b1,
        op: op,
        region: 7,
        offset: TILE_ADDR_W'(offset),
        wdata: wdata,
        job: '0
    };
    do begin
      @(posedge clk);
    end while (!(tb_req[3][CLIENT_MERGE].valid && tile_gnt[3][CLIENT_MERGE]));
    granted = cycle - 1;
    tb_req[3][CLIENT_MERGE].valid <= 1'b0;
    rdata = '0;
    err   = 1'b0;
    if (op == TILE_READ) begin
      do begin
        @(posedge clk);
      end while (!tile_rsp[3][CLIENT_MERGE].valid && cycle - granted < 20);
      rdata = tile_rsp[3][CLIENT_MERGE].rdata;
      err   = tile_rsp[3][CLIENT_MERGE].err;
      if (cycle - 1 - granted != 3) begin
        $error("spill: response %0d cycles after the grant, expected 3", cycle - 1 - granted);
        errors++;
      end
    end
  endtask

  // A flush with fill words queued in the tile: none of them is written after it, no credit
  // comes back for them, and the four credits serve the next words at once.
  task automatic case_port_flush_fill();
    localparam int unsigned TILE = 1;
    int unsigned queued;
    int unsigned credits;
    fill_gap_max = 0;
    region_cfg[TILE][1] <= '{kind: REGION_INPUT, base: 10'd0, size: 11'd4};
    region_cfg[TILE][2] <= '{kind: REGION_SPILL, base: 10'd8, size: 11'd1};
    // a reader of a SPILL region is always eligible, so the fill gets every second grant
    reader_region[TILE] = 2;
    reader_words[TILE] = 4;
    reader_on[TILE] = 1'b1;
    @(posedge clk);
    for (int i = 0; i < 12; i++) begin
      fill_q[TILE].push_back('{region: 1, word: 64'(i) | 64'hF111_0000_0000_0000, job: job});
    end
    queued = 0;
    while (queued < 2) begin
      @(posedge clk);
      queued = gen_tile[TILE].u_tile.u_fill_queue.count_q;
    end
    flush <= 1'b1;
    fill_q[TILE] = {};
    reader_on[TILE] = 1'b0;
    @(posedge clk);
    flush <= 1'b0;
    credits = 0;
    repeat (12) begin
      @(posedge clk);
      if (fill_credit[TILE]) credits++;
    end
    if (credits != 0 || gen_tile[TILE].u_tile.head_q[1] != '0) begin
      $error("port_flush_fill: %0d words queued at the flush, %0d credits and %0d words after it",
             queued, credits, gen_tile[TILE].u_tile.head_q[1]);
      errors++;
    end
    for (int i = 0; i < 8; i++) begin
      fill_q[TILE].push_back('{region: 1, word: 64'(i), job: job});
    end
    repeat (20) @(posedge clk);
    if (gen_tile[TILE].u_tile.head_q[1] != 8) begin
      $error("port_flush_fill: %0d of 8 words filled after the flush",
             gen_tile[TILE].u_tile.head_q[1]);
      errors++;
    end
    $display("case port_flush_fill: %0d words queued at the flush", queued);
    fill_gap_max = 4;
  endtask

  // A flush with pops queued in the tile and answers in flight: no answer arrives after the
  // flush cycle, the queued pops take none of the next words, and the next pops get them.
  task automatic case_port_flush_drain();
    localparam int unsigned TILE = 3;
    logic [WORD_W-1:0] rdata;
    logic err;
    int unsigned queued;
    int unsigned late;
    region_cfg[TILE][7] <= '{kind: REGION_OUTPUT, base: 10'd100, size: 11'd4};
    drain_gap_max = 0;
    drain_region[TILE] = 7;
    drain_words[TILE] = {};
    @(posedge clk);
    // two words answer, the rest of the pops wait on the empty region
    merge_access(TILE_APPEND, 0, 64'hA0, rdata, err);
    merge_access(TILE_APPEND, 0, 64'hA1, rdata, err);
    drain_left[TILE] = 6;
    queued = 0;
    while (queued < TILE_PORT_DEPTH) begin
      @(posedge clk);
      queued = gen_tile[TILE].u_tile.u_drain_queue.count_q;
    end
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    drain_left[TILE] = 0;
    late = 0;
    merge_access(TILE_APPEND, 0, 64'hB0, rdata, err);
    merge_access(TILE_APPEND, 0, 64'hB1, rdata, err);
    repeat (12) begin
      @(posedge clk);
      if (drain_rsp[TILE].valid || drain_credit[TILE]) late++;
    end
    if (late != 0 || drain_words[TILE].size() != 2 || gen_tile[TILE].u_tile.used_q[7] != 2) begin
      $error("port_flush_drain: %0d answers or credits after the flush, %0d words drained, %0d held",
             late, drain_words[TILE].size(), gen_tile[TILE].u_tile.used_q[7]);
      errors++;
    end
    drain_words[TILE] = {};
    drain_left[TILE] = 2;
    repeat (20) @(posedge clk);
    if (drain_words[TILE].size() != 2 || drain_words[TILE][0] != 64'hB0
        || drain_words[TILE][1] != 64'hB1) begin
      $error("port_flush_drain: the next pops drained %0d words", drain_words[TILE].size());
      errors++;
    end
    $display("case port_flush_drain: %0d pops queued at the flush", queued);
  endtask

  // spill region: write then read back, past the end an error
  task automatic case_spill();
    logic [WORD_W-1:0] rdata;
    logic err;
    region_cfg[3][7] = '{kind: REGION_SPILL, base: 900, size: 2};
    for (int i = 0; i < 10; i++) begin
      merge_access(TILE_WRITE, i, {32'(i), 32'hC0DE_0000 + 32'(i)}, rdata, err);
    end
    for (int i = 9; i >= 0; i--) begin
      merge_access(TILE_READ, i, '0, rdata, err);
      if (i < 8 && (err || rdata != {32'(i), 32'hC0DE_0000 + 32'(i)})) begin
        $error("spill: word %0d read %h err %0b", i, rdata, err);
        errors++;
      end
      if (i >= 8 && !err) begin
        $error("spill: read past the region without error");
        errors++;
      end
    end
    $display("case spill: done");
  endtask

  // GATHER rows: val_a holds row k at k x dim, each row packed into whole lines
  function automatic void gather_rows(input int s, input int unsigned region,
                                      input int unsigned dim, input int unsigned rows,
                                      input bit wide, output fill_item_t items[$]);
    val_a[s] = {};
    items = {};
    for (int k = 0; k < rows; k++) begin
      int unsigned entries[$];
      logic [WORD_W-1:0] words[$];
      entries = {};
      for (int i = 0; i < dim; i++) begin
        entries.push_back(wide ? $urandom() : $urandom_range(32'hFFFF, 0));
      end
      val_a[s] = {val_a[s], entries};
      pack(entries, wide ? 32 : 16, words);
      foreach (words[w]) begin
        items.push_back('{region: region, word: words[w], job: job});
      end
    end
  endfunction

  // names built with if, because a ternary of string literals pads the shorter one in Verilator
  function automatic string width_name(input bit wide);
    if (wide) begin
      return "wide";
    end
    return "narrow";
  endfunction

  function automatic int unsigned data_refs(input fb_token_t refs[$]);
    int unsigned count;
    count = 0;
    foreach (refs[k]) begin
      if (refs[k].ctl == CTL_DATA) begin
        count++;
      end
    end
    return count;
  endfunction

  // refs with back-to-back rows and an empty ref ahead of the random groups
  function automatic void gather_refs(input int unsigned groups, output fb_token_t refs[$]);
    make_refs(1 << 20, groups, refs);
    refs.push_front(tok(CTL_S0));
    refs.push_front(tok(CTL_DATA, 5));
    refs.push_front(tok(CTL_EMPTY));
    refs.push_front(tok(CTL_DATA, 32'hFFFF_FFFF));
    refs.push_front(tok(CTL_DATA, 0));
  endfunction

  function automatic void gather_region(input int unsigned tile, input int unsigned region,
                                        input int unsigned base, input int unsigned lines);
    region_cfg[tile][region] = '{
        kind: REGION_GATHER,
        base: LINE_ADDR_W'(base),
        size: LINE_SIZE_W'(lines)
    };
  endfunction

  // one GATHER scanner, its rows appended by the fill client as the region makes room
  task automatic case_gather(
      input string name, input int s, input int unsigned tile, input int unsigned region,
      input int unsigned base, input int unsigned lines, input int unsigned dim, input bit wide,
      input int unsigned groups, input int unsigned stale = 0, input bit out0 = 1'b1);
    fb_token_t refs[$];
    fill_item_t items[$];
    fb_scanner_cfg_t cfg;
    int unsigned rows;
    gather_refs(groups, refs);
    rows = data_refs(refs);
    gather_region(tile, region, base, lines);
    gather_rows(s, region, dim, rows, wide, items);
    // appends of another job are dropped
    for (int i = 0; i < stale; i++) begin
      fill_q[tile].push_back('{region: region, word: 64'hDEAD_BEEF_0BAD_F00D, job: job - 1'b1});
    end
    fill_q[tile] = {fill_q[tile], items};
    free_count[tile][region] = 0;
    cfg = scan_config(SCAN_GATHER, ROOT_OFF, wide, at(0, 0), at(0, 0), at(tile, region), dim);
    cfg.out0_en = out0;
    run_scan(s, name, cfg, refs);
    // the last pop waits for the padding words of its row
    for (int i = 0; i < 1000 && free_count[tile][region] < rows; i++) begin
      @(posedge clk);
    end
    if (free_count[tile][region] != rows) begin
      $error("%s: %0d rows freed, expected %0d", name, free_count[tile][region], rows);
      errors++;
    end
  endtask

  // two GATHER scanners on one tile, rows interleaved in the fill, a second reader beside them
  task automatic case_gather_pair();
    fb_token_t refs[SCANNERS][$];
    fill_item_t items[SCANNERS][$];
    int unsigned dims[SCANNERS];
    int unsigned rows[SCANNERS];
    int unsigned row_words[SCANNERS];
    int unsigned next[SCANNERS];
    dims = '{24, 40};
    place(1, 0, 0, '{1, 2, 3, 4, 5, 6, 7, 8}, 32);
    reader_region[1] = 0;
    reader_words[1] = 4;
    reader_on[1] = 1'b1;
    gather_region(1, 2, 10, 7);
    gather_region(1, 5, 300, 9);
    for (int s = 0; s < SCANNERS; s++) begin
      gather_refs(5, refs[s]);
      rows[s] = data_refs(refs[s]);
      row_words[s] = lines_of(dims[s], s == 0 ? 16 : 32) * LINE_WORDS;
      next[s] = 0;
    end
    gather_rows(0, 2, dims[0], rows[0], 1'b0, items[0]);
    gather_rows(1, 5, dims[1], rows[1], 1'b1, items[1]);
    while (next[0] < items[0].size() || next[1] < items[1].size()) begin
      for (int s = 0; s < SCANNERS; s++) begin
        for (int w = 0; w < row_words[s] && next[s] < items[s].size(); w++) begin
          fill_q[1].push_back(items[s][next[s]]);
          next[s]++;
        end
      end
    end
    free_count[1][2] = 0;
    free_count[1][5] = 0;
    fork
      run_scan(0, "gather_pair_narrow", scan_config(
               SCAN_GATHER, ROOT_OFF, 1'b0, at(0, 0), at(0, 0), at(1, 2), dims[0]), refs[0]);
      run_scan(1, "gather_pair_wide", scan_config(
               SCAN_GATHER, ROOT_OFF, 1'b1, at(0, 0), at(0, 0), at(1, 5), dims[1]), refs[1]);
    join
    reader_on[1] = 1'b0;
    for (
        int i = 0; i < 1000 && (free_count[1][2] < rows[0] || free_count[1][5] < rows[1]); i++
    ) begin
      @(posedge clk);
    end
    if (free_count[1][2] != rows[0] || free_count[1][5] != rows[1]) begin
      $error("gather_pair: rows freed %0d and %0d, expected %0d and %0d", free_count[1][2],
             free_count[1][5], rows[0], rows[1]);
      errors++;
    end
  endtask

  // long rows already in the region, alone on the tile or beside a streaming second reader
  task automatic measure_gather(input string name, input bit wide, input bit reader,
                                output real rate, output int unsigned bubbles);
    fb_token_t refs[$];
    fill_item_t items[$];
    fb_token_t exp0[$];
    fb_token_t exp1[$];
    fb_scanner_cfg_t cfg;
    int unsigned dim;
    int unsigned rows;
    int unsigned tokens;
    longint unsigned first;
    longint unsigned last;
    dim  = 512;
    rows = 6;
    place(0, 1, 0, '{1, 2, 3, 4, 5, 6, 7, 8}, 32);
    gather_region(0, 3, 8, rows * lines_of(dim, wide ? 32 : 16));
    gather_rows(0, 3, dim, rows, wide, items);
    fill_q[0] = {fill_q[0], items};
    while (fill_q[0].size() != 0) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    for (int k = 0; k < rows; k++) begin
      refs.push_back(tok(CTL_DATA, k));
    end
    refs.push_back(tok(CTL_S0));
    refs.push_back(tok(CTL_DONE));
    reader_region[0] = 1;
    reader_words[0] = 4;
    reader_on[0] = reader;
    reader_grants[0] = 0;
    repeat (4) @(posedge clk);
    cfg = scan_config(SCAN_GATHER, ROOT_OFF, wide, at(0, 0), at(0, 0), at(0, 3), dim);
    model(0, cfg, refs, exp0, exp1);
    // values and the S0 of every row
    tokens = rows * (dim + 1);
    in_gap_pct = 0;
    ready_pct = 100;
    scan_in_q[0] = refs;
    scan_cfg[0] <= cfg;
    first = cycle;
    while (scan_got[0][1].size() == 0 && cycle - first < CASE_CYCLES) begin
      @(posedge clk);
    end
    first = cycle;
    while (scan_got[0][1].size() < tokens && cycle - first < CASE_CYCLES) begin
      @(posedge clk);
    end
    last = cycle;
    while (scan_got[0][1].size() < exp1.size() && cycle - first < CASE_CYCLES) begin
      @(posedge clk);
    end
    reader_on[0] = 1'b0;
    repeat (10) @(posedge clk);
    compare({name, " out0"}, scan_got[0][0], exp0);
    compare({name, " out1"}, scan_got[0][1], exp1);
    rate = real'(rows * dim) / real'(last - first + 1);
    bubbles = int'(last - first + 1) - tokens;
    $display(
        "case %s: %0d values in rows of %0d, %0d tokens in %0d cycles, reader granted %0d times",
        name, rows * dim, dim, tokens, last - first + 1, reader_grants[0]);
    in_gap_pct = 30;
    ready_pct  = 70;
  endtask

  initial begin
    fb_token_t refs[$];
    fb_token_t none[$];
    fb_scanner_cfg_t cfg;
    real rate_a;
    real rate_b;
    int unsigned rate_lengths[] = '{16, 17, 31, 64, 1000};

    for (int s = 0; s < SCANNERS; s++) begin
      scan_cfg[s] = '0;
    end
    wr_cfg = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      region_cfg[t] = '0;
      reader_region[t] = 0;
      reader_words[t] = 1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case_writer_mask_first();

    // compressed levels, arrays spread over tiles or sharing one
    case_compressed("compressed_one_tile", SCAN_COMPRESSED, 1'b0, 0, 0, 0);
    do_flush();
    case_compressed("compressed_split", SCAN_COMPRESSED, 1'b0, 1, 2, 3);
    do_flush();
    case_compressed("cmp_value_narrow", SCAN_CMP_VALUE, 1'b0, 1, 2, 3);
    do_flush();
    case_compressed("cmp_value_wide_one_tile", SCAN_CMP_VALUE, 1'b1, 2, 2, 2);
    do_flush();
    fill_gap_max = 12;
    case_compressed("cmp_value_slow_fill", SCAN_CMP_VALUE, 1'b0, 0, 1, 1);
    fill_gap_max = 4;
    do_flush();

    // dense levels
    case_dense("dense", SCAN_DENSE, 1'b0, 5, 40);
    do_flush();
    // one long fiber exercises every partial product of ref x dim
    refs = {tok(CTL_DATA, 32'h0001_0003), tok(CTL_S0), tok(CTL_DONE)};
    ready_pct = 100;
    run_scan(0, "dense_wrap", scan_config(
             SCAN_DENSE, ROOT_OFF, 1'b0, at(0, 0), at(0, 1), at(0, 2), 32'h0001_0001), refs);
    ready_pct = 70;
    do_flush();
    make_refs(4, 3, refs);
    run_scan(0, "dense_dim0", scan_config(
             SCAN_DENSE, ROOT_OFF, 1'b0, at(0, 0), at(0, 1), at(0, 2), 0), refs);
    do_flush();
    refs = {tok(CTL_DATA, 32'h8000_0001), tok(CTL_DATA, 32'hFFFF_FFFF), tok(CTL_S0), tok(CTL_DONE)};
    run_scan(0, "dense_large_ref", scan_config(
             SCAN_DENSE, ROOT_OFF, 1'b0, at(0, 0), at(0, 1), at(0, 2), 7), refs);
    do_flush();
    case_dense("dense_val_narrow", SCAN_DENSE_VAL, 1'b0, 7, 30);
    do_flush();
    case_dense("dense_val_wide", SCAN_DENSE_VAL, 1'b1, 3, 50);
    do_flush();

    // lookup
    for (bit w = 0;; w = 1) begin
      val_a[0] = {};
      for (int i = 0; i < 90; i++) begin
        val_a[0].push_back(w ? $urandom() : $urandom_range(32'hFFFF, 0));
      end
      place(1, 4, 33, val_a[0], w ? 32 : 16);
      make_refs(90, 6, refs);
      run_scan(0, w ? "lookup_wide" : "lookup_narrow", scan_config(
               SCAN_LOOKUP, ROOT_OFF, w, at(0, 0), at(0, 1), at(1, 4), 0), refs);
      do_flush();
      if (w) begin
        break;
      end
    end

    // root modes
    seg_a[0] = {0, 11};
    crd_a[0] = {};
    for (int i = 0; i < 11; i++) begin
      crd_a[0].push_back(i * 3 + 1);
    end
    crd_a[0][10] = 32'hFFFF_FFFF;
    place(0, 3, 50, seg_a[0], 32);
    place(2, 6, 60, crd_a[0], 32);
    run_scan(0, "root_once", scan_config(
             SCAN_COMPRESSED, ROOT_ONCE, 1'b0, at(0, 3), at(2, 6), at(0, 0), 0), none);
    do_flush();
    place(0, 3, 50, seg_a[0], 32);
    place(2, 6, 60, crd_a[0], 32);
    refs = {
      tok(CTL_DATA, 7),
      tok(CTL_EMPTY),
      tok(CTL_S0),
      tok(CTL_DATA, 99),
      tok(CTL_S0),
      tok(CTL_S1),
      tok(CTL_DONE)
    };
    run_scan(0, "root_per_token", scan_config(
             SCAN_COMPRESSED, ROOT_PER_TOKEN, 1'b0, at(0, 3), at(2, 6), at(0, 0), 0), refs);
    do_flush();
    run_scan(0, "root_once_dense", scan_config(
             SCAN_DENSE, ROOT_ONCE, 1'b0, at(0, 3), at(2, 6), at(0, 0), 9), none);
    do_flush();
    val_a[0] = {32'h1234};
    place(3, 0, 0, val_a[0], 16);
    run_scan(0, "root_once_lookup", scan_config(
             SCAN_LOOKUP, ROOT_ONCE, 1'b0, at(0, 0), at(0, 0), at(3, 0), 0), none);
    do_flush();

    // output enables: out1 off, then out0 off
    make_level(0, 10, 8, 0, 1'b0);
    place(0, 0, 0, seg_a[0], 32);
    place(1, 1, 0, crd_a[0], 32);
    make_refs(10, 4, refs);
    cfg = scan_config(SCAN_COMPRESSED, ROOT_OFF, 1'b0, at(0, 0), at(1, 1), at(0, 0), 0);
    cfg.out1_en = 1'b0;
    run_scan(0, "out1_off", cfg, refs);
    do_flush();
    place(0, 0, 0, seg_a[0], 32);
    place(1, 1, 0, crd_a[0], 32);
    cfg.out1_en = 1'b1;
    cfg.out0_en = 1'b0;
    run_scan(0, "out0_off", cfg, refs);
    do_flush();

    // two scanners at once, coordinates of both in tile 0
    fork
      begin
        fb_token_t r0[$];
        make_level(0, 30, 20, 0, 1'b0);
        place(1, 0, 0, seg_a[0], 32);
        place(0, 1, 0, crd_a[0], 32);
        make_refs(30, 6, r0);
        run_scan(0, "pair_first", scan_config(
                 SCAN_COMPRESSED, ROOT_OFF, 1'b0, at(1, 0), at(0, 1), at(0, 0), 0), r0);
      end
      begin
        fb_token_t r1[$];
        make_level(1, 30, 20, 0, 1'b1);
        place(2, 0, 0, seg_a[1], 32);
        place(0, 2, 300, crd_a[1], 32);
        place(3, 0, 0, val_a[1], 32);
        make_refs(30, 6, r1);
        run_scan(1, "pair_second", scan_config(
                 SCAN_CMP_VALUE, ROOT_OFF, 1'b1, at(2, 0), at(0, 2), at(3, 0), 0), r1);
      end
    join
    do_flush();

    // stream errors
    make_level(0, 10, 8, 0, 1'b0);
    place(0, 0, 0, seg_a[0], 32);
    place(0, 1, 10, crd_a[0], 32);
    cfg = scan_config(SCAN_COMPRESSED, ROOT_OFF, 1'b0, at(0, 0), at(0, 1), at(0, 2), 0);
    run_scan_err(0, "ref_past_region", cfg, {tok(CTL_DATA, 2), tok(CTL_DATA, 40)}, SERR_REGION);
    do_flush();
    run_scan_err(0, "ref_max", cfg, {tok(CTL_DATA, 32'hFFFF_FFFF)}, SERR_REGION);
    do_flush();
    run_scan_err(0, "stop_too_deep", cfg, {tok(CTL_S3)}, SERR_STOP);
    do_flush();
    run_scan_err(0, "reserved", cfg, {tok(CTL_RSVD)}, SERR_RESERVED);
    do_flush();
    val_a[0] = {1, 2, 3, 4};
    place(0, 2, 20, val_a[0], 16);
    cfg = scan_config(SCAN_DENSE_VAL, ROOT_OFF, 1'b0, at(0, 0), at(0, 1), at(0, 2), 4);
    run_scan_err(0, "dense_val_past_region", cfg, {tok(CTL_DATA, 0), tok(CTL_DATA, 5)},
                 SERR_REGION);
    do_flush();

    // bitvector levels, random fibers with empty refs at several widths
    begin
      int unsigned dims[7] = '{1, 63, 64, 65, 200, 512, 4096};
      foreach (dims[d]) begin
        for (int m = 0; m < 2; m++) begin
          fb_scan_mode_e mode;
          int unsigned fibers;
          mode = m ? SCAN_BV_VALUE : SCAN_BITVECTOR;
          fibers = (dims[d] > 1024) ? 6 : ((dims[d] > 256) ? 12 : 24);
          make_bv_level(0, dims[d], fibers, 0, 1'b0);
          make_refs(fibers, 6, refs);
          refs.push_front(tok(CTL_S0));
          refs.push_front(tok(CTL_DATA, fibers - 1));
          refs.push_front(tok(CTL_EMPTY));
          if (m) begin
            case_bv($sformatf("bv_value_dim%0d", dims[d]), mode, dims[d], refs);
          end else begin
            case_bv($sformatf("bitvector_dim%0d", dims[d]), mode, dims[d], refs);
          end
          do_flush();
        end
      end
    end
    make_bv_level(0, 65536, 2, 2, 1'b0);
    refs = {tok(CTL_DATA, 1), tok(CTL_DATA, 0), tok(CTL_EMPTY), tok(CTL_S0), tok(CTL_DATA, 1),
            tok(CTL_S0), tok(CTL_S1), tok(CTL_DONE)};
    case_bv("bitvector_dim65536", SCAN_BV_VALUE, 65536, refs);
    do_flush();
    make_bv_fibers(0, 65536, '{-1, 65535, 0});
    refs = {tok(CTL_DATA, 1), tok(CTL_DATA, 0), tok(CTL_DATA, 2), tok(CTL_S0), tok(CTL_DONE)};
    case_bv("bitvector_dim65536_single", SCAN_BITVECTOR, 65536, refs);
    do_flush();
    // only bit 63 of the last word, an empty fiber beside it, the mask ending at the region's end
    make_bv_fibers(0, 256, '{255, -1, 63, 255});
    all_refs(4, refs);
    refs.push_front(tok(CTL_EMPTY));
    case_bv("bitvector_last_bit", SCAN_BITVECTOR, 256, refs);
    do_flush();
    make_bv_fibers(0, 64, '{63, -1, 0, 63});
    all_refs(4, refs);
    case_bv("bitvector_dim64_last_bit", SCAN_BV_VALUE, 64, refs);
    do_flush();
    make_bv_level(0, 4096, 1, 3, 1'b0);
    all_refs(1, refs);
    case_bv("bitvector_all_ones", SCAN_BV_VALUE, 4096, refs);
    do_flush();
    make_bv_level(0, 65, 8, 3, 1'b0);
    all_refs(8, refs);
    case_bv("bitvector_all_ones_dim65", SCAN_BITVECTOR, 65, refs);
    do_flush();
    // the same fiber twice in a row, where one word holds each fiber
    make_bv_level(0, 50, 4, 0, 1'b0);
    refs = {tok(CTL_DATA, 2), tok(CTL_DATA, 2), tok(CTL_DATA, 3), tok(CTL_DATA, 3), tok(CTL_S0),
            tok(CTL_DONE)};
    seg_a[0][3] = seg_a[0][2] + 1;
    mask_a[0][2] = 64'h0000_0001_0000_8000;
    for (int f = 3; f < 5; f++) begin
      seg_a[0][f] = seg_a[0][f-1] + $countones(mask_a[0][f-1]);
    end
    while (val_a[0].size() < seg_a[0][4]) begin
      val_a[0].push_back($urandom_range(32'hFFFF, 0));
    end
    case_bv("bitvector_repeat_one_word", SCAN_BV_VALUE, 50, refs);
    do_flush();
    // more set bits than the pair gives: the lowest n, then the next fiber
    make_bv_level(0, 640, 6, 3, 1'b0);
    for (int f = 1; f <= 6; f++) begin
      seg_a[0][f] = seg_a[0][f-1] + (f == 6 ? 200 : 3 * f);
    end
    all_refs(6, refs);
    case_bv("bitvector_more_bits", SCAN_BITVECTOR, 640, refs);
    do_flush();
    // a later fiber whose words lie partly past the region, its bits inside
    make_bv_fibers(0, 1024, '{100, 5, 7});
    all_refs(3, refs);
    place(1, 0, 0, seg_a[0], 32);
    place_mask(0, 0, 1, 100, 36);
    run_scan(0, "bitvector_region_edge", scan_config(
             SCAN_BITVECTOR, ROOT_OFF, 1'b0, at(1, 0), at(0, 1), at(2, 2), 1024), refs);
    do_flush();
    // a fiber that runs off the tile, its one bit in the tile's last lines
    make_bv_fibers(0, 64000, '{-1, -1, -1, -1, 5});
    fill_gap_max = 0;
    place(1, 0, 0, seg_a[0], 32);
    place_mask(0, 0, 1, 0, 4096);
    run_scan(0, "bitvector_tile_edge", scan_config(
             SCAN_BITVECTOR, ROOT_OFF, 1'b0, at(1, 0), at(0, 1), at(2, 2), 64000), {
             tok(CTL_DATA, 4), tok(CTL_S0), tok(CTL_DONE)});
    fill_gap_max = 4;
    do_flush();
    // root modes
    make_bv_level(0, 300, 2, 2, 1'b0);
    case_bv("bitvector_root_once", SCAN_BITVECTOR, 300, none, ROOT_ONCE);
    do_flush();
    refs = {tok(CTL_DATA, 7), tok(CTL_EMPTY), tok(CTL_S0), tok(CTL_DATA, 99), tok(CTL_S0),
            tok(CTL_S1), tok(CTL_DONE)};
    case_bv("bitvector_root_per_token", SCAN_BV_VALUE, 300, refs, ROOT_PER_TOKEN);
    do_flush();

    // bitvector errors
    make_bv_fibers(0, 200, '{10, 150, 20});
    seg_a[0][2] = seg_a[0][2] + 1;
    seg_a[0][3] = seg_a[0][3] + 1;
    case_bv_err("bitvector_fewer_bits", 200, {tok(CTL_DATA, 0), tok(CTL_DATA, 1),
                tok(CTL_DATA, 2)}, mask_a[0].size());
    do_flush();
    make_bv_fibers(0, 70, '{3, 69});
    mask_a[0][3][6] = 1'b1;
    seg_a[0][2] = seg_a[0][2] + 1;
    case_bv_err("bitvector_bit_past_dim", 70, {tok(CTL_DATA, 0), tok(CTL_DATA, 1)},
                mask_a[0].size());
    do_flush();
    make_bv_fibers(0, 1024, '{100, 5, 900});
    case_bv_err("bitvector_word_past_region", 1024, {tok(CTL_DATA, 0), tok(CTL_DATA, 1),
                tok(CTL_DATA, 2)}, 36);
    do_flush();
    make_bv_fibers(0, 64, '{1});
    case_bv_err("bitvector_ref_past_tile", 64, {tok(CTL_DATA, 0), tok(CTL_DATA, 5000)}, 4);
    do_flush();
    make_bv_fibers(0, 65536, '{1, 2, 3, 4, 5});
    case_bv_err("bitvector_mask_past_tile", 65536, {tok(CTL_DATA, 4)}, 4);
    do_flush();

    // flush in mid-fiber, then a compressed fiber at once
    make_bv_level(0, 4096, 1, 3, 1'b0);
    all_refs(1, refs);
    fork
      case_bv("bitvector_flush_victim", SCAN_BITVECTOR, 4096, refs);
    join_none
    while (scan_got[0][0].size() < 300) begin
      @(posedge clk);
    end
    disable fork;
    abrupt_flush();
    case_compressed("compressed_after_bv_flush", SCAN_CMP_VALUE, 1'b0, 1, 0, 2);
    do_flush();

    // writer
    case_writer("writer_crd_val_full_regions", WRITE_CRD_VAL, 1'b0, 1, 6);
    do_flush();
    case_writer("writer_crd", WRITE_CRD, 1'b0, 2, 1);
    do_flush();
    case_writer("writer_crd_val_wide", WRITE_CRD_VAL, 1'b1, 64, 0);
    do_flush();
    case_writer("writer_dense_narrow", WRITE_DENSE, 1'b0, 1, 3);
    do_flush();
    case_writer_held_drain();
    do_flush();
    case_writer_err("writer_overflow", {
                    tok(CTL_DATA, 1), tok(CTL_DATA, 2), tok(CTL_DATA, 3), tok(CTL_S0), tok(CTL_DONE)
                    }, {
                    tok(CTL_DATA, 1), tok(CTL_DATA, 2), tok(CTL_DATA, 3), tok(CTL_S0), tok(CTL_DONE)
                    }, 2, SERR_OVERFLOW);
    do_flush();
    case_writer_err("writer_stop_mismatch", {tok(CTL_DATA, 1), tok(CTL_S0), tok(CTL_DONE)}, {
                    tok(CTL_DATA, 1), tok(CTL_S1), tok(CTL_DONE)}, 100, SERR_STOP);
    do_flush();
    case_writer_err("writer_order", {tok(CTL_DATA, 5), tok(CTL_DATA, 5), tok(CTL_S0)}, {
                    tok(CTL_DATA, 1), tok(CTL_DATA, 2), tok(CTL_S0)}, 100, SERR_ORDER);
    do_flush();

    // unsupported writer mode
    case_writer_bad_mode();
    do_flush();

    // bitvector writer
    case_writer_mask("writer_mask_dim1", WRITE_CRD, 1, {
                     tok(CTL_DATA, 0), tok(CTL_S0), tok(CTL_S0), tok(CTL_DATA, 0), tok(CTL_S0),
                     tok(CTL_S1), tok(CTL_DONE)});
    do_flush();
    case_writer_mask("writer_mask_dim64", WRITE_CRD, 64, {
                     tok(CTL_DATA, 0), tok(CTL_DATA, 5), tok(CTL_DATA, 63), tok(CTL_S0),
                     tok(CTL_DATA, 63), tok(CTL_S0), tok(CTL_S0), tok(CTL_DONE)});
    do_flush();
    case_writer_mask("writer_mask_dim65", WRITE_CRD, 65, {
                     tok(CTL_DATA, 64), tok(CTL_S0), tok(CTL_DATA, 0), tok(CTL_DATA, 64),
                     tok(CTL_S0), tok(CTL_S0), tok(CTL_DONE)});
    do_flush();
    case_writer_mask("writer_mask_dim70", WRITE_CRD, 70, {
                     tok(CTL_DATA, 3), tok(CTL_DATA, 64), tok(CTL_DATA, 69), tok(CTL_S0),
                     tok(CTL_S0), tok(CTL_DONE)});
    do_flush();
    case_writer_mask("writer_mask_dim65536", WRITE_CRD, BV_DIM_MAX, {
                     tok(CTL_DATA, 0), tok(CTL_DATA, 4095), tok(CTL_DATA, 65535), tok(CTL_S0),
                     tok(CTL_S0), tok(CTL_DONE)});
    do_flush();
    case_writer_mask("writer_mask_empty", WRITE_CRD, 300, {tok(CTL_S0), tok(CTL_DONE)});
    do_flush();
    case_writer_mask("writer_mask_last_bit", WRITE_CRD, 640, {
                     tok(CTL_DATA, 639), tok(CTL_S0), tok(CTL_DONE)});
    do_flush();
    case_writer_mask("writer_mask_skipped_words", WRITE_CRD, 1024, {
                     tok(CTL_DATA, 3), tok(CTL_DATA, 200), tok(CTL_DATA, 900), tok(CTL_S0),
                     tok(CTL_DATA, 64), tok(CTL_DATA, 65), tok(CTL_DATA, 1023), tok(CTL_S0),
                     tok(CTL_S1), tok(CTL_DONE)});
    do_flush();
    case_writer_mask("writer_mask_no_fibers", WRITE_CRD, 64, {tok(CTL_DONE)});
    do_flush();
    begin
      fb_token_t stream[$];
      mask_fibers(300, 12, 40, stream);
      case_writer_mask("writer_mask_crd_val", WRITE_CRD_VAL, 300, stream);
      do_flush();
      mask_fibers(2000, 9, 300, stream);
      case_writer_mask("writer_mask_crd_val_sparse", WRITE_CRD_VAL, 2000, stream);
      do_flush();
      mask_fibers(129, 10, 3, stream);
      case_writer_mask("writer_mask_crd_dense_fibers", WRITE_CRD, 129, stream);
      do_flush();
    end
    case_writer_mask_err("writer_mask_region", 100, {
                         tok(CTL_DATA, 5), tok(CTL_DATA, 100), tok(CTL_S0), tok(CTL_DONE)}, 1000,
                         SERR_REGION);
    do_flush();
    case_writer_mask_err("writer_mask_region_max", 65536, {
                         tok(CTL_DATA, 32'hFFFF_FFFF), tok(CTL_S0), tok(CTL_DONE)}, 1000,
                         SERR_REGION);
    do_flush();
    case_writer_mask_err("writer_mask_order", 100, {
                         tok(CTL_DATA, 70), tok(CTL_DATA, 70), tok(CTL_S0), tok(CTL_DONE)}, 1000,
                         SERR_ORDER);
    do_flush();
    case_writer_mask_err("writer_mask_order_word", 100, {
                         tok(CTL_DATA, 70), tok(CTL_DATA, 3), tok(CTL_S0), tok(CTL_DONE)}, 1000,
                         SERR_ORDER);
    do_flush();
    case_writer_mask_err("writer_mask_overflow", 128, {
                         tok(CTL_DATA, 1), tok(CTL_DATA, 70), tok(CTL_S0), tok(CTL_DATA, 5),
                         tok(CTL_S0), tok(CTL_DONE)}, 5, SERR_OVERFLOW);
    do_flush();
    case_writer_mask_err("writer_mask_overflow_odd_cap", 128, {
                         tok(CTL_DATA, 1), tok(CTL_S0), tok(CTL_DONE)}, 3, SERR_OVERFLOW);
    do_flush();
    case_writer_mask_err("writer_mask_done_in_fiber", 64, {tok(CTL_DATA, 4), tok(CTL_DONE)}, 1000,
                         SERR_STOP);
    do_flush();
    case_writer_mask_err("writer_mask_s1_in_fiber", 64, {
                         tok(CTL_DATA, 4), tok(CTL_S1), tok(CTL_DONE)}, 1000, SERR_STOP);
    do_flush();

    // levels without stops
    case_scan_scalar();
    case_writer_scalar("writer_scalar_crd", WRITE_CRD, {tok(CTL_DATA, 7), tok(CTL_DONE)}, {
                       tok(CTL_DONE)}, 1'b0);
    do_flush();
    case_writer_scalar("writer_scalar_two_crd", WRITE_CRD, {
                       tok(CTL_DATA, 7), tok(CTL_DATA, 9), tok(CTL_DONE)}, {tok(CTL_DONE)}, 1'b1);
    do_flush();
    case_writer_scalar("writer_scalar_crd_val", WRITE_CRD_VAL, {tok(CTL_DATA, 7), tok(CTL_DONE)}, {
                       tok(CTL_EMPTY), tok(CTL_DONE)}, 1'b0);
    do_flush();
    case_writer_scalar("writer_scalar_two_crd_val", WRITE_CRD_VAL, {
                       tok(CTL_DATA, 7), tok(CTL_DATA, 9), tok(CTL_DONE)}, {
                       tok(CTL_DATA, 1), tok(CTL_DATA, 2), tok(CTL_DONE)}, 1'b1);
    do_flush();
    case_writer_scalar("writer_scalar_two_crd_one_val", WRITE_CRD_VAL, {
                       tok(CTL_DATA, 7), tok(CTL_DATA, 9), tok(CTL_DONE)}, {
                       tok(CTL_DATA, 1), tok(CTL_DONE)}, 1'b1);
    do_flush();
    case_writer_scalar("writer_scalar_one_crd_two_val", WRITE_CRD_VAL, {
                       tok(CTL_DATA, 7), tok(CTL_DONE)}, {
                       tok(CTL_DATA, 1), tok(CTL_DATA, 2), tok(CTL_DONE)}, 1'b1);
    do_flush();
    case_writer_scalar("writer_scalar_dense", WRITE_DENSE, {tok(CTL_DONE)}, {
                       tok(CTL_DATA, 3), tok(CTL_DONE)}, 1'b0);
    do_flush();
    case_writer_scalar("writer_scalar_two_dense", WRITE_DENSE, {tok(CTL_DONE)}, {
                       tok(CTL_DATA, 3), tok(CTL_EMPTY), tok(CTL_DONE)}, 1'b1);
    do_flush();

    // flush in mid-scan, then a clean scan on the same tiles
    fill_gap_max = 10;
    fork
      case_compressed("abrupt_victim", SCAN_CMP_VALUE, 1'b0, 0, 0, 1);
    join_none
    repeat (150) @(posedge clk);
    reader_region[0] = 1;
    reader_words[0] = 4;
    reader_on[0] = 1'b1;
    repeat (50) @(posedge clk);
    disable fork;
    abrupt_flush();
    fill_gap_max = 4;
    case_compressed("after_abrupt_flush", SCAN_CMP_VALUE, 1'b0, 0, 0, 1);
    do_flush();
    make_refs(20, 4, refs);
    val_a[0] = {32'h55AA, 32'h1234};
    place(2, 3, 0, val_a[0], 16);
    run_scan(0, "lookup_per_token", scan_config(
             SCAN_LOOKUP, ROOT_PER_TOKEN, 1'b0, at(0, 0), at(0, 0), at(2, 3), 0), refs);
    do_flush();
    case_spill();
    do_flush();
    case_port_flush_fill();
    do_flush();
    case_port_flush_drain();
    do_flush();

    // gather rows of each width, in regions of one row or of rows that wrap mid-row, the fill
    // running ahead of the scanner or behind it
    begin
      int unsigned dims[6] = '{1, 15, 16, 17, 64, 512};
      foreach (dims[d]) begin
        for (int w = 0; w < 2; w++) begin
          int unsigned row_lines;
          int unsigned lines;
          string name;
          row_lines = lines_of(dims[d], w ? 32 : 16);
          unique case ((d + w) % 3)
            0: lines = row_lines;
            1: lines = 2 * row_lines + 1;
            default: lines = 3 * row_lines + row_lines / 2 + 1;
          endcase
          fill_gap_max = ((d + w) % 2 == 0) ? 0 : 12;
          name = $sformatf("gather_dim%0d_%s_%0d_lines", dims[d], width_name(w[0]), lines);
          case_gather(name, 0, 2, 4, 40, lines, dims[d], w[0], dims[d] > 64 ? 2 : 5);
          do_flush();
        end
      end
      fill_gap_max = 4;
    end
    ready_pct = 100;
    in_gap_pct = 0;
    fill_gap_max = 0;
    place(2, 0, 0, '{9, 8, 7, 6}, 32);
    reader_region[2] = 0;
    reader_words[2] = 4;
    reader_on[2] = 1'b1;
    case_gather("gather_back_to_back_reader_out0_off", 0, 2, 1, 100, 12, 48, 1'b1, 6, 0, 1'b0);
    reader_on[2] = 1'b0;
    ready_pct = 70;
    in_gap_pct = 30;
    fill_gap_max = 4;
    do_flush();
    case_gather_pair();
    do_flush();
    cfg = scan_config(SCAN_GATHER, ROOT_OFF, 1'b0, at(0, 0), at(0, 0), at(3, 6), 8);
    run_scan_err(0, "gather_stop_too_deep", cfg, {tok(CTL_EMPTY), tok(CTL_S2), tok(CTL_S3)},
                 SERR_STOP);
    do_flush();

    // flush in mid-row, then a new job on the same region with stale appends of the old one
    fill_gap_max = 2;
    fork
      case_gather("gather_flush_victim", 0, 3, 6, 500, 9, 64, 1'b0, 6);
    join_none
    while (scan_got[0][1].size() < 100) begin
      @(posedge clk);
    end
    disable fork;
    abrupt_flush();
    job = job + 1'b1;
    case_gather("gather_after_flush", 0, 3, 6, 500, 9, 64, 1'b0, 4, 3);
    job = job - 1'b1;
    fill_gap_max = 4;
    do_flush();

    // rates
    measure("rate_a", 1'b0, 0, rate_a);
    do_flush();
    measure("rate_b", 1'b1, 1, rate_b);
    do_flush();
    $display("MEASURE scanner_rate_a=%0.2f", rate_a);
    $display("MEASURE scanner_rate_b=%0.2f", rate_b);
    if (rate_a < 0.9 || rate_b < 0.9) begin
      $error("scanner rate below 0.9 coordinates a cycle");
      errors++;
    end

    // fiber lengths: segments beside the coordinates with consecutive refs, or in another tile
    // with random refs; coordinates alone or with 16-bit values
    foreach (rate_lengths[k]) begin
      for (int v = 0; v < 2; v++) begin
        for (int p = 0; p < 2; p++) begin
          string name;
          real rate;
          int unsigned len;
          int unsigned fibers;
          len = rate_lengths[k];
          fibers = (len >= 1000) ? 4 : 2048 / len;
          name = $sformatf("scanner_rate_%s_%s_%0d", v ? "val" : "crd", p ? "other" : "same", len);
          measure(name, p[0], p, rate, len, fibers, v ? SCAN_CMP_VALUE : SCAN_COMPRESSED);
          do_flush();
          $display("MEASURE %s=%0.3f", name, rate);
          if (rate < 0.9) begin
            $error("%s: %0.3f coordinates a cycle, below 0.9", name, rate);
            errors++;
          end
        end
      end
    end
    // a row of 512 takes 513 cycles with its S0, so one value a cycle is 0.998
    for (int r = 0; r < 2; r++) begin
      for (int w = 0; w < 2; w++) begin
        string name;
        real rate;
        int unsigned bubbles;
        name = $sformatf("gather_rate_%s", width_name(w[0]));
        if (r) begin
          name = {name, "_reader"};
        end
        measure_gather(name, w[0], r[0], rate, bubbles);
        do_flush();
        $display("MEASURE scanner_%s=%0.3f", name, rate);
        if (!r && bubbles != 0) begin
          $error("%s: %0d idle output cycles between rows that were present", name, bubbles);
          errors++;
        end
        if (r && rate < 0.9) begin
          $error("%s: below 0.9 values a cycle beside a second reader", name);
          errors++;
        end
      end
    end

    // bitvector rates
    begin
      real crd_rate;
      real word_rate;
      longint unsigned cycles;
      int unsigned dims[2] = '{512, 4096};
      foreach (dims[d]) begin
        for (int m = 0; m < 2; m++) begin
          string name;
          if (m) begin
            name = $sformatf("bv_value_rate_%0d", dims[d]);
          end else begin
            name = $sformatf("bv_rate_%0d", dims[d]);
          end
          measure_bv(name, m ? SCAN_BV_VALUE : SCAN_BITVECTOR, dims[d], 32768 / dims[d], 1,
                     1'b1, crd_rate, word_rate, cycles);
          do_flush();
          $display("MEASURE scanner_%s=%0.3f", name, crd_rate);
          if (crd_rate < 0.9) begin
            $error("%s: %0.3f coordinates a cycle, below 0.9", name, crd_rate);
            errors++;
          end
        end
      end
      measure_bv("bv_sparse_rate", SCAN_BITVECTOR, 4096, 16, 2, 1'b1, crd_rate, word_rate,
                 cycles);
      do_flush();
      $display("MEASURE scanner_bv_sparse_rate=%0.3f", word_rate);
      if (word_rate < 0.45) begin
        $error("bv_sparse_rate: %0.3f mask words a cycle, below 0.45", word_rate);
        errors++;
      end
      // 4,096 coordinates and the S0 from the start, with 1 % for the first reads
      measure_bv("bv_ones_rate", SCAN_BITVECTOR, 4096, 1, 3, 1'b0, crd_rate, word_rate, cycles);
      do_flush();
      $display("MEASURE scanner_bv_ones_rate=%0.3f", 4097.0 / real'(cycles));
      if (real'(cycles) > 4097.0 * 1.01) begin
        $error("bv_ones_rate: %0d cycles for 4,096 coordinates and the S0", cycles);
        errors++;
      end
    end

    // bitvector writer rates
    begin
      real crd_rate;
      real burst_rate;
      real drain_rate;
      measure_writer_mask(crd_rate, burst_rate, drain_rate);
      $display("MEASURE writer_bv_crd_rate=%0.3f", crd_rate);
      $display("MEASURE writer_bv_zero_rate=%0.3f", burst_rate);
      $display("MEASURE writer_bv_drain_rate=%0.3f", drain_rate);
      if (crd_rate < 0.95 || burst_rate < 0.95 || drain_rate < 0.475) begin
        $error("writer mask rates %0.3f %0.3f %0.3f below 0.95 of 1, 1 and 0.5", crd_rate,
               burst_rate, drain_rate);
        errors++;
      end
    end

    // one-line output regions drained far slower than the writer fills them
    case_writer("writer_slow_drain", WRITE_CRD_VAL, 1'b0, 1, 40);
    do_flush();
    case_bv_after_reset();
    case_writer_cap_at_start();

    if (errors != 0) begin
      $fatal(1, "FAIL tb_scanner: %0d errors", errors);
    end
    $display("PASS tb_scanner");
    $finish;
  end

  // A mask job as the writer's first job after reset meets input FIFO slots never written,
  // whose token kinds are unknown to a four-state simulator while the FIFO is empty.
  task automatic case_writer_mask_first();
    case_writer_mask("writer_mask_first_job", WRITE_CRD_VAL, 256, {
                     tok(CTL_DATA, 3), tok(CTL_DATA, 64), tok(CTL_DATA, 200), tok(CTL_S0),
                     tok(CTL_S0), tok(CTL_DATA, 255), tok(CTL_S0), tok(CTL_DONE)});
    do_flush();
  endtask

  // A bitvector fiber that ends before its word's last set bit leaves that word's other bits in
  // the mask register, which has no reset. The next job follows a reset with no flush, so only
  // the reset can drop them.
  task automatic case_bv_after_reset();
    fb_token_t refs[$];
    make_bv_level(0, 64, 1, 3, 1'b0);
    seg_a[0][1] = 3;
    all_refs(1, refs);
    case_bv("bitvector_before_reset", SCAN_BITVECTOR, 64, refs);
    do_flush();

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    make_bv_fibers(0, 64, '{40});
    all_refs(1, refs);
    case_bv("bitvector_first_after_reset", SCAN_BITVECTOR, 64, refs);
    do_flush();
  endtask

  // Capacities differ from job to job and apply from each job's first cycle. A zero segment
  // capacity stops the job before its first entry, and a coordinate capacity met exactly by the
  // previous job's count must not carry over.
  task automatic writer_cap_job(input string name, input int unsigned seg_cap,
                                input int unsigned crd_cap, input fb_token_t crd_stream[$],
                                input bit expect_overflow, input int unsigned max_cycles);
    longint unsigned start;
    for (int a = 0; a < 3; a++) begin
      region_cfg[a][a+1] <= '{
          kind: REGION_OUTPUT,
          base: LINE_ADDR_W'(16 * a + 3),
          size: LINE_SIZE_W'(8)
      };
    end
    wr_in_q[0] = crd_stream;
    wr_in_q[1] = crd_stream;
    @(posedge clk);
    wr_cfg <= '{
        enable: 1'b1,
        mode: WRITE_CRD_VAL,
        val_wide: 1'b0,
        seg: at(0, 1),
        crd: at(1, 2),
        val: at(2, 3),
        seg_cap: seg_cap,
        crd_cap: crd_cap,
        val_cap: 1000,
        mask: 1'b0,
        dim: 0
    };
    start = cycle;
    while (!wr_err.valid && !wr_done && cycle - start < 2000) begin
      @(posedge clk);
    end
    if (expect_overflow && !(wr_err.valid && wr_err.code == SERR_OVERFLOW)) begin
      $error("%s: error %0d (valid %0b), expected an overflow", name, wr_err.code, wr_err.valid);
      errors++;
    end
    if (expect_overflow && cycle - start > max_cycles) begin
      $error("%s: overflow after %0d cycles, expected at most %0d", name, cycle - start,
             max_cycles);
      errors++;
    end
    if (!expect_overflow && (wr_err.valid || !wr_done)) begin
      $error("%s: error %0d (valid %0b), done %0b, expected done", name, wr_err.code, wr_err.valid,
             wr_done);
      errors++;
    end
    $display("case %s: error %0d (valid %0b) after %0d cycles", name, wr_err.code, wr_err.valid,
             cycle - start);
    do_flush();
  endtask

  task automatic case_writer_cap_at_start();
    fb_token_t two[$];
    two = {tok(CTL_DATA, 1), tok(CTL_DATA, 2), tok(CTL_S0), tok(CTL_DONE)};
    writer_cap_job("writer_cap_two_fits", 1000, 2, two, 1'b0, 0);
    writer_cap_job("writer_seg_cap_zero", 0, 1000, two, 1'b1, 2);
    writer_cap_job("writer_cap_one_after_two", 1000, 1, two, 1'b1, 2000);
    writer_cap_job("writer_cap_two_after_one", 1000, 2, two, 1'b0, 0);
  endtask

endmodule

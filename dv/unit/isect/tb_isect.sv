`timescale 1ns / 1ps

module tb_isect;
  import fb_pkg::*;

  localparam int unsigned N_IN = 4;
  localparam int unsigned N_OUT = 3;
  localparam int unsigned STREAMS = 1500;
  localparam int unsigned STREAM_WATCHDOG = 20000;
  localparam int unsigned LATENCY_TARGET = 3;

  logic                      clk;
  logic                      rst_n;
  logic                      flush;
  fb_isect_cfg_t             cfg;
  logic          [ N_IN-1:0] in_valid;
  fb_token_t     [ N_IN-1:0] in_token;
  logic          [ N_IN-1:0] in_ready;
  logic          [N_OUT-1:0] out_valid;
  fb_token_t     [N_OUT-1:0] out_token;
  logic          [N_OUT-1:0] out_ready;
  fb_unit_err_t              err;

  fb_isect dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .cfg_i      (cfg),
      .in_valid_i (in_valid),
      .in_token_i (in_token),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_token_o(out_token),
      .out_ready_i(out_ready),
      .err_o      (err)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus and expected streams
  fb_token_t in_q            [ N_IN] [$];
  int        arrival         [ N_IN] [$];
  fb_token_t expect_q        [N_OUT] [$];
  int        decide_cycle    [    $];
  int        emit_cycle      [    $];

  int        cycle;
  int        errors;
  int        latency_max;
  int        latency_count;
  int        bubbles;
  int        port_bubbles;
  int        measured_cycles;
  int        tokens_out;
  int        dones_out;

  function automatic fb_token_t tok(fb_ctl_e ctl, logic [31:0] data);
    fb_token_t t;
    t.ctl  = ctl;
    t.data = data;
    return t;
  endfunction

  function automatic string show(fb_token_t t);
    case (t.ctl)
      CTL_DATA:  return $sformatf("%0h", t.data);
      CTL_EMPTY: return $sformatf("E(%0h)", t.data);
      CTL_DONE:  return "D";
      CTL_RSVD:  return "R";
      default:   return $sformatf("S%0d", t.ctl[1:0]);
    endcase
  endfunction

  // coordinates of one fiber, sorted and unique
  function automatic void draw_coords(int mode, ref logic [31:0] list[$]);
    logic [31:0] pick[$];
    int n;
    list.delete();
    case (mode)
      0: n = 0;
      1: begin
        n = $urandom_range(0, 12);
        for (int i = 0; i < n; i++) pick.push_back($urandom_range(0, 15));
      end
      2: begin
        n = $urandom_range(1, 6);
        for (int i = 0; i < n; i++) begin
          case ($urandom_range(
              0, 5
          ))
            0: pick.push_back(32'hFFFF_FFFF);
            1: pick.push_back(32'hFFFF_FFFE);
            2: pick.push_back(32'h0);
            3: pick.push_back(32'h8000_0000);
            4: pick.push_back(32'h7FFF_FFFF);
            default: pick.push_back($urandom());
          endcase
        end
      end
      default: begin
        n = $urandom_range(0, 8);
        for (int i = 0; i < n; i++) pick.push_back($urandom_range(0, 40));
      end
    endcase
    pick.sort();
    foreach (pick[i]) begin
      if (list.size() == 0 || list[$] != pick[i]) list.push_back(pick[i]);
    end
  endfunction

  function automatic fb_token_t draw_ref();
    if ($urandom_range(0, 9) == 0) return tok(CTL_EMPTY, $urandom());
    return tok(CTL_DATA, $urandom());
  endfunction

  function automatic void push_side(int side, fb_token_t crd, fb_token_t ref_token);
    in_q[2*side].push_back(crd);
    in_q[2*side+1].push_back(ref_token);
  endfunction

  // one level-0 fiber on both sides
  function automatic void gen_fiber(int empty_side);
    logic [31:0] a[$];
    logic [31:0] b[$];
    int mode;
    mode = $urandom_range(0, 5);
    draw_coords(mode, a);
    if ($urandom_range(0, 4) == 0) begin
      b = a;
    end else begin
      draw_coords(mode, b);
    end
    if (empty_side == 0) a.delete();
    if (empty_side == 1) b.delete();
    foreach (a[i]) push_side(0, tok(CTL_DATA, a[i]), draw_ref());
    foreach (b[i]) push_side(1, tok(CTL_DATA, b[i]), draw_ref());
    push_side(0, tok(CTL_S0, 0), tok(CTL_S0, 0));
    push_side(1, tok(CTL_S0, 0), tok(CTL_S0, 0));
  endfunction

  // a fiber of the given level: children of one level down, then its own stop
  function automatic void gen_tree(int level, int empty_side);
    int children;
    if (level == 0) begin
      gen_fiber(empty_side);
      return;
    end
    children = $urandom_range(0, 4);
    for (int c = 0; c < children; c++) gen_tree(level - 1, empty_side);
    push_side(0, tok(fb_stop(2'(level)), 0), tok(fb_stop(2'(level)), 0));
    push_side(1, tok(fb_stop(2'(level)), 0), tok(fb_stop(2'(level)), 0));
  endfunction

  function automatic void clear_streams();
    for (int i = 0; i < N_IN; i++) begin
      in_q[i].delete();
      arrival[i].delete();
    end
    for (int k = 0; k < N_OUT; k++) expect_q[k].delete();
    decide_cycle.delete();
  endfunction

  // reference: walk both heads one decision at a time, as the merge rule reads
  // with arrival times known the same walk gives the earliest cycle of each decision
  function automatic void emit3(fb_token_t crd, fb_token_t ref0, fb_token_t ref1, int step_cycle);
    expect_q[0].push_back(crd);
    expect_q[1].push_back(ref0);
    expect_q[2].push_back(ref1);
    decide_cycle.push_back(step_cycle);
  endfunction

  function automatic int side_arrival(int side, int index, logic ref_used);
    int t;
    t = arrival[2*side][index];
    if (ref_used && arrival[2*side+1][index] > t) t = arrival[2*side+1][index];
    return t;
  endfunction

  function automatic void model(logic with_times);
    int ia;
    int ib;
    int step;
    int t;
    fb_token_t a;
    fb_token_t b;
    fb_token_t ra;
    fb_token_t rb;
    fb_token_t empty_ref;
    empty_ref = tok(CTL_EMPTY, 0);
    ia = 0;
    ib = 0;
    step = -100;
    for (int k = 0; k < N_OUT; k++) expect_q[k].delete();
    decide_cycle.delete();
    forever begin
      a  = in_q[0][ia];
      b  = in_q[2][ib];
      ra = cfg.ref0_en ? in_q[1][ia] : empty_ref;
      rb = cfg.ref1_en ? in_q[3][ib] : empty_ref;
      if (with_times) begin
        t = side_arrival(0, ia, cfg.ref0_en);
        if (side_arrival(1, ib, cfg.ref1_en) > t) t = side_arrival(1, ib, cfg.ref1_en);
        step = (step + 1 > t) ? step + 1 : t;
      end
      if (a.ctl == CTL_DATA && (b.ctl != CTL_DATA || a.data < b.data)) begin
        if (cfg.union_mode) emit3(a, ra, empty_ref, step);
        ia++;
      end else if (b.ctl == CTL_DATA && (a.ctl != CTL_DATA || b.data < a.data)) begin
        if (cfg.union_mode) emit3(b, empty_ref, rb, step);
        ib++;
      end else if (a.ctl == CTL_DATA) begin
        emit3(a, ra, rb, step);
        ia++;
        ib++;
      end else begin
        if (a.ctl != b.ctl) $fatal(1, "tb: generated streams disagree in stops");
        emit3(a, a, a, step);
        ia++;
        ib++;
        if (a.ctl == CTL_DONE) break;
      end
    end
  endfunction

  // run one prepared stream
  task automatic run_stream(int valid_pct, int ready_pct, logic measure, logic expect_error,
                            fb_stream_err_e error_code);
    int               idx          [ N_IN];
    logic             drive        [ N_IN];
    int               out_idx      [N_OUT];
    logic             out_seen     [N_OUT];
    logic [ N_IN-1:0] used;
    logic [N_OUT-1:0] en;
    int               start;
    int               first_out;
    logic             idle;
    logic             all_in_valid;
    logic             any_take;

    used = {cfg.ref1_en, 1'b1, cfg.ref0_en, 1'b1};
    en = {cfg.ref1_en, cfg.ref0_en, cfg.crd_en};
    first_out = cfg.crd_en ? 0 : (cfg.ref0_en ? 1 : 2);
    for (int i = 0; i < N_IN; i++) begin
      idx[i]   = 0;
      drive[i] = 1'b0;
      arrival[i].delete();
    end
    for (int k = 0; k < N_OUT; k++) begin
      out_idx[k]  = 0;
      out_seen[k] = 1'b0;
    end
    if (!expect_error) model(1'b0);
    emit_cycle.delete();
    dones_out = 0;
    start = cycle;
    idle = 0;

    while (1) begin
      @(negedge clk);
      cycle++;
      if (cycle - start > STREAM_WATCHDOG) $fatal(1, "tb: watchdog in stream at cycle %0d", cycle);

      for (int i = 0; i < N_IN; i++) begin
        if (!drive[i] && idx[i] < in_q[i].size() && $urandom_range(1, 100) <= valid_pct) begin
          drive[i] = 1'b1;
          arrival[i].push_back(cycle);
        end
        in_valid[i] = drive[i];
        in_token[i] = drive[i] ? in_q[i][idx[i]] : tok(CTL_DONE, 32'hDEAD_BEEF);
      end
      for (int k = 0; k < N_OUT; k++) begin
        out_ready[k] = (ready_pct >= 100) || ($urandom_range(1, 100) <= ready_pct);
      end
      #0.1;

      // bubbles at the decision point and at the ports
      if (measure) begin
        measured_cycles++;
        if (dut.active && (&dut.side_valid) && ((out_ready & en) == en) && dut.side_take == '0) begin
          bubbles++;
        end
        all_in_valid = 1'b1;
        any_take = 1'b0;
        for (int i = 0; i < N_IN; i++) begin
          if (used[i] && !in_valid[i]) all_in_valid = 1'b0;
          if (used[i] && in_valid[i] && in_ready[i]) any_take = 1'b1;
        end
        if (ready_pct >= 100 && dut.active && all_in_valid && !any_take) port_bubbles++;
      end

      for (int i = 0; i < N_IN; i++) begin
        if (in_valid[i] && in_ready[i]) begin
          idx[i]++;
          drive[i] = 1'b0;
        end
      end

      for (int k = 0; k < N_OUT; k++) begin
        if (out_valid[k] && !en[k]) begin
          $error("tb: disabled output %0d is valid", k);
          errors++;
        end
        if (out_valid[k] && !out_seen[k] && k == first_out) begin
          out_seen[k] = 1'b1;
          emit_cycle.push_back(cycle);
        end
        if (out_valid[k] && out_ready[k] && en[k] && out_token[k].ctl == CTL_DONE) dones_out++;
        if (out_valid[k] && out_ready[k] && en[k]) begin
          out_seen[k] = 1'b0;
          tokens_out++;
          if (expect_error) begin
            // tokens before the fault are checked by the directed expectation
            if (out_idx[k] < expect_q[k].size() && out_token[k] !== expect_q[k][out_idx[k]]) begin
              $error("tb: output %0d token %0d is %s, expected %s", k, out_idx[k], show(
                     out_token[k]), show(expect_q[k][out_idx[k]]));
              errors++;
            end
          end else if (out_idx[k] >= expect_q[k].size()) begin
            $error("tb: output %0d gives extra token %s", k, show(out_token[k]));
            errors++;
          end else if (out_token[k] !== expect_q[k][out_idx[k]]) begin
            $error("tb: output %0d token %0d is %s, expected %s (cycle %0d)", k, out_idx[k], show(
                   out_token[k]), show(expect_q[k][out_idx[k]]), cycle);
            errors++;
          end
          out_idx[k]++;
        end
      end

      if (expect_error) begin
        if (err.valid) begin
          if (err.code != error_code) begin
            $error("tb: error code %0d, expected %0d", err.code, error_code);
            errors++;
          end
          break;
        end
      end else begin
        if (err.valid) begin
          $error("tb: unexpected stream error %0d", err.code);
          errors++;
          break;
        end
        idle = 1'b1;
        for (int k = 0; k < N_OUT; k++) begin
          if (en[k] && out_idx[k] < expect_q[k].size()) idle = 1'b0;
        end
        if (idle) break;
      end
    end

    // with every arrival known, the same walk gives the earliest cycle of each decision
    if (measure && ready_pct >= 100 && !expect_error) begin
      model(1'b1);
      foreach (emit_cycle[j]) begin
        if (emit_cycle[j] - decide_cycle[j] > latency_max) begin
          latency_max = emit_cycle[j] - decide_cycle[j];
        end
        latency_count++;
      end
    end

    // a few quiet cycles: nothing more may come out
    for (int c = 0; c < 4; c++) begin
      @(negedge clk);
      cycle++;
      in_valid  = '0;
      out_ready = '1;
      #0.1;
      for (int k = 0; k < N_OUT; k++) begin
        if (out_valid[k] && en[k] && out_token[k].ctl == CTL_DONE) dones_out++;
      end
      if (!expect_error && (out_valid & en) != '0) begin
        $error("tb: output after done");
        errors++;
      end
    end
    flush = 1'b1;
    @(negedge clk);
    cycle++;
    flush = 1'b0;
    if (err.valid) begin
      $error("tb: flush left the error set");
      errors++;
    end
  endtask

  task automatic check_no_done(string what);
    if (dones_out != 0) begin
      $error("tb: %s passed a done after its stream error", what);
      errors++;
    end
  endtask

  // directed streams
  function automatic void load_side(int side, fb_token_t crd[$]);
    foreach (crd[i]) begin
      push_side(side, crd[i], fb_token_t'(fb_is_stop(crd[i].ctl
                ) || crd[i].ctl == CTL_DONE ? crd[i] : tok(CTL_DATA, 32'h100 + i)));
    end
  endfunction

  initial begin
    fb_token_t a[$];
    fb_token_t b[$];
    int valid_pct;
    int ready_pct;
    int depth;
    int empty_side;

    errors = 0;
    cycle = 0;
    latency_max = 0;
    latency_count = 0;
    bubbles = 0;
    port_bubbles = 0;
    measured_cycles = 0;
    tokens_out = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    cfg = '0;
    in_valid = '0;
    in_token = '0;
    out_ready = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // union with side 1 empty for a whole three-level stream
    cfg = '{enable: 1'b1, union_mode: 1'b1, crd_en: 1'b1, ref0_en: 1'b1, ref1_en: 1'b1};
    clear_streams();
    gen_tree(2, 1);
    push_side(0, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
    push_side(1, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
    run_stream(100, 100, 1'b1, 1'b0, SERR_NONE);

    // top coordinate on both sides and alone
    clear_streams();
    a = '{
        tok(CTL_DATA, 0),
        tok(CTL_DATA, 32'hFFFF_FFFE),
        tok(CTL_DATA, 32'hFFFF_FFFF),
        tok(CTL_S0, 0),
        tok(CTL_DATA, 32'hFFFF_FFFF),
        tok(CTL_S0, 0),
        tok(CTL_S0, 0),
        tok(CTL_S1, 0),
        tok(CTL_DONE, 0)
    };
    b = '{
        tok(CTL_DATA, 32'hFFFF_FFFF),
        tok(CTL_S0, 0),
        tok(CTL_S0, 0),
        tok(CTL_DATA, 32'hFFFF_FFFF),
        tok(CTL_S0, 0),
        tok(CTL_S1, 0),
        tok(CTL_DONE, 0)
    };
    load_side(0, a);
    load_side(1, b);
    run_stream(100, 100, 1'b1, 1'b0, SERR_NONE);
    cfg.union_mode = 1'b0;
    run_stream(70, 60, 1'b1, 1'b0, SERR_NONE);

    // back-to-back stops
    cfg.union_mode = 1'b1;
    clear_streams();
    a = '{
        tok(CTL_S0, 0),
        tok(CTL_S0, 0),
        tok(CTL_S1, 0),
        tok(CTL_S1, 0),
        tok(CTL_S0, 0),
        tok(CTL_S1, 0),
        tok(CTL_S2, 0),
        tok(CTL_S2, 0),
        tok(CTL_DONE, 0)
    };
    load_side(0, a);
    load_side(1, a);
    run_stream(100, 100, 1'b1, 1'b0, SERR_NONE);

    // stop level mismatch
    clear_streams();
    a = '{tok(CTL_DATA, 5), tok(CTL_S0, 0), tok(CTL_S1, 0), tok(CTL_DONE, 0)};
    b = '{tok(CTL_DATA, 5), tok(CTL_S1, 0), tok(CTL_DONE, 0)};
    load_side(0, a);
    load_side(1, b);
    expect_q[0].push_back(tok(CTL_DATA, 5));
    run_stream(100, 100, 1'b0, 1'b1, SERR_STOP);

    // stop against done
    clear_streams();
    a = '{tok(CTL_S0, 0), tok(CTL_DONE, 0)};
    b = '{tok(CTL_S0, 0), tok(CTL_S0, 0), tok(CTL_DONE, 0)};
    load_side(0, a);
    load_side(1, b);
    run_stream(100, 100, 1'b0, 1'b1, SERR_STOP);

    // sides without stops: one coordinate is a stream, two are SERR_STOP and no done leaves
    clear_streams();
    load_side(0, '{tok(CTL_DATA, 5), tok(CTL_DONE, 0)});
    load_side(1, '{tok(CTL_DATA, 5), tok(CTL_DONE, 0)});
    run_stream(100, 100, 1'b0, 1'b0, SERR_NONE);
    cfg.union_mode = 1'b0;
    run_stream(100, 100, 1'b0, 1'b0, SERR_NONE);

    cfg.union_mode = 1'b1;
    clear_streams();
    load_side(0, '{tok(CTL_DATA, 5), tok(CTL_DONE, 0)});
    load_side(1, '{tok(CTL_DONE, 0)});
    run_stream(100, 100, 1'b0, 1'b0, SERR_NONE);

    clear_streams();
    load_side(0, '{tok(CTL_DATA, 3), tok(CTL_DATA, 5), tok(CTL_DONE, 0)});
    load_side(1, '{tok(CTL_DATA, 5), tok(CTL_DONE, 0)});
    emit3(tok(CTL_DATA, 3), tok(CTL_DATA, 32'h100), tok(CTL_EMPTY, 0), 0);
    emit3(tok(CTL_DATA, 5), tok(CTL_DATA, 32'h101), tok(CTL_DATA, 32'h100), 0);
    run_stream(100, 100, 1'b0, 1'b1, SERR_STOP);
    check_no_done("side 0 of two coordinates");

    cfg.union_mode = 1'b0;
    clear_streams();
    load_side(0, '{tok(CTL_DATA, 5), tok(CTL_DONE, 0)});
    load_side(1, '{tok(CTL_DATA, 2), tok(CTL_DATA, 5), tok(CTL_DONE, 0)});
    emit3(tok(CTL_DATA, 5), tok(CTL_DATA, 32'h100), tok(CTL_DATA, 32'h101), 0);
    run_stream(100, 100, 1'b0, 1'b1, SERR_STOP);
    check_no_done("side 1 of two coordinates");

    // a reference input of two elements beside a coordinate of one
    cfg.union_mode = 1'b1;
    for (int side = 0; side < 2; side++) begin
      clear_streams();
      push_side(side, tok(CTL_DATA, 5), tok(CTL_DATA, 32'h100));
      in_q[2*side+1].push_back(tok(CTL_DATA, 32'h101));
      in_q[2*side].push_back(tok(CTL_DONE, 0));
      in_q[2*side+1].push_back(tok(CTL_DONE, 0));
      push_side(1 - side, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
      run_stream(100, 100, 1'b0, 1'b1, SERR_STOP);
      check_no_done($sformatf("reference %0d of two elements", side));
    end

    // an empty token on a coordinate input
    clear_streams();
    a = '{tok(CTL_EMPTY, 0), tok(CTL_S0, 0), tok(CTL_DONE, 0)};
    b = '{tok(CTL_S0, 0), tok(CTL_DONE, 0)};
    load_side(0, a);
    load_side(1, b);
    run_stream(100, 100, 1'b0, 1'b1, SERR_RESERVED);

    // order faults: equal on side 0, then smaller on side 1
    cfg = '{enable: 1'b1, union_mode: 1'b0, crd_en: 1'b1, ref0_en: 1'b1, ref1_en: 1'b1};
    clear_streams();
    a = '{tok(CTL_DATA, 1), tok(CTL_DATA, 3), tok(CTL_DATA, 3), tok(CTL_S0, 0), tok(CTL_DONE, 0)};
    b = '{tok(CTL_DATA, 3), tok(CTL_S0, 0), tok(CTL_DONE, 0)};
    load_side(0, a);
    load_side(1, b);
    emit3(tok(CTL_DATA, 3), tok(CTL_DATA, 32'h101), tok(CTL_DATA, 32'h100), 0);
    run_stream(100, 100, 1'b0, 1'b1, SERR_ORDER);

    cfg.union_mode = 1'b1;
    clear_streams();
    a = '{tok(CTL_DATA, 2), tok(CTL_DATA, 6), tok(CTL_S0, 0), tok(CTL_DONE, 0)};
    b = '{tok(CTL_DATA, 4), tok(CTL_DATA, 1), tok(CTL_S0, 0), tok(CTL_DONE, 0)};
    load_side(0, a);
    load_side(1, b);
    emit3(tok(CTL_DATA, 2), tok(CTL_DATA, 32'h100), tok(CTL_EMPTY, 0), 0);
    emit3(tok(CTL_DATA, 4), tok(CTL_EMPTY, 0), tok(CTL_DATA, 32'h100), 0);
    run_stream(100, 100, 1'b0, 1'b1, SERR_ORDER);

    // a fiber after a stop starts its own order
    clear_streams();
    a = '{
        tok(CTL_DATA, 7),
        tok(CTL_S0, 0),
        tok(CTL_S0, 0),
        tok(CTL_S1, 0),
        tok(CTL_DATA, 2),
        tok(CTL_DATA, 5),
        tok(CTL_S0, 0),
        tok(CTL_S1, 0),
        tok(CTL_DONE, 0)
    };
    b = '{
        tok(CTL_DATA, 9),
        tok(CTL_S0, 0),
        tok(CTL_DATA, 0),
        tok(CTL_S0, 0),
        tok(CTL_S1, 0),
        tok(CTL_DATA, 5),
        tok(CTL_S0, 0),
        tok(CTL_S1, 0),
        tok(CTL_DONE, 0)
    };
    load_side(0, a);
    load_side(1, b);
    run_stream(100, 100, 1'b1, 1'b0, SERR_NONE);
    cfg.union_mode = 1'b0;
    run_stream(60, 70, 1'b1, 1'b0, SERR_NONE);

    // equal coordinates after back-to-back stops, side 1
    clear_streams();
    a = '{
        tok(CTL_DATA, 7),
        tok(CTL_S0, 0),
        tok(CTL_S0, 0),
        tok(CTL_DATA, 2),
        tok(CTL_S0, 0),
        tok(CTL_DONE, 0)
    };
    b = '{
        tok(CTL_DATA, 7),
        tok(CTL_S0, 0),
        tok(CTL_S0, 0),
        tok(CTL_DATA, 2),
        tok(CTL_DATA, 2),
        tok(CTL_S0, 0),
        tok(CTL_DONE, 0)
    };
    load_side(0, a);
    load_side(1, b);
    emit3(tok(CTL_DATA, 7), tok(CTL_DATA, 32'h100), tok(CTL_DATA, 32'h100), 0);
    emit3(tok(CTL_S0, 0), tok(CTL_S0, 0), tok(CTL_S0, 0), 0);
    emit3(tok(CTL_S0, 0), tok(CTL_S0, 0), tok(CTL_S0, 0), 0);
    emit3(tok(CTL_DATA, 2), tok(CTL_DATA, 32'h103), tok(CTL_DATA, 32'h103), 0);
    run_stream(100, 100, 1'b0, 1'b1, SERR_ORDER);

    // EMPTY references do not end a fiber: smaller on side 0, equal on side 1
    cfg.union_mode = 1'b1;
    clear_streams();
    push_side(0, tok(CTL_DATA, 8), tok(CTL_EMPTY, 0));
    push_side(0, tok(CTL_DATA, 3), tok(CTL_EMPTY, 0));
    push_side(0, tok(CTL_S0, 0), tok(CTL_S0, 0));
    push_side(0, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
    push_side(1, tok(CTL_DATA, 9), tok(CTL_DATA, 32'h200));
    push_side(1, tok(CTL_S0, 0), tok(CTL_S0, 0));
    push_side(1, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
    emit3(tok(CTL_DATA, 8), tok(CTL_EMPTY, 0), tok(CTL_EMPTY, 0), 0);
    run_stream(100, 100, 1'b0, 1'b1, SERR_ORDER);

    clear_streams();
    push_side(0, tok(CTL_DATA, 1), tok(CTL_DATA, 32'h300));
    push_side(0, tok(CTL_S0, 0), tok(CTL_S0, 0));
    push_side(0, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
    push_side(1, tok(CTL_DATA, 32'hFFFF_FFFF), tok(CTL_EMPTY, 0));
    push_side(1, tok(CTL_DATA, 32'hFFFF_FFFF), tok(CTL_EMPTY, 0));
    push_side(1, tok(CTL_S0, 0), tok(CTL_S0, 0));
    push_side(1, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
    emit3(tok(CTL_DATA, 1), tok(CTL_DATA, 32'h300), tok(CTL_EMPTY, 0), 0);
    emit3(tok(CTL_DATA, 32'hFFFF_FFFF), tok(CTL_EMPTY, 0), tok(CTL_EMPTY, 0), 0);
    run_stream(100, 100, 1'b0, 1'b1, SERR_ORDER);

    // random fibertrees
    for (int s = 0; s < STREAMS; s++) begin
      cfg.enable = 1'b1;
      cfg.union_mode = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 3) == 0) begin
        cfg.crd_en  = 1'($urandom_range(0, 1));
        cfg.ref0_en = 1'($urandom_range(0, 1));
        cfg.ref1_en = 1'($urandom_range(0, 1));
        if (!cfg.crd_en && !cfg.ref0_en && !cfg.ref1_en) cfg.crd_en = 1'b1;
      end else begin
        cfg.crd_en  = 1'b1;
        cfg.ref0_en = 1'b1;
        cfg.ref1_en = 1'b1;
      end
      depth = $urandom_range(0, 2);
      empty_side = ($urandom_range(0, 5) == 0) ? $urandom_range(0, 1) : -1;
      case ($urandom_range(
          0, 3
      ))
        0: valid_pct = 100;
        1: valid_pct = 80;
        2: valid_pct = 50;
        default: valid_pct = 25;
      endcase
      case ($urandom_range(
          0, 3
      ))
        0, 1: ready_pct = 100;
        2: ready_pct = 70;
        default: ready_pct = 30;
      endcase
      clear_streams();
      gen_tree(depth, empty_side);
      push_side(0, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
      push_side(1, tok(CTL_DONE, 0), tok(CTL_DONE, 0));
      run_stream(valid_pct, ready_pct, 1'b1, 1'b0, SERR_NONE);
    end

    $display("MEASURE isect_latency_max=%0d", latency_max);
    $display("MEASURE isect_bubbles=%0d", bubbles);
    $display("MEASURE isect_port_bubbles=%0d", port_bubbles);
    $display("tb_isect: %0d output tokens, %0d timed, %0d measured cycles", tokens_out,
             latency_count, measured_cycles);
    if (latency_max > LATENCY_TARGET) begin
      $error("tb: latency %0d over the target of %0d", latency_max, LATENCY_TARGET);
      errors++;
    end
    if (bubbles != 0 || port_bubbles != 0) begin
      $error("tb: %0d bubbles at the decision point, %0d at the ports", bubbles, port_bubbles);
      errors++;
    end
    if (latency_count == 0) begin
      $error("tb: no decision was timed");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tb_isect: %0d errors", errors);
    $display("PASS tb_isect");
    $finish;
  end

endmodule

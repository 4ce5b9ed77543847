`timescale 1ns / 1ps

module tb_prims;
  import fb_pkg::*;

  import "DPI-C" function int tb_prims_fp_add(
    input int a,
    input int b
  );
  import "DPI-C" function int tb_prims_fp_mul(
    input int a,
    input int b
  );
  import "DPI-C" function int tb_prims_fp_max(
    input int a,
    input int b
  );
  import "DPI-C" function int tb_prims_fp_min(
    input int a,
    input int b
  );

  localparam int unsigned STREAM_WATCHDOG = 20000;

  typedef enum int {
    DUT_REPEAT,
    DUT_DROP,
    DUT_VALUE,
    DUT_REDUCER
  } dut_e;

  logic                  clk;
  logic                  rst_n;
  logic                  flush;
  dut_e                  sel;
  logic            [1:0] in_valid;
  fb_token_t       [1:0] in_token;
  logic            [1:0] out_ready;

  fb_repeat_cfg_t        repeat_cfg;
  fb_drop_cfg_t          drop_cfg;
  fb_value_cfg_t         value_cfg;
  fb_reducer_cfg_t       reducer_cfg;

  logic            [1:0] repeat_in_ready;
  logic            [0:0] repeat_out_valid;
  fb_token_t       [0:0] repeat_out_token;
  fb_unit_err_t          repeat_err;
  logic            [1:0] drop_in_ready;
  logic            [1:0] drop_out_valid;
  fb_token_t       [1:0] drop_out_token;
  fb_unit_err_t          drop_err;
  logic            [1:0] value_in_ready;
  logic            [0:0] value_out_valid;
  fb_token_t       [0:0] value_out_token;
  fb_unit_err_t          value_err;
  logic            [0:0] reducer_in_ready;
  logic            [0:0] reducer_out_valid;
  fb_token_t       [0:0] reducer_out_token;
  fb_unit_err_t          reducer_err;

  logic            [1:0] cur_in_ready;
  logic            [1:0] cur_out_valid;
  fb_token_t       [1:0] cur_out_token;
  fb_unit_err_t          cur_err;

  fb_repeat u_repeat (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .cfg_i      (repeat_cfg),
      .in_valid_i (in_valid),
      .in_token_i (in_token),
      .in_ready_o (repeat_in_ready),
      .out_valid_o(repeat_out_valid),
      .out_token_o(repeat_out_token),
      .out_ready_i(out_ready[0:0]),
      .err_o      (repeat_err)
  );

  fb_crd_drop u_drop (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .cfg_i      (drop_cfg),
      .in_valid_i (in_valid),
      .in_token_i (in_token),
      .in_ready_o (drop_in_ready),
      .out_valid_o(drop_out_valid),
      .out_token_o(drop_out_token),
      .out_ready_i(out_ready),
      .err_o      (drop_err)
  );

  fb_value_unit u_value (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .cfg_i      (value_cfg),
      .in_valid_i (in_valid),
      .in_token_i (in_token),
      .in_ready_o (value_in_ready),
      .out_valid_o(value_out_valid),
      .out_token_o(value_out_token),
      .out_ready_i(out_ready[0:0]),
      .err_o      (value_err)
  );

  fb_reducer u_reducer (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .cfg_i      (reducer_cfg),
      .in_valid_i (in_valid[0:0]),
      .in_token_i (in_token[0:0]),
      .in_ready_o (reducer_in_ready),
      .out_valid_o(reducer_out_valid),
      .out_token_o(reducer_out_token),
      .out_ready_i(out_ready[0:0]),
      .err_o      (reducer_err)
  );

  always_comb begin
    cur_in_ready = '0;
    cur_out_valid = '0;
    cur_out_token = '0;
    cur_err = '0;
    case (sel)
      DUT_REPEAT: begin
        cur_in_ready = repeat_in_ready;
        cur_out_valid[0] = repeat_out_valid[0];
        cur_out_token[0] = repeat_out_token[0];
        cur_err = repeat_err;
      end
      DUT_DROP: begin
        cur_in_ready = drop_in_ready;
        cur_out_valid = drop_out_valid;
        cur_out_token = drop_out_token;
        cur_err = drop_err;
      end
      DUT_VALUE: begin
        cur_in_ready = value_in_ready;
        cur_out_valid[0] = value_out_valid[0];
        cur_out_token[0] = value_out_token[0];
        cur_err = value_err;
      end
      default: begin
        cur_in_ready[0] = reducer_in_ready[0];
        cur_out_valid[0] = reducer_out_valid[0];
        cur_out_token[0] = reducer_out_token[0];
        cur_err = reducer_err;
      end
    endcase
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  fb_token_t in_q       [2][$];
  fb_token_t expect_q   [2][$];
  int        cycle;
  int        errors;
  int        tokens_out;
  int        checks;
  int        dones_out;

  // helpers
  function automatic fb_token_t tok(fb_ctl_e ctl, logic [31:0] data);
    fb_token_t t;
    t.ctl  = ctl;
    t.data = data;
    return t;
  endfunction

  function automatic fb_token_t stop(int level);
    return tok(fb_stop(2'(level)), 0);
  endfunction

  function automatic string show(fb_token_t t);
    case (t.ctl)
      CTL_DATA:  return $sformatf("%08h", t.data);
      CTL_EMPTY: return $sformatf("E(%0h)", t.data);
      CTL_DONE:  return "D";
      CTL_RSVD:  return "R";
      default:   return $sformatf("S%0d", t.ctl[1:0]);
    endcase
  endfunction

  function automatic void clear_streams();
    for (int i = 0; i < 2; i++) begin
      in_q[i].delete();
      expect_q[i].delete();
    end
  endfunction

  function automatic logic is_element(fb_token_t t);
    return t.ctl == CTL_DATA || t.ctl == CTL_EMPTY;
  endfunction

  // arithmetic reference
  function automatic logic [31:0] widen(fb_vtype_e vtype, fb_token_t t);
    if (t.ctl == CTL_EMPTY) return 32'h0;
    case (vtype)
      VT_BF16:  return {t.data[15:0], 16'h0};
      VT_INT16: return {{16{t.data[15]}}, t.data[15:0]};
      default:  return t.data;
    endcase
  endfunction

  function automatic logic [31:0] apply(fb_alu_op_e op, logic int_mode, logic [31:0] a,
                                        logic [31:0] b);
    if (int_mode) begin
      case (op)
        OP_MUL:  return a * b;
        OP_ADD:  return a + b;
        OP_MAX:  return ($signed(a) > $signed(b)) ? a : b;
        default: return ($signed(a) < $signed(b)) ? a : b;
      endcase
    end
    case (op)
      OP_MUL:  return tb_prims_fp_mul(a, b);
      OP_ADD:  return tb_prims_fp_add(a, b);
      OP_MAX:  return tb_prims_fp_max(a, b);
      default: return tb_prims_fp_min(a, b);
    endcase
  endfunction

  // models
  function automatic void model_repeat();
    int ir;
    int is;
    fb_token_t r;
    ir = 0;
    is = 0;
    expect_q[0].delete();
    while (ir < in_q[0].size()) begin
      r = in_q[0][ir++];
      if (is_element(r)) begin
        while (is_element(
            in_q[1][is]
        )) begin
          expect_q[0].push_back(r);
          is++;
        end
        expect_q[0].push_back(in_q[1][is++]);
      end else begin
        expect_q[0].push_back(in_q[1][is++]);
      end
    end
  endfunction

  function automatic void model_drop();
    int io;
    int ii;
    fb_token_t o;
    io = 0;
    ii = 0;
    expect_q[0].delete();
    expect_q[1].delete();
    while (io < in_q[0].size()) begin
      o = in_q[0][io++];
      if (o.ctl == CTL_DATA) begin
        if (in_q[1][ii].ctl == CTL_S0) begin
          ii++;
        end else begin
          expect_q[0].push_back(o);
          while (in_q[1][ii].ctl != CTL_S0) expect_q[1].push_back(in_q[1][ii++]);
          expect_q[1].push_back(in_q[1][ii++]);
        end
      end else begin
        expect_q[0].push_back(o);
        expect_q[1].push_back(in_q[1][ii++]);
      end
    end
  endfunction

  function automatic void model_value();
    logic int_mode;
    int_mode = value_cfg.a_type inside {VT_INT16, VT_INT32};
    expect_q[0].delete();
    for (int i = 0; i < in_q[0].size(); i++) begin
      if (is_element(in_q[0][i])) begin
        expect_q[0].push_back(tok(
                              CTL_DATA,
                              apply(
                                  value_cfg.op,
                                  int_mode,
                                  widen(
                                      value_cfg.a_type, in_q[0][i]
                                  ),
                                  widen(
                                      value_cfg.b_type, in_q[1][i]))
                              ));
      end else begin
        expect_q[0].push_back(in_q[0][i]);
      end
    end
  endfunction

  function automatic logic [31:0] reduce_fiber(logic [31:0] acc[4], int n);
    fb_alu_op_e op;
    logic int_mode;
    op = reducer_cfg.op;
    int_mode = reducer_cfg.int_mode;
    case (n)
      1: return acc[0];
      2: return apply(op, int_mode, acc[0], acc[1]);
      3: return apply(op, int_mode, apply(op, int_mode, acc[0], acc[1]), acc[2]);
      default:
      return apply(
          op, int_mode, apply(op, int_mode, acc[0], acc[1]), apply(op, int_mode, acc[2], acc[3])
      );
    endcase
  endfunction

  function automatic void model_reducer();
    logic [31:0] acc[4];
    logic [31:0] value;
    int n;
    fb_token_t t;
    n = 0;
    expect_q[0].delete();
    for (int i = 0; i < in_q[0].size(); i++) begin
      t = in_q[0][i];
      if (is_element(t)) begin
        value = (t.ctl == CTL_EMPTY) ? 32'h0 : t.data;
        if (n < 4) acc[n%4] = value;
        else acc[n%4] = apply(reducer_cfg.op, reducer_cfg.int_mode, acc[n%4], value);
        n++;
      end else if (t.ctl == CTL_S0) begin
        if (n > 0) expect_q[0].push_back(tok(CTL_DATA, reduce_fiber(acc, n)));
        else if (reducer_cfg.empty_zero) expect_q[0].push_back(tok(CTL_DATA, 0));
        n = 0;
      end else if (t.ctl == CTL_DONE) begin
        expect_q[0].push_back(t);
      end else begin
        expect_q[0].push_back(stop(int'(t.ctl[1:0]) - 1));
      end
    end
  endfunction

  // stimulus
  function automatic logic [31:0] draw_float();
    case ($urandom_range(
        0, 15
    ))
      0: return 32'h7FC0_0000;
      1: return 32'h7F80_0001;
      2: return 32'h7F80_0000;
      3: return 32'hFF80_0000;
      4: return 32'h0000_0000;
      5: return 32'h8000_0000;
      6: return 32'h0000_0001;
      7: return 32'h807F_FFFF;
      8: return 32'h0080_0000;
      9: return 32'h7F7F_FFFF;
      default: return {$urandom_range(0, 1) == 1, 8'($urandom_range(100, 154)), 23'($urandom())};
    endcase
  endfunction

  function automatic logic [31:0] draw_bf16();
    case ($urandom_range(
        0, 11
    ))
      0: return 32'h7FC0;
      1: return 32'h7F81;
      2: return 32'h7F80;
      3: return 32'hFF80;
      4: return 32'h0000;
      5: return 32'h8000;
      6: return 32'h0001;
      7: return 32'h1C80;
      default: return 32'($urandom_range(0, 16'hFFFF));
    endcase
  endfunction

  function automatic logic [31:0] draw_value(fb_vtype_e vtype);
    case (vtype)
      VT_BF16:  return draw_bf16();
      VT_INT16: return 32'($urandom_range(0, 16'hFFFF));
      VT_FP32:  return draw_float();
      default: begin
        case ($urandom_range(
            0, 5
        ))
          0: return 32'h7FFF_FFFF;
          1: return 32'h8000_0000;
          2: return 32'hFFFF_FFFF;
          default: return $urandom();
        endcase
      end
    endcase
  endfunction

  function automatic fb_token_t draw_element(fb_vtype_e vtype);
    if ($urandom_range(0, 9) == 0) return tok(CTL_EMPTY, 0);
    return tok(CTL_DATA, draw_value(vtype));
  endfunction

  // repeat: a ref stream, and for every ref element one fiber of the signal
  function automatic void gen_repeat(int level);
    int n;
    if (level == 0) begin
      n = $urandom_range(0, 4);
      for (int i = 0; i < n; i++) begin
        in_q[0].push_back(($urandom_range(0, 7) == 0) ? tok(CTL_EMPTY, 0) : tok(CTL_DATA, $urandom()
                          ));
        for (int j = $urandom_range(0, 5); j > 0; j--) in_q[1].push_back(tok(CTL_DATA, j));
        in_q[1].push_back(stop(0));
      end
    end else begin
      n = $urandom_range(0, 3);
      for (int i = 0; i < n; i++) gen_repeat(level - 1);
    end
    in_q[0].push_back(stop(level));
    in_q[1].push_back(stop(level + 1));
  endfunction

  // drop: outer coordinates, each with an inner fiber that is often empty
  function automatic void gen_drop(int level);
    int n;
    logic [31:0] c;
    logic [31:0] d;
    if (level == 0) begin
      n = $urandom_range(0, 5);
      c = $urandom_range(0, 3);
      for (int i = 0; i < n; i++) begin
        in_q[0].push_back(tok(CTL_DATA, c));
        c += $urandom_range(1, 3);
        if ($urandom_range(0, 9) >= 4) begin
          d = $urandom_range(0, 2);
          for (int j = $urandom_range(1, 4); j > 0; j--) begin
            in_q[1].push_back(tok(CTL_DATA, d));
            d += $urandom_range(1, 5);
          end
        end
        in_q[1].push_back(stop(0));
      end
    end else begin
      n = $urandom_range(0, 3);
      for (int i = 0; i < n; i++) gen_drop(level - 1);
    end
    in_q[0].push_back(stop(level));
    in_q[1].push_back(stop(level + 1));
  endfunction

  // value unit: two streams with one structure
  function automatic void gen_value(int level);
    int n;
    if (level == 0) begin
      n = $urandom_range(0, 8);
      for (int i = 0; i < n; i++) begin
        in_q[0].push_back(draw_element(value_cfg.a_type));
        in_q[1].push_back(draw_element(value_cfg.b_type));
      end
    end else begin
      n = $urandom_range(0, 3);
      for (int i = 0; i < n; i++) gen_value(level - 1);
    end
    in_q[0].push_back(stop(level));
    in_q[1].push_back(stop(level));
  endfunction

  // reducer: fibers of 0 to 9 values, short ones common
  function automatic void gen_reducer(int level, int max_len);
    int n;
    fb_vtype_e vtype;
    vtype = reducer_cfg.int_mode ? VT_INT32 : VT_FP32;
    if (level == 0) begin
      n = $urandom_range(0, max_len);
      for (int i = 0; i < n; i++) begin
        if ($urandom_range(0, 2) == 0 || vtype == VT_INT32) in_q[0].push_back(draw_element(vtype));
        else
          in_q[0].push_back(
              tok(
              CTL_DATA, {$urandom_range(0, 1) == 1, 8'($urandom_range(120, 134)), 23'($urandom())}
              ));
      end
    end else begin
      n = $urandom_range(0, 4);
      for (int i = 0; i < n; i++) gen_reducer(level - 1, max_len);
    end
    in_q[0].push_back(stop(level));
  endfunction

  // run the prepared streams through the selected unit
  task automatic run_stream(dut_e unit, int n_in, logic [1:0] out_en, int valid_pct, int ready_pct,
                            logic expect_error, fb_stream_err_e error_code, int abort_after,
                            int stall_port, output int stalls);
    int   idx    [2];
    logic drive  [2];
    int   out_idx[2];
    int   start;
    logic idle;

    sel = unit;
    stalls = 0;
    for (int i = 0; i < 2; i++) begin
      idx[i] = 0;
      drive[i] = 1'b0;
      out_idx[i] = 0;
    end
    start = cycle;
    dones_out = 0;

    while (1) begin
      @(negedge clk);
      cycle++;
      if (cycle - start > STREAM_WATCHDOG)
        $fatal(1, "tb: watchdog, unit %s cycle %0d", unit.name(), cycle);
      if (abort_after > 0 && cycle - start >= abort_after) break;

      for (int i = 0; i < 2; i++) begin
        if (i < n_in && !drive[i] && idx[i] < in_q[i].size() && $urandom_range(
                1, 100
            ) <= valid_pct) begin
          drive[i] = 1'b1;
        end
        in_valid[i] = drive[i];
        in_token[i] = drive[i] ? in_q[i][idx[i]] : tok(CTL_RSVD, 32'hDEAD_BEEF);
      end
      for (int k = 0; k < 2; k++) out_ready[k] = $urandom_range(1, 100) <= ready_pct;
      #0.1;

      if (stall_port >= 0 && in_valid[stall_port] && !cur_in_ready[stall_port]) stalls++;
      for (int i = 0; i < 2; i++) begin
        if (in_valid[i] && cur_in_ready[i]) begin
          idx[i]++;
          drive[i] = 1'b0;
        end
      end

      for (int k = 0; k < 2; k++) begin
        if (cur_out_valid[k] && !out_en[k]) begin
          $error("tb: %s output %0d is off but valid", unit.name(), k);
          errors++;
        end
        if (cur_out_valid[k] && out_ready[k] && out_en[k] && cur_out_token[k].ctl == CTL_DONE) begin
          dones_out++;
        end
        if (cur_out_valid[k] && out_ready[k] && out_en[k] && abort_after == 0) begin
          tokens_out++;
          if (out_idx[k] >= expect_q[k].size()) begin
            if (!expect_error) begin
              $error("tb: %s output %0d gives extra token %s", unit.name(), k, show(
                     cur_out_token[k]));
              errors++;
            end
          end else if (cur_out_token[k] !== expect_q[k][out_idx[k]]) begin
            $error("tb: %s output %0d token %0d is %s, expected %s", unit.name(), k, out_idx[k],
                   show(cur_out_token[k]), show(expect_q[k][out_idx[k]]));
            errors++;
          end
          out_idx[k]++;
        end
      end

      if (expect_error) begin
        if (cur_err.valid) begin
          if (cur_err.code != error_code) begin
            $error("tb: %s error code %0d, expected %0d", unit.name(), cur_err.code, error_code);
            errors++;
          end
          break;
        end
      end else if (abort_after == 0) begin
        if (cur_err.valid) begin
          $error("tb: %s unexpected stream error %0d", unit.name(), cur_err.code);
          errors++;
          break;
        end
        idle = 1'b1;
        for (int k = 0; k < 2; k++) begin
          if (out_en[k] && out_idx[k] < expect_q[k].size()) idle = 1'b0;
        end
        if (idle) break;
      end
    end

    // quiet cycles, then flush
    for (int c = 0; c < 12; c++) begin
      @(negedge clk);
      cycle++;
      in_valid  = '0;
      out_ready = '1;
      #0.1;
      for (int k = 0; k < 2; k++) begin
        if (cur_out_valid[k] && out_en[k] && cur_out_token[k].ctl == CTL_DONE) dones_out++;
      end
      if (!expect_error && abort_after == 0 && (cur_out_valid & out_en) != '0) begin
        $error("tb: %s output after done: %s", unit.name(), show(cur_out_token[0]));
        errors++;
      end
    end
    flush = 1'b1;
    @(negedge clk);
    cycle++;
    flush = 1'b0;
    if (cur_err.valid) begin
      $error("tb: %s flush left the error set", unit.name());
      errors++;
    end
  endtask

  task automatic expect_equal(string what, logic [31:0] seen, logic [31:0] wanted);
    checks++;
    if (seen !== wanted) begin
      $error("tb: %s gives %08h, expected %08h", what, seen, wanted);
      errors++;
    end
  endtask

  // directed and random cases per unit
  task automatic test_repeat();
    int stalls;
    int total;
    repeat_cfg = '{enable: 1'b1};

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 32'hA0), tok(CTL_DATA, 32'hA1), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{
        tok(CTL_DATA, 1),
        tok(CTL_DATA, 2),
        stop(0),
        tok(CTL_DATA, 3),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    expect_q[0] = '{
        tok(CTL_DATA, 32'hA0),
        tok(CTL_DATA, 32'hA0),
        stop(0),
        tok(CTL_DATA, 32'hA1),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    run_stream(DUT_REPEAT, 2, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);

    // an empty signal fiber gives a bare stop, and an empty ref fiber passes its stop up
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 32'hB0), stop(0), stop(0), stop(1), tok(CTL_DONE, 0)};
    in_q[1] = '{stop(0), stop(1), stop(1), stop(2), tok(CTL_DONE, 0)};
    expect_q[0] = '{stop(0), stop(1), stop(1), stop(2), tok(CTL_DONE, 0)};
    run_stream(DUT_REPEAT, 2, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);

    // a signal stop of the wrong level
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 32'hC0), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{tok(CTL_DATA, 1), stop(1), tok(CTL_DONE, 0)};
    expect_q[0] = '{tok(CTL_DATA, 32'hC0)};
    run_stream(DUT_REPEAT, 2, 2'b01, 100, 100, 1'b1, SERR_STOP, 0, -1, stalls);

    total = 0;
    for (int s = 0; s < 300; s++) begin
      clear_streams();
      gen_repeat($urandom_range(0, 2));
      in_q[0].push_back(tok(CTL_DONE, 0));
      in_q[1].push_back(tok(CTL_DONE, 0));
      model_repeat();
      if (s % 3 == 0) begin
        run_stream(DUT_REPEAT, 2, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, 1, stalls);
        total += stalls;
      end else begin
        run_stream(DUT_REPEAT, 2, 2'b01, $urandom_range(20, 100), $urandom_range(20, 100), 1'b0,
                   SERR_NONE, 0, -1, stalls);
      end
    end
    $display("MEASURE repeat_signal_stalls=%0d", total);
    if (total != 0) begin
      $error("tb: repeat stalled its signal input %0d times at full rate", total);
      errors++;
    end
  endtask

  // tokens that follow a done stay in the input fifos until the flush
  task automatic test_repeat_after_done();
    int stalls;
    repeat_cfg = '{enable: 1'b1};

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 32'hD0), stop(0), tok(CTL_DONE, 0), tok(CTL_DATA, 32'hD1), stop(0)};
    in_q[1] = '{
        tok(CTL_DATA, 1),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0),
        tok(CTL_DATA, 2),
        stop(0),
        stop(1)
    };
    expect_q[0] = '{tok(CTL_DATA, 32'hD0), stop(0), stop(1), tok(CTL_DONE, 0)};
    run_stream(DUT_REPEAT, 2, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);
  endtask

  task automatic test_drop();
    int stalls;
    int total;
    drop_cfg = '{enable: 1'b1, outer_en: 1'b1, inner_en: 1'b1};

    // the design review case: the last coordinate of the fiber is dropped, S1 survives
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 4), tok(CTL_DATA, 6), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{tok(CTL_DATA, 1), stop(0), stop(0), stop(1), tok(CTL_DONE, 0)};
    expect_q[0] = '{tok(CTL_DATA, 4), stop(0), tok(CTL_DONE, 0)};
    expect_q[1] = '{tok(CTL_DATA, 1), stop(0), stop(1), tok(CTL_DONE, 0)};
    run_stream(DUT_DROP, 2, 2'b11, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 4), tok(CTL_DATA, 5), tok(CTL_DATA, 6), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{
        tok(CTL_DATA, 2),
        tok(CTL_DATA, 7),
        stop(0),
        stop(0),
        tok(CTL_DATA, 3),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    expect_q[0] = '{tok(CTL_DATA, 4), tok(CTL_DATA, 6), stop(0), tok(CTL_DONE, 0)};
    expect_q[1] = '{
        tok(CTL_DATA, 2),
        tok(CTL_DATA, 7),
        stop(0),
        tok(CTL_DATA, 3),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    run_stream(DUT_DROP, 2, 2'b11, 60, 50, 1'b0, SERR_NONE, 0, -1, stalls);

    // coordinates out of order on both inputs, as from a level stored out of order, pass as they are
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 6), tok(CTL_DATA, 4), tok(CTL_DATA, 4), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{
        tok(CTL_DATA, 1),
        stop(0),
        tok(CTL_DATA, 3),
        tok(CTL_DATA, 2),
        stop(0),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    expect_q[0] = '{tok(CTL_DATA, 6), tok(CTL_DATA, 4), stop(0), tok(CTL_DONE, 0)};
    expect_q[1] = '{
        tok(CTL_DATA, 1),
        stop(0),
        tok(CTL_DATA, 3),
        tok(CTL_DATA, 2),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    run_stream(DUT_DROP, 2, 2'b11, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);

    // every coordinate dropped: the outer fiber is left empty
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 4), tok(CTL_DATA, 6), stop(0), stop(1), tok(CTL_DONE, 0)};
    in_q[1] = '{stop(0), stop(0), stop(1), stop(2), tok(CTL_DONE, 0)};
    expect_q[0] = '{stop(0), stop(1), tok(CTL_DONE, 0)};
    expect_q[1] = '{stop(1), stop(2), tok(CTL_DONE, 0)};
    run_stream(DUT_DROP, 2, 2'b11, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 4), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{tok(CTL_DATA, 1), stop(1), tok(CTL_DONE, 0)};
    expect_q[0] = '{tok(CTL_DATA, 4)};
    expect_q[1] = '{tok(CTL_DATA, 1)};
    run_stream(DUT_DROP, 2, 2'b11, 100, 100, 1'b1, SERR_STOP, 0, -1, stalls);

    total = 0;
    for (int s = 0; s < 300; s++) begin
      drop_cfg.outer_en = (s % 5 != 1);
      drop_cfg.inner_en = (s % 5 != 2);
      clear_streams();
      gen_drop($urandom_range(0, 2));
      in_q[0].push_back(tok(CTL_DONE, 0));
      in_q[1].push_back(tok(CTL_DONE, 0));
      model_drop();
      if (s % 3 == 0) begin
        run_stream(DUT_DROP, 2, {drop_cfg.inner_en, drop_cfg.outer_en}, 100, 100, 1'b0, SERR_NONE,
                   0, 1, stalls);
        total += stalls;
      end else begin
        run_stream(DUT_DROP, 2, {drop_cfg.inner_en, drop_cfg.outer_en}, $urandom_range(20, 100),
                   $urandom_range(20, 100), 1'b0, SERR_NONE, 0, -1, stalls);
      end
    end
    $display("MEASURE drop_inner_stalls=%0d", total);
    if (total != 0) begin
      $error("tb: dropper stalled its inner input %0d times at full rate", total);
      errors++;
    end
  endtask

  task automatic value_directed(fb_alu_op_e op, fb_vtype_e a_type, fb_vtype_e b_type,
                                logic [31:0] a, logic [31:0] b, logic [31:0] wanted);
    int stalls;
    value_cfg = '{enable: 1'b1, op: op, a_type: a_type, b_type: b_type};
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, a), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{tok(CTL_DATA, b), stop(0), tok(CTL_DONE, 0)};
    model_value();
    expect_equal($sformatf("model %s %08h %08h", op.name(), a, b), expect_q[0][0].data, wanted);
    expect_q[0][0].data = wanted;
    run_stream(DUT_VALUE, 2, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);
  endtask

  task automatic test_value();
    fb_vtype_e types[6][2];
    int stalls;
    int total;
    types = '{
        '{VT_BF16, VT_BF16},
        '{VT_FP32, VT_FP32},
        '{VT_BF16, VT_FP32},
        '{VT_INT16, VT_INT16},
        '{VT_INT32, VT_INT32},
        '{VT_INT16, VT_INT32}
    };

    // values worked by hand
    value_directed(OP_MUL, VT_BF16, VT_BF16, 32'h1C80, 32'h1C80, 32'h0000_0200);
    value_directed(OP_MUL, VT_BF16, VT_BF16, 32'h3F80, 32'hBF80, 32'hBF80_0000);
    value_directed(OP_MUL, VT_FP32, VT_FP32, 32'h7F80_0000, 32'h0000_0000, 32'h7FC0_0000);
    value_directed(OP_MUL, VT_FP32, VT_FP32, 32'h8000_0000, 32'h3F80_0000, 32'h8000_0000);
    value_directed(OP_MUL, VT_FP32, VT_FP32, 32'h0080_0000, 32'h3F00_0000, 32'h0040_0000);
    value_directed(OP_ADD, VT_FP32, VT_FP32, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000);
    value_directed(OP_ADD, VT_FP32, VT_FP32, 32'h3F80_0000, 32'hBF80_0000, 32'h0000_0000);
    value_directed(OP_ADD, VT_FP32, VT_FP32, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000);
    value_directed(OP_ADD, VT_FP32, VT_FP32, 32'h0000_0001, 32'h0000_0001, 32'h0000_0002);
    value_directed(OP_ADD, VT_FP32, VT_FP32, 32'h7F80_0001, 32'h3F80_0000, 32'h7FC0_0000);
    value_directed(OP_MAX, VT_FP32, VT_FP32, 32'h0000_0000, 32'h8000_0000, 32'h0000_0000);
    value_directed(OP_MAX, VT_FP32, VT_FP32, 32'h8000_0000, 32'h0000_0000, 32'h0000_0000);
    value_directed(OP_MIN, VT_FP32, VT_FP32, 32'h0000_0000, 32'h8000_0000, 32'h8000_0000);
    value_directed(OP_MIN, VT_FP32, VT_FP32, 32'hFFC0_0001, 32'h0000_0000, 32'h7FC0_0000);
    value_directed(OP_MAX, VT_FP32, VT_FP32, 32'hFF80_0000, 32'h807F_FFFF, 32'h807F_FFFF);
    value_directed(OP_MAX, VT_BF16, VT_FP32, 32'h7F80, 32'h7F7F_FFFF, 32'h7F80_0000);
    value_directed(OP_ADD, VT_INT32, VT_INT32, 32'h7FFF_FFFF, 32'h0000_0001, 32'h8000_0000);
    value_directed(OP_MUL, VT_INT32, VT_INT32, 32'h0001_0000, 32'h0001_0000, 32'h0000_0000);
    value_directed(OP_MUL, VT_INT32, VT_INT32, 32'hFFFF_FFFF, 32'h1234_5678, 32'hEDCB_A988);
    value_directed(OP_MUL, VT_INT16, VT_INT16, 32'h8000, 32'h8000, 32'h4000_0000);
    value_directed(OP_MUL, VT_INT16, VT_INT32, 32'hFFFF, 32'h0000_0003, 32'hFFFF_FFFD);
    value_directed(OP_MAX, VT_INT16, VT_INT16, 32'h8000, 32'h0001, 32'h0000_0001);
    value_directed(OP_MIN, VT_INT32, VT_INT32, 32'h8000_0000, 32'h7FFF_FFFF, 32'h8000_0000);

    // empty reads as zero
    value_cfg = '{enable: 1'b1, op: OP_ADD, a_type: VT_BF16, b_type: VT_BF16};
    clear_streams();
    in_q[0] = '{
        tok(CTL_EMPTY, 32'h1234),
        tok(CTL_DATA, 32'h3F80),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    in_q[1] = '{tok(CTL_DATA, 32'h4000), tok(CTL_EMPTY, 0), stop(0), stop(1), tok(CTL_DONE, 0)};
    expect_q[0] = '{
        tok(CTL_DATA, 32'h4000_0000),
        tok(CTL_DATA, 32'h3F80_0000),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    run_stream(DUT_VALUE, 2, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);

    // faults
    value_cfg = '{enable: 1'b1, op: OP_MUL, a_type: VT_BF16, b_type: VT_INT16};
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 1), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{tok(CTL_DATA, 1), stop(0), tok(CTL_DONE, 0)};
    run_stream(DUT_VALUE, 2, 2'b01, 100, 100, 1'b1, SERR_TYPE, 0, -1, stalls);
    value_cfg = '{enable: 1'b1, op: OP_MUL, a_type: VT_FP32, b_type: VT_FP32};
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 1), stop(0), tok(CTL_DONE, 0)};
    in_q[1] = '{tok(CTL_DATA, 1), tok(CTL_DATA, 2), stop(0), tok(CTL_DONE, 0)};
    run_stream(DUT_VALUE, 2, 2'b01, 100, 100, 1'b1, SERR_STOP, 0, -1, stalls);

    // every op and type pair, random values
    total = 0;
    for (int s = 0; s < 240; s++) begin
      value_cfg.enable = 1'b1;
      value_cfg.op = fb_alu_op_e'(s % 4);
      value_cfg.a_type = types[(s/4)%6][0];
      value_cfg.b_type = types[(s/4)%6][1];
      if (s % 2 == 1) begin
        value_cfg.a_type = types[(s/4)%6][1];
        value_cfg.b_type = types[(s/4)%6][0];
      end
      clear_streams();
      gen_value($urandom_range(0, 2));
      in_q[0].push_back(tok(CTL_DONE, 0));
      in_q[1].push_back(tok(CTL_DONE, 0));
      model_value();
      if (s % 3 == 0) begin
        run_stream(DUT_VALUE, 2, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, 0, stalls);
        total += stalls;
      end else if (s % 17 == 5) begin
        run_stream(DUT_VALUE, 2, 2'b01, 100, 100, 1'b0, SERR_NONE, 7, -1, stalls);
      end else begin
        run_stream(DUT_VALUE, 2, 2'b01, $urandom_range(20, 100), $urandom_range(10, 100), 1'b0,
                   SERR_NONE, 0, -1, stalls);
      end
    end
    $display("MEASURE value_stalls=%0d", total);
    if (total != 0) begin
      $error("tb: value unit stalled %0d times at full rate", total);
      errors++;
    end
  endtask

  task automatic test_reducer();
    int stalls;
    int total;
    fb_alu_op_e ops[3];
    ops = '{OP_ADD, OP_MAX, OP_MIN};

    // the tree order shows in the result: a sequential sum would give 2^24
    reducer_cfg = '{enable: 1'b1, op: OP_ADD, int_mode: 1'b0, empty_zero: 1'b0};
    clear_streams();
    in_q[0] = '{
        tok(CTL_DATA, 32'h4B80_0000),
        tok(CTL_DATA, 32'h3F80_0000),
        tok(CTL_DATA, 32'h3F80_0000),
        tok(CTL_DATA, 32'h3F80_0000),
        tok(CTL_DATA, 32'h3F80_0000),
        stop(0),
        tok(CTL_DONE, 0)
    };
    model_reducer();
    expect_equal("model tree order", expect_q[0][0].data, 32'h4B80_0001);
    run_stream(DUT_REDUCER, 1, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);

    // three elements: (acc0 + acc1) + acc2, with one element passed exactly
    clear_streams();
    in_q[0] = '{
        tok(CTL_DATA, 32'h3380_0000),
        tok(CTL_DATA, 32'h3F80_0000),
        tok(CTL_DATA, 32'hBF80_0000),
        stop(0),
        tok(CTL_DATA, 32'h8000_0000),
        stop(0),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    expect_q[0] = '{
        tok(CTL_DATA, 32'h0000_0000),
        tok(CTL_DATA, 32'h8000_0000),
        stop(0),
        tok(CTL_DONE, 0)
    };
    run_stream(DUT_REDUCER, 1, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, -1, stalls);

    reducer_cfg.empty_zero = 1'b1;
    clear_streams();
    in_q[0] = '{stop(0), stop(0), stop(1), stop(2), stop(0), stop(1), stop(2), tok(CTL_DONE, 0)};
    expect_q[0] = '{
        tok(CTL_DATA, 0),
        tok(CTL_DATA, 0),
        stop(0),
        stop(1),
        tok(CTL_DATA, 0),
        stop(0),
        stop(1),
        tok(CTL_DONE, 0)
    };
    run_stream(DUT_REDUCER, 1, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, 0, stalls);

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 1), stop(1), tok(CTL_DONE, 0)};
    expect_q[0].delete();
    run_stream(DUT_REDUCER, 1, 2'b01, 100, 100, 1'b1, SERR_STOP, 0, -1, stalls);

    // random fibers, then short ones back to back at full rate
    total = 0;
    for (int s = 0; s < 360; s++) begin
      reducer_cfg.enable = 1'b1;
      reducer_cfg.op = ops[s%3];
      reducer_cfg.int_mode = (s / 3) % 2;
      reducer_cfg.empty_zero = (s / 6) % 2;
      clear_streams();
      if (s % 4 == 3) gen_reducer($urandom_range(0, 3), 1);
      else gen_reducer($urandom_range(0, 2), 9);
      in_q[0].push_back(tok(CTL_DONE, 0));
      model_reducer();
      if (s % 2 == 1) begin
        run_stream(DUT_REDUCER, 1, 2'b01, 100, 100, 1'b0, SERR_NONE, 0, 0, stalls);
        total += stalls;
      end else if (s % 20 == 10) begin
        run_stream(DUT_REDUCER, 1, 2'b01, 100, 100, 1'b0, SERR_NONE, 9, -1, stalls);
      end else begin
        run_stream(DUT_REDUCER, 1, 2'b01, $urandom_range(20, 100), $urandom_range(10, 100), 1'b0,
                   SERR_NONE, 0, -1, stalls);
      end
    end
    $display("MEASURE reducer_stalls=%0d", total);
    if (total != 0) begin
      $error("tb: reducer stalled %0d times at full rate", total);
      errors++;
    end
  endtask

  // streams without stops: one element is a stream, two are SERR_STOP and no done leaves
  task automatic run_scalar(dut_e unit, int n_in, logic [1:0] out_en, logic expect_error,
                            string what);
    int stalls;
    run_stream(unit, n_in, out_en, 100, 100, expect_error, SERR_STOP, 0, -1, stalls);
    checks++;
    if (expect_error && dones_out != 0) begin
      $error("tb: %s %s passed a done after its stream error", unit.name(), what);
      errors++;
    end
  endtask

  task automatic test_scalar();
    fb_token_t done;
    done = tok(CTL_DONE, 0);

    // repeater reference and signal
    repeat_cfg = '{enable: 1'b1};
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 32'hA0), done};
    in_q[1] = '{tok(CTL_DATA, 1), tok(CTL_DATA, 2), stop(0), done};
    expect_q[0] = '{tok(CTL_DATA, 32'hA0), tok(CTL_DATA, 32'hA0), stop(0), done};
    run_scalar(DUT_REPEAT, 2, 2'b01, 1'b0, "reference of one element");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 32'hA0), tok(CTL_DATA, 32'hA1), done};
    in_q[1] = '{tok(CTL_DATA, 1), stop(0), tok(CTL_DATA, 2), stop(0), done};
    expect_q[0] = '{tok(CTL_DATA, 32'hA0), stop(0), tok(CTL_DATA, 32'hA1), stop(0)};
    run_scalar(DUT_REPEAT, 2, 2'b01, 1'b1, "reference of two elements");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 32'hA0), done};
    in_q[1] = '{tok(CTL_DATA, 1), done};
    expect_q[0] = '{tok(CTL_DATA, 32'hA0)};
    run_scalar(DUT_REPEAT, 2, 2'b01, 1'b1, "signal of one element");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 32'hA0), done};
    in_q[1] = '{tok(CTL_DATA, 1), tok(CTL_DATA, 2), done};
    expect_q[0] = '{tok(CTL_DATA, 32'hA0), tok(CTL_DATA, 32'hA0)};
    run_scalar(DUT_REPEAT, 2, 2'b01, 1'b1, "signal of two elements");
    repeat_cfg = '0;

    // dropper outer and inner
    drop_cfg   = '{enable: 1'b1, outer_en: 1'b1, inner_en: 1'b1};
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 4), done};
    in_q[1] = '{tok(CTL_DATA, 7), stop(0), done};
    expect_q[0] = '{tok(CTL_DATA, 4), done};
    expect_q[1] = '{tok(CTL_DATA, 7), stop(0), done};
    run_scalar(DUT_DROP, 2, 2'b11, 1'b0, "outer of one element");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 4), tok(CTL_DATA, 6), done};
    in_q[1] = '{tok(CTL_DATA, 7), stop(0), tok(CTL_DATA, 8), stop(0), done};
    expect_q[0] = '{tok(CTL_DATA, 4), tok(CTL_DATA, 6)};
    expect_q[1] = '{tok(CTL_DATA, 7), stop(0), tok(CTL_DATA, 8), stop(0)};
    run_scalar(DUT_DROP, 2, 2'b11, 1'b1, "outer of two elements");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 4), done};
    in_q[1] = '{tok(CTL_DATA, 7), done};
    expect_q[0] = '{tok(CTL_DATA, 4)};
    expect_q[1] = '{tok(CTL_DATA, 7)};
    run_scalar(DUT_DROP, 2, 2'b11, 1'b1, "inner of one element");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 4), done};
    in_q[1] = '{tok(CTL_DATA, 7), tok(CTL_DATA, 8), done};
    expect_q[0] = '{tok(CTL_DATA, 4)};
    expect_q[1] = '{tok(CTL_DATA, 7), tok(CTL_DATA, 8)};
    run_scalar(DUT_DROP, 2, 2'b11, 1'b1, "inner of two elements");
    drop_cfg  = '0;

    // value unit operands
    value_cfg = '{enable: 1'b1, op: OP_ADD, a_type: VT_INT32, b_type: VT_INT32};
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), done};
    in_q[1] = '{tok(CTL_EMPTY, 0), done};
    expect_q[0] = '{tok(CTL_DATA, 5), done};
    run_scalar(DUT_VALUE, 2, 2'b01, 1'b0, "operands of one element");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), tok(CTL_DATA, 6), done};
    in_q[1] = '{tok(CTL_DATA, 1), tok(CTL_DATA, 2), done};
    expect_q[0] = '{tok(CTL_DATA, 6), tok(CTL_DATA, 8)};
    run_scalar(DUT_VALUE, 2, 2'b01, 1'b1, "operands of two elements");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), tok(CTL_DATA, 6), done};
    in_q[1] = '{tok(CTL_DATA, 1), done};
    expect_q[0] = '{tok(CTL_DATA, 6)};
    run_scalar(DUT_VALUE, 2, 2'b01, 1'b1, "operand a of two elements");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), done};
    in_q[1] = '{tok(CTL_DATA, 1), tok(CTL_EMPTY, 0), done};
    expect_q[0] = '{tok(CTL_DATA, 6)};
    run_scalar(DUT_VALUE, 2, 2'b01, 1'b1, "operand b of two elements");
    value_cfg   = '0;

    // reducer input, which needs its fibers, and its output
    reducer_cfg = '{enable: 1'b1, op: OP_ADD, int_mode: 1'b1, empty_zero: 1'b1};
    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), done};
    run_scalar(DUT_REDUCER, 1, 2'b01, 1'b1, "input of one element");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), tok(CTL_DATA, 6), done};
    run_scalar(DUT_REDUCER, 1, 2'b01, 1'b1, "input of two elements");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), tok(CTL_DATA, 6), stop(0), done};
    expect_q[0] = '{tok(CTL_DATA, 11), done};
    run_scalar(DUT_REDUCER, 1, 2'b01, 1'b0, "output of one element");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), stop(0), stop(0), done};
    expect_q[0] = '{tok(CTL_DATA, 5), tok(CTL_DATA, 0)};
    run_scalar(DUT_REDUCER, 1, 2'b01, 1'b1, "output of two elements");

    reducer_cfg.empty_zero = 1'b0;
    clear_streams();
    in_q[0] = '{stop(0), tok(CTL_DATA, 5), stop(0), stop(0), done};
    expect_q[0] = '{tok(CTL_DATA, 5), done};
    run_scalar(DUT_REDUCER, 1, 2'b01, 1'b0, "output of one element among empty fibers");

    clear_streams();
    in_q[0] = '{tok(CTL_DATA, 5), stop(0), tok(CTL_DATA, 6), stop(0), done};
    expect_q[0] = '{tok(CTL_DATA, 5), tok(CTL_DATA, 6)};
    run_scalar(DUT_REDUCER, 1, 2'b01, 1'b1, "output of two elements, empty fibers dropped");
    reducer_cfg = '0;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    tokens_out = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    sel = DUT_REPEAT;
    in_valid = '0;
    in_token = '0;
    out_ready = '0;
    repeat_cfg = '0;
    drop_cfg = '0;
    value_cfg = '0;
    reducer_cfg = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_repeat();
    repeat_cfg = '0;
    test_repeat_after_done();
    repeat_cfg = '0;
    test_drop();
    drop_cfg = '0;
    test_value();
    value_cfg = '0;
    test_reducer();
    reducer_cfg = '0;
    test_scalar();

    $display("tb_prims: %0d output tokens, %0d direct checks, %0d cycles", tokens_out, checks,
             cycle);
    if (errors != 0) $fatal(1, "FAIL tb_prims: %0d errors", errors);
    $display("PASS tb_prims");
    $finish;
  end

endmodule

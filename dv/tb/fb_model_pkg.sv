`timescale 1ns / 1ps

package fb_model_pkg;
  import fb_pkg::*;
  import fb_mem_pkg::fb_sparse_mem;

  import "DPI-C" function int fb_dpi_fp32_add(input int a, input int b);
  import "DPI-C" function int fb_dpi_fp32_mul(input int a, input int b);
  import "DPI-C" function int fb_dpi_fp32_max(input int a, input int b);
  import "DPI-C" function int fb_dpi_fp32_min(input int a, input int b);
  import "DPI-C" function real fb_dpi_fp32_to_double(input int a);

  typedef fb_token_t fb_tokq_t[$];

  // scanners, writers, intersect units, repeaters, dropper, value units, reducers, merge
  localparam int NUM_MODEL_UNITS = 16;

  // bitvector levels of release 1.1
  localparam int SCAN_MODE_BV = 6;
  localparam int SCAN_MODE_BV_VALUE = 7;
  localparam int WRITER_CTRL_MASK = 4;
  localparam int WRITER_REG_BV_DIM = 7;
  localparam longint unsigned BV_DIM_MAX = 65536;

  function automatic fb_token_t fb_tok(fb_ctl_e ctl, logic [31:0] data = '0);
    fb_token_t t;
    t.ctl = ctl;
    t.data = data;
    return t;
  endfunction

  function automatic bit fb_is_value(fb_token_t t);
    return t.ctl == CTL_DATA || t.ctl == CTL_EMPTY;
  endfunction

  // two or more DATA or EMPTY tokens and no stop before the done: SERR_STOP at the unit that takes it
  function automatic bit fb_stop_free_many(fb_tokq_t q);
    int n = 0;
    foreach (q[i]) begin
      if (q[i].ctl == CTL_DONE) return n > 1;
      if (fb_is_value(q[i])) n++;
      else if (q[i].ctl != CTL_RSVD) return 0;
    end
    return 0;
  endfunction

  function automatic string fb_tok_str(fb_token_t t);
    case (t.ctl)
      CTL_DATA: return $sformatf("%0h", t.data);
      CTL_EMPTY: return "E";
      CTL_DONE: return "D";
      CTL_RSVD: return "R";
      default: return $sformatf("S%0d", fb_stop_level(t.ctl));
    endcase
  endfunction

  function automatic string fb_tokq_str(const ref fb_tokq_t q, input int max_tokens = 64);
    string s = "";
    foreach (q[i]) begin
      if (i == max_tokens) begin
        s = {s, " ..."};
        break;
      end
      s = {s, (i == 0) ? "" : " ", fb_tok_str(q[i])};
    end
    return s;
  endfunction

  // arithmetic

  function automatic logic [31:0] fb_widen(fb_vtype_e vt, logic [31:0] data);
    case (vt)
      VT_BF16: return {data[15:0], 16'h0000};
      VT_INT16: return {{16{data[15]}}, data[15:0]};
      default: return data;
    endcase
  endfunction

  function automatic bit fb_vtype_is_int(fb_vtype_e vt);
    return vt == VT_INT16 || vt == VT_INT32;
  endfunction

  function automatic logic [31:0] fb_alu(fb_alu_op_e op, bit is_int, logic [31:0] a,
                                         logic [31:0] b);
    if (is_int) begin
      case (op)
        OP_MUL: return 32'(signed'(a) * signed'(b));
        OP_ADD: return a + b;
        OP_MAX: return (signed'(a) > signed'(b)) ? a : b;
        default: return (signed'(a) < signed'(b)) ? a : b;
      endcase
    end
    case (op)
      OP_MUL: return fb_dpi_fp32_mul(a, b);
      OP_ADD: return fb_dpi_fp32_add(a, b);
      OP_MAX: return fb_dpi_fp32_max(a, b);
      default: return fb_dpi_fp32_min(a, b);
    endcase
  endfunction

  // outcome of a model run

  class fb_model_result;
    bit           err;
    fb_status_e   status = STATUS_OK;
    int           unit = -1;
    string        why = "";
    bit           hang;
    string        hang_why = "";
    // stream error code, where the failing model gives one
    int           serr = -1;

    function void fail(fb_status_e st, int u, string w);
      if (!err) begin
        err = 1;
        status = st;
        unit = u;
        why = w;
      end
    endfunction

    function void fail_code(fb_status_e st, fb_stream_err_e code, int u, string w);
      if (!err) serr = int'(code);
      fail(st, u, w);
    endfunction

    function void stall(string w);
      if (!hang) begin
        hang = 1;
        hang_why = w;
      end
    endfunction
  endclass

  // one cluster's level-buffer contents as the fill streams leave them

  class fb_model_tiles;
    fb_region_cfg_t region[NUM_TILES][NUM_REGIONS];
    logic [63:0]    words[NUM_TILES][NUM_REGIONS][$];

    function void clear();
      foreach (region[t, r]) begin
        region[t][r] = '0;
        words[t][r].delete();
      end
    endfunction

    // returns 0 and records the error or the stall when the read cannot complete
    function bit read_entry(fb_array_loc_t loc, longint unsigned index, int bytes,
                            fb_model_result res, int unit, output logic [31:0] value);
      int per_word = 8 / bytes;
      longint unsigned offset = index / per_word;
      int lane = int'(index % per_word);
      logic [63:0] w;
      value = '0;
      if (offset >= longint'(region[loc.tile][loc.region].size) * LINE_WORDS) begin
        res.fail_code(STATUS_STREAM, SERR_REGION, unit, $sformatf("read past region t%0d r%0d offset %0d",
                                                                  loc.tile, loc.region, offset));
        return 0;
      end
      if (offset >= words[loc.tile][loc.region].size()) begin
        res.stall($sformatf("read past fill t%0d r%0d offset %0d", loc.tile, loc.region,
                            offset));
        return 0;
      end
      w = words[loc.tile][loc.region][offset];
      value = (bytes == 2) ? 32'(w[lane*16+:16]) : w[lane*32+:32];
      return 1;
    endfunction
  endclass

  // token cursor over an input queue: running out before done means the unit waits forever

  class fb_cursor;
    fb_tokq_t q;
    int       pos;

    function new(fb_tokq_t src);
      q = src;
      pos = 0;
    endfunction

    function bit more();
      return pos < q.size();
    endfunction

    function fb_token_t peek();
      return q[pos];
    endfunction

    function fb_token_t take();
      return q[pos++];
    endfunction
  endclass

  // coordinates of every fiber strictly increase
  function automatic bit in_order(const ref fb_tokq_t q);
    bit have = 0;
    logic [31:0] last;
    foreach (q[i]) begin
      if (q[i].ctl == CTL_DATA) begin
        if (have && q[i].data <= last) return 0;
        have = 1;
        last = q[i].data;
      end else if (fb_is_stop(q[i].ctl)) begin
        have = 0;
      end
    end
    return 1;
  endfunction

  // primitives

  `include "fb_model_gather.svh"

  class fb_model_scanner;
    fb_scanner_cfg_t cfg;
    int              unit;
    fb_model_rows    rows;

    function void emit_fiber(fb_model_tiles tiles, fb_model_result res, logic [31:0] ref_value,
                             ref fb_tokq_t out0, ref fb_tokq_t out1, output bit ok);
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] crd;
      logic [31:0] val;
      int vbytes = cfg.val_wide ? 4 : 2;
      ok = 1;
      case (cfg.mode)
        SCAN_COMPRESSED, SCAN_CMP_VALUE: begin
          if (!tiles.read_entry(cfg.seg, ref_value, 4, res, unit, lo)) begin
            ok = 0;
            return;
          end
          if (!tiles.read_entry(cfg.seg, longint'(ref_value) + 1, 4, res, unit, hi)) begin
            ok = 0;
            return;
          end
          for (longint unsigned p = lo; p < hi; p++) begin
            if (!tiles.read_entry(cfg.crd, p, 4, res, unit, crd)) begin
              ok = 0;
              return;
            end
            out0.push_back(fb_tok(CTL_DATA, crd));
            if (cfg.mode == SCAN_CMP_VALUE) begin
              if (!tiles.read_entry(cfg.val, p, vbytes, res, unit, val)) begin
                ok = 0;
                return;
              end
              out1.push_back(fb_tok(CTL_DATA, val));
            end else begin
              out1.push_back(fb_tok(CTL_DATA, 32'(p)));
            end
          end
        end
        SCAN_DENSE, SCAN_DENSE_VAL: begin
          for (longint unsigned i = 0; i < cfg.dim; i++) begin
            logic [31:0] r = 32'(longint'(ref_value) * cfg.dim + i);
            out0.push_back(fb_tok(CTL_DATA, 32'(i)));
            if (cfg.mode == SCAN_DENSE_VAL) begin
              if (!tiles.read_entry(cfg.val, r, vbytes, res, unit, val)) begin
                ok = 0;
                return;
              end
              out1.push_back(fb_tok(CTL_DATA, val));
            end else begin
              out1.push_back(fb_tok(CTL_DATA, r));
            end
          end
        end
        fb_scan_mode_e'(SCAN_MODE_BV), fb_scan_mode_e'(SCAN_MODE_BV_VALUE): begin
          emit_bitvector(tiles, res, ref_value, out0, out1, ok);
          if (!ok) return;
        end
        SCAN_GATHER: begin
          logic [47:0] at;
          if (rows == null || !rows.take(at)) begin
            res.stall($sformatf("GATHER scanner %0d finds no row", unit));
            ok = 0;
            return;
          end
          for (longint unsigned i = 0; i < cfg.dim; i++) begin
            out0.push_back(fb_tok(CTL_DATA, 32'(i)));
            out1.push_back(fb_tok(CTL_DATA, rows.value(at, i, cfg.val_wide)));
          end
        end
        default: begin
          res.fail(STATUS_STREAM, unit, "scanner mode not modelled");
          ok = 0;
          return;
        end
      endcase
      out0.push_back(fb_tok(CTL_S0));
      out1.push_back(fb_tok(CTL_S0));
    endfunction

    // words of one fiber of a bitvector level
    static function longint unsigned bv_words(longint unsigned dim);
      return (dim + 63) / 64;
    endfunction

    // The first n set bits of fiber r's mask, lowest first. Bits past the n-th are never looked
    // at, so a mask with more set bits than its pair is not an error.
    function void emit_bitvector(fb_model_tiles tiles, fb_model_result res, logic [31:0] ref_value,
                                 ref fb_tokq_t out0, ref fb_tokq_t out1, output bit ok);
      logic [31:0] lo;
      logic [31:0] hi;
      longint unsigned words = bv_words(cfg.dim);
      longint unsigned base = longint'(ref_value) * words;
      longint unsigned k = 0;
      int vbytes = cfg.val_wide ? 4 : 2;
      ok = 1;
      if (!tiles.read_entry(cfg.seg, ref_value, 4, res, unit, lo) ||
          !tiles.read_entry(cfg.seg, longint'(ref_value) + 1, 4, res, unit, hi)) begin
        ok = 0;
        return;
      end
      if (hi <= lo) return;
      for (longint unsigned w = 0; w < words && k < hi - lo; w++) begin
        logic [31:0] half[2];
        logic [63:0] mask;
        for (int h = 0; h < 2; h++) begin
          if (!tiles.read_entry(cfg.crd, 2 * (base + w) + h, 4, res, unit, half[h])) begin
            ok = 0;
            return;
          end
        end
        mask = {half[1], half[0]};
        for (int i = 0; i < 64 && k < hi - lo; i++) begin
          longint unsigned c = 64 * w + i;
          logic [31:0] val;
          if (!mask[i]) continue;
          if (c >= cfg.dim) begin
            res.fail_code(STATUS_STREAM, SERR_REGION, unit, $sformatf("scanner %0d set bit %0d at or above DIM %0d",
                                                                      unit, c, cfg.dim));
            ok = 0;
            return;
          end
          out0.push_back(fb_tok(CTL_DATA, 32'(c)));
          if (int'(cfg.mode) == SCAN_MODE_BV_VALUE) begin
            if (!tiles.read_entry(cfg.val, longint'(lo) + k, vbytes, res, unit, val)) begin
              ok = 0;
              return;
            end
            out1.push_back(fb_tok(CTL_DATA, val));
          end else begin
            out1.push_back(fb_tok(CTL_DATA, 32'(longint'(lo) + k)));
          end
          k++;
        end
      end
      if (k < hi - lo) begin
        res.fail_code(STATUS_STREAM, SERR_REGION, unit, $sformatf("scanner %0d fiber %0d has %0d set bits, pair gives %0d",
                                                                  unit, ref_value, k, hi - lo));
        ok = 0;
      end
    endfunction

    function void run(fb_model_tiles tiles, fb_model_result res, fb_tokq_t in_q,
                      output fb_tokq_t out0, output fb_tokq_t out1);
      fb_cursor in;
      bit ok;
      out0 = {};
      out1 = {};
      if (cfg.root == ROOT_ONCE) in_q = '{fb_tok(CTL_DATA, 0), fb_tok(CTL_DONE)};
      in = new(in_q);
      while (1) begin
        fb_token_t t;
        if (!in.more()) begin
          res.stall($sformatf("scanner %0d input never ends", unit));
          return;
        end
        t = in.take();
        if (cfg.mode == SCAN_LOOKUP) begin
          logic [31:0] val;
          if (t.ctl == CTL_DATA) begin
            if (!tiles.read_entry(cfg.val, t.data, cfg.val_wide ? 4 : 2, res, unit, val)) return;
            out1.push_back(fb_tok(CTL_DATA, val));
          end else if (t.ctl == CTL_EMPTY) begin
            out1.push_back(fb_tok(CTL_DATA, 0));
          end else if (t.ctl == CTL_RSVD) begin
            res.fail(STATUS_STREAM, unit, "reserved token");
            return;
          end else begin
            out1.push_back(t);
            if (t.ctl == CTL_DONE) return;
          end
        end else if (t.ctl == CTL_DATA || (t.ctl == CTL_EMPTY && cfg.root == ROOT_PER_TOKEN)) begin
          emit_fiber(tiles, res, (cfg.root == ROOT_PER_TOKEN) ? 32'd0 : t.data, out0, out1, ok);
          if (!ok) return;
        end else if (t.ctl == CTL_EMPTY) begin
          out0.push_back(fb_tok(CTL_S0));
          out1.push_back(fb_tok(CTL_S0));
        end else if (fb_is_stop(t.ctl)) begin
          if (fb_stop_level(t.ctl) == 2'd3) begin
            res.fail(STATUS_STREAM, unit, "stop above S3");
            return;
          end
          out0.push_back(fb_tok(fb_stop(fb_stop_level(t.ctl) + 2'd1)));
          out1.push_back(fb_tok(fb_stop(fb_stop_level(t.ctl) + 2'd1)));
        end else if (t.ctl == CTL_DONE) begin
          out0.push_back(t);
          out1.push_back(t);
          return;
        end else begin
          res.fail(STATUS_STREAM, unit, "reserved token");
          return;
        end
      end
    endfunction
  endclass

  class fb_model_repeat;
    int unit;

    function void run(fb_model_result res, fb_tokq_t ref_q, fb_tokq_t sig_q, output fb_tokq_t out);
      fb_cursor r = new(ref_q);
      fb_cursor s = new(sig_q);
      out = {};
      while (1) begin
        fb_token_t t;
        fb_token_t u;
        if (!r.more()) begin
          res.stall("repeat ref never ends");
          return;
        end
        t = r.take();
        if (fb_is_value(t)) begin
          while (1) begin
            if (!s.more()) begin
              res.stall("repeat signal never ends");
              return;
            end
            u = s.take();
            if (fb_is_value(u)) begin
              out.push_back(t);
            end else if (u.ctl == CTL_S0) begin
              out.push_back(u);
              break;
            end else begin
              res.fail(STATUS_STREAM, unit, "repeat signal stop mismatch");
              return;
            end
          end
        end else begin
          if (!s.more()) begin
            res.stall("repeat signal never ends");
            return;
          end
          u = s.take();
          if (t.ctl == CTL_DONE && u.ctl == CTL_DONE) begin
            out.push_back(u);
            return;
          end
          if (fb_is_stop(t.ctl) && fb_is_stop(u.ctl) && fb_stop_level(t.ctl) != 2'd3 &&
              fb_stop_level(u.ctl) == fb_stop_level(t.ctl) + 2'd1) begin
            out.push_back(u);
          end else begin
            res.fail(STATUS_STREAM, unit, "repeat stop mismatch");
            return;
          end
        end
      end
    endfunction
  endclass

  class fb_model_isect;
    fb_isect_cfg_t cfg;
    int            unit;

    function void run(fb_model_result res, fb_tokq_t c0_q, fb_tokq_t r0_q, fb_tokq_t c1_q,
                      fb_tokq_t r1_q, output fb_tokq_t crd, output fb_tokq_t ref0,
                      output fb_tokq_t ref1);
      fb_cursor c0;
      fb_cursor r0;
      fb_cursor c1;
      fb_cursor r1;

      // a reference input whose output is disabled is dropped on arrival, whatever it carries
      if (!cfg.ref0_en) r0_q = c0_q;
      if (!cfg.ref1_en) r1_q = c1_q;
      c0 = new(c0_q);
      r0 = new(r0_q);
      c1 = new(c1_q);
      r1 = new(r1_q);
      if (fb_stop_free_many(c0_q) || fb_stop_free_many(c1_q) || fb_stop_free_many(r0_q) ||
          fb_stop_free_many(r1_q)) begin
        res.fail(STATUS_STREAM, unit, "isect input without stops holds several elements");
        return;
      end
      if (!in_order(c0_q) || !in_order(c1_q)) begin
        res.fail(STATUS_STREAM, unit, "isect input coordinates out of order");
        return;
      end
      crd = {};
      ref0 = {};
      ref1 = {};
      while (1) begin
        fb_token_t a;
        fb_token_t b;
        fb_token_t ra;
        fb_token_t rb;
        if (!c0.more() || !c1.more() || !r0.more() || !r1.more()) begin
          res.stall($sformatf("isect %0d input never ends", unit));
          return;
        end
        a = c0.peek();
        b = c1.peek();
        ra = r0.peek();
        rb = r1.peek();
        if (a.ctl inside {CTL_EMPTY, CTL_RSVD} || b.ctl inside {CTL_EMPTY, CTL_RSVD}) begin
          res.fail(STATUS_STREAM, unit, "isect EMPTY or reserved token on a coordinate input");
          return;
        end
        if (a.ctl != ra.ctl || b.ctl != rb.ctl) begin
          res.fail(STATUS_STREAM, unit, "isect crd and ref disagree");
          return;
        end
        if (a.ctl == CTL_DATA && b.ctl == CTL_DATA) begin
          if (a.data == b.data) begin
            crd.push_back(a);
            ref0.push_back(ra);
            ref1.push_back(rb);
            void'(c0.take());
            void'(r0.take());
            void'(c1.take());
            void'(r1.take());
          end else if (a.data < b.data) begin
            if (cfg.union_mode) begin
              crd.push_back(a);
              ref0.push_back(ra);
              ref1.push_back(fb_tok(CTL_EMPTY));
            end
            void'(c0.take());
            void'(r0.take());
          end else begin
            if (cfg.union_mode) begin
              crd.push_back(b);
              ref0.push_back(fb_tok(CTL_EMPTY));
              ref1.push_back(rb);
            end
            void'(c1.take());
            void'(r1.take());
          end
        end else if (a.ctl == CTL_DATA) begin
          if (cfg.union_mode) begin
            crd.push_back(a);
            ref0.push_back(ra);
            ref1.push_back(fb_tok(CTL_EMPTY));
          end
          void'(c0.take());
          void'(r0.take());
        end else if (b.ctl == CTL_DATA) begin
          if (cfg.union_mode) begin
            crd.push_back(b);
            ref0.push_back(fb_tok(CTL_EMPTY));
            ref1.push_back(rb);
          end
          void'(c1.take());
          void'(r1.take());
        end else if (a.ctl == b.ctl && (fb_is_stop(a.ctl) || a.ctl == CTL_DONE)) begin
          crd.push_back(a);
          ref0.push_back(a);
          ref1.push_back(a);
          void'(c0.take());
          void'(r0.take());
          void'(c1.take());
          void'(r1.take());
          if (a.ctl == CTL_DONE) return;
        end else begin
          res.fail(STATUS_STREAM, unit, "isect stop mismatch");
          return;
        end
      end
    endfunction
  endclass

  class fb_model_drop;
    int unit = int'(UNIT_DROP);

    function void run(fb_model_result res, fb_tokq_t outer_q, fb_tokq_t inner_q,
                      output fb_tokq_t outer, output fb_tokq_t inner);
      fb_cursor o = new(outer_q);
      fb_cursor n = new(inner_q);
      outer = {};
      inner = {};
      while (1) begin
        fb_token_t t;
        fb_token_t u;
        if (!o.more()) begin
          res.stall("drop outer never ends");
          return;
        end
        t = o.take();
        if (t.ctl inside {CTL_EMPTY, CTL_RSVD}) begin
          res.fail(STATUS_STREAM, unit, "drop EMPTY or reserved token on the outer input");
          return;
        end
        if (fb_is_value(t)) begin
          fb_tokq_t fiber;
          while (1) begin
            if (!n.more()) begin
              res.stall("drop inner never ends");
              return;
            end
            u = n.take();
            if (u.ctl inside {CTL_EMPTY, CTL_RSVD}) begin
              res.fail(STATUS_STREAM, unit, "drop EMPTY or reserved token on the inner input");
              return;
            end
            fiber.push_back(u);
            if (u.ctl == CTL_S0) break;
            if (!fb_is_value(u)) begin
              res.fail(STATUS_STREAM, unit, "drop inner stop mismatch");
              return;
            end
          end
          if (fiber.size() > 1) begin
            outer.push_back(t);
            foreach (fiber[i]) inner.push_back(fiber[i]);
          end
        end else begin
          if (!n.more()) begin
            res.stall("drop inner never ends");
            return;
          end
          u = n.take();
          if (t.ctl == CTL_DONE && u.ctl == CTL_DONE) begin
            outer.push_back(t);
            inner.push_back(u);
            return;
          end
          if (fb_is_stop(t.ctl) && fb_is_stop(u.ctl) && fb_stop_level(t.ctl) != 2'd3 &&
              fb_stop_level(u.ctl) == fb_stop_level(t.ctl) + 2'd1) begin
            outer.push_back(t);
            inner.push_back(u);
          end else begin
            res.fail(STATUS_STREAM, unit, "drop stop mismatch");
            return;
          end
        end
      end
    endfunction
  endclass

  class fb_model_value;
    fb_value_cfg_t cfg;
    int            unit;

    function void run(fb_model_result res, fb_tokq_t a_q, fb_tokq_t b_q, output fb_tokq_t out);
      fb_cursor a = new(a_q);
      fb_cursor b = new(b_q);
      bit a_int = fb_vtype_is_int(cfg.a_type);
      bit b_int = fb_vtype_is_int(cfg.b_type);
      out = {};
      if (a_int != b_int) begin
        res.fail(STATUS_STREAM, unit, "value type mix");
        return;
      end
      if (fb_stop_free_many(a_q) || fb_stop_free_many(b_q)) begin
        res.fail(STATUS_STREAM, unit, "value input without stops holds several elements");
        return;
      end
      while (1) begin
        fb_token_t t;
        fb_token_t u;
        if (!a.more() || !b.more()) begin
          res.stall("value input never ends");
          return;
        end
        t = a.take();
        u = b.take();
        if (fb_is_value(t) && fb_is_value(u)) begin
          logic [31:0] x = (t.ctl == CTL_EMPTY) ? 32'd0 : fb_widen(cfg.a_type, t.data);
          logic [31:0] y = (u.ctl == CTL_EMPTY) ? 32'd0 : fb_widen(cfg.b_type, u.data);
          out.push_back(fb_tok(CTL_DATA, fb_alu(cfg.op, a_int, x, y)));
        end else if (t.ctl == u.ctl && (fb_is_stop(t.ctl) || t.ctl == CTL_DONE)) begin
          out.push_back(t);
          if (t.ctl == CTL_DONE) return;
        end else begin
          res.fail(STATUS_STREAM, unit, "value stop mismatch");
          return;
        end
      end
    endfunction
  endclass

  class fb_model_reducer;
    fb_reducer_cfg_t cfg;
    int              unit;

    // four accumulators in arrival order, then (acc0 + acc1) + (acc2 + acc3) over those used
    function logic [31:0] reduce(const ref logic [31:0] elems[$]);
      logic [31:0] acc[4];
      int n = elems.size();
      foreach (elems[i]) begin
        if (i < 4) acc[i] = elems[i];
        else acc[i%4] = fb_alu(cfg.op, cfg.int_mode, acc[i%4], elems[i]);
      end
      case (n)
        1: return acc[0];
        2: return fb_alu(cfg.op, cfg.int_mode, acc[0], acc[1]);
        3: return fb_alu(cfg.op, cfg.int_mode, fb_alu(cfg.op, cfg.int_mode, acc[0], acc[1]),
                         acc[2]);
        default:
        return fb_alu(cfg.op, cfg.int_mode, fb_alu(cfg.op, cfg.int_mode, acc[0], acc[1]),
                      fb_alu(cfg.op, cfg.int_mode, acc[2], acc[3]));
      endcase
    endfunction

    function void run(fb_model_result res, fb_tokq_t in_q, output fb_tokq_t out);
      fb_cursor in = new(in_q);
      logic [31:0] elems[$];
      out = {};
      if (fb_stop_free_many(in_q)) begin
        res.fail(STATUS_STREAM, unit, "reducer input without stops holds several elements");
        return;
      end
      while (1) begin
        fb_token_t t;
        if (!in.more()) begin
          res.stall("reducer input never ends");
          return;
        end
        t = in.take();
        if (fb_is_value(t)) begin
          elems.push_back((t.ctl == CTL_EMPTY) ? 32'd0 : t.data);
        end else if (t.ctl == CTL_S0) begin
          if (elems.size() > 0) out.push_back(fb_tok(CTL_DATA, reduce(elems)));
          else if (cfg.empty_zero) out.push_back(fb_tok(CTL_DATA, 0));
          elems.delete();
        end else if (fb_is_stop(t.ctl)) begin
          out.push_back(fb_tok(fb_stop(fb_stop_level(t.ctl) - 2'd1)));
        end else if (t.ctl == CTL_DONE) begin
          // two fibers and no stop above S0 give a stream without stops, reported in place of done
          out.push_back(t);
          if (fb_stop_free_many(out)) begin
            void'(out.pop_back());
            res.fail(STATUS_STREAM, unit, "reducer output without stops holds several elements");
          end
          return;
        end else begin
          res.fail(STATUS_STREAM, unit, "reserved token");
          return;
        end
      end
    endfunction
  endclass

  class fb_model_writer;
    fb_writer_cfg_t cfg;
    int             unit;
    logic [31:0]    arr[3][$];
    bit             done;
    bit             mask;
    logic [31:0]    dim;
    // mask words appended, for the cover points
    logic [63:0]    words[$];

    function bit put(fb_model_result res, fb_array_e a, logic [31:0] v);
      logic [31:0] cap = (a == ARRAY_SEG) ? cfg.seg_cap : (a == ARRAY_CRD) ? cfg.crd_cap : cfg.val_cap;
      if (arr[a].size() >= cap) begin
        res.fail(STATUS_OVERFLOW, unit, $sformatf("writer %0d array %0d past cap %0d", unit, a, cap));
        return 0;
      end
      arr[a].push_back(v);
      return 1;
    endfunction

    function int elem_bytes(fb_array_e a);
      return (a == ARRAY_VAL && !cfg.val_wide) ? 2 : 4;
    endfunction

    function void run(fb_model_result res, fb_tokq_t crd_q, fb_tokq_t val_q);
      fb_cursor c = new(crd_q);
      fb_cursor v = new(val_q);
      foreach (arr[i]) arr[i].delete();
      done = 0;
      if (fb_stop_free_many(val_q) && cfg.mode != WRITE_CRD ||
          fb_stop_free_many(crd_q) && cfg.mode != WRITE_DENSE) begin
        res.fail(STATUS_STREAM, unit, "writer input without stops holds several elements");
        return;
      end
      if (cfg.mode == WRITE_DENSE) begin
        while (1) begin
          fb_token_t t;
          if (!v.more()) begin
            res.stall("writer val never ends");
            return;
          end
          t = v.take();
          if (fb_is_value(t)) begin
            if (!put(res, ARRAY_VAL, (t.ctl == CTL_EMPTY) ? 32'd0 : t.data)) return;
          end else if (t.ctl == CTL_DONE) begin
            done = 1;
            return;
          end
        end
      end
      if (!put(res, ARRAY_SEG, 0)) return;
      if (mask) begin
        run_mask(res, c, v);
        return;
      end
      if (!in_order(crd_q)) begin
        res.fail(STATUS_STREAM, unit, "writer coordinates out of order");
        return;
      end
      while (1) begin
        fb_token_t t;
        fb_token_t u;
        if (!c.more()) begin
          res.stall($sformatf("writer %0d crd never ends", unit));
          return;
        end
        t = c.take();
        if (cfg.mode == WRITE_CRD_VAL) begin
          if (!v.more()) begin
            res.stall($sformatf("writer %0d val never ends", unit));
            return;
          end
          u = v.take();
          if (fb_is_value(t) != fb_is_value(u) || (!fb_is_value(t) && t.ctl != u.ctl)) begin
            res.fail(STATUS_STREAM, unit, "writer crd and val disagree");
            return;
          end
        end
        if (t.ctl == CTL_DATA) begin
          if (!put(res, ARRAY_CRD, t.data)) return;
          if (cfg.mode == WRITE_CRD_VAL) begin
            logic [31:0] x = (u.ctl == CTL_EMPTY) ? 32'd0 : u.data;
            if (!cfg.val_wide) x = 32'(x[15:0]);
            if (!put(res, ARRAY_VAL, x)) return;
          end
        end else if (t.ctl == CTL_S0) begin
          if (!put(res, ARRAY_SEG, 32'(arr[ARRAY_CRD].size()))) return;
        end else if (t.ctl == CTL_DONE) begin
          done = 1;
          return;
        end else if (t.ctl == CTL_RSVD || t.ctl == CTL_EMPTY) begin
          res.fail(STATUS_STREAM, unit, "writer crd token");
          return;
        end
      end
    endfunction

    // one mask word as its two 32-bit entries, low half first
    function bit put_word(fb_model_result res, logic [63:0] word);
      if (arr[ARRAY_CRD].size() + 2 > cfg.crd_cap) begin
        res.fail_code(STATUS_OVERFLOW, SERR_OVERFLOW, unit, $sformatf("writer %0d mask word past CRD_CAP %0d", unit,
                                                                      cfg.crd_cap));
        return 0;
      end
      arr[ARRAY_CRD].push_back(word[31:0]);
      arr[ARRAY_CRD].push_back(word[63:32]);
      words.push_back(word);
      return 1;
    endfunction

    // WRITE_CRD and WRITE_CRD_VAL with mask set: W words a fiber, coordinates counted in SEG
    function void run_mask(fb_model_result res, fb_cursor c, fb_cursor v);
      longint unsigned total = fb_model_scanner::bv_words(dim);
      longint unsigned index = 0;
      logic [63:0]     word = '0;
      longint unsigned count = 0;
      bit              open = 0;
      logic [31:0]     last;
      words.delete();
      while (1) begin
        fb_token_t t;
        fb_token_t u;
        if (!c.more()) begin
          res.stall($sformatf("writer %0d crd never ends", unit));
          return;
        end
        t = c.take();
        if (cfg.mode == WRITE_CRD_VAL) begin
          if (!v.more()) begin
            res.stall($sformatf("writer %0d val never ends", unit));
            return;
          end
          u = v.take();
          if (fb_is_value(t) != fb_is_value(u) || (!fb_is_value(t) && t.ctl != u.ctl)) begin
            res.fail_code(STATUS_STREAM, SERR_STOP, unit, "writer crd and val disagree");
            return;
          end
        end
        if (t.ctl == CTL_DATA) begin
          if (t.data >= dim) begin
            res.fail_code(STATUS_STREAM, SERR_REGION, unit, $sformatf("writer %0d coordinate %0d at or above DIM %0d",
                                                                      unit, t.data, dim));
            return;
          end
          if (open && t.data <= last) begin
            res.fail_code(STATUS_STREAM, SERR_ORDER, unit, "writer coordinates out of order");
            return;
          end
          while (t.data / 64 > index) begin
            if (!put_word(res, word)) return;
            word = '0;
            index++;
          end
          word[t.data%64] = 1'b1;
          last = t.data;
          open = 1;
          count++;
          if (cfg.mode == WRITE_CRD_VAL) begin
            logic [31:0] x = (u.ctl == CTL_EMPTY) ? 32'd0 : u.data;
            if (!cfg.val_wide) x = 32'(x[15:0]);
            if (!put(res, ARRAY_VAL, x)) return;
          end
        end else if (t.ctl == CTL_S0) begin
          while (index < total) begin
            if (!put_word(res, word)) return;
            word = '0;
            index++;
          end
          index = 0;
          open = 0;
          if (!put(res, ARRAY_SEG, 32'(count))) return;
        end else if (fb_is_stop(t.ctl) || t.ctl == CTL_DONE) begin
          if (open) begin
            res.fail_code(STATUS_STREAM, SERR_STOP, unit, $sformatf("writer %0d %s inside an open fiber", unit,
                                                                    fb_tok_str(t)));
            return;
          end
          if (t.ctl == CTL_DONE) begin
            done = 1;
            return;
          end
        end else begin
          res.fail(STATUS_STREAM, unit, "writer crd token");
          return;
        end
      end
    endfunction
  endclass

  `include "fb_model_merge.svh"

  // configuration image of one cluster, decoded from configuration writes

  class fb_model_config;
    fb_scanner_cfg_t   scanner[NUM_SCANNERS];
    fb_writer_cfg_t    writer[NUM_WRITERS];
    bit                writer_mask[NUM_WRITERS];
    logic [31:0]       writer_dim[NUM_WRITERS];
    fb_isect_cfg_t     isect[NUM_ISECTS];
    fb_repeat_cfg_t    rep[NUM_REPEATS];
    fb_drop_cfg_t      drop;
    fb_value_cfg_t     value[NUM_VALUES];
    fb_reducer_cfg_t   reducer[NUM_REDUCERS];
    fb_merge_cfg_t     merge;
    logic [XBAR_SEL_W-1:0] sel[XBAR_DSTS];
    fb_region_cfg_t    region[NUM_TILES][NUM_REGIONS];
    fb_rd_stream_cfg_t rd[RD_STREAMS];
    fb_wr_stream_cfg_t wr[WR_STREAMS];
    fb_cluster_cfg_t   cluster;
    bit                bad_addr;
    int                code;
    int                fail_unit;
    string             fail_why;
    fb_lane_mode_e     lane[RING_LANES];
    // neighbours in the job's run, null outside it
    fb_model_config    below;
    fb_model_config    above;
    bit                reducer_mul;
    int                bad_unit;
    logic [15:0]       bad_cfg_addr;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (scanner[i]) scanner[i] = '0;
      foreach (writer[i]) writer[i] = '0;
      foreach (writer_mask[i]) writer_mask[i] = 0;
      foreach (writer_dim[i]) writer_dim[i] = '0;
      foreach (isect[i]) isect[i] = '0;
      foreach (rep[i]) rep[i] = '0;
      drop = '0;
      foreach (value[i]) value[i] = '0;
      foreach (reducer[i]) reducer[i] = '0;
      merge = '0;
      foreach (sel[i]) sel[i] = XBAR_NONE;
      foreach (region[t, r]) region[t][r] = '0;
      foreach (rd[i]) rd[i] = '0;
      foreach (wr[i]) wr[i] = '0;
      cluster = '0;
      bad_addr = 0;
      foreach (lane[l]) lane[l] = LANE_OFF;
      reducer_mul = 0;
      bad_unit = -1;
    endfunction

    function void flag_bad(logic [15:0] addr);
      if (!bad_addr) begin
        bad_addr = 1;
        bad_cfg_addr = addr;
        bad_unit = int'(addr[15:10]);
      end
    endfunction

    function void write(logic [15:0] addr, logic [31:0] data);
      int unsigned unit = addr[15:10];
      int unsigned r = addr[9:0];
      fb_array_loc_t loc = fb_array_loc_t'(data[4:0]);
      if (unit < 4) begin
        case (r)
          0: begin
            scanner[unit].enable = data[0];
            scanner[unit].mode = fb_scan_mode_e'(data[3:1]);
            scanner[unit].root = fb_root_mode_e'(data[5:4]);
            scanner[unit].out0_en = data[6];
            scanner[unit].out1_en = data[7];
            scanner[unit].val_wide = data[8];
          end
          1: scanner[unit].seg = loc;
          2: scanner[unit].crd = loc;
          3: scanner[unit].val = loc;
          4: scanner[unit].dim = data;
          default: flag_bad(addr);
        endcase
      end else if (unit < 6) begin
        int w = unit - 4;
        case (r)
          0: begin
            writer[w].enable = data[0];
            writer[w].mode = fb_write_mode_e'(data[2:1]);
            writer[w].val_wide = data[3];
            writer_mask[w] = data[WRITER_CTRL_MASK];
          end
          1: writer[w].seg = loc;
          2: writer[w].crd = loc;
          3: writer[w].val = loc;
          4: writer[w].seg_cap = data;
          5: writer[w].crd_cap = data;
          6: writer[w].val_cap = data;
          WRITER_REG_BV_DIM: writer_dim[w] = data;
          default: flag_bad(addr);
        endcase
      end else if (unit < 8) begin
        if (r != 0) flag_bad(addr);
        else isect[unit-6] = fb_isect_cfg_t'({data[0], data[1], data[2], data[3], data[4]});
      end else if (unit < 10) begin
        if (r != 0) flag_bad(addr);
        else rep[unit-8].enable = data[0];
      end else if (unit == 10) begin
        if (r != 0) flag_bad(addr);
        else drop = fb_drop_cfg_t'({data[0], data[1], data[2]});
      end else if (unit < 13) begin
        if (r != 0) flag_bad(addr);
        else begin
          value[unit-11].enable = data[0];
          value[unit-11].op = fb_alu_op_e'(data[2:1]);
          value[unit-11].a_type = fb_vtype_e'(data[4:3]);
          value[unit-11].b_type = fb_vtype_e'(data[6:5]);
        end
      end else if (unit < 15) begin
        if (r != 0) flag_bad(addr);
        else begin
          reducer[unit-13].enable = data[0];
          reducer[unit-13].op = fb_alu_op_e'(data[2:1]);
          reducer[unit-13].int_mode = data[3];
          reducer[unit-13].empty_zero = data[4];
        end
      end else if (unit == 15) begin
        if (r == 0) begin
          merge.enable = data[0];
          merge.mode = fb_merge_mode_e'(data[1]);
          merge.int_mode = data[2];
          merge.columns = data[13:3];
          merge.crd_en = data[14];
          merge.val_en = data[15];
        end else if (r == 1) merge.spill = loc;
        else flag_bad(addr);
      end else if (unit == 16) begin
        if (r < XBAR_DSTS) sel[r] = data[5:0];
        else flag_bad(addr);
      end else if (unit >= 17 && unit < 21) begin
        int t = unit - 17;
        if (r >= NUM_REGIONS * 2) flag_bad(addr);
        else if (r % 2 == 0) region[t][r/2].base = data[9:0];
        else begin
          region[t][r/2].kind = fb_region_kind_e'(data[18:16]);
          region[t][r/2].size = data[10:0];
        end
      end else if (unit == 21) begin
        int s = r / 8;
        if (s >= RD_STREAMS) flag_bad(addr);
        else begin
          case (r % 8)
            0: rd[s].addr[31:0] = data;
            1: rd[s].addr[47:32] = data[15:0];
            2: rd[s].len = data;
            3: begin
              rd[s].kind = fb_rd_kind_e'(data[1:0]);
              rd[s].dst.tile = data[3:2];
              rd[s].dst.region = data[6:4];
            end
            4: rd[s].gather_src = data[7:0];
            5: rd[s].row_bytes = data[15:0];
            6: rd[s].stride = data;
            default: ;
          endcase
        end
      end else if (unit == 22) begin
        int s = r / 4;
        if (s >= WR_STREAMS) flag_bad(addr);
        else begin
          case (r % 4)
            0: wr[s].addr[31:0] = data;
            1: wr[s].addr[47:32] = data[15:0];
            2: begin
              wr[s].enable = data[0];
              wr[s].writer = {1'b0, data[1]};
              wr[s].array = fb_array_e'(data[3:2]);
              wr[s].src.tile = data[5:4];
              wr[s].src.region = data[8:6];
            end
            default: ;
          endcase
        end
      end else if (unit == 23) begin
        if (r >= RING_LANES) flag_bad(addr);
        else lane[r] = fb_lane_mode_e'(data[1:0]);
      end else if (unit == 24) begin
        if (r != 0) flag_bad(addr);
        else begin
          cluster.writer_sink = data[1:0];
          cluster.gather_sink = data[2];
        end
      end else begin
        flag_bad(addr);
      end
    endfunction

    // input destinations a unit consumes, and output sources it drives
    function void unit_ports(int u, output int ins[$], output int outs[$], output bit en);
      ins = {};
      outs = {};
      en = 0;
      if (u < 4) begin
        en = scanner[u].enable;
        if (scanner[u].root != ROOT_ONCE) ins.push_back(DST_SCANNER + u);
        if (scanner[u].out0_en) outs.push_back(SRC_SCANNER + 2 * u);
        if (scanner[u].out1_en) outs.push_back(SRC_SCANNER + 2 * u + 1);
      end else if (u < 6) begin
        int w = u - 4;
        en = writer[w].enable;
        if (writer[w].mode != WRITE_DENSE) ins.push_back(DST_WRITER + 2 * w);
        if (writer[w].mode != WRITE_CRD) ins.push_back(DST_WRITER + 2 * w + 1);
      end else if (u < 8) begin
        int i = u - 6;
        en = isect[i].enable;
        for (int k = 0; k < 4; k++) ins.push_back(DST_ISECT + 4 * i + k);
        if (isect[i].crd_en) outs.push_back(SRC_ISECT + 3 * i);
        if (isect[i].ref0_en) outs.push_back(SRC_ISECT + 3 * i + 1);
        if (isect[i].ref1_en) outs.push_back(SRC_ISECT + 3 * i + 2);
      end else if (u < 10) begin
        en = rep[u-8].enable;
        ins.push_back(DST_REPEAT + 2 * (u - 8));
        ins.push_back(DST_REPEAT + 2 * (u - 8) + 1);
        outs.push_back(SRC_REPEAT + u - 8);
      end else if (u == 10) begin
        en = drop.enable;
        ins.push_back(DST_DROP);
        ins.push_back(DST_DROP + 1);
        if (drop.outer_en) outs.push_back(SRC_DROP);
        if (drop.inner_en) outs.push_back(SRC_DROP + 1);
      end else if (u < 13) begin
        en = value[u-11].enable;
        ins.push_back(DST_VALUE + 2 * (u - 11));
        ins.push_back(DST_VALUE + 2 * (u - 11) + 1);
        outs.push_back(SRC_VALUE + u - 11);
      end else if (u < 15) begin
        en = reducer[u-13].enable;
        ins.push_back(DST_REDUCER + u - 13);
        outs.push_back(SRC_REDUCER + u - 13);
      end else if (u == 15) begin
        en = merge.enable;
        ins.push_back(DST_MERGE);
        ins.push_back(DST_MERGE + 1);
        if (merge.crd_en) outs.push_back(SRC_MERGE);
        if (merge.val_en) outs.push_back(SRC_MERGE + 1);
      end
    endfunction

    // element bytes of a writer array
    function int unsigned array_bytes(int w, fb_array_e a);
      return (a == ARRAY_VAL && !writer[w].val_wide) ? 2 : 4;
    endfunction

    // arrays an enabled writer writes in its mode
    function bit writer_uses(int w, fb_array_e a);
      if (!writer[w].enable) return 0;
      case (writer[w].mode)
        WRITE_CRD: return a != ARRAY_VAL;
        WRITE_CRD_VAL: return 1;
        WRITE_DENSE: return a == ARRAY_VAL;
        default: return 0;
      endcase
    endfunction

    function fb_array_loc_t writer_loc(int w, fb_array_e a);
      case (a)
        ARRAY_SEG: return writer[w].seg;
        ARRAY_CRD: return writer[w].crd;
        default: return writer[w].val;
      endcase
    endfunction

    function longint unsigned writer_cap(int w, fb_array_e a);
      case (a)
        ARRAY_SEG: return writer[w].seg_cap;
        ARRAY_CRD: return writer[w].crd_cap;
        default: return writer[w].val_cap;
      endcase
    endfunction

    // returns 1 with the unit and the reason when the load must be rejected
    function bit check(output int unit, output string why);
      bit bad = find_failure();
      unit = fail_unit;
      why = fail_why;
      return bad;
    endfunction

    // the configuration checks in code order; the first failure sets code, fail_unit and fail_why
    function bit find_failure();
      code = 0;
      fail_unit = -1;
      fail_why = "";

      // 1: unknown address
      if (bad_addr) return flag(1, bad_unit, $sformatf("unknown configuration address %04h", bad_cfg_addr));

      // 2 and 3: regions past their tile or overlapping
      foreach (region[t, r]) begin
        if (region[t][r].kind == REGION_OFF) continue;
        if (int'(region[t][r].base) + int'(region[t][r].size) > 1024) begin
          return flag(2, UNIT_TILE + t, $sformatf("region t%0d r%0d past its tile", t, r));
        end
      end
      foreach (region[t]) begin
        for (int r = 0; r < NUM_REGIONS; r++) begin
          if (region[t][r].kind == REGION_OFF || region[t][r].size == 0) continue;
          for (int q = r + 1; q < NUM_REGIONS; q++) begin
            int a0 = region[t][r].base;
            int a1 = a0 + region[t][r].size;
            int b0 = region[t][q].base;
            int b1 = b0 + region[t][q].size;
            if (region[t][q].kind == REGION_OFF || region[t][q].size == 0) continue;
            if (a0 < b1 && b0 < a1) begin
              return flag(3, UNIT_TILE + t, $sformatf("regions t%0d r%0d and r%0d overlap", t, r, q));
            end
          end
        end
      end

      // 4 and 5: enabled units with an unrouted input or an unused output
      for (int u = 0; u < NUM_MODEL_UNITS; u++) begin
        int ins[$];
        int outs[$];
        bit en;
        unit_ports(u, ins, outs, en);
        if (!en) continue;
        foreach (ins[k]) begin
          if (sel[ins[k]] == XBAR_NONE) begin
            return flag(4, u, $sformatf("unit %0d input at destination %0d unrouted", u, ins[k]));
          end
        end
      end
      foreach (lane[l]) begin
        if (lane[l] == LANE_INJECT && sel[DST_RING+l] == XBAR_NONE) begin
          return flag(4, UNIT_RING, $sformatf("inject lane %0d unrouted", l));
        end
      end
      for (int u = 0; u < NUM_MODEL_UNITS; u++) begin
        int ins[$];
        int outs[$];
        bit en;
        unit_ports(u, ins, outs, en);
        if (!en) continue;
        foreach (outs[k]) begin
          bit used = 0;
          foreach (sel[d]) if (sel[d] == outs[k]) used = 1;
          if (!used) return flag(5, u, $sformatf("unit %0d output source %0d unrouted", u, outs[k]));
        end
      end

      foreach (lane[l]) begin
        bit used = 0;
        foreach (sel[d]) if (sel[d] == SRC_RING + l) used = 1;
        if (lane[l] == LANE_EJECT && !used) return flag(5, UNIT_RING, $sformatf("eject lane %0d unrouted", l));
      end

      // 6: routes from above 31
      foreach (sel[d]) begin
        if (sel[d] == XBAR_NONE) continue;
        if (sel[d] >= XBAR_SRCS) begin
          return flag(6, UNIT_XBAR, $sformatf("route %0d from %0d", d, sel[d]));
        end
      end

      // 7 and 8: fill streams
      foreach (rd[s]) begin
        fb_region_cfg_t rc = region[rd[s].dst.tile][rd[s].dst.region];
        if (rd[s].kind != RD_FILL) continue;
        if (rd[s].len > longint'(rc.size) * 32) return flag(7, UNIT_RDSTREAM, "fill stream longer than its region");
      end
      foreach (rd[s]) begin
        fb_region_cfg_t rc = region[rd[s].dst.tile][rd[s].dst.region];
        if (rd[s].kind != RD_FILL) continue;
        if (rc.kind != REGION_INPUT) return flag(8, UNIT_RDSTREAM, "fill stream region not an input");
      end

      // 9: write streams
      foreach (wr[s]) begin
        if (wr[s].enable && region[wr[s].src.tile][wr[s].src.region].kind != REGION_OUTPUT) begin
          return flag(9, UNIT_WRSTREAM, "write stream region not an output");
        end
      end

      // 10: gather streams, regions and scanners
      begin
        int    gather_unit;
        string gather_why;
        if (fb_model_gather::failure(this, gather_unit, gather_why)) return flag(10, gather_unit, gather_why);
      end

      // 11: reserved values
      foreach (scanner[u]) begin
        if (!scanner[u].enable) continue;
        if (int'(scanner[u].root) == 3) return flag(11, u, "reserved root mode");
        if (scanner[u].mode == SCAN_LOOKUP && scanner[u].out0_en) return flag(11, u, "LOOKUP with out0");
      end
      foreach (writer[w]) if (writer[w].enable && int'(writer[w].mode) == 3) return flag(11, UNIT_WRITER + w, "reserved writer mode");
      foreach (reducer[i]) if (reducer[i].enable && reducer[i].op == OP_MUL) return flag(11, UNIT_REDUCER + i, "reducer MUL");
      foreach (region[t, r]) if (int'(region[t][r].kind) > 4) return flag(11, UNIT_TILE + t, "reserved region kind");
      foreach (rd[s]) if (int'(rd[s].kind) == 3) return flag(11, UNIT_RDSTREAM, "reserved read stream kind");
      foreach (wr[s]) if (wr[s].enable && int'(wr[s].array) == 3) return flag(11, UNIT_WRSTREAM, "reserved array");

      // 12: output regions and the arrays of enabled writers
      foreach (region[t, r]) begin
        if (region[t][r].kind == REGION_OUTPUT && region[t][r].size == 0) begin
          return flag(12, UNIT_TILE + t, $sformatf("output region t%0d r%0d of size 0", t, r));
        end
      end
      foreach (writer[w]) begin
        for (int a = 0; a < 3; a++) begin
          fb_array_loc_t l;
          fb_region_cfg_t rc;
          if (!writer_uses(w, fb_array_e'(a))) continue;
          l = writer_loc(w, fb_array_e'(a));
          rc = region[l.tile][l.region];
          if (rc.kind != REGION_OUTPUT) return flag(12, UNIT_WRITER + w, $sformatf("writer %0d array %0d not in an output region", w, a));
          if (rc.size < 8 && writer_cap(w, fb_array_e'(a)) * array_bytes(w, fb_array_e'(a)) > longint'(rc.size) * 32) begin
            return flag(12, UNIT_WRITER + w, $sformatf("writer %0d array %0d outgrows a region of %0d lines", w, a, rc.size));
          end
        end
      end

      // 13: merge-accumulator row length or SPILL region
      if (merge.enable && merge.mode == MERGE_DENSE && (merge.columns == 0 || merge.columns > MERGE_COLUMNS_MAX)) begin
        return flag(13, UNIT_MERGE, $sformatf("merge columns %0d", merge.columns));
      end
      if (merge.enable && merge.mode == MERGE_SORTED) begin
        fb_region_cfg_t rc = region[merge.spill.tile][merge.spill.region];
        if (rc.kind != REGION_SPILL || rc.size == 0) return flag(13, UNIT_MERGE, "merge SPILL location not a SPILL region");
      end

      // 14: ring lanes that leave the run or whose ends disagree, and routes to or from idle lanes
      foreach (lane[l]) begin
        bit up = l < NUM_RING_LANES;
        fb_model_config next = up ? above : below;
        fb_model_config previous = up ? below : above;
        bit sends = lane[l] inside {LANE_PASS, LANE_INJECT};
        bit receives = lane[l] inside {LANE_PASS, LANE_EJECT};
        bit used = 0;
        foreach (sel[d]) if (sel[d] == SRC_RING + l) used = 1;
        if (sends && (next == null || !(next.lane[l] inside {LANE_PASS, LANE_EJECT}))) begin
          return flag(14, UNIT_RING, $sformatf("lane %0d sends to no receiver", l));
        end
        if (receives && (previous == null || !(previous.lane[l] inside {LANE_PASS, LANE_INJECT}))) begin
          return flag(14, UNIT_RING, $sformatf("lane %0d receives from no sender", l));
        end
        if (sel[DST_RING+l] != XBAR_NONE && lane[l] != LANE_INJECT) begin
          return flag(14, UNIT_RING, $sformatf("route to lane %0d, which does not inject", l));
        end
        if (used && lane[l] != LANE_EJECT) begin
          return flag(14, UNIT_RING, $sformatf("route from lane %0d, which does not eject", l));
        end
      end

      // 15: arrays that an enabled scanner reads, outside INPUT regions
      foreach (scanner[u]) begin
        for (int a = 0; a < 3; a++) begin
          fb_array_loc_t l;
          if (!scanner_reads(u, fb_array_e'(a))) continue;
          l = scanner_loc(u, fb_array_e'(a));
          if (region[l.tile][l.region].kind != REGION_INPUT) begin
            return flag(15, UNIT_SCANNER + u, $sformatf("scanner %0d array %0d not in an input region", u, a));
          end
        end
      end

      // 16: write streams whose source is not the location of the array they name, or that name
      // an array its writer does not use
      foreach (wr[s]) begin
        fb_array_loc_t l;
        if (!wr[s].enable) continue;
        l = writer_loc(int'(wr[s].writer), wr[s].array);
        if (wr[s].src != l || !writer_uses(int'(wr[s].writer), wr[s].array)) return flag(16, UNIT_WRSTREAM, $sformatf("write stream %0d not at its array's location", s));
      end

      // 17: two write streams on one array
      foreach (wr[s]) begin
        if (!wr[s].enable) continue;
        for (int q = s + 1; q < WR_STREAMS; q++) begin
          if (wr[q].enable && wr[q].writer == wr[s].writer && wr[q].array == wr[s].array) begin
            return flag(17, UNIT_WRSTREAM, $sformatf("write streams %0d and %0d name one array", s, q));
          end
        end
      end

      // 18: OUTPUT regions that hold two used arrays
      foreach (region[t, r]) begin
        int held = 0;
        if (region[t][r].kind != REGION_OUTPUT) continue;
        foreach (writer[w]) begin
          for (int a = 0; a < 3; a++) begin
            fb_array_loc_t l = writer_loc(w, fb_array_e'(a));
            if (writer_uses(w, fb_array_e'(a)) && l.tile == t && l.region == r) held++;
          end
        end
        if (held > 1) return flag(18, UNIT_TILE + t, $sformatf("output region t%0d r%0d holds %0d arrays", t, r, held));
      end

      // 19: used arrays that can outgrow their region and have no write stream
      foreach (writer[w]) begin
        for (int a = 0; a < 3; a++) begin
          fb_array_loc_t  l;
          fb_region_cfg_t rc;
          bit             drained = 0;
          if (!writer_uses(w, fb_array_e'(a))) continue;
          l = writer_loc(w, fb_array_e'(a));
          rc = region[l.tile][l.region];
          if (writer_cap(w, fb_array_e'(a)) * array_bytes(w, fb_array_e'(a)) <= longint'(rc.size) * 32) continue;
          foreach (wr[s]) if (wr[s].enable && int'(wr[s].writer) == w && int'(wr[s].array) == a) drained = 1;
          if (!drained) return flag(19, UNIT_WRITER + w, $sformatf("writer %0d array %0d can outgrow its region, no stream", w, a));
        end
      end

      // 20: bitvector units out of range, scanners first
      foreach (scanner[u]) begin
        if (!scanner[u].enable || !scanner_bitvector(u)) continue;
        if (scanner[u].dim == 0 || scanner[u].dim > BV_DIM_MAX) return flag(20, UNIT_SCANNER + u, $sformatf("scanner %0d DIM %0d", u, scanner[u].dim));
      end
      foreach (writer[w]) begin
        if (!writer[w].enable || !writer_mask[w]) continue;
        if (writer_dim[w] == 0 || writer_dim[w] > BV_DIM_MAX) return flag(20, UNIT_WRITER + w, $sformatf("writer %0d DIM %0d", w, writer_dim[w]));
        if (writer[w].mode == WRITE_DENSE) return flag(20, UNIT_WRITER + w, $sformatf("writer %0d mask in WRITE_DENSE", w));
      end
      return 0;
    endfunction

    function bit scanner_bitvector(int u);
      return int'(scanner[u].mode) inside {SCAN_MODE_BV, SCAN_MODE_BV_VALUE};
    endfunction

    // arrays an enabled scanner reads in its mode
    function bit scanner_reads(int u, fb_array_e a);
      if (!scanner[u].enable) return 0;
      case (scanner[u].mode)
        SCAN_COMPRESSED, fb_scan_mode_e'(SCAN_MODE_BV): return a != ARRAY_VAL;
        SCAN_CMP_VALUE, fb_scan_mode_e'(SCAN_MODE_BV_VALUE): return 1;
        SCAN_DENSE_VAL, SCAN_LOOKUP: return a == ARRAY_VAL;
        default: return 0;
      endcase
    endfunction

    function fb_array_loc_t scanner_loc(int u, fb_array_e a);
      case (a)
        ARRAY_SEG: return scanner[u].seg;
        ARRAY_CRD: return scanner[u].crd;
        default: return scanner[u].val;
      endcase
    endfunction

    function bit flag(int c, int u, string w);
      code = c;
      fail_unit = u;
      fail_why = w;
      return 1;
    endfunction
  endclass

  // one cluster of one job, evaluated along its routes

  class fb_model_cluster;
    fb_model_config  cfg;
    fb_model_tiles   tiles;
    fb_model_result  res;
    fb_tokq_t        src_q[XBAR_SRCS];
    bit              src_ready[XBAR_SRCS];
    fb_model_writer  writer[NUM_WRITERS];
    fb_model_merge   merge;
    int unsigned     tokens;
    fb_model_rows    rows[NUM_TILES][NUM_REGIONS];
    bit              gather_done[NUM_GATHERS];

    function new();
      tiles = new();
      res = new();
      merge = new();
      foreach (writer[i]) writer[i] = new();
    endfunction

    function fb_tokq_t in_q(int dst);
      if (cfg.sel[dst] == XBAR_NONE || cfg.sel[dst] >= XBAR_SRCS) return {};
      return src_q[cfg.sel[dst]];
    endfunction

    function bit in_ready(int dst);
      if (cfg.sel[dst] == XBAR_NONE || cfg.sel[dst] >= XBAR_SRCS) return 1;
      return src_ready[cfg.sel[dst]];
    endfunction

    function void fill(fb_sparse_mem mem);
      tiles.clear();
      foreach (cfg.region[t, r]) tiles.region[t][r] = cfg.region[t][r];
      foreach (cfg.rd[s]) begin
        longint unsigned beats;
        if (cfg.rd[s].kind != RD_FILL) continue;
        beats = (longint'(cfg.rd[s].len) + 31) / 32;
        for (longint unsigned w = 0; w < beats * 4; w++) begin
          logic [63:0] word;
          for (int b = 0; b < 8; b++) word[b*8+:8] = mem.rd8(cfg.rd[s].addr + w * 8 + b);
          tiles.words[cfg.rd[s].dst.tile][cfg.rd[s].dst.region].push_back(word);
        end
      end
    endfunction

    function void run(fb_sparse_mem mem);
      bit done_unit[NUM_MODEL_UNITS];
      bit progress = 1;
      fill(mem);
      foreach (src_q[i]) begin
        src_q[i].delete();
        src_ready[i] = 0;
      end
      foreach (done_unit[u]) done_unit[u] = 0;
      foreach (rows[t, r]) begin
        rows[t][r] = new();
        rows[t][r].mem = mem;
      end
      foreach (gather_done[g]) gather_done[g] = 0;
      while (progress && !res.err) begin
        progress = 0;
        if (run_gathers()) progress = 1;
        for (int u = 0; u < NUM_MODEL_UNITS; u++) begin
          int ins[$];
          int outs[$];
          bit en;
          bit ready = 1;
          if (done_unit[u]) continue;
          cfg.unit_ports(u, ins, outs, en);
          if (!en) begin
            done_unit[u] = 1;
            continue;
          end
          foreach (ins[k]) if (!in_ready(ins[k])) ready = 0;
          if (u < NUM_SCANNERS && cfg.scanner[u].mode == SCAN_GATHER && !rows_ready(u)) ready = 0;
          if (!ready) continue;
          eval_unit(u);
          done_unit[u] = 1;
          progress = 1;
        end
      end
      foreach (done_unit[u]) begin
        int ins[$];
        int outs[$];
        bit en;
        cfg.unit_ports(u, ins, outs, en);
        if (en && !done_unit[u]) res.stall($sformatf("unit %0d never gets a whole input", u));
      end
      for (int w = 0; w < NUM_WRITERS; w++) begin
        if (cfg.writer[w].enable && cfg.cluster.writer_sink[w] && !writer[w].done) begin
          res.stall($sformatf("sink writer %0d never done", w));
        end
      end
      for (int g = 0; g < NUM_GATHERS; g++) begin
        if (cfg.cluster.gather_sink && cfg.sel[DST_GATHER+g] != XBAR_NONE && !gather_done[g]) begin
          res.stall($sformatf("gather input %0d never done", g));
        end
      end
      tokens = 0;
      foreach (src_q[i]) tokens += src_q[i].size();
    endfunction

    function void eval_unit(int u);
      if (u < 4) begin
        fb_model_scanner s = new();
        fb_tokq_t o0;
        fb_tokq_t o1;
        s.cfg = cfg.scanner[u];
        s.unit = u;
        s.rows = rows[cfg.scanner[u].val.tile][cfg.scanner[u].val.region];
        s.run(tiles, res, in_q(DST_SCANNER + u), o0, o1);
        set_src(SRC_SCANNER + 2 * u, o0);
        set_src(SRC_SCANNER + 2 * u + 1, o1);
      end else if (u < 6) begin
        int w = u - 4;
        writer[w].cfg = cfg.writer[w];
        writer[w].mask = cfg.writer_mask[w];
        writer[w].dim = cfg.writer_dim[w];
        writer[w].unit = u;
        writer[w].run(res, in_q(DST_WRITER + 2 * w), in_q(DST_WRITER + 2 * w + 1));
      end else if (u < 8) begin
        fb_model_isect m = new();
        fb_tokq_t c;
        fb_tokq_t r0;
        fb_tokq_t r1;
        int i = u - 6;
        m.cfg = cfg.isect[i];
        m.unit = u;
        m.run(res, in_q(DST_ISECT + 4 * i), in_q(DST_ISECT + 4 * i + 1), in_q(DST_ISECT + 4 * i + 2),
              in_q(DST_ISECT + 4 * i + 3), c, r0, r1);
        set_src(SRC_ISECT + 3 * i, c);
        set_src(SRC_ISECT + 3 * i + 1, r0);
        set_src(SRC_ISECT + 3 * i + 2, r1);
      end else if (u < 10) begin
        fb_model_repeat m = new();
        fb_tokq_t o;
        m.unit = u;
        m.run(res, in_q(DST_REPEAT + 2 * (u - 8)), in_q(DST_REPEAT + 2 * (u - 8) + 1), o);
        set_src(SRC_REPEAT + u - 8, o);
      end else if (u == 10) begin
        fb_model_drop m = new();
        fb_tokq_t o;
        fb_tokq_t n;
        m.run(res, in_q(DST_DROP), in_q(DST_DROP + 1), o, n);
        set_src(SRC_DROP, o);
        set_src(SRC_DROP + 1, n);
      end else if (u < 13) begin
        fb_model_value m = new();
        fb_tokq_t o;
        m.cfg = cfg.value[u-11];
        m.unit = u;
        m.run(res, in_q(DST_VALUE + 2 * (u - 11)), in_q(DST_VALUE + 2 * (u - 11) + 1), o);
        set_src(SRC_VALUE + u - 11, o);
      end else if (u < 15) begin
        fb_model_reducer m = new();
        fb_tokq_t o;
        m.cfg = cfg.reducer[u-13];
        m.unit = u;
        m.run(res, in_q(DST_REDUCER + u - 13), o);
        set_src(SRC_REDUCER + u - 13, o);
      end else begin
        fb_tokq_t c;
        fb_tokq_t v;
        fb_array_loc_t l = cfg.merge.spill;
        merge.cfg = cfg.merge;
        merge.spill_lines = cfg.region[l.tile][l.region].size;
        merge.run(res, in_q(DST_MERGE), in_q(DST_MERGE + 1), c, v);
        set_src(SRC_MERGE, c);
        set_src(SRC_MERGE + 1, v);
      end
    endfunction

    // gather front ends whose reference stream is whole; returns 1 when one ran
    function bit run_gathers();
      bit ran = 0;
      for (int g = 0; g < NUM_GATHERS; g++) begin
        int s;
        if (gather_done[g] || cfg.sel[DST_GATHER+g] == XBAR_NONE || !in_ready(DST_GATHER + g)) continue;
        gather_done[g] = 1;
        ran = 1;
        s = fb_model_gather::stream_of(cfg, g);
        if (s < 0) continue;
        fb_model_gather::run(cfg, res, g, in_q(DST_GATHER + g), rows[cfg.rd[s].dst.tile][cfg.rd[s].dst.region]);
      end
      return ran;
    endfunction

    // a GATHER scanner runs once every row for its region has been issued
    function bit rows_ready(int u);
      int s = fb_model_gather::stream_into(cfg, cfg.scanner[u].val);
      if (s < 0) return 0;
      return gather_done[cfg.rd[s].gather_src[0]];
    endfunction

    // a stream that stops short of done leaves its consumers waiting
    function void set_src(int s, fb_tokq_t q);
      src_q[s] = q;
      src_ready[s] = 1;
    endfunction

    function int unsigned count(int w, fb_array_e a);
      if (!cfg.writer[w].enable) return 0;
      return writer[w].arr[a].size();
    endfunction

    // bytes the write streams leave in memory
    function void write_back(fb_sparse_mem mem);
      foreach (cfg.wr[s]) begin
        int w;
        fb_array_e a;
        int eb;
        if (!cfg.wr[s].enable) continue;
        w = cfg.wr[s].writer;
        a = cfg.wr[s].array;
        eb = writer[w].elem_bytes(a);
        foreach (writer[w].arr[a][i]) begin
          for (int b = 0; b < eb; b++) mem.wr8(cfg.wr[s].addr + i * eb + b, writer[w].arr[a][i][b*8+:8]);
        end
      end
    endfunction
  endclass

  `include "fb_model_ring.svh"

endpackage

// gather streams and GATHER scanners, included in fb_model_pkg

typedef class fb_model_config;

// rows that a gather stream has landed in its GATHER region, oldest first
class fb_model_rows;
  fb_sparse_mem mem;
  logic [47:0]  start[$];
  int           next;

  function bit take(output logic [47:0] at);
    at = '0;
    if (next >= start.size()) return 0;
    at = start[next++];
    return 1;
  endfunction

  function logic [31:0] value(logic [47:0] at, longint unsigned i, bit wide);
    if (wide) return mem.rd32(at + 48'(4 * i));
    return {16'd0, mem.rd8(at + 48'(2 * i + 1)), mem.rd8(at + 48'(2 * i))};
  endfunction
endclass

class fb_model_gather;
  static function int stream_of(fb_model_config cfg, int g);
    foreach (cfg.rd[s]) begin
      if (cfg.rd[s].kind == RD_GATHER && int'(cfg.rd[s].gather_src[0]) == g) return s;
    end
    return -1;
  endfunction

  static function int stream_into(fb_model_config cfg, fb_array_loc_t loc);
    foreach (cfg.rd[s]) if (cfg.rd[s].kind == RD_GATHER && cfg.rd[s].dst == loc) return s;
    return -1;
  endfunction

  // references in, row addresses out; EMPTY, stops and done read nothing
  static function void run(fb_model_config cfg, fb_model_result res, int g, fb_tokq_t in_q,
                           fb_model_rows rows);
    int s = stream_of(cfg, g);
    foreach (in_q[i]) begin
      longint unsigned first;
      if (in_q[i].ctl == CTL_RSVD) begin
        res.fail(STATUS_STREAM, UNIT_RDSTREAM, $sformatf("gather input %0d: reserved token", g));
        return;
      end
      if (in_q[i].ctl != CTL_DATA) continue;
      first = longint'(in_q[i].data) * longint'(cfg.rd[s].stride);
      if (first + longint'(cfg.rd[s].row_bytes) > longint'(cfg.rd[s].len)) begin
        res.fail(STATUS_STREAM, UNIT_RDSTREAM, $sformatf(
                 "gather input %0d: row of reference %0d leaves the stream's length", g, in_q[i].data));
        return;
      end
      rows.start.push_back(cfg.rd[s].addr + 48'(first));
    end
  endfunction

  // configuration check 10
  static function bit failure(fb_model_config cfg, output int unit, output string why);
    unit = UNIT_RDSTREAM;
    why = "";

    // streams
    foreach (cfg.rd[s]) begin
      fb_rd_stream_cfg_t r = cfg.rd[s];
      fb_region_cfg_t rc = cfg.region[r.dst.tile][r.dst.region];
      if (r.kind != RD_GATHER) continue;
      why = $sformatf("gather stream %0d: ", s);
      if (rc.kind != REGION_GATHER) begin
        why = {why, "destination not a GATHER region"};
        return 1;
      end
      if (r.row_bytes == 0 || r.row_bytes % 32 != 0 || longint'(r.row_bytes) > longint'(rc.size) * 32) begin
        why = {why, $sformatf("row length %0d against a region of %0d lines", r.row_bytes, rc.size)};
        return 1;
      end
      if (r.stride % 32 != 0) begin
        why = {why, $sformatf("stride %0d", r.stride)};
        return 1;
      end
      if (longint'(r.addr) + longint'(r.len) > (longint'(1) << 48)) begin
        why = {why, "dense array passes 2^48"};
        return 1;
      end
      if (cfg.sel[DST_GATHER+r.gather_src[0]] == XBAR_NONE) begin
        why = {why, "gather input unrouted"};
        return 1;
      end
      for (int q = s + 1; q < RD_STREAMS; q++) begin
        if (cfg.rd[q].kind == RD_GATHER && (cfg.rd[q].gather_src[0] == r.gather_src[0] ||
                                            cfg.rd[q].dst == r.dst)) begin
          why = {why, $sformatf("shares its source or region with stream %0d", q)};
          return 1;
        end
      end
    end

    // routed gather inputs
    for (int g = 0; g < NUM_GATHERS; g++) begin
      if (cfg.sel[DST_GATHER+g] != XBAR_NONE && stream_of(cfg, g) < 0) begin
        unit = UNIT_XBAR;
        why = $sformatf("gather input %0d routed and read by no stream", g);
        return 1;
      end
    end

    // GATHER regions
    foreach (cfg.region[t, r]) begin
      fb_array_loc_t l;
      int readers = 0;
      if (cfg.region[t][r].kind != REGION_GATHER) continue;
      l.tile = TILE_SEL_W'(t);
      l.region = REGION_W'(r);
      unit = UNIT_TILE + t;
      if (stream_into(cfg, l) < 0) begin
        why = $sformatf("GATHER region t%0d r%0d filled by no stream", t, r);
        return 1;
      end
      foreach (cfg.scanner[u]) begin
        if (cfg.scanner[u].enable && cfg.scanner[u].mode == SCAN_GATHER && cfg.scanner[u].val == l) readers++;
      end
      if (readers != 1) begin
        why = $sformatf("GATHER region t%0d r%0d read by %0d scanners", t, r, readers);
        return 1;
      end
    end

    // GATHER scanners
    foreach (cfg.scanner[u]) begin
      fb_scanner_cfg_t sc = cfg.scanner[u];
      longint unsigned row;
      int s;
      if (!sc.enable || sc.mode != SCAN_GATHER) continue;
      unit = u;
      if (sc.root != ROOT_OFF) begin
        why = $sformatf("GATHER scanner %0d with a root mode", u);
        return 1;
      end
      if (cfg.region[sc.val.tile][sc.val.region].kind != REGION_GATHER) begin
        why = $sformatf("GATHER scanner %0d reads no GATHER region", u);
        return 1;
      end
      s = stream_into(cfg, sc.val);
      row = ((longint'(sc.dim) * (sc.val_wide ? 4 : 2) + 31) / 32) * 32;
      if (s >= 0 && row != longint'(cfg.rd[s].row_bytes)) begin
        why = $sformatf("GATHER scanner %0d row of %0d bytes, stream %0d rows of %0d", u, row, s,
                        cfg.rd[s].row_bytes);
        return 1;
      end
      if (s >= 0 && cfg.sel[DST_SCANNER+u] != cfg.sel[DST_GATHER+cfg.rd[s].gather_src[0]]) begin
        why = $sformatf("GATHER scanner %0d reads other references than gather input %0d", u,
                        cfg.rd[s].gather_src[0]);
        return 1;
      end
    end
    return 0;
  endfunction
endclass

// jobs of several clusters joined by the ring, included in fb_model_pkg

class fb_model_multi;
  fb_model_cluster cluster[$];
  fb_model_result  res;

  function new();
    res = new();
  endfunction

  // the stop that injects lane l toward logical cluster c, walking back over PASS stops
  function int injector(int c, int l);
    int n = cluster.size();
    bit up = l < NUM_RING_LANES;
    int at = c;
    for (int hop = 0; hop < n; hop++) begin
      at = up ? at - 1 : at + 1;
      if (at < 0 || at >= n) begin
        if (n != NUM_CLUSTERS) return -1;
        at = (at + n) % n;
      end
      case (cluster[at].cfg.lane[l])
        LANE_INJECT: return at;
        LANE_PASS: ;
        default: return -1;
      endcase
    end
    return -1;
  endfunction

  // every cluster's units run along their routes; an eject source carries its injected stream
  function void run(fb_model_config cfg[$], fb_sparse_mem mem);
    bit done_unit[][NUM_MODEL_UNITS];
    bit progress = 1;
    cluster.delete();
    foreach (cfg[c]) begin
      fb_model_cluster m = new();
      m.cfg = cfg[c];
      m.res = res;
      m.fill(mem);
      foreach (m.src_q[s]) begin
        m.src_q[s].delete();
        m.src_ready[s] = 0;
      end
      cluster.push_back(m);
    end
    done_unit = new[cfg.size()];
    foreach (done_unit[c, u]) done_unit[c][u] = 0;

    while (progress && !res.err) begin
      progress = 0;
      foreach (cluster[c]) begin
        for (int l = 0; l < RING_LANES; l++) begin
          int from;
          if (cluster[c].cfg.lane[l] != LANE_EJECT || cluster[c].src_ready[SRC_RING+l]) continue;
          from = injector(c, l);
          if (from < 0 || !cluster[from].in_ready(DST_RING + l)) continue;
          cluster[c].set_src(SRC_RING + l, cluster[from].in_q(DST_RING + l));
          progress = 1;
        end
        for (int u = 0; u < NUM_MODEL_UNITS; u++) begin
          int ins[$];
          int outs[$];
          bit en;
          bit ready = 1;
          if (done_unit[c][u]) continue;
          cluster[c].cfg.unit_ports(u, ins, outs, en);
          if (!en) begin
            done_unit[c][u] = 1;
            continue;
          end
          foreach (ins[k]) if (!cluster[c].in_ready(ins[k])) ready = 0;
          if (!ready) continue;
          cluster[c].eval_unit(u);
          done_unit[c][u] = 1;
          progress = 1;
        end
      end
    end

    // units left waiting, and sink writers without done
    foreach (cluster[c]) begin
      for (int u = 0; u < NUM_MODEL_UNITS; u++) begin
        int ins[$];
        int outs[$];
        bit en;
        cluster[c].cfg.unit_ports(u, ins, outs, en);
        if (en && !done_unit[c][u]) res.stall($sformatf("cluster %0d unit %0d never gets a whole input", c, u));
      end
      for (int w = 0; w < NUM_WRITERS; w++) begin
        if (cluster[c].cfg.writer[w].enable && cluster[c].cfg.cluster.writer_sink[w] &&
            !cluster[c].writer[w].done) begin
          res.stall($sformatf("cluster %0d sink writer %0d never done", c, w));
        end
      end
      cluster[c].tokens = 0;
      foreach (cluster[c].src_q[s]) cluster[c].tokens += cluster[c].src_q[s].size();
    end
  endfunction

  function void write_back(fb_sparse_mem mem);
    foreach (cluster[c]) cluster[c].write_back(mem);
  endfunction
endclass

// merge-accumulator, included in fb_model_pkg

typedef struct {
  logic [31:0] crd;
  logic [31:0] val;
} fb_model_elem_t;

typedef fb_model_elem_t fb_model_leaf_t[$];

// one word the unit writes into its SPILL region
typedef struct {
  int unsigned offset;
  logic [63:0] word;
} fb_spill_write_t;

class fb_model_merge;
  fb_merge_cfg_t               cfg;
  int                          unit                  = int'(UNIT_MERGE);
  // SPILL region size in lines
  int unsigned                 spill_lines;

  fb_stream_err_e              serr;
  // input pair at which the error was found, counted from 0
  int                          err_pair;
  fb_spill_write_t             spill_log       [ $];

  // cover data of the last run
  int unsigned                 passes;
  int unsigned                 spills;
  int unsigned                 cut_fibers;
  int unsigned                 full_tree_crds;
  int unsigned                 spill_wraps;
  int unsigned                 spill_edge_ends;
  // output coordinates by the number of leaves that hold them
  int unsigned                 leaf_hits       [ 9];
  int unsigned                 bank_full_ends;
  int unsigned                 long_fibers;
  // dense updates of a column updated two or three pairs before
  int unsigned                 dense_close     [ 4];

  // pass and group state
  local fb_model_leaf_t        leaves          [ $];
  local int unsigned           stored;
  local bit                    spill_in;
  local bit                    fiber_open;
  local bit                    fiber_leaf;
  local bit                    group_open;
  local logic           [31:0] last_crd;
  local int unsigned           spill_start;
  local int unsigned           spill_len;
  local int unsigned           fiber_len;
  local int                    column_pair     [];
  local logic           [31:0] row             [];
  local bit                    row_set         [];

  function logic [31:0] add(logic [31:0] a, logic [31:0] b);
    return fb_alu(OP_ADD, cfg.int_mode, a, b);
  endfunction

  // the fixed tree: pairs of leaves, pairs of pairs, then the root, lower side first
  function bit tree_sum(input bit has[8], input logic [31:0] val[8], output logic [31:0] sum);
    bit          h1[4];
    logic [31:0] v1[4];
    bit          h2[2];
    logic [31:0] v2[2];
    for (int n = 0; n < 4; n++) begin
      h1[n] = has[2*n] || has[2*n+1];
      if (has[2*n] && has[2*n+1]) v1[n] = add(val[2*n], val[2*n+1]);
      else v1[n] = has[2*n] ? val[2*n] : val[2*n+1];
    end
    for (int n = 0; n < 2; n++) begin
      h2[n] = h1[2*n] || h1[2*n+1];
      if (h1[2*n] && h1[2*n+1]) v2[n] = add(v1[2*n], v1[2*n+1]);
      else v2[n] = h1[2*n] ? v1[2*n] : v1[2*n+1];
    end
    if (h2[0] && h2[1]) sum = add(v2[0], v2[1]);
    else sum = h2[0] ? v2[0] : v2[1];
    return h2[0] || h2[1];
  endfunction

  // merges up to eight sorted leaves into one sorted fiber
  function void merge_leaves(output fb_model_leaf_t result);
    int pos[8];
    result = {};
    foreach (pos[i]) pos[i] = 0;
    while (1) begin
      bit                    has       [8];
      logic           [31:0] val       [8];
      logic           [31:0] low;
      bit                    any = 0;
      int                    count = 0;
      logic           [31:0] sum;
      fb_model_elem_t        e;
      foreach (leaves[l]) begin
        if (pos[l] < leaves[l].size() && (!any || leaves[l][pos[l]].crd < low)) begin
          low = leaves[l][pos[l]].crd;
          any = 1;
        end
      end
      if (!any) break;
      for (int l = 0; l < 8; l++) begin
        has[l] = 0;
        val[l] = '0;
        if (l < leaves.size() && pos[l] < leaves[l].size() && leaves[l][pos[l]].crd == low) begin
          has[l] = 1;
          val[l] = leaves[l][pos[l]].val;
          pos[l]++;
          count++;
        end
      end
      if (count == 8) full_tree_crds++;
      leaf_hits[count]++;
      void'(tree_sum(has, val, sum));
      e.crd = low;
      e.val = sum;
      result.push_back(e);
    end
  endfunction

  // a spill pass: merge, write the region from the word after the previous spill, check the room
  function bit spill_pass();
    fb_model_leaf_t merged;
    int unsigned    room;
    int unsigned    words = 4 * spill_lines;
    int unsigned    start;
    merge_leaves(merged);
    passes++;
    spills++;
    start = (spill_in && words > 0) ? (spill_start + spill_len) % words : 0;
    room  = words - (spill_in ? spill_len : 0);
    foreach (merged[i]) begin
      fb_spill_write_t w;
      if (i >= room) begin
        serr = SERR_OVERFLOW;
        return 0;
      end
      w.offset = (start + i) % words;
      w.word   = {merged[i].val, merged[i].crd};
      spill_log.push_back(w);
    end
    if (start + merged.size() > words) spill_wraps++;
    if (start + merged.size() == words) spill_edge_ends++;
    spill_start = start;
    spill_len = merged.size();
    spill_in = 1;
    leaves.delete();
    leaves.push_back(merged);
    stored = 0;
    return 1;
  endfunction

  function void clear_group();
    leaves = {};
    stored = 0;
    spill_in = 0;
    spill_len = 0;
    spill_start = 0;
    fiber_open = 0;
    fiber_leaf = 0;
    group_open = 0;
    foreach (row_set[c]) row_set[c] = 0;
  endfunction

  // sorted mode: place one element into the pass, closing it as a spill pass where the rules say
  function bit put_sorted(logic [31:0] crd, logic [31:0] val);
    fb_model_elem_t e;
    bit new_leaf = !fiber_leaf;
    if (stored == MERGE_BANK_WORDS || (new_leaf && leaves.size() == 8)) begin
      if (fiber_leaf) cut_fibers++;
      if (!spill_pass()) return 0;
      new_leaf = 1;
    end
    if (new_leaf) begin
      fb_model_leaf_t empty_leaf;
      leaves.push_back(empty_leaf);
      fiber_leaf = 1;
    end
    e.crd = crd;
    e.val = val;
    leaves[leaves.size()-1].push_back(e);
    stored++;
    return 1;
  endfunction

  function void put_dense(logic [31:0] crd, logic [31:0] val, int pair);
    if (row_set[crd] && pair - column_pair[crd] inside {[2 : 3]})
      dense_close[pair-column_pair[crd]]++;
    column_pair[crd] = pair;
    if (row_set[crd]) row[crd] = add(row[crd], val);
    else row[crd] = val;
    row_set[crd] = 1;
  endfunction

  function void emit(ref fb_tokq_t crd_out, ref fb_tokq_t val_out, input fb_token_t c,
                     input fb_token_t v);
    if (cfg.crd_en) crd_out.push_back(c);
    if (cfg.val_en) val_out.push_back(v);
  endfunction

  function void close_group(ref fb_tokq_t crd_out, ref fb_tokq_t val_out);
    if (cfg.mode == MERGE_DENSE) begin
      for (int c = 0; c < int'(cfg.columns); c++) begin
        emit(crd_out, val_out, fb_tok(CTL_DATA, 32'(c)), fb_tok(
             CTL_DATA, row_set[c] ? row[c] : 32'd0));
      end
    end else if (leaves.size() > 0) begin
      fb_model_leaf_t merged;
      merge_leaves(merged);
      passes++;
      foreach (merged[i])
      emit(crd_out, val_out, fb_tok(CTL_DATA, merged[i].crd), fb_tok(CTL_DATA, merged[i].val));
    end
    emit(crd_out, val_out, fb_tok(CTL_S0), fb_tok(CTL_S0));
    clear_group();
  endfunction

  function void fail(fb_model_result res, fb_stream_err_e code, int pair, string why);
    serr = code;
    err_pair = pair;
    if (res != null) begin
      res.fail((code == SERR_OVERFLOW) ? STATUS_OVERFLOW : STATUS_STREAM, unit, $sformatf(
               "merge: %s", why));
    end
  endfunction

  // outputs up to the first stream error; a stream that ends before done leaves the unit waiting
  function void run(fb_model_result res, fb_tokq_t crd_q, fb_tokq_t val_q, output fb_tokq_t crd_out,
                    output fb_tokq_t val_out);
    int pair = 0;
    crd_out = {};
    val_out = {};
    serr = SERR_NONE;
    err_pair = -1;
    spill_log = {};
    passes = 0;
    spills = 0;
    cut_fibers = 0;
    full_tree_crds = 0;
    spill_wraps = 0;
    spill_edge_ends = 0;
    foreach (leaf_hits[i]) leaf_hits[i] = 0;
    bank_full_ends = 0;
    long_fibers = 0;
    foreach (dense_close[i]) dense_close[i] = 0;
    fiber_len = 0;
    column_pair = new[MERGE_COLUMNS_MAX];
    row = new[MERGE_COLUMNS_MAX];
    row_set = new[MERGE_COLUMNS_MAX];
    clear_group();
    while (1) begin
      fb_token_t c;
      fb_token_t v;
      if (pair >= crd_q.size() || pair >= val_q.size()) begin
        if (res != null) res.stall("merge input never ends");
        return;
      end
      c = crd_q[pair];
      v = val_q[pair];

      // pairing checks in the specification's order
      if (c.ctl == CTL_RSVD || c.ctl == CTL_EMPTY) begin
        fail(res, SERR_RESERVED, pair, "reserved or EMPTY coordinate");
        return;
      end
      if (v.ctl == CTL_RSVD) begin
        fail(res, SERR_RESERVED, pair, "reserved value");
        return;
      end
      if (!((c.ctl == CTL_DATA && fb_is_value(
              v
          )) || (fb_is_stop(
              c.ctl
          ) && c.ctl == v.ctl) || (c.ctl == CTL_DONE && v.ctl == CTL_DONE))) begin
        fail(res, SERR_PAIR, pair, $sformatf("pair %s / %s", fb_tok_str(c), fb_tok_str(v)));
        return;
      end

      if (c.ctl == CTL_DATA) begin
        logic [31:0] val = (v.ctl == CTL_EMPTY) ? 32'd0 : v.data;
        if (fiber_open && c.data <= last_crd) begin
          fail(res, SERR_ORDER, pair, $sformatf("coordinate %0h after %0h", c.data, last_crd));
          return;
        end
        if (cfg.mode == MERGE_DENSE && c.data >= cfg.columns) begin
          fail(res, SERR_REGION, pair, $sformatf("column %0d of %0d", c.data, cfg.columns));
          return;
        end
        fiber_open = 1;
        group_open = 1;
        last_crd   = c.data;
        fiber_len++;
        if (cfg.mode == MERGE_DENSE) put_dense(c.data, val, pair);
        else if (!put_sorted(c.data, val)) begin
          fail(res, SERR_OVERFLOW, pair, "spill past its region's room");
          return;
        end
      end else if (c.ctl == CTL_S0) begin
        if (cfg.mode == MERGE_SORTED && fiber_leaf && stored == MERGE_BANK_WORDS) bank_full_ends++;
        if (fiber_len > MERGE_BANK_WORDS) long_fibers++;
        fiber_len  = 0;
        fiber_open = 0;
        fiber_leaf = 0;
        group_open = 1;
      end else if (c.ctl == CTL_S1) begin
        if (fiber_open) begin
          fail(res, SERR_STOP, pair, "S1 inside a fiber");
          return;
        end
        close_group(crd_out, val_out);
      end else if (fb_is_stop(c.ctl)) begin
        if (group_open) begin
          fail(res, SERR_STOP, pair, $sformatf("%s inside a group", fb_tok_str(c)));
          return;
        end
        emit(crd_out, val_out, fb_tok(fb_stop(fb_stop_level(c.ctl) - 2'd1)), fb_tok(
             fb_stop(fb_stop_level(c.ctl) - 2'd1)));
      end else begin
        if (group_open) begin
          fail(res, SERR_STOP, pair, "done inside a group");
          return;
        end
        emit(crd_out, val_out, c, v);
        return;
      end
      pair++;
    end
  endfunction
endclass

// fused MTTKRP jobs on two clusters joined by the ring, included in fb_tb_pkg

typedef enum int {
  M_B_I_SEG, M_B_I_CRD, M_B_K_SEG, M_B_K_CRD, M_B_VAL, M_B_L_SEG, M_B_L_CRD, M_C_VAL, M_D_VAL
} fb_mt_array_e;

localparam int NUM_MT_ARRAYS = 9;

// longest run of a ring inject destination held with ready low, and the tokens its crossbar
// delivered at other destinations meanwhile, from the ring collectors
longint unsigned ring_wait_max;
longint unsigned ring_wait_moved;

// tokens taken at the inject destinations and delivered at the eject sources of each lane
longint unsigned ring_injected[RING_LANES];
longint unsigned ring_ejected[RING_LANES];

function automatic string mt_array_name(int a);
  string names[NUM_MT_ARRAYS] = '{"b_i_seg", "b_i_crd", "b_k_seg", "b_k_crd", "b_val", "b_l_seg",
                                  "b_l_crd", "c_val", "d_val"};
  return names[a];
endfunction

function automatic bit mt_is_value(int a);
  return a inside {M_B_VAL, M_C_VAL, M_D_VAL};
endfunction

class fb_mttkrp_job extends fb_job;
  logic [31:0]   arr[NUM_MT_ARRAYS][$];
  int unsigned   dim_i;
  int unsigned   dim_k;
  int unsigned   dim_l;
  int unsigned   dim_j;
  logic [47:0]   in_addr[NUM_MT_ARRAYS];
  int unsigned   in_bytes[NUM_MT_ARRAYS];
  fb_array_loc_t in_loc[NUM_MT_ARRAYS];
  // output regions in lines: segment and coordinate arrays, values
  int unsigned   crd_lines = 16;
  int unsigned   val_lines = 32;
  // longest run of clusters the job's class owns
  int unsigned   class_run = 3;
  fb_model_multi multi;

  local int      used_lines[2][NUM_TILES];
  local int      used_regions[2][NUM_TILES];
  local int      streams[2];

  function new(string n, int s, fb_job_data d);
    super.new(n, s, d);
    out_cluster = 1;
  endfunction

  static function bit is_mttkrp(int index, const ref logic [31:0] meta[$]);
    return meta[16*(index+1)+15] == KERNEL_MTTKRP;
  endfunction

  // arrays, shape and NumPy's result from the generator's files
  static function fb_mttkrp_job from_case(string name, int slot, string dir, int index,
                                          const ref logic [31:0] meta[$]);
    int base = 16 * (index + 1);
    fb_job_data d = new();
    fb_mttkrp_job j;
    d.vtype = fb_vtype_e'(meta[base][1:0]);
    d.kernel = KERNEL_MTTKRP;
    d.ref_count = meta[base+11];
    d.rows = meta[base+12];
    d.inner = meta[base+13];
    d.cols = meta[base+14];
    if (d.ref_count > 0) begin
      logic [63:0] tmp[int];
      $readmemh($sformatf("%s/j%0d_ref.hex", dir, index), tmp, 0, d.ref_count * 5 - 1);
      for (int i = 0; i < d.ref_count * 5; i++) d.ref_words.push_back(tmp.exists(i) ? tmp[i] : '1);
    end
    j = new(name, slot, d);
    j.dim_i = d.rows;
    j.dim_k = d.inner;
    j.dim_l = meta[base+10];
    j.dim_j = d.cols;
    for (int a = 0; a < NUM_MT_ARRAYS; a++) begin
      int unsigned n = meta[base+1+a];
      logic [31:0] tmp[int];
      if (n == 0) continue;
      $readmemh($sformatf("%s/j%0d_%s.hex", dir, index, mt_array_name(a)), tmp, 0, n - 1);
      for (int i = 0; i < n; i++) j.arr[a].push_back(tmp.exists(i) ? tmp[i] : 32'hDEAD_BEEF);
    end
    return j;
  endfunction

  function int elem_bytes(int a);
    return mt_is_value(a) ? 2 : 4;
  endfunction

  function void route_in(int c, int dst, int src);
    desc.add(c, UNIT_XBAR, dst, 32'(src));
  endfunction

  function fb_array_loc_t add_region(int c, int t, int lines, fb_region_kind_e kind);
    fb_array_loc_t l;
    if (used_lines[c][t] + lines > 1024 || used_regions[c][t] == NUM_REGIONS) begin
      $fatal(1, "placement: job %s does not fit tile %0d of logical cluster %0d", name, t, c);
    end
    l.tile = TILE_SEL_W'(t);
    l.region = REGION_W'(used_regions[c][t]);
    desc.add(c, UNIT_TILE + t, 2 * used_regions[c][t], 32'(used_lines[c][t]));
    desc.add(c, UNIT_TILE + t, 2 * used_regions[c][t] + 1, (32'(kind) << 16) | 32'(lines));
    used_lines[c][t] += lines;
    used_regions[c][t]++;
    return l;
  endfunction

  function void add_input(int c, int t, int a);
    int s = streams[c]++;
    int lines = (in_bytes[a] + 31) / 32;
    if (lines == 0) lines = 1;
    if (!place.exact) lines += $urandom_range(1, 0);
    in_loc[a] = add_region(c, t, lines, REGION_INPUT);
    if (in_bytes[a] == 0) return;
    desc.add(c, UNIT_RDSTREAM, 8 * s + 0, in_addr[a][31:0]);
    desc.add(c, UNIT_RDSTREAM, 8 * s + 1, 32'(in_addr[a][47:32]));
    desc.add(c, UNIT_RDSTREAM, 8 * s + 2, in_bytes[a]);
    desc.add(c, UNIT_RDSTREAM, 8 * s + 3, 32'(RD_FILL) | (32'(in_loc[a].tile) << 2) |
             (32'(in_loc[a].region) << 4));
  endfunction

  function int output_lines(int a, int lines);
    if (lines < MIN_OUT_LINES && lines * 32 < place.need_bytes[a]) begin
      lines = (place.need_bytes[a] < MIN_OUT_LINES * 32) ? (place.need_bytes[a] + 31) / 32 : MIN_OUT_LINES;
    end
    return lines;
  endfunction

  function void add_output(int s, int a, int w, fb_array_e kind, int t, int lines);
    fb_array_loc_t l = add_region(1, t, output_lines(a, lines), REGION_OUTPUT);
    place.tile[a] = t;
    place.region[a] = l.region;
    desc.add(1, UNIT_WRSTREAM, 4 * s + 0, addr[a][31:0]);
    desc.add(1, UNIT_WRSTREAM, 4 * s + 1, 32'(addr[a][47:32]));
    desc.add(1, UNIT_WRSTREAM, 4 * s + 2, 32'h1 | (32'(w) << 1) | (32'(kind) << 2) |
             (32'(l.tile) << 4) | (32'(l.region) << 6));
  endfunction

  // the mapping of the architecture's fused MTTKRP: cluster 0 forms the rows of B x D for each
  // (i, k), cluster 1 multiplies them by C and sums them into A
  virtual function void build(int extra_lines = 0);
    logic [47:0] at = base + 48'h9000;
    bit is_int = data.vtype == VT_INT16;
    fb_vtype_e vt = data.vtype;
    fb_vtype_e wide = is_int ? VT_INT32 : VT_FP32;
    logic [31:0] merge_ctrl = 32'h1 | (32'(MERGE_DENSE) << 1) | (32'(is_int) << 2) |
                              (32'(dim_j) << 3) | (1 << 15);
    int rows = arr[M_B_I_CRD].size();

    foreach (used_lines[c, t]) begin
      used_lines[c][t] = 0;
      used_regions[c][t] = 0;
    end
    streams = '{0, 0};
    desc.clusters = 2;
    desc.vtype = 2'(vt);
    desc.summary_addr = summary_addr;

    // inputs in memory, outputs after them
    for (int a = 0; a < NUM_MT_ARRAYS; a++) begin
      in_addr[a] = at;
      in_bytes[a] = arr[a].size() * elem_bytes(a);
      at += ((in_bytes[a] + 31) / 32) * 32 + 32 * extra_lines + 32;
    end
    cap[A_X_I_SEG] = 2 + cap_slack;
    cap[A_X_I_CRD] = rows + cap_slack;
    cap[A_X_J_SEG] = 0;
    cap[A_X_J_CRD] = 0;
    cap[A_X_VAL] = rows * dim_j + cap_slack;
    for (int a = A_X_I_SEG; a < NUM_IP_ARRAYS; a++) begin
      place.need_bytes[a] = cap[a] * 4;
      addr[a] = at;
      alloc[a] = (cap[a] == 0) ? 0 : ((cap[a] * 4 + 31) / 32) * 32 + 64;
      at += alloc[a];
    end

    // logical cluster 0: B's three levels, D's rows and the first merge
    add_input(0, 0, M_B_I_SEG);
    add_input(0, 0, M_B_I_CRD);
    add_input(0, 0, M_B_K_SEG);
    add_input(0, 1, M_B_K_CRD);
    add_input(0, 1, M_B_L_SEG);
    add_input(0, 2, M_B_L_CRD);
    add_input(0, 2, M_B_VAL);
    add_input(0, 3, M_D_VAL);
    desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL,
             32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
    desc.add(0, UNIT_SCANNER + 0, SCAN_REG_SEG, 32'(in_loc[M_B_I_SEG]));
    desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CRD, 32'(in_loc[M_B_I_CRD]));
    desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (1 << 6) | (1 << 7));
    desc.add(0, UNIT_SCANNER + 1, SCAN_REG_SEG, 32'(in_loc[M_B_K_SEG]));
    desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CRD, 32'(in_loc[M_B_K_CRD]));
    desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    desc.add(0, UNIT_SCANNER + 2, SCAN_REG_SEG, 32'(in_loc[M_B_L_SEG]));
    desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CRD, 32'(in_loc[M_B_L_CRD]));
    desc.add(0, UNIT_SCANNER + 2, SCAN_REG_VAL, 32'(in_loc[M_B_VAL]));
    desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_DENSE_VAL << 1) | (1 << 6) | (1 << 7));
    desc.add(0, UNIT_SCANNER + 3, SCAN_REG_VAL, 32'(in_loc[M_D_VAL]));
    desc.add(0, UNIT_SCANNER + 3, SCAN_REG_DIM, dim_j);
    desc.add(0, UNIT_REPEAT + 0, 0, 32'h1);
    desc.add(0, UNIT_VALUE + 0, 0, 32'h1 | (OP_MUL << 1) | (32'(vt) << 3) | (32'(vt) << 5));
    desc.add(0, UNIT_MERGE, 0, merge_ctrl);
    for (int l = 0; l < 3; l++) desc.add(0, UNIT_RING, l, 32'(LANE_INJECT));
    route_in(0, DST_SCANNER + 1, SRC_SCANNER + 1);
    route_in(0, DST_SCANNER + 2, SRC_SCANNER + 3);
    route_in(0, DST_SCANNER + 3, SRC_SCANNER + 4);
    route_in(0, DST_REPEAT + 0, SRC_SCANNER + 5);
    route_in(0, DST_REPEAT + 1, SRC_SCANNER + 6);
    route_in(0, DST_MERGE + 0, SRC_SCANNER + 6);
    route_in(0, DST_VALUE + 1, SRC_SCANNER + 7);
    route_in(0, DST_VALUE + 0, SRC_REPEAT + 0);
    route_in(0, DST_MERGE + 1, SRC_VALUE + 0);
    route_in(0, DST_RING + 0, SRC_MERGE + 1);
    route_in(0, DST_RING + 1, SRC_SCANNER + 2);
    route_in(0, DST_RING + 2, SRC_SCANNER + 0);

    // logical cluster 1: C's rows, the second merge and the writers of A
    add_input(1, 0, M_C_VAL);
    add_output(0, A_X_I_SEG, 0, ARRAY_SEG, 1, crd_lines);
    add_output(1, A_X_I_CRD, 0, ARRAY_CRD, 1, crd_lines);
    add_output(2, A_X_VAL, 1, ARRAY_VAL, 2, val_lines);
    desc.add(1, UNIT_SCANNER + 0, SCAN_REG_CTRL, 32'h1 | (SCAN_DENSE_VAL << 1) | (1 << 6) | (1 << 7));
    desc.add(1, UNIT_SCANNER + 0, SCAN_REG_VAL, 32'(in_loc[M_C_VAL]));
    desc.add(1, UNIT_SCANNER + 0, SCAN_REG_DIM, dim_j);
    desc.add(1, UNIT_VALUE + 0, 0, 32'h1 | (OP_MUL << 1) | (32'(wide) << 3) | (32'(vt) << 5));
    desc.add(1, UNIT_MERGE, 0, merge_ctrl);
    desc.add(1, UNIT_WRITER + 0, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
    desc.add(1, UNIT_WRITER + 0, WRITER_REG_SEG, 32'(loc(A_X_I_SEG)));
    desc.add(1, UNIT_WRITER + 0, WRITER_REG_CRD, 32'(loc(A_X_I_CRD)));
    desc.add(1, UNIT_WRITER + 0, WRITER_REG_SEG_CAP, cap[A_X_I_SEG]);
    desc.add(1, UNIT_WRITER + 0, WRITER_REG_CRD_CAP, cap[A_X_I_CRD]);
    desc.add(1, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_DENSE << 1) | (1 << 3));
    desc.add(1, UNIT_WRITER + 1, WRITER_REG_VAL, 32'(loc(A_X_VAL)));
    desc.add(1, UNIT_WRITER + 1, WRITER_REG_VAL_CAP, cap[A_X_VAL]);
    for (int l = 0; l < 3; l++) desc.add(1, UNIT_RING, l, 32'(LANE_EJECT));
    route_in(1, DST_SCANNER + 0, SRC_RING + 1);
    route_in(1, DST_MERGE + 0, SRC_SCANNER + 0);
    route_in(1, DST_VALUE + 1, SRC_SCANNER + 1);
    route_in(1, DST_VALUE + 0, SRC_RING + 0);
    route_in(1, DST_MERGE + 1, SRC_VALUE + 0);
    route_in(1, DST_WRITER + 3, SRC_MERGE + 1);
    route_in(1, DST_WRITER + 0, SRC_RING + 2);
    desc.add(1, UNIT_CLUSTER, 0, 32'h3);
  endfunction

  virtual function void store(fb_sparse_mem mem);
    for (int a = 0; a < NUM_MT_ARRAYS; a++) begin
      int eb = elem_bytes(a);
      foreach (arr[a][i]) begin
        for (int b = 0; b < eb; b++) mem.wr8(in_addr[a] + i * eb + b, arr[a][i][b*8+:8]);
      end
    end
    for (int a = A_X_I_SEG; a < NUM_IP_ARRAYS; a++) mem.fill(addr[a], alloc[a], GUARD);
    mem.fill(summary_addr, 32 * NUM_CLUSTERS, GUARD);
    desc.store(mem, desc_addr);
  endfunction

  // header checks, the configuration checks of every logical cluster, then the clusters together
  virtual function void predict(fb_sparse_mem mem);
    fb_model_config logical[$];
    int unit;
    string why;
    foreach (desc.lc[i]) begin
      if (desc.lc[i] >= desc.clusters) begin
        exp_status = STATUS_DESCRIPTOR;
        check_outputs = 0;
        return;
      end
    end
    if (desc.magic != DESC_MAGIC || desc.ring_len() != desc.bytes() || desc.clusters == 0 ||
        desc.clusters > class_run || (desc.entries_override >= 0 && desc.entries_override != desc.entries())) begin
      exp_status = STATUS_DESCRIPTOR;
      check_outputs = 0;
      return;
    end
    for (int c = 0; c < desc.clusters; c++) begin
      fb_model_config cfg = new();
      logical.push_back(cfg);
    end
    foreach (desc.addr[i]) logical[desc.lc[i]].write(desc.addr[i], desc.data[i]);
    foreach (logical[c]) begin
      logical[c].below = (c > 0) ? logical[c-1] : null;
      logical[c].above = (c + 1 < desc.clusters) ? logical[c+1] : null;
    end
    model_cfg = logical[0];
    foreach (logical[c]) begin
      if (logical[c].check(unit, why)) begin
        exp_status = STATUS_DESCRIPTOR;
        check_outputs = 0;
        return;
      end
    end
    multi = new();
    multi.run(logical, mem);
    model = multi.cluster[out_cluster];
    expect_mem = new();
    multi.write_back(expect_mem);
    if (multi.res.err) begin
      exp_status = multi.res.status;
      check_outputs = 0;
    end else if (multi.res.hang) begin
      exp_status = STATUS_TIMEOUT;
      check_outputs = 0;
    end
  endfunction
endclass

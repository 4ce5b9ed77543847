// gathered SpMM and SDDMM jobs, included in fb_tb_pkg

localparam logic [47:0] GATHER_AREA = 48'h00B0_0000_0000;
localparam logic [47:0] GATHER_SLOT = 48'h0000_0400_0000;
localparam logic [47:0] GATHER_OPERAND = 48'h0000_0200_0000;
localparam int GATHER_STREAM = 14;

// longest wait of a DMA gather input, seen by the gather monitors
longint unsigned gather_wait_max;

// dense operands read by rows: the rows a job references and their values
class fb_gather_data;
  int unsigned   operands;
  int unsigned   used[2][$];
  logic [15:0]   vals[2][$];
  int unsigned   row_vals[2];
  int unsigned   total_rows[2];

  // layout, set before build (region_lines 0 takes the default, len_bytes 0 the whole array)
  int unsigned   pad_bytes[2];
  int unsigned   region_lines[2];
  longint        len_bytes[2];
  logic [47:0]   addr[2];
  int unsigned   stride[2];
  int unsigned   row_bytes[2];
  int unsigned   lines[2];
  fb_array_loc_t loc[2];

  function bit load(string dir, int index);
    logic [31:0] meta[int];
    $readmemh($sformatf("%s/j%0d_gather.hex", dir, index), meta);
    operands = meta[0];
    for (int g = 0; g < operands; g++) begin
      int unsigned n = meta[1+3*g];
      row_vals[g] = meta[2+3*g];
      total_rows[g] = meta[3+3*g];
      used[g].delete();
      vals[g].delete();
      if (n == 0) continue;
      begin
        logic [31:0] rows[int];
        logic [15:0] values[int];
        $readmemh($sformatf("%s/j%0d_g%0d_rows.hex", dir, index, g), rows, 0, n - 1);
        $readmemh($sformatf("%s/j%0d_g%0d_vals.hex", dir, index, g), values, 0, n * row_vals[g] - 1);
        for (int i = 0; i < n; i++) used[g].push_back(rows[i]);
        for (int i = 0; i < n * row_vals[g]; i++) vals[g].push_back(values[i]);
      end
    end
    return 1;
  endfunction

  function int unsigned max_row(int g);
    int unsigned m = 0;
    foreach (used[g][i]) if (used[g][i] > m) m = used[g][i];
    return m;
  endfunction

  function logic [47:0] row_addr(int g, int unsigned r);
    return addr[g] + 48'(r) * 48'(stride[g]);
  endfunction
endclass

// row reads of one gather stream as seen on AR
class fb_gather_watch;
  fb_job       job;
  int          operand;
  logic [47:0] lo;
  logic [47:0] hi;
  int unsigned stride;
  int unsigned row_lines;
  int unsigned region_lines;
  logic [47:0] expect_rows[$];
  int unsigned seen;
  int unsigned wrong;
  bit          checked;
endclass

class fb_gather;
  static function bit is_gather(fb_job j);
    return j.data.kernel inside {KERNEL_GSPMM, KERNEL_GSDDMM};
  endfunction

  // X of SDDMM has exactly the pattern of the mask
  static function void size_outputs(fb_job j, ref int out_elems[5]);
    if (j.data.kernel == KERNEL_GSPMM) begin
      fb_rowwise::size_outputs(j, out_elems);
      return;
    end
    out_elems[1] = j.data.arr[A_B_I_CRD].size();
    out_elems[2] = out_elems[1] + 1;
    out_elems[3] = j.data.arr[A_B_K_CRD].size();
    out_elems[4] = out_elems[3];
  endfunction

  // rows of 16-bit values in whole beats; the default region holds four rows and one line, so
  // that rows wrap at its end
  static function void layout(fb_job j);
    fb_gather_data d = j.data.gather;
    for (int g = 0; g < d.operands; g++) begin
      d.row_bytes[g] = ((d.row_vals[g] * 2 + 31) / 32) * 32;
      d.stride[g] = d.row_bytes[g] + d.pad_bytes[g];
      d.addr[g] = GATHER_AREA + GATHER_SLOT * 48'(j.slot) + GATHER_OPERAND * 48'(g);
      d.lines[g] = (d.region_lines[g] != 0) ? d.region_lines[g] : 4 * d.row_bytes[g] / 32 + 1;
      if (d.lines[g] < 33 && d.region_lines[g] == 0) d.lines[g] = 33;
      d.loc[g] = add_region(j, d.lines[g]);
    end
  endfunction

  static function fb_array_loc_t add_region(fb_job j, int lines);
    int best = -1;
    fb_array_loc_t l;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (j.place.used_regions[t] == NUM_REGIONS || j.place.used_lines[t] + lines > 1024) continue;
      if (best < 0 || j.place.used_lines[t] < j.place.used_lines[best]) best = t;
    end
    if (best < 0) $fatal(1, "placement: no room for a GATHER region of %0d lines", lines);
    l.tile = TILE_SEL_W'(best);
    l.region = REGION_W'(j.place.used_regions[best]);
    j.desc.add(0, UNIT_TILE + best, 2 * int'(l.region), 32'(j.place.used_lines[best]));
    j.desc.add(0, UNIT_TILE + best, 2 * int'(l.region) + 1, (32'(REGION_GATHER) << 16) | 32'(lines));
    j.place.used_regions[best]++;
    j.place.used_lines[best] += lines;
    return l;
  endfunction

  static function void add_stream(fb_job j, int g, int source);
    fb_gather_data d = j.data.gather;
    int s = GATHER_STREAM + g;
    longint len = (d.len_bytes[g] != 0) ? d.len_bytes[g] : longint'(d.total_rows[g]) * d.stride[g];
    j.desc.add(0, UNIT_RDSTREAM, 8 * s + 0, d.addr[g][31:0]);
    j.desc.add(0, UNIT_RDSTREAM, 8 * s + 1, 32'(d.addr[g][47:32]));
    j.desc.add(0, UNIT_RDSTREAM, 8 * s + 2, 32'(len));
    j.desc.add(0, UNIT_RDSTREAM, 8 * s + 3, 32'(RD_GATHER) | (32'(d.loc[g].tile) << 2) |
               (32'(d.loc[g].region) << 4));
    j.desc.add(0, UNIT_RDSTREAM, 8 * s + 4, 32'(g));
    j.desc.add(0, UNIT_RDSTREAM, 8 * s + 5, d.row_bytes[g]);
    j.desc.add(0, UNIT_RDSTREAM, 8 * s + 6, d.stride[g]);
    j.route(DST_GATHER + g, source);
  endfunction

  static function void build_graph(fb_job j);
    fb_gather_data d = j.data.gather;
    layout(j);

    // SpMM: the row-wise SpMM graph with scanner 2 reading gathered rows of C
    if (j.data.kernel == KERNEL_GSPMM) begin
      fb_rowwise::build_graph(j);
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_GATHER << 1) | (1 << 6) | (1 << 7));
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_DIM, d.row_vals[0]);
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_VAL, 32'(d.loc[0]));
      add_stream(j, 0, SRC_SCANNER + 2);
      return;
    end
    build_sddmm(j);
  endfunction

  // X = M o (A x B^T), rows of A and B gathered by the mask's i and j coordinates
  static function void build_sddmm(fb_job j);
    fb_gather_data d = j.data.gather;
    fb_vtype_e     vt = j.data.vtype;
    bit            is_int = vt == VT_INT16;
    fb_vtype_e     acc = is_int ? VT_INT32 : VT_FP32;

    // scanners
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL,
               32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_SEG, 32'(j.loc(A_B_I_SEG)));
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CRD, 32'(j.loc(A_B_I_CRD)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_SEG, 32'(j.loc(A_B_K_SEG)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CRD, 32'(j.loc(A_B_K_CRD)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_VAL, 32'(j.loc(A_B_VAL)));
    for (int g = 0; g < 2; g++) begin
      j.desc.add(0, UNIT_SCANNER + 2 + g, SCAN_REG_CTRL, 32'h1 | (SCAN_GATHER << 1) | (1 << 7));
      j.desc.add(0, UNIT_SCANNER + 2 + g, SCAN_REG_DIM, d.row_vals[g]);
      j.desc.add(0, UNIT_SCANNER + 2 + g, SCAN_REG_VAL, 32'(d.loc[g]));
    end

    // repeater, products, sums, mask multiply
    j.desc.add(0, UNIT_REPEAT + 0, 0, 32'h1);
    j.desc.add(0, UNIT_VALUE + 0, 0, 32'h1 | (OP_MUL << 1) | (32'(vt) << 3) | (32'(vt) << 5));
    j.desc.add(0, UNIT_REDUCER + 0, 0, 32'h1 | (OP_ADD << 1) | (32'(is_int) << 3));
    j.desc.add(0, UNIT_VALUE + 1, 0, 32'h1 | (OP_MUL << 1) | (32'(acc) << 3) | (32'(vt) << 5));

    // routes
    j.route(DST_WRITER + 0, SRC_SCANNER + 0);
    j.route(DST_REPEAT + 0, SRC_SCANNER + 0);
    j.route(DST_SCANNER + 1, SRC_SCANNER + 1);
    j.route(DST_REPEAT + 1, SRC_SCANNER + 2);
    j.route(DST_SCANNER + 3, SRC_SCANNER + 2);
    j.route(DST_WRITER + 2, SRC_SCANNER + 2);
    j.route(DST_VALUE + 3, SRC_SCANNER + 3);
    j.route(DST_SCANNER + 2, SRC_REPEAT + 0);
    j.route(DST_VALUE + 0, SRC_SCANNER + 5);
    j.route(DST_VALUE + 1, SRC_SCANNER + 7);
    j.route(DST_REDUCER + 0, SRC_VALUE + 0);
    j.route(DST_VALUE + 2, SRC_REDUCER + 0);
    j.route(DST_WRITER + 3, SRC_VALUE + 1);
    add_stream(j, 0, SRC_REPEAT + 0);
    add_stream(j, 1, SRC_SCANNER + 2);
  endfunction

  // referenced rows at address + row x stride, their padding filled with a pattern
  static function void store(fb_job j, fb_sparse_mem mem);
    fb_gather_data d = j.data.gather;
    for (int g = 0; g < d.operands; g++) begin
      foreach (d.used[g][q]) begin
        logic [47:0] at = d.row_addr(g, d.used[g][q]);
        for (int b = 0; b < d.row_bytes[g] + d.pad_bytes[g]; b++) mem.wr8(at + 48'(b), 8'h3C);
        for (int i = 0; i < d.row_vals[g]; i++) begin
          logic [15:0] v = d.vals[g][q*d.row_vals[g]+i];
          mem.wr8(at + 48'(2 * i), v[7:0]);
          mem.wr8(at + 48'(2 * i + 1), v[15:8]);
        end
      end
    end
  endfunction

  // row addresses the model issues for gather input g, in reference order
  static function void expected_rows(fb_job j, int g, output logic [47:0] rows[$]);
    fb_gather_data d = j.data.gather;
    rows = {};
    if (j.model == null) return;
    rows = j.model.rows[d.loc[g].tile][d.loc[g].region].start;
  endfunction

  // value-unit multiplies of the job: every product of the graph
  static function longint unsigned products(fb_job j);
    if (j.data.kernel == KERNEL_GSPMM) return longint'(j.data.arr[A_B_K_CRD].size()) * j.data.cols;
    return longint'(j.data.arr[A_B_K_CRD].size()) * j.data.inner;
  endfunction

  // nonzeros in each row of the sparse operand when all rows have the same count, else 0
  static function int unsigned even_rows(fb_job j);
    logic [31:0] seg[$] = j.data.arr[A_B_K_SEG];
    int unsigned n;
    if (seg.size() < 2) return 0;
    n = seg[1] - seg[0];
    for (int r = 1; r + 1 < seg.size(); r++) begin
      if (seg[r+1] - seg[r] != n) return 0;
    end
    return n;
  endfunction
endclass

// row-wise SpMSpM and SpMM jobs, included in fb_tb_pkg

class fb_rowwise;
  static function bit is_rowwise(fb_job j);
    return j.data.kernel inside {KERNEL_ROW, KERNEL_SPMM};
  endfunction

  // C dense, so the merge accumulates dense rows and writer 1 writes only values
  static function bit dense_c(fb_job j);
    return j.data.kernel inside {KERNEL_SPMM, KERNEL_GSPMM};
  endfunction

  // output capacities: the partial products of a row bound its result fiber
  static function void size_outputs(fb_job j, ref int out_elems[5]);
    int unsigned rows = j.data.arr[A_B_I_CRD].size();
    int unsigned products = 0;
    if (dense_c(j)) begin
      out_elems[1] = rows;
      out_elems[2] = 0;
      out_elems[3] = 0;
      out_elems[4] = rows * j.data.cols;
      return;
    end
    for (int p = 0; p < j.data.arr[A_B_K_CRD].size(); p++) begin
      int unsigned k = j.data.arr[A_B_K_CRD][p];
      products += j.data.arr[A_C_J_SEG][k+1] - j.data.arr[A_C_J_SEG][k];
    end
    out_elems[1] = rows;
    out_elems[2] = rows + 1;
    out_elems[3] = products;
    out_elems[4] = products;
  endfunction

  // the specification's row-wise graph; SpMM reads dense rows of C and accumulates dense rows
  static function void build_graph(fb_job j);
    bit               spmm = dense_c(j);
    bit               is_int = j.data.vtype == VT_INT16;
    fb_vtype_e        vt = j.data.vtype;
    logic      [31:0] merge_ctrl;

    // scanners
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL,
               32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_SEG, 32'(j.loc(A_B_I_SEG)));
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CRD, 32'(j.loc(A_B_I_CRD)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL,
               32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_SEG, 32'(j.loc(A_B_K_SEG)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CRD, 32'(j.loc(A_B_K_CRD)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_VAL, 32'(j.loc(A_B_VAL)));
    if (spmm) begin
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL,
                 32'h1 | (SCAN_DENSE_VAL << 1) | (1 << 6) | (1 << 7));
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_DIM, j.data.cols);
    end else begin
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL,
                 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_SEG, 32'(j.loc(A_C_J_SEG)));
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CRD, 32'(j.loc(A_C_J_CRD)));
    end
    j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_VAL, 32'(j.loc(A_C_VAL)));

    // repeater, value unit, merge
    j.desc.add(0, UNIT_REPEAT + 0, 0, 32'h1);
    j.desc.add(0, UNIT_VALUE + 0, 0, 32'h1 | (OP_MUL << 1) | (32'(vt) << 3) | (32'(vt) << 5));
    merge_ctrl = 32'h1 | (32'(is_int) << 2) | (1 << 15);
    if (spmm) merge_ctrl |= (32'(MERGE_DENSE) << 1) | (32'(j.data.cols) << 3);
    else merge_ctrl |= (1 << 14);
    j.desc.add(0, UNIT_MERGE, 0, merge_ctrl);
    if (!spmm) add_spill(j);

    // routes
    j.route(DST_WRITER + 0, SRC_SCANNER + 0);
    j.route(DST_SCANNER + 1, SRC_SCANNER + 1);
    j.route(DST_SCANNER + 2, SRC_SCANNER + 2);
    j.route(DST_REPEAT + 0, SRC_SCANNER + 3);
    j.route(DST_REPEAT + 1, SRC_SCANNER + 4);
    j.route(DST_MERGE + 0, SRC_SCANNER + 4);
    j.route(DST_VALUE + 1, SRC_SCANNER + 5);
    j.route(DST_VALUE + 0, SRC_REPEAT + 0);
    j.route(DST_MERGE + 1, SRC_VALUE + 0);
    if (!spmm) j.route(DST_WRITER + 2, SRC_MERGE + 0);
    j.route(DST_WRITER + 3, SRC_MERGE + 1);
  endfunction

  // a SPILL region in the tile with the most free lines; two spills of a full row must fit,
  // unless +spill_lines sets a size
  static function void add_spill(fb_job j);
    int best = 0;
    int lines = (2 * int'(j.data.cols) + LINE_WORDS - 1) / LINE_WORDS + 8;
    fb_array_loc_t spill;
    void'($value$plusargs("spill_lines=%d", lines));
    if (j.place.spill_tile >= 0) begin
      best = j.place.spill_tile;
    end else begin
      for (int t = 1; t < NUM_TILES; t++) begin
        if (j.place.used_regions[t] < NUM_REGIONS &&
            (j.place.used_regions[best] == NUM_REGIONS ||
             j.place.used_lines[t] < j.place.used_lines[best])) begin
          best = t;
        end
      end
    end
    if (j.place.used_regions[best] == NUM_REGIONS || j.place.used_lines[best] + lines > 1024) begin
      $fatal(1, "placement: no room for the SPILL region");
    end
    j.desc.add(0, UNIT_TILE + best, 2 * j.place.used_regions[best], 32'(j.place.used_lines[best]));
    j.desc.add(0, UNIT_TILE + best, 2 * j.place.used_regions[best] + 1,
               (32'(REGION_SPILL) << 16) | 32'(lines));
    spill.tile   = TILE_SEL_W'(best);
    spill.region = REGION_W'(j.place.used_regions[best]);
    j.desc.add(0, UNIT_MERGE, 1, 32'(spill));
    j.place.used_regions[best]++;
    j.place.used_lines[best] += lines;
  endfunction

  // an enabled merge that check 13 rejects, or a scanner that reads its SPILL region (check
  // 15), its inputs routed so that no lower check fires
  static function void bad_merge(fb_job j, string kind);
    fb_array_loc_t spill;
    int t = 0;
    while (t < NUM_TILES - 1 && j.place.used_regions[t] == NUM_REGIONS) t++;
    spill.tile   = TILE_SEL_W'(t);
    spill.region = REGION_W'(j.place.used_regions[t]);
    j.route(DST_MERGE + 0, SRC_SCANNER + 0);
    j.route(DST_MERGE + 1, SRC_SCANNER + 1);
    case (kind)
      "merge_columns0": j.desc.add(0, UNIT_MERGE, 0, 32'h1 | (32'(MERGE_DENSE) << 1));
      "merge_columns_big":
      j.desc.add(0, UNIT_MERGE, 0, 32'h1 | (32'(MERGE_DENSE) << 1) | (32'(1025) << 3));
      "merge_spill_input": begin
        j.desc.add(0, UNIT_MERGE, 0, 32'h1);
        j.desc.add(0, UNIT_MERGE, 1, 32'(j.loc(A_B_VAL)));
      end
      "scanner_spill": begin
        j.desc.add(0, UNIT_TILE + t, 2 * int'(spill.region), 32'(j.place.used_lines[t]));
        j.desc.add(0, UNIT_TILE + t, 2 * int'(spill.region) + 1, (32'(REGION_SPILL) << 16) | 32'h1);
        j.desc.add(0, UNIT_MERGE, 0, 32'h1);
        j.desc.add(0, UNIT_MERGE, 1, 32'(spill));
        j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CRD, 32'(spill));
      end
      default: begin
        j.desc.add(0, UNIT_TILE + t, 2 * int'(spill.region), 32'(j.place.used_lines[t]));
        j.desc.add(0, UNIT_TILE + t, 2 * int'(spill.region) + 1, 32'(REGION_SPILL) << 16);
        j.desc.add(0, UNIT_MERGE, 0, 32'h1);
        j.desc.add(0, UNIT_MERGE, 1, 32'(spill));
      end
    endcase
  endfunction

  // SpMM against SciPy: every column of every stored row of B
  static function void check_dense(fb_scoreboard sb, fb_job j);
    fb_model_writer wi = j.model.writer[0];
    fb_model_writer wj = j.model.writer[1];
    int unsigned    n = j.data.cols;
    if (wj.arr[ARRAY_VAL].size() != wi.arr[ARRAY_CRD].size() * n ||
        wj.arr[ARRAY_VAL].size() != j.data.ref_count) begin
      sb.fail(j, $sformatf(
              "model has %0d values for %0d rows, SciPy %0d",
              wj.arr[ARRAY_VAL].size(),
              wi.arr[ARRAY_CRD].size(),
              j.data.ref_count
              ));
      return;
    end
    foreach (wj.arr[ARRAY_VAL][e]) begin
      logic [63:0] ri = j.data.ref_words[5*e];
      logic [63:0] rj = j.data.ref_words[5*e+1];
      logic [63:0] rv = j.data.ref_words[5*e+2];
      logic [63:0] rn = j.data.ref_words[5*e+4];
      logic [31:0] v = wj.arr[ARRAY_VAL][e];
      if (ri[31:0] != wi.arr[ARRAY_CRD][e/n] || rj != 64'(e % n)) begin
        sb.fail(j, $sformatf(
                "value %0d at (%h,%0d), SciPy has (%h,%h)", e, wi.arr[ARRAY_CRD][e/n], e % n, ri, rj
                ));
        return;
      end
      if (j.data.vtype == VT_INT16) begin
        if (v != rv[31:0]) sb.fail(j, $sformatf("(%h,%h) int %h, SciPy %h", ri, rj, v, rv));
      end else begin
        real got = fb_dpi_fp32_to_double(v);
        real exp = $bitstoreal(rv);
        real bound = ((rn > 1) ? real'(rn) - 1.0 : 0.0) * (2.0 ** -24) * $bitstoreal(
            j.data.ref_words[5*e+3]
        );
        real diff = (got > exp) ? got - exp : exp - got;
        if (diff > bound) begin
          sb.fail(j, $sformatf(
                  "(%h,%h) %g vs SciPy %g: off by %g, bound %g (n=%0d)",
                  ri,
                  rj,
                  got,
                  exp,
                  diff,
                  bound,
                  rn
                  ));
        end else if (bound > 0 && diff / bound > sb.worst_ratio) begin
          sb.worst_ratio = diff / bound;
        end
      end
      sb.checked_elems++;
    end
  endfunction
endclass

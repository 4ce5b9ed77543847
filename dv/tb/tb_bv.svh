  // bitvector levels from memory to memory, included in tb_top

  typedef enum int {
    BV_ERR_FEWER_BITS,
    BV_ERR_BIT_PAST_DIM,
    BV_ERR_MORE_BITS,
    BV_ERR_WRITER_PAST_DIM,
    BV_ERR_MASK_OVERFLOW,
    BV_ERR_CHECK20_DIM,
    BV_ERR_CHECK20_WRITE_DENSE
  } bv_error_e;

  function automatic logic [31:0] bv_scanner_ctrl(int mode, bit out1 = 1, fb_root_mode_e root = ROOT_OFF);
    return 32'h1 | (32'(mode) << 1) | (32'(root) << 4) | (1 << 6) | (32'(out1) << 7);
  endfunction

  function automatic int unsigned bv_words(longint unsigned dim);
    return int'((dim + 63) / 64);
  endfunction

  // a job with one input level stored as a mask, or X's j level written as one
  class fb_bv_job extends fb_job;
    int          level = -1;
    int unsigned dim;
    int unsigned out_dim;
    int          mode = SCAN_MODE_BV_VALUE;
    // round trip: scanner 0 walks B's rows, scanner 2 the mask, writer 1 stores what it emits
    bit          copy;
    bit          copy_values = 1;
    bit          copy_mask = 1;
    int unsigned writer_dim;
    int          crd_cap = -1;
    // cleared where the test changes the level, so that the written level differs from the input
    bit          same_level = 1;

    function new(string n, int s, fb_job_data d);
      super.new(n, s, d);
    endfunction

    // fibers writer 1 can close: the union of B's and C's rows, or B's rows in a round trip
    function int unsigned out_fibers();
      if (copy || data.kernel == KERNEL_GSDDMM) return data.arr[A_B_I_CRD].size();
      if (data.kernel == KERNEL_INNER) return data.arr[A_B_I_CRD].size() * data.arr[A_C_J_CRD].size();
      return data.arr[A_B_I_CRD].size() + data.arr[A_C_J_CRD].size();
    endfunction

    virtual function void build(int extra_lines = 0);
      bit mask_out = copy ? copy_mask : out_dim != 0;
      int unsigned wdim = copy ? writer_dim : out_dim;
      if (level >= 0 && data.arr[level].size() > TILE_WORDS) place.alone = level;

      // output capacities follow the input arrays' sizes, and a dense mask holds fewer entries
      // than its values
      if (level >= 0) cap_slack += data.arr[A_B_VAL].size();
      super.build(extra_lines);

      // the mask level's scanner
      if (level >= 0 && !copy) begin
        int u = (data.kernel == KERNEL_GSDDMM) ? 1 : 2;
        desc.add(0, UNIT_SCANNER + u, SCAN_REG_CTRL, bv_scanner_ctrl(mode));
        desc.add(0, UNIT_SCANNER + u, SCAN_REG_DIM, dim);
      end
      if (copy) build_copy();

      // writer 1 with mask set, its array widened to W words a fiber and X's values moved past it
      if (mask_out) begin
        int unsigned entries = 2 * bv_words(wdim) * out_fibers() + cap_slack;
        int s = out_stream[4];
        cap[A_X_J_CRD] = (crd_cap >= 0) ? crd_cap : entries;
        alloc[A_X_J_CRD] = ((entries * 4 + 31) / 32) * 32 + 64;
        addr[A_X_VAL] = addr[A_X_J_CRD] + alloc[A_X_J_CRD];
        if (addr[A_X_VAL] + alloc[A_X_VAL] > base + JOB_SLOT) $fatal(1, "tb_top: %s outgrows its job slot", name);
        desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, writer1_ctrl(1));
        desc.add(0, UNIT_WRITER + 1, WRITER_REG_BV_DIM, wdim);
        desc.add(0, UNIT_WRITER + 1, WRITER_REG_CRD_CAP, cap[A_X_J_CRD]);
        desc.add(0, UNIT_WRSTREAM, 4 * s + 0, addr[A_X_VAL][31:0]);
        desc.add(0, UNIT_WRSTREAM, 4 * s + 1, 32'(addr[A_X_VAL][47:32]));
        check_scipy = 0;
      end
    endfunction

    function logic [31:0] writer1_ctrl(bit mask);
      fb_write_mode_e m = (copy && !copy_values) ? WRITE_CRD : WRITE_CRD_VAL;
      bit wide = !copy;
      return 32'h1 | (32'(m) << 1) | (32'(wide) << 3) | (32'(mask) << WRITER_CTRL_MASK);
    endfunction

    // every unit off, then B's rows through scanner 0 and its mask level through scanner 2
    function void build_copy();
      closure_clear(this);
      desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL, bv_scanner_ctrl(SCAN_COMPRESSED, 1, ROOT_ONCE));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, bv_scanner_ctrl(mode, copy_values));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_DIM, dim);
      desc.add(0, UNIT_WRITER + 0, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
      desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, writer1_ctrl(copy_mask));
      route(DST_WRITER + 0, SRC_SCANNER + 0);
      route(DST_SCANNER + 2, SRC_SCANNER + 1);
      route(DST_WRITER + 2, SRC_SCANNER + 4);
      if (copy_values) route(DST_WRITER + 3, SRC_SCANNER + 5);
      else desc.add(0, UNIT_WRSTREAM, 4 * out_stream[4] + 2, 0);
      check_scipy = 0;
    endfunction
  endclass

  // job index of the generated case, with its bitvector fields
  function automatic fb_bv_job bv_job(string name, int slot, int index);
    fb_bv_job    j = new(name, slot, case_job(index));
    logic [31:0] words[int];
    $readmemh($sformatf("%s/j%0d_bv.hex", case_dir, index), words, 0, 2);
    j.level = (words[0] == 32'hFFFF_FFFF) ? -1 : int'(words[0]);
    j.dim = words[1];
    j.out_dim = words[2];
    j.writer_dim = j.dim;
    return j;
  endfunction

  // round trip of job index's mask level, written back as a mask of the same DIM
  function automatic fb_bv_job bv_copy_job(string name, int slot, int index, int mode = SCAN_MODE_BV_VALUE);
    fb_bv_job j = bv_job(name, slot, index);
    j.copy = 1;
    j.mode = mode;
    j.copy_values = mode == SCAN_MODE_BV_VALUE;
    j.place.exact = 1;
    return j;
  endfunction

  // X's j level decoded from writer 1's mask against SciPy, as the scoreboard does for a
  // compressed level
  function automatic void bv_check_mask_scipy(fb_bv_job j);
    fb_model_writer wi;
    fb_model_writer wj;
    int unsigned    words;
    int unsigned    e = 0;
    if (j.model == null || j.model.res.err || j.model.res.hang || j.record == null ||
        j.record.status != STATUS_OK) return;
    wi = j.model.writer[0];
    wj = j.model.writer[1];
    words = bv_words(j.out_dim);
    if (wj.arr[ARRAY_CRD].size() != 2 * words * wi.arr[ARRAY_CRD].size()) begin
      sb.fail(j, $sformatf("mask array of %0d entries for %0d fibers of %0d words", wj.arr[ARRAY_CRD].size(),
                           wi.arr[ARRAY_CRD].size(), words));
      return;
    end
    for (int r = 0; r < wi.arr[ARRAY_CRD].size(); r++) begin
      int unsigned p = wj.arr[ARRAY_SEG][r];
      for (int unsigned w = 0; w < words; w++) begin
        logic [63:0] m = {wj.arr[ARRAY_CRD][2*(r*words+w)+1], wj.arr[ARRAY_CRD][2*(r*words+w)]};
        for (int b = 0; b < 64; b++) begin
          logic [63:0] ri;
          logic [63:0] rj;
          logic [63:0] rv;
          logic [31:0] v;
          if (!m[b]) continue;
          if (e >= j.data.ref_count) begin
            sb.fail(j, $sformatf("mask holds more elements than SciPy (%0d)", j.data.ref_count));
            return;
          end
          ri = j.data.ref_words[5*e];
          rj = j.data.ref_words[5*e+1];
          rv = j.data.ref_words[5*e+2];
          v = wj.arr[ARRAY_VAL][p];
          p++;
          if (ri[31:0] != wi.arr[ARRAY_CRD][r] || rj != 64'(64 * w + b)) begin
            sb.fail(j, $sformatf("element %0d at (%0d,%0d), SciPy has (%0d,%0d)", e, wi.arr[ARRAY_CRD][r],
                                 64 * w + b, ri, rj));
            return;
          end
          if (j.data.vtype == VT_INT16) begin
            if (v != rv[31:0]) sb.fail(j, $sformatf("(%0d,%0d) int %h, SciPy %h", ri, rj, v, rv));
          end else begin
            real got = fb_dpi_fp32_to_double(v);
            real exp = $bitstoreal(rv);
            real bound = (real'(j.data.ref_words[5*e+4]) - 1.0) * (2.0 ** -24) * $bitstoreal(j.data.ref_words[5*e+3]);
            real diff = (got > exp) ? got - exp : exp - got;
            if (diff > bound) sb.fail(j, $sformatf("(%0d,%0d) %g vs SciPy %g, bound %g", ri, rj, got, exp, bound));
          end
          e++;
          sb.checked_elems++;
        end
      end
      if (p != wj.arr[ARRAY_SEG][r+1]) begin
        sb.fail(j, $sformatf("fiber %0d ends at value %0d, segment gives %0d", r, p, wj.arr[ARRAY_SEG][r+1]));
      end
    end
    if (e != j.data.ref_count) sb.fail(j, $sformatf("mask holds %0d elements, SciPy %0d", e, j.data.ref_count));
  endfunction

  // a round trip at one DIM gives back the input mask, segments and values
  function automatic void bv_check_copy(fb_bv_job j);
    if (!j.copy || !j.copy_mask || !j.same_level || j.writer_dim != j.dim || j.record == null ||
        j.record.status != STATUS_OK) return;
    foreach (j.data.arr[A_B_K_CRD][i]) begin
      logic [31:0] seen = store.rd32(j.addr[A_X_J_CRD] + 4 * i);
      if (seen !== j.data.arr[A_B_K_CRD][i]) begin
        sb.fail(j, $sformatf("mask entry %0d written %h, input %h", i, seen, j.data.arr[A_B_K_CRD][i]));
        return;
      end
    end
    foreach (j.data.arr[A_B_K_SEG][i]) begin
      logic [31:0] seen = store.rd32(j.addr[A_X_J_SEG] + 4 * i);
      if (seen !== j.data.arr[A_B_K_SEG][i]) begin
        sb.fail(j, $sformatf("segment entry %0d written %0d, input %0d", i, seen, j.data.arr[A_B_K_SEG][i]));
        return;
      end
    end
    if (!j.copy_values) return;
    foreach (j.data.arr[A_B_VAL][i]) begin
      logic [15:0] seen = {store.rd8(j.addr[A_X_VAL] + 2 * i + 1), store.rd8(j.addr[A_X_VAL] + 2 * i)};
      if (seen !== j.data.arr[A_B_VAL][i][15:0]) begin
        sb.fail(j, $sformatf("value %0d written %h, input %h", i, seen, j.data.arr[A_B_VAL][i][15:0]));
        return;
      end
    end
  endfunction

  // mask words, DIM and modes of a finished job into the bitvector cover points
  function automatic void bv_sample(fb_bv_job j);
    if (j.record == null || j.record.status != STATUS_OK) return;
    if (j.level >= 0) begin
      for (int i = 0; i + 1 < j.data.arr[j.level].size(); i += 2) begin
        u_cov.bv_word_cg.sample($countones({j.data.arr[j.level][i+1], j.data.arr[j.level][i]}), 0);
      end
      u_cov.bv_dim_cg.sample(j.dim, (j.mode == SCAN_MODE_BV) ? BV_UNIT_BITVECTOR : BV_UNIT_BV_VALUE);
    end
    if (j.model != null && j.model_cfg.writer_mask[1]) begin
      foreach (j.model.writer[1].words[i]) u_cov.bv_word_cg.sample($countones(j.model.writer[1].words[i]), 1);
      u_cov.bv_dim_cg.sample(j.model_cfg.writer_dim[1], BV_UNIT_WRITER);
    end
  endfunction

  // an input mask of whole lines fills its exactly sized region
  function automatic void bv_check_edge(fb_bv_job j);
    int unsigned bytes;
    if (j.level < 0 || !j.place.exact) return;
    bytes = 4 * j.data.arr[j.level].size();
    if (bytes % 32 == 0 && bytes != 32 * j.place.size[j.level]) begin
      sb.fail(j, $sformatf("mask array of %0d bytes in a region of %0d lines", bytes, j.place.size[j.level]));
    end
  endfunction

  function automatic void bv_finish(fb_bv_job j);
    bv_check_edge(j);
    if (j.out_dim != 0 && !j.copy) bv_check_mask_scipy(j);
    bv_check_copy(j);
    bv_sample(j);
    closure_sample_job(j);
  endfunction

  // every job of the case in its kernel's graph, each mask array ending at its region's last word
  class bv_kernel_test extends top_test;
    virtual task run();
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_bv_job j = bv_job($sformatf("%s%0d", test_name, i), i, i);
        j.place.exact = 1;
        j.build();
        submit(j);
        if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s: %s", j.exp_status.name(), j.model.res.why));
        collect(1500000);
        bv_finish(j);
      end
    endtask
  endclass

  // B's mask level changed for the error cases: a segment pair moved by delta from fiber row on,
  // or a set bit added at coordinate c of that fiber
  function automatic void bv_shift_pair(fb_bv_job j, int row, int delta);
    for (int r = row + 1; r < j.data.arr[A_B_K_SEG].size(); r++) j.data.arr[A_B_K_SEG][r] += delta;
  endfunction

  function automatic void bv_set_bit(fb_bv_job j, int row, int unsigned c);
    int unsigned entry = 2 * (row * bv_words(j.dim) + c / 64) + (c % 64) / 32;
    j.data.arr[A_B_K_CRD][entry][c%32] = 1'b1;
  endfunction

  // the record of a rejected configuration: check code, unit and case
  function automatic void bv_expect_check(fb_job j, int code, int unit, int item);
    closure_expect_code(j, code);
    if (j.record == null || j.record.status != STATUS_DESCRIPTOR) return;
    if (j.record.err_unit[5:0] != unit || j.record.err_info[23:16] != item) begin
      sb.fail(j, $sformatf("check %0d reported unit %0d case %0d, expected unit %0d case %0d", code,
                           j.record.err_unit[5:0], j.record.err_info[23:16], unit, item));
    end
  endfunction

  // each bitvector error, then a round trip that must be exact on the same cluster
  class bv_errors_test extends top_test;
    int slot;

    task automatic run_pair(fb_bv_job bad, fb_status_e status, int unit, int code, int item, int kind);
      fb_bv_job good = bv_copy_job($sformatf("after_%s", bad.name), slot++, 0);
      good.build();
      submit(bad);
      if (bad.exp_status != status) begin
        sb.fail(bad, $sformatf("model predicts %s (%s), expected %s", bad.exp_status.name(),
                               (bad.model != null) ? bad.model.res.why : "", status.name()));
      end
      submit(good);
      collect(400000);
      if (status == STATUS_DESCRIPTOR) bv_expect_check(bad, code, unit, item);
      else if (status == STATUS_STREAM) closure_expect_serr(bad, 0, unit, fb_stream_err_e'(code));
      else if (bad.record != null && bad.record.err_unit[5:0] != unit) begin
        sb.fail(bad, $sformatf("err_unit %h, expected unit %0d", bad.record.err_unit, unit));
      end
      if (bad.record != null && bad.record.status == status && kind >= 0) u_cov.bv_error_cg.sample(kind);
      bv_finish(bad);
      bv_finish(good);
    endtask

    function fb_bv_job copy(string name, int mode = SCAN_MODE_BV);
      return bv_copy_job(name, slot++, 0, mode);
    endfunction

    virtual task run();
      fb_bv_job j;
      setup(.urgent(4'b1110));

      // fewer set bits than the segment pair: fiber 2 ends after its last word one short
      j = copy("fewer_bits");
      bv_shift_pair(j, 2, 1);
      j.build();
      run_pair(j, STATUS_STREAM, UNIT_SCANNER + 2, SERR_REGION, 0, BV_ERR_FEWER_BITS);

      // a set bit at or above DIM inside the pair's count
      j = copy("bit_past_dim");
      bv_set_bit(j, 2, 230);
      bv_shift_pair(j, 2, 1);
      j.build();
      run_pair(j, STATUS_STREAM, UNIT_SCANNER + 2, SERR_REGION, 0, BV_ERR_BIT_PAST_DIM);

      // more set bits than the pair: fiber 2 carries its lowest two and the job ends exact
      j = copy("more_bits");
      j.same_level = 0;
      bv_shift_pair(j, 2, -1);
      j.build();
      run_pair(j, STATUS_OK, 0, 0, 0, BV_ERR_MORE_BITS);

      // a coordinate at or above the writer's DIM
      j = copy("writer_past_dim");
      j.writer_dim = 100;
      j.build();
      run_pair(j, STATUS_STREAM, UNIT_WRITER + 1, SERR_REGION, 0, BV_ERR_WRITER_PAST_DIM);

      // a mask array one word short of its capacity
      j = copy("mask_overflow");
      j.crd_cap = 2 * bv_words(j.dim) * j.data.arr[A_B_I_CRD].size() - 2;
      j.build();
      run_pair(j, STATUS_OVERFLOW, UNIT_WRITER + 1, 0, 0, BV_ERR_MASK_OVERFLOW);

      // check 20 at the scanner and the writer, DIM 0 and 65,537, and mask with WRITE_DENSE
      for (int k = 0; k < 2; k++) begin
        int unsigned bad_dim = (k == 0) ? 0 : 65537;
        j = copy($sformatf("scanner_dim_%0d", bad_dim));
        j.build();
        j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_DIM, bad_dim);
        run_pair(j, STATUS_DESCRIPTOR, UNIT_SCANNER + 2, 20, 0, BV_ERR_CHECK20_DIM);
        j = copy($sformatf("writer_dim_%0d", bad_dim));
        j.build();
        j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_BV_DIM, bad_dim);
        run_pair(j, STATUS_DESCRIPTOR, UNIT_WRITER + 1, 20, 0, BV_ERR_CHECK20_DIM);
      end
      for (int k = 0; k < 2; k++) begin
        int unsigned wdim = (k == 0) ? 200 : 0;
        j = copy($sformatf("write_dense_dim_%0d", wdim), SCAN_MODE_BV_VALUE);
        j.build();
        j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_DENSE << 1) | (1 << WRITER_CTRL_MASK));
        j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_BV_DIM, wdim);
        j.desc.add(0, UNIT_WRSTREAM, 4 * j.out_stream[2] + 2, 0);
        j.desc.add(0, UNIT_WRSTREAM, 4 * j.out_stream[3] + 2, 0);
        run_pair(j, STATUS_DESCRIPTOR, UNIT_WRITER + 1, 20, (wdim == 0) ? 0 : 1,
                 (wdim == 0) ? BV_ERR_CHECK20_DIM : BV_ERR_CHECK20_WRITE_DENSE);
      end

      // both scanners with bad DIM: the lower scanner is reported
      j = copy("two_scanners_dim");
      j.build();
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_DIM, 0);
      j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_BV_DIM, 0);
      run_pair(j, STATUS_DESCRIPTOR, UNIT_SCANNER + 2, 20, 0, -1);

      // check 15 ahead of check 20: the mask array in an OUTPUT region, DIM 0
      j = copy("mask_in_output");
      j.build();
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CRD, 32'(j.loc(A_X_I_CRD)));
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_DIM, 0);
      run_pair(j, STATUS_DESCRIPTOR, UNIT_SCANNER + 2, 15, 1, -1);
    endtask
  endclass

  // round trips of the corner-case levels, written back as masks and checked against their input,
  // then a write error in mid-fiber at DIM 65,536 with the next job waiting on the same cluster
  class bv_corner_test extends top_test;
    virtual task run();
      int       slot = 0;
      fb_bv_job first;
      fb_bv_job next;
      setup(.wdog(20000), .urgent(4'b1110));
      for (int i = 0; i < num_case_jobs(); i++) begin
        for (int m = 0; m < 2; m++) begin
          fb_bv_job j = bv_copy_job($sformatf("corner%0d_%s", i, m ? "bv_value" : "bitvector"), slot++, i,
                                    m ? SCAN_MODE_BV_VALUE : SCAN_MODE_BV);
          j.build();
          submit(j);
          if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s: %s", j.exp_status.name(), j.model.res.why));
          collect(400000);
          bv_finish(j);
        end
      end

      first = bv_copy_job("abort_mid_fiber", slot++, num_case_jobs() - 1);
      first.build();
      next = bv_copy_job("after_abort", slot++, 0);
      next.build();
      u_mem.add_err_range(first.addr[A_X_J_CRD], first.addr[A_X_J_CRD] + 31, AXI_DECERR, 0, 1);
      submit(first);
      first.exp_status = STATUS_WRITE;
      first.check_outputs = 0;
      submit(next);
      collect(400000);
      u_mem.clear_ranges();
      bv_finish(next);
    endtask
  endclass

  // directed tests for the test plan's stream, token and arithmetic cover points, included in tb_top

  // every unit of logical cluster 0 off and every route cleared; tiles, fills, writer regions and
  // write streams of the built job stay
  function automatic void closure_clear(fb_job j);
    int routed[$];
    foreach (j.desc.addr[i]) begin
      if (j.desc.addr[i][15:10] == UNIT_XBAR && j.desc.lc[i] == 0) routed.push_back(int'(j.desc.addr[i][9:0]));
    end
    foreach (routed[i]) j.route(routed[i], XBAR_NONE);
    for (int u = 0; u < NUM_SCANNERS; u++) j.desc.add(0, UNIT_SCANNER + u, SCAN_REG_CTRL, 0);
    for (int w = 0; w < NUM_WRITERS; w++) j.desc.add(0, UNIT_WRITER + w, WRITER_REG_CTRL, 0);
    for (int u = 0; u < 2; u++) begin
      j.desc.add(0, UNIT_ISECT + u, 0, 0);
      j.desc.add(0, UNIT_REPEAT + u, 0, 0);
      j.desc.add(0, UNIT_VALUE + u, 0, 0);
      j.desc.add(0, UNIT_REDUCER + u, 0, 0);
    end
    j.desc.add(0, UNIT_DROP, 0, 0);
  endfunction

  // write streams of writer 1 off, for jobs that leave it disabled
  function automatic void closure_writer1_off(fb_job j);
    for (int o = 2; o < 5; o++) j.desc.add(0, UNIT_WRSTREAM, 4 * o + 2, 0);
  endfunction

  // header checks, every logical cluster's checks, then the clusters together through the ring
  function automatic void closure_predict(fb_job j, int unsigned class_run = 3);
    fb_model_config logical[$];
    fb_model_multi  multi;
    int             unit;
    string          why;
    j.exp_status = STATUS_OK;
    j.check_outputs = 1;
    foreach (j.desc.lc[i]) begin
      if (j.desc.lc[i] >= j.desc.clusters) begin
        j.exp_status = STATUS_DESCRIPTOR;
        j.check_outputs = 0;
        return;
      end
    end
    if (j.desc.magic != DESC_MAGIC || j.desc.ring_len() != j.desc.bytes() || j.desc.clusters == 0 ||
        j.desc.clusters > class_run || (j.desc.entries_override >= 0 && j.desc.entries_override != j.desc.entries())) begin
      j.exp_status = STATUS_DESCRIPTOR;
      j.check_outputs = 0;
      return;
    end
    for (int c = 0; c < j.desc.clusters; c++) begin
      fb_model_config cfg = new();
      logical.push_back(cfg);
    end
    foreach (j.desc.addr[i]) logical[j.desc.lc[i]].write(j.desc.addr[i], j.desc.data[i]);
    foreach (logical[c]) begin
      logical[c].below = (c > 0) ? logical[c-1] : null;
      logical[c].above = (c + 1 < j.desc.clusters) ? logical[c+1] : null;
    end
    j.model_cfg = logical[0];
    foreach (logical[c]) begin
      if (logical[c].check(unit, why)) begin
        j.exp_status = STATUS_DESCRIPTOR;
        j.check_outputs = 0;
        return;
      end
    end
    multi = new();
    multi.run(logical, store);
    j.model = multi.cluster[j.out_cluster];
    j.expect_mem = new();
    multi.write_back(j.expect_mem);
    if (multi.res.err) begin
      j.exp_status = multi.res.status;
      j.check_outputs = 0;
    end else if (multi.res.hang) begin
      j.exp_status = STATUS_TIMEOUT;
      j.check_outputs = 0;
    end
  endfunction

  // a stream error record from the given unit of the given logical cluster, with its code
  function automatic void closure_expect_serr(fb_job j, int cluster, int unit, fb_stream_err_e code);
    if (j.record == null || j.record.status != STATUS_STREAM) return;
    if (j.record.err_unit[5:0] != unit || j.record.err_unit[9:8] != cluster) begin
      sb.fail(j, $sformatf("err_unit %h, expected unit %0d of logical cluster %0d", j.record.err_unit, unit, cluster));
    end
    if (j.record.err_info[2:0] != code) begin
      sb.fail(j, $sformatf("err_info %h, expected %s (%0d)", j.record.err_info, code.name(), code));
    end
  endfunction

  function automatic void closure_sample_job(fb_job j);
    if (j.record == null) return;
    u_cov.job_cg.sample(j.data.kernel, j.cls == CLASS_URGENT, j.data.vtype, j.desc.clusters, j.record.status);
  endfunction

  // four-level tensor in one cluster: scanners 0 to 3 walk levels 0 to 3, writer 0 stores level 2
  // and writer 1 level 3 with the squares of its values. The dropper, the repeater, a reducer and
  // an intersect unit whose outputs are all off take the deep streams beside them
  function automatic fb_job closure_deep_job(string name, int slot, int index);
    fb_job     j = new_job(name, slot, case_job(index));
    fb_vtype_e vt = j.data.vtype;
    bit        is_int = vt == VT_INT16;
    j.cap_slack = 4096;
    j.build();
    closure_clear(j);

    // level scanners
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_SEG, 32'(j.loc(A_B_I_SEG)));
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CRD, 32'(j.loc(A_B_I_CRD)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_SEG, 32'(j.loc(A_B_K_SEG)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CRD, 32'(j.loc(A_B_K_CRD)));
    j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (1 << 6) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_SEG, 32'(j.loc(A_C_J_SEG)));
    j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CRD, 32'(j.loc(A_C_J_CRD)));
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_SEG, 32'(j.loc(A_C_K_SEG)));
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CRD, 32'(j.loc(A_C_K_CRD)));
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_VAL, 32'(j.loc(A_C_VAL)));
    j.route(DST_SCANNER + 1, SRC_SCANNER + 1);
    j.route(DST_SCANNER + 2, SRC_SCANNER + 3);
    j.route(DST_SCANNER + 3, SRC_SCANNER + 5);

    // writers
    j.desc.add(0, UNIT_WRITER + 0, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
    j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD_VAL << 1) | (1 << 3));
    j.desc.add(0, UNIT_VALUE + 0, 0, 32'h1 | (OP_MUL << 1) | (32'(vt) << 3) | (32'(vt) << 5));
    j.route(DST_WRITER + 0, SRC_SCANNER + 4);
    j.route(DST_WRITER + 2, SRC_SCANNER + 6);
    j.route(DST_VALUE + 0, SRC_SCANNER + 7);
    j.route(DST_VALUE + 1, SRC_SCANNER + 7);
    j.route(DST_WRITER + 3, SRC_VALUE + 0);

    // side units on the level 2 and level 3 streams
    j.desc.add(0, UNIT_DROP, 0, 32'h1 | (1 << 2));
    j.desc.add(0, UNIT_REPEAT + 0, 0, 32'h1);
    j.desc.add(0, UNIT_REDUCER + 0, 0, 32'h1 | (OP_ADD << 1) | (32'(is_int) << 3));
    j.desc.add(0, UNIT_ISECT + 0, 0, 32'h1);
    j.route(DST_DROP + 0, SRC_SCANNER + 4);
    j.route(DST_DROP + 1, SRC_SCANNER + 6);
    j.route(DST_REPEAT + 0, SRC_SCANNER + 5);
    j.route(DST_REPEAT + 1, SRC_SCANNER + 6);
    j.route(DST_REDUCER + 0, SRC_VALUE + 0);
    j.route(DST_ISECT + 0, SRC_DROP + 1);
    j.route(DST_ISECT + 1, SRC_REPEAT + 0);
    j.route(DST_ISECT + 2, SRC_DROP + 1);
    j.route(DST_ISECT + 3, SRC_REDUCER + 0);
    return j;
  endfunction

  // two clusters: logical cluster 0 sends the union of two DENSE roots ("0 1 2 S0 D") up lane 0,
  // and logical cluster 1 runs four DENSE levels from it, the first with root PER_TOKEN. The
  // stream's own S0 comes out of level 2 as S3, which the level 3 scanner must reject
  function automatic fb_job closure_ring_job(string name, int slot);
    fb_job j = new_job(name, slot, case_job(4));
    j.cap_slack = 4096;
    j.check_scipy = 0;
    j.build();
    closure_clear(j);
    closure_writer1_off(j);
    j.desc.clusters = 2;
    j.desc.add(0, UNIT_CLUSTER, 0, 32'h1);

    // logical cluster 0
    for (int u = 0; u < 2; u++) begin
      j.desc.add(0, UNIT_SCANNER + u, SCAN_REG_CTRL, 32'h1 | (SCAN_DENSE << 1) | (ROOT_ONCE << 4) | (1 << 6));
      j.desc.add(0, UNIT_SCANNER + u, SCAN_REG_DIM, 2 + u);
    end
    j.desc.add(0, UNIT_ISECT + 0, 0, 32'h1 | (1 << 1) | (1 << 2));
    j.route(DST_ISECT + 0, SRC_SCANNER + 0);
    j.route(DST_ISECT + 1, SRC_SCANNER + 0);
    j.route(DST_ISECT + 2, SRC_SCANNER + 2);
    j.route(DST_ISECT + 3, SRC_SCANNER + 2);
    j.desc.add(0, UNIT_RING, 0, 32'(LANE_INJECT));
    j.desc.add(0, UNIT_RING, 4, 32'(LANE_EJECT));
    j.route(DST_RING + 0, SRC_ISECT + 0);
    j.desc.add(0, UNIT_WRITER + 0, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
    j.route(DST_WRITER + 0, SRC_RING + 4);

    // logical cluster 1
    j.desc.add(1, UNIT_RING, 0, 32'(LANE_EJECT));
    j.desc.add(1, UNIT_RING, 4, 32'(LANE_INJECT));
    for (int u = 0; u < NUM_SCANNERS; u++) begin
      logic [31:0] ctrl = 32'h1 | (SCAN_DENSE << 1);
      if (u == 0) ctrl |= ROOT_PER_TOKEN << 4;
      ctrl |= (u == NUM_SCANNERS - 1) ? (1 << 6) : (1 << 7);
      j.desc.add(1, UNIT_SCANNER + u, SCAN_REG_CTRL, ctrl);
      j.desc.add(1, UNIT_SCANNER + u, SCAN_REG_DIM, (u == 1 || u == 2) ? 2 : 1);
      j.desc.add(1, UNIT_XBAR, DST_SCANNER + u, (u == 0) ? SRC_RING + 0 : SRC_SCANNER + 2 * u - 1);
    end
    j.desc.add(1, UNIT_XBAR, DST_RING + 4, SRC_SCANNER + 6);
    return j;
  endfunction

  // union outputs with EMPTY references into the dropper, a reducer, a repeater and the writers
  function automatic fb_job closure_union_job(string name, int slot, string kind);
    fb_job j = new_job(name, slot, case_job(2));
    j.cap_slack = 4096;
    j.check_scipy = 0;
    j.build();
    case (kind)
      // writer 1 stores the repeater's output as dense values, EMPTY references as 0
      "repeater": begin
        closure_clear(j);
        j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
        j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
        j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
        j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
        j.desc.add(0, UNIT_ISECT + 0, 0, 32'h1 | (1 << 1) | (1 << 3) | (1 << 4));
        j.desc.add(0, UNIT_ISECT + 1, 0, 32'h1 | (1 << 1) | (1 << 2));
        j.desc.add(0, UNIT_REPEAT + 0, 0, 32'h1);
        j.desc.add(0, UNIT_WRITER + 0, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
        j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_DENSE << 1) | (1 << 3));
        j.route(DST_ISECT + 0, SRC_SCANNER + 0);
        j.route(DST_ISECT + 1, SRC_SCANNER + 1);
        j.route(DST_ISECT + 2, SRC_SCANNER + 2);
        j.route(DST_ISECT + 3, SRC_SCANNER + 3);
        j.route(DST_SCANNER + 2, SRC_ISECT + 1);
        j.route(DST_SCANNER + 3, SRC_ISECT + 2);
        j.route(DST_ISECT + 4, SRC_SCANNER + 4);
        j.route(DST_ISECT + 5, SRC_SCANNER + 5);
        j.route(DST_ISECT + 6, SRC_SCANNER + 6);
        j.route(DST_ISECT + 7, SRC_SCANNER + 7);
        j.route(DST_WRITER + 0, SRC_ISECT + 3);
        j.route(DST_REPEAT + 0, SRC_ISECT + 2);
        j.route(DST_REPEAT + 1, SRC_ISECT + 3);
        j.route(DST_WRITER + 3, SRC_REPEAT + 0);
        for (int o = 2; o < 4; o++) j.desc.add(0, UNIT_WRSTREAM, 4 * o + 2, 0);
      end
      // row sums of B's values with C's positions EMPTY, stored as dense values by writer 1
      "reducer": begin
        j.desc.add(0, UNIT_VALUE + 0, 0, 0);
        j.desc.add(0, UNIT_ISECT + 1, 0, 32'h1 | (1 << 1) | (1 << 3));
        j.desc.add(0, UNIT_REDUCER + 0, 0, 32'h1 | (OP_ADD << 1) | (1 << 4));
        j.desc.add(0, UNIT_WRITER + 0, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
        j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_DENSE << 1) | (1 << 3));
        j.route(DST_VALUE + 0, XBAR_NONE);
        j.route(DST_VALUE + 1, XBAR_NONE);
        j.route(DST_WRITER + 2, XBAR_NONE);
        j.route(DST_REDUCER + 0, SRC_ISECT + 4);
        j.route(DST_WRITER + 3, SRC_REDUCER + 0);
        for (int o = 2; o < 4; o++) j.desc.add(0, UNIT_WRSTREAM, 4 * o + 2, 0);
      end
      // C's row positions, EMPTY where C has no row, on the dropper's outer input
      "dropper": begin
        j.desc.add(0, UNIT_DROP, 0, 32'h1);
        j.route(DST_DROP + 0, SRC_ISECT + 2);
        j.route(DST_DROP + 1, SRC_ISECT + 3);
      end
      // the same positions as writer 0's coordinates
      "writer": begin
        j.desc.add(0, UNIT_ISECT + 0, 0, 32'h1 | (1 << 1) | (1 << 3) | (1 << 4));
        j.route(DST_WRITER + 0, SRC_ISECT + 2);
      end
      default: $fatal(1, "tb_top: no union job %s", kind);
    endcase
    return j;
  endfunction

  class closure_deep_test extends top_test;
    virtual task run();
      fb_job jobs[$];
      for (int i = 0; i < 2; i++) begin
        fb_job j = closure_deep_job($sformatf("deep%0d", i), i, i);
        submit(j);
        if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s: %s", j.exp_status.name(), j.model.res.why));
        jobs.push_back(j);
      end
      collect();
      foreach (jobs[i]) closure_sample_job(jobs[i]);
    endtask
  endclass

  class closure_scanner_s3_test extends top_test;
    virtual task run();
      fb_job j = closure_ring_job("scanner_s3", 0);
      fb_job next = new_job("after_s3", 1, case_job(4));
      j.store(store);
      closure_predict(j);
      if (j.exp_status != STATUS_STREAM) sb.fail(j, $sformatf("model predicts %s, expected a stream error",
                                                             j.exp_status.name()));
      submit(j, 0);
      collect();
      closure_expect_serr(j, 1, UNIT_SCANNER + 3, SERR_STOP);
      closure_sample_job(j);
      next.build();
      submit(next);
      collect();
    endtask
  endclass

  class closure_union_empty_test extends top_test;
    virtual task run();
      string kinds[4] = '{"repeater", "reducer", "dropper", "writer"};
      fb_job jobs[4];
      setup(.urgent(4'b1110));
      foreach (kinds[k]) begin
        jobs[k] = closure_union_job($sformatf("union_%s", kinds[k]), k, kinds[k]);
        submit(jobs[k]);
      end
      if (jobs[0].exp_status != STATUS_OK || jobs[1].exp_status != STATUS_OK) begin
        sb.fail(jobs[0], "the model does not run the repeater or reducer job");
      end
      if (jobs[2].exp_status != STATUS_STREAM || jobs[3].exp_status != STATUS_STREAM) begin
        sb.fail(jobs[2], "the model takes EMPTY on the dropper's or writer's coordinate input");
      end
      collect();
      closure_expect_serr(jobs[2], 0, UNIT_DROP, SERR_RESERVED);
      closure_expect_serr(jobs[3], 0, UNIT_WRITER + 0, SERR_TYPE);
      foreach (jobs[k]) closure_sample_job(jobs[k]);

      // the next job on the cluster runs clean
      begin
        fb_job j = new_job("after_union", 4, case_job(2));
        j.build();
        submit(j);
        collect();
      end
    endtask
  endclass

  // the union's references reach gather input 1 of a GATHER stream, EMPTY ones included
  class closure_gather_empty_test extends top_test;
    virtual task run();
      fb_job         j = gather_job("gather_empty1", 0, 2);
      fb_gather_data d = j.data.gather;
      int            empties = 0;
      int            routed[$];
      j.cap_slack = 4096;
      j.build();
      j.check_scipy = 0;
      j.desc.add(0, UNIT_TILE + d.loc[1].tile, 2 * int'(d.loc[1].region) + 1, 0);
      j.desc.add(0, UNIT_RDSTREAM, 8 * (GATHER_STREAM + 1) + 3, 32'(RD_OFF));
      j.desc.add(0, UNIT_RDSTREAM, 8 * GATHER_STREAM + 4, 32'd1);
      j.desc.add(0, UNIT_REPEAT + 0, 0, 0);
      j.desc.add(0, UNIT_VALUE + 0, 0, 0);
      j.desc.add(0, UNIT_VALUE + 1, 0, 0);
      j.desc.add(0, UNIT_REDUCER + 0, 0, 0);
      j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 0);
      foreach (j.desc.addr[i]) if (j.desc.addr[i][15:10] == UNIT_XBAR) routed.push_back(int'(j.desc.addr[i][9:0]));
      foreach (routed[i]) j.route(routed[i], XBAR_NONE);
      j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) |
                 (1 << 7));
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_GATHER << 1) | (1 << 6) | (1 << 7));
      j.desc.add(0, UNIT_ISECT + 0, 0, 32'h1 | (1 << 1) | (1 << 2) | (1 << 3));
      j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD_VAL << 1));
      j.route(DST_ISECT + 0, SRC_SCANNER + 0);
      j.route(DST_ISECT + 1, SRC_SCANNER + 1);
      j.route(DST_ISECT + 2, SRC_SCANNER + 2);
      j.route(DST_ISECT + 3, SRC_SCANNER + 3);
      j.route(DST_WRITER + 0, SRC_ISECT + 0);
      j.route(DST_SCANNER + 2, SRC_ISECT + 1);
      j.route(DST_GATHER + 1, SRC_ISECT + 1);
      j.route(DST_WRITER + 2, SRC_SCANNER + 4);
      j.route(DST_WRITER + 3, SRC_SCANNER + 5);
      j.store(store);
      j.predict(store);
      if (j.model != null) begin
        fb_tokq_t refs = j.model.src_q[SRC_ISECT+1];
        foreach (refs[i]) if (refs[i].ctl == CTL_EMPTY) empties++;
      end
      $display("tb_top: gather_empty1: %0d EMPTY references at gather input 1, model status %s", empties,
               j.exp_status.name());
      if (empties == 0 || j.exp_status != STATUS_OK) sb.fail(j, "the case gives no EMPTY reference or does not run");
      watch_gather(j);
      submit(j, 0);
      collect();
      check_gather_rows();
    endtask
  endclass

  // inner products whose FP32 results are the special values, checked against the model and
  // sampled from the words the block wrote
  class closure_fp32_test extends top_test;
    virtual task run();
      fb_job       j = new_job("fp32_special", 0, case_job(3));
      logic [31:0] seen[$];
      logic [31:0] want[7] = '{32'h007F_FFFF, 32'h0000_0000, 32'h8000_0000, 32'h7F80_0000, 32'hFF80_0000,
                               32'h7FC0_0000, 32'h7FC0_0000};
      j.check_scipy = 0;
      j.build();
      submit(j);
      collect();
      closure_sample_job(j);
      if (j.record == null || j.record.status != STATUS_OK) return;
      for (int i = 0; i < j.model.count(1, ARRAY_VAL); i++) begin
        logic [31:0] v = store.rd32(j.addr[A_X_VAL] + 4 * i);
        u_cov.fp32_result_cg.sample(v);
        seen.push_back(v);
      end
      $display("tb_top: fp32_special: %0d results", seen.size());
      if (seen.size() != 7) begin
        sb.fail(j, $sformatf("%0d results, expected 7", seen.size()));
        return;
      end
      // the model decides; the values the operands were chosen for are shown beside it
      foreach (want[i]) begin
        $display("tb_top: fp32_special row %0d: %h (chosen for %h)", i, seen[i], want[i]);
        if (seen[i] != want[i] && !(want[i][30:23] == 8'hFF && want[i][22:0] != 0 && seen[i][30:23] == 8'hFF &&
                                    seen[i][22:0] != 0)) begin
          sb.fail(j, $sformatf("row %0d: %h, the operands were chosen for %h", i, seen[i], want[i]));
        end
      end
    endtask
  endclass

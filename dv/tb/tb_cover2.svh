  // directed tests for cover points the random regression drew only by chance, the urgent tag
  // cap, S2 then S0 and tile contention, included in tb_top

  // urgent reads in flight at the AXI port, from the address handshake to the last beat
  bit          cover_urgent_tag      [NUM_TAGS];
  int unsigned cover_urgent_reads;
  int unsigned cover_urgent_reads_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (cover_urgent_tag[t]) cover_urgent_tag[t] = 0;
      cover_urgent_reads = 0;
    end else begin
      if (rvalid && rready && rlast && cover_urgent_tag[rid]) begin
        cover_urgent_tag[rid] = 0;
        cover_urgent_reads--;
      end
      if (arvalid && arready && arqos[0]) begin
        cover_urgent_tag[arid] = 1;
        cover_urgent_reads++;
        if (cover_urgent_reads > cover_urgent_reads_max) cover_urgent_reads_max = cover_urgent_reads;
      end
    end
  end

  // the error address names the burst that holds the failed beat; bursts never cross 256 bytes
  function automatic void cover_expect_addr(fb_job j, logic [47:0] beat, bit exact);
    if (j.record == null || !(j.record.status inside {STATUS_FETCH, STATUS_READ, STATUS_WRITE})) return;
    if (exact ? j.record.err_addr != beat : (j.record.err_addr > beat || j.record.err_addr < (beat & ~48'hFF))) begin
      sb.fail(j, $sformatf("error address %h, expected %s %h", j.record.err_addr, exact ? "" : "the burst of", beat));
    end
  endfunction

  function automatic void cover_expect_error(fb_job j, fb_status_e status);
    j.exp_status = status;
    j.check_outputs = 0;
    j.check_scipy = 0;
  endfunction

  // a ring check, an unrouted input, descriptor and ring entry read errors, and a SLVERR and a DECERR on a summary
  // write, then a clean job
  class cover_faults_test extends top_test;
    virtual task run();
      fb_job       j;
      logic [47:0] at;
      int          unit;
      string       why;
      int          slot = 0;

      // lane 0 passing through a one-cluster job
      j = new_job("cover_ring_write", slot++, case_job(0));
      j.build();
      j.desc.add(0, UNIT_RING, 0, 32'(LANE_PASS));
      submit(j);
      if (j.exp_status != STATUS_DESCRIPTOR || !j.model_cfg.check(unit, why) || j.model_cfg.code != 14) begin
        sb.fail(j, $sformatf("model predicts %s with check %0d (%s), the case needs check 14", j.exp_status.name(),
                             j.model_cfg.code, why));
      end
      cover_expect_error(j, STATUS_DESCRIPTOR);
      collect();
      closure_expect_code(j, 14);
      closure_sample_job(j);
      if (j.record != null) u_cov.fault_cg.sample(INJECT_DESC_CHECK, CHECK_RING);

      // reducer 1 enabled with its input unrouted
      j = new_job("cover_unrouted_input", slot++, case_job(0));
      j.build();
      j.desc.add(0, UNIT_REDUCER + 1, 0, 32'h1 | (32'(OP_ADD) << 1));
      submit(j);
      if (j.exp_status != STATUS_DESCRIPTOR || !j.model_cfg.check(unit, why) || j.model_cfg.code != 4) begin
        sb.fail(j, $sformatf("model predicts %s with check %0d (%s), the case needs check 4", j.exp_status.name(),
                             j.model_cfg.code, why));
      end
      cover_expect_error(j, STATUS_DESCRIPTOR);
      collect();
      closure_expect_code(j, 4);
      closure_sample_job(j);
      if (j.record != null) u_cov.fault_cg.sample(INJECT_DESC_CHECK, CHECK_UNROUTED);

      // urgent descriptor read, SLVERR on its second beat
      j = new_job("cover_urgent_descriptor", slot++, case_job(0));
      j.cls = CLASS_URGENT;
      j.build();
      u_mem.add_err_range(j.desc_addr + 32, j.desc_addr + 63, AXI_SLVERR, 1, 0);
      submit(j);
      cover_expect_error(j, STATUS_FETCH);
      collect();
      u_mem.clear_ranges();
      cover_expect_addr(j, j.desc_addr + 32, 0);
      closure_sample_job(j);
      if (j.record != null) u_cov.inject_cg.sample(INJECT_DESC_READ, 0);

      // urgent ring entry read, DECERR; the record carries tag 0
      j = new_job("cover_urgent_entry", slot++, case_job(0));
      j.cls = CLASS_URGENT;
      j.build();
      at = next_entry_addr(CLASS_URGENT);
      u_mem.add_err_range(at, at + 31, AXI_DECERR, 1, 0);
      submit(j);
      cover_expect_error(j, STATUS_FETCH);
      j.exp_any_error = 1;
      collect();
      u_mem.clear_ranges();
      if (j.record != null && j.record.cls != CLASS_URGENT) sb.fail(j, $sformatf("record class %0d", j.record.cls));
      cover_expect_addr(j, at, 0);
      closure_sample_job(j);
      if (j.record != null) u_cov.inject_cg.sample(INJECT_ENTRY, 1);

      // SLVERR on the summary beat
      j = new_job("cover_summary_slverr", slot++, case_job(0));
      j.build();
      u_mem.add_err_range(j.summary_addr, j.summary_addr + 31, AXI_SLVERR, 0, 1);
      submit(j);
      cover_expect_error(j, STATUS_WRITE);
      collect();
      u_mem.clear_ranges();
      cover_expect_addr(j, j.summary_addr, 1);
      closure_sample_job(j);
      if (j.record != null) u_cov.inject_cg.sample(INJECT_SUMMARY, 0);

      // normal descriptor read, DECERR on its second beat
      j = new_job("cover_descriptor_decerr", slot++, case_job(0));
      j.build();
      u_mem.add_err_range(j.desc_addr + 32, j.desc_addr + 63, AXI_DECERR, 1, 0);
      submit(j);
      cover_expect_error(j, STATUS_FETCH);
      collect();
      u_mem.clear_ranges();
      cover_expect_addr(j, j.desc_addr + 32, 0);
      closure_sample_job(j);
      if (j.record != null) u_cov.inject_cg.sample(INJECT_DESC_READ, 1);

      // DECERR on the summary beat
      j = new_job("cover_summary_decerr", slot++, case_job(0));
      j.build();
      u_mem.add_err_range(j.summary_addr, j.summary_addr + 31, AXI_DECERR, 0, 1);
      submit(j);
      cover_expect_error(j, STATUS_WRITE);
      collect();
      u_mem.clear_ranges();
      cover_expect_addr(j, j.summary_addr, 1);
      closure_sample_job(j);
      if (j.record != null) u_cov.inject_cg.sample(INJECT_SUMMARY, 1);

      j = new_job("cover_after_faults", slot++, case_job(0));
      j.build();
      submit(j);
      collect();
      closure_sample_job(j);
    endtask
  endclass

  // DECERR on a row of the second gathered operand of an SDDMM job, then a gathered job on the
  // same cluster
  class cover_gather_decerr_test extends top_test;
    virtual task run();
      fb_job       j = gather_job("cover_row_decerr", 0, 3);
      fb_job       next = gather_job("cover_after_row", 1, 1);
      int          g;
      logic [47:0] row;
      setup(.urgent(4'b1110));
      j.build();
      j.store(store);
      j.predict(store);
      if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
      g = j.data.gather.operands - 1;
      row = middle_row(j, g);
      u_mem.add_err_range(row, row + 31, AXI_DECERR, 1, 0);
      expect_read_error(j, row);
      gather_submit(j, 0);
      next.build();
      gather_submit(next);
      collect();
      check_gather_rows();
      u_mem.clear_ranges();
      check_err_addr(j, row);
      closure_sample_job(j);
      closure_sample_job(next);
      if (j.record != null) u_cov.inject_cg.sample(INJECT_GATHER_ROW, 1);
    endtask
  endclass

  // inner products that are exactly the smallest normal, of either sign, sampled from the words
  // the block wrote
  class cover_smallest_normal_test extends top_test;
    virtual task run();
      fb_job       j = new_job("cover_smallest_normal", 0, case_job(0));
      logic [31:0] want[3] = '{32'h0080_0000, 32'h8080_0000, 32'h0080_0000};
      j.build();
      submit(j);
      if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
      collect();
      closure_sample_job(j);
      if (j.record == null || j.record.status != STATUS_OK) return;
      if (j.model.count(1, ARRAY_VAL) != 3) begin
        sb.fail(j, $sformatf("the model writes %0d values, expected 3", j.model.count(1, ARRAY_VAL)));
        return;
      end
      foreach (want[i]) begin
        logic [31:0] v = store.rd32(j.addr[A_X_VAL] + 4 * i);
        u_cov.fp32_result_cg.sample(v);
        $display("tb_top: cover_smallest_normal: value %0d %h", i, v);
        if (v != want[i]) sb.fail(j, $sformatf("value %0d is %h, expected %h", i, v, want[i]));
      end
    endtask
  endclass

  // four-level tensors whose later level-0 fibers open with an empty level-3 fiber, so that the
  // level-3 scanner emits S2 and then S0
  class cover_deep_lead_test extends top_test;
    virtual task run();
      fb_job jobs[$];
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_job    j = closure_deep_job($sformatf("deep_lead%0d", i), i, i);
        fb_tokq_t out;
        int       pairs = 0;
        submit(j);
        if (j.exp_status != STATUS_OK || j.model == null) begin
          sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
          continue;
        end
        out = j.model.src_q[SRC_SCANNER+6];
        for (int t = 1; t < out.size(); t++) begin
          if (out[t-1].ctl == CTL_S2 && out[t].ctl == CTL_S0) pairs++;
        end
        $display("tb_top: deep_lead%0d: %0d times S2 then S0 at scanner 3's coordinates", i, pairs);
        if (pairs == 0) sb.fail(j, "the tensor gives no S2 followed by S0");
        jobs.push_back(j);
      end
      collect();
      foreach (jobs[i]) closure_sample_job(jobs[i]);
    endtask
  endclass

  // urgent fills held by slow memory take the 52 tags the class's data reads may hold, then four
  // urgent ring entries behind one doorbell take the four kept for entry reads
  class cover_urgent_cap_test extends top_test;
    virtual task run();
      int unsigned n = num_case_jobs();
      int unsigned slot = 0;
      int unsigned k;
      fb_job       fills;

      setup(.nq(4), .uq(3), .wdog(200000), .urgent(4'b1000));
      u_mem.backpressure = 0;
      u_mem.set_latency(400, 400);

      fills = new_job("urgent_fills", slot++, case_job(n - 1));
      fills.cls = CLASS_URGENT;
      fills.build();
      u_mem.add_slow_range(fills.base + 48'h9000, fills.base + JOB_SLOT - 1, 3000);
      submit(fills);
      for (k = 0; k < 20000 && cover_urgent_reads < CLASS_TAG_CAP - ENTRY_TAGS; k++) wait_cycles(1);
      $display("MEASURE cover_urgent_fill_reads=%0d", cover_urgent_reads);
      if (cover_urgent_reads != CLASS_TAG_CAP - ENTRY_TAGS) begin
        $error("cover_urgent_cap: urgent fills hold %0d reads, expected %0d", cover_urgent_reads,
               CLASS_TAG_CAP - ENTRY_TAGS);
      end

      cover_urgent_reads_max = 0;
      for (int i = 0; i < ENTRY_TAGS; i++) begin
        fb_job j = new_job($sformatf("urgent_entry%0d", i), slot++, case_job(n - 2));
        j.cls = CLASS_URGENT;
        j.build();
        cover_post(j);
      end
      drv.wr(REG_UQ_TAIL, uq_tail);
      for (k = 0; k < 3000 && cover_urgent_reads_max < CLASS_TAG_CAP; k++) wait_cycles(1);
      wait_cycles(20);
      $display("MEASURE cover_urgent_reads_max=%0d", cover_urgent_reads_max);
      if (cover_urgent_reads_max != CLASS_TAG_CAP) begin
        $error("cover_urgent_cap: at most %0d urgent reads in flight, expected %0d", cover_urgent_reads_max,
               CLASS_TAG_CAP);
      end

      u_mem.clear_ranges();
      u_mem.set_latency(100, 400);
      u_mem.backpressure = 1;
      collect(400000);
    endtask
  endclass

  // row-wise SpMSpM with every tile client on tile 0: scanners 0 to 2, scanner 3 walking C's rows
  // beside scanner 2, writer 0 storing scanner 3's coordinates, writer 1, the SPILL region, the
  // fills of four input arrays and the drains of three output arrays
  function automatic fb_job cover_crowd_job(string name, int slot, int index);
    int    pin[NUM_IP_ARRAYS] = '{1, 0, 1, 0, 2, 1, 0, 3, 3, 0, 2, 0, 2, 0, 0};
    fb_job j = new_job(name, slot, case_job(index));
    j.cap_slack = 4096;
    j.check_scipy = 0;
    foreach (pin[a]) j.place.fixed_tile[a] = pin[a];
    j.place.spill_tile = 0;
    j.build();
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6));
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_SEG, 32'(j.loc(A_C_J_SEG)));
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CRD, 32'(j.loc(A_C_J_CRD)));
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_VAL, 32'(j.loc(A_C_VAL)));
    j.route(DST_SCANNER + 3, SRC_SCANNER + 2);
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 7));
    j.route(DST_WRITER + 0, SRC_SCANNER + 6);
    return j;
  endfunction

  class cover_tile_crowd_test extends top_test;
    virtual task run();
      int jobs[2] = '{0, 5};
      foreach (jobs[i]) begin
        fb_job j = cover_crowd_job($sformatf("crowd%0d", jobs[i]), i, jobs[i]);
        for (int a = 0; a < NUM_IP_ARRAYS; a++) begin
          if (j.place.tile[a] == 0) $display("tb_top: %s: %s in tile 0 region %0d", j.name, array_name(a),
                                             j.place.region[a]);
        end
        if (i == 0) begin
          u_mem.backpressure = 0;
          u_mem.set_latency(100, 100);
        end else begin
          u_mem.backpressure = 1;
          u_mem.set_latency(100, 400);
        end
        submit(j);
        if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
        collect();
        closure_sample_job(j);
      end
    endtask
  endclass

  // a graph that keeps all nine clients of tile 0 busy at once: scanner 0 reads one long fiber
  // whose coordinates both writers store, scanners 1 and 2 walk B's many rows into one merge
  // group that spills, scanner 3 reads C's values with both outputs off, and C's k coordinates
  // fill tile 0 late, after slow reads, without a reader. This form had at most eight clients
  // requesting at once; the test list runs the form of +nine_fed, which had all nine
  function automatic fb_job cover_nine_job(string name, int slot);
    int    pin[NUM_IP_ARRAYS] = '{1, 0, 0, 1, 1, 1, 0, 1, 0, 0, 2, 0, 2, 0, 2};
    fb_job j = new_job(name, slot, case_job(0));
    bit    is_int = j.data.vtype == VT_INT16;
    bit    fed = $test$plusargs("nine_fed");
    j.cap_slack = 4096;
    j.check_scipy = 0;
    j.place.out_lines = 80;
    foreach (pin[a]) j.place.fixed_tile[a] = pin[a];
    j.build();
    closure_clear(j);
    if (!fed) j.desc.add(0, UNIT_WRSTREAM, 4 * 4 + 2, 0);

    // one long fiber to both writers
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6));
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_SEG, 32'(j.loc(A_C_J_SEG)));
    j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CRD, 32'(j.loc(A_C_J_CRD)));
    j.desc.add(0, UNIT_WRITER + 0, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
    j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
    j.route(DST_WRITER + 0, SRC_SCANNER + 0);
    j.route(DST_WRITER + 2, SRC_SCANNER + 0);

    // B's rows as one merge group
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_SEG, 32'(j.loc(A_B_I_SEG)));
    j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CRD, 32'(j.loc(A_B_I_CRD)));
    j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
    j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_SEG, 32'(j.loc(A_B_K_SEG)));
    j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CRD, 32'(j.loc(A_B_K_CRD)));
    j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_VAL, 32'(j.loc(A_B_VAL)));
    j.route(DST_SCANNER + 2, SRC_SCANNER + 3);
    j.desc.add(0, UNIT_MERGE, 0, 32'h1 | (32'(is_int) << 2));
    j.place.spill_tile = 0;
    fb_rowwise::add_spill(j);
    j.route(DST_MERGE + 0, SRC_SCANNER + 4);
    j.route(DST_MERGE + 1, SRC_SCANNER + 5);

    // C's values read with both outputs off
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_DENSE_VAL << 1) | (ROOT_ONCE << 4));
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_DIM, j.data.arr[A_C_VAL].size());
    j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_VAL, 32'(j.loc(A_C_VAL)));

    // with +nine_fed, writer 1 stores B's row coordinates from scanner 1 and as many of C's values
    // from scanner 3, so that neither scanner has an output off
    if (fed) begin
      j.desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) | (1 << 6) |
                 (1 << 7));
      j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_DENSE_VAL << 1) | (ROOT_ONCE << 4) | (1 << 7));
      j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_DIM, j.data.arr[A_B_I_CRD].size());
      j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD_VAL << 1) | (1 << 3));
      j.route(DST_WRITER + 2, SRC_SCANNER + 2);
      j.route(DST_WRITER + 3, SRC_SCANNER + 7);
    end
    return j;
  endfunction

  class cover_tile_nine_test extends top_test;
    virtual task run();
      for (int round = 0; round < 2; round++) begin
        fb_job j = cover_nine_job($sformatf("nine%0d", round), round);
        for (int a = 0; a < NUM_IP_ARRAYS; a++) begin
          if (j.place.tile[a] == 0) $display("tb_top: %s: %s in tile 0 region %0d, %0d lines", j.name,
                                             array_name(a), j.place.region[a], j.place.size[a]);
        end

        // the second round with latency spread and backpressure
        u_mem.backpressure = round;
        u_mem.set_latency(100, round ? 400 : 100);
        u_mem.add_slow_range(j.addr[A_C_K_CRD], j.addr[A_C_K_CRD] + 48'(j.alloc[A_C_K_CRD]) - 1, 3000);
        submit(j);
        if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
        collect();
        u_mem.clear_ranges();
        closure_sample_job(j);
      end
    endtask
  endclass

  // row-wise jobs of the urgent class on cluster 3, one beside a normal row-wise job
  class cover_urgent_rowwise_test extends top_test;
    virtual task run();
      int    index[3] = '{0, 1, 5};
      fb_job jobs[$];
      foreach (index[i]) begin
        fb_job j = new_job($sformatf("rowwise%0d", index[i]), i, case_job(index[i]));
        if (i != 1) j.cls = CLASS_URGENT;
        j.build();
        if (j.data.kernel != KERNEL_ROW) sb.fail(j, "the case's job is not row-wise");
        submit(j);
        if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
        jobs.push_back(j);
      end
      collect();
      foreach (jobs[i]) closure_sample_job(jobs[i]);
    endtask
  endclass

  // NQ_TAIL rewritten back to back while four entries behind one doorbell are read, once from each
  // phase of the register write's period. The entries are read back to back, so HEAD advances on
  // nearby cycles that a write every few cycles cannot all miss. Memory latency is fixed and without
  // backpressure, and each descriptor fails its magic check, so every round takes a few hundred cycles
  class cover_doorbell_head_test extends top_test;
    virtual task run();
      int unsigned     period;
      longint unsigned start;
      setup(.nq(4), .uq(3));
      u_mem.backpressure = 0;
      u_mem.set_latency(100, 100);

      start = cycle;
      drv.wr(REG_NQ_TAIL, nq_tail);
      period = int'(cycle - start);
      $display("tb_top: cover_doorbell_head: a register write takes %0d cycles", period);
      if (period == 0 || period > 16) $error("cover_doorbell_head: register write of %0d cycles", period);

      for (int phase = 0; phase <= period && phase < 16; phase++) begin
        for (int k = 0; k < 4; k++) begin
          fb_job j = new_job($sformatf("bell_phase%0d_%0d", phase, k), 4 * phase + k, case_job(0));
          j.build();
          j.desc.magic = 16'hFB5B;
          cover_post(j);
          cover_expect_error(j, STATUS_DESCRIPTOR);
        end
        drv.wr(REG_NQ_TAIL, nq_tail);
        start = cycle;
        wait_cycles(phase);
        while (cycle < start + 400) drv.wr(REG_NQ_TAIL, nq_tail);
        collect();
      end

      u_mem.set_latency(100, 400);
      u_mem.backpressure = 1;
    endtask
  endclass

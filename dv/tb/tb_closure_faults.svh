  // directed tests for descriptor faults, watchdog ends, resets, doorbell timing and the
  // configuration check, included in tb_top

  // the last descriptor beat of a watched job, seen at the memory
  logic            [47:0] closure_desc_last;
  bit                     closure_desc_armed;
  bit                     closure_desc_id_valid;
  logic  [AXI_ID_W-1:0]   closure_desc_id;
  longint unsigned        closure_desc_done;

  // these monitors write blocking, because the tests' functions write the same variables and a
  // variable written both ways does not build in Verilator
  always @(posedge clk) begin
    if (rst_n && closure_desc_armed && arvalid && arready && araddr <= closure_desc_last &&
        closure_desc_last < araddr + 32 * (arlen + 1)) begin
      closure_desc_id = arid;
      closure_desc_id_valid = 1'b1;
    end
    if (rst_n && closure_desc_armed && closure_desc_id_valid && rvalid && rready && rlast && rid == closure_desc_id) begin
      closure_desc_done = cycle;
      closure_desc_armed = 1'b0;
      closure_desc_id_valid = 1'b0;
    end
  end

  // and the first record write after it
  longint unsigned closure_record_aw;

  always @(posedge clk) begin
    if (rst_n && closure_desc_done != 0 && closure_record_aw == 0 && awvalid && awready && awaddr >= CQ_BASE &&
        awaddr < CQ_BASE + 48'h1000) begin
      closure_record_aw = cycle;
    end
  end

  function automatic void closure_watch_desc(fb_job j);
    closure_desc_last = j.desc_addr + j.desc.bytes() - 1;
    closure_desc_armed = 1;
    closure_desc_id_valid = 0;
    closure_desc_done = 0;
    closure_record_aw = 0;
  endfunction

  // a descriptor of 4,096 entries whose last entry fails a configuration check
  function automatic fb_job closure_late_fault(string name, int slot, output int code);
    fb_job j = new_job(name, slot, case_job(4));
    j.build();
    closure_pad(j, 4095);
    code = closure_cfg_fault(j, "unrouted");
    return j;
  endfunction

  task automatic closure_wait_desc(fb_job j);
    for (int n = 0; n < 40000 && closure_desc_done == 0; n++) wait_cycles(1);
    if (closure_desc_done == 0) $fatal(1, "tb_top: the descriptor of %s was never read", j.name);
  endtask

  // harmless writes (repeater 1 off) up to the given number of entries
  function automatic void closure_pad(fb_job j, int unsigned total);
    while (j.desc.entries() < total) j.desc.add(0, UNIT_REPEAT + 1, 0, 0);
  endfunction

  // a configuration-check fault that the model rejects, and its code
  function automatic int closure_cfg_fault(fb_job j, string kind);
    int    unit;
    string why;
    case (kind)
      "unrouted": j.route(DST_REPEAT + 1, XBAR_NONE);
      "out_size0": j.desc.add(0, UNIT_TILE + j.place.tile[A_X_I_SEG], 2 * j.place.region[A_X_I_SEG] + 1,
                              32'(REGION_OUTPUT) << 16);
      "overlap": begin
        if (j.place.tile[A_C_VAL] != j.place.tile[A_B_VAL]) $fatal(1, "tb_top: B and C values in different tiles");
        j.desc.add(0, UNIT_TILE + j.place.tile[A_C_VAL], 2 * j.place.region[A_C_VAL], 32'(j.place.base[A_B_VAL]));
      end
      "fill_kind": j.desc.add(0, UNIT_TILE + j.place.tile[A_B_I_SEG], 2 * j.place.region[A_B_I_SEG] + 1,
                              (32'(REGION_OUTPUT) << 16) | 32'(j.place.size[A_B_I_SEG]));
      default: $fatal(1, "tb_top: no configuration fault %s", kind);
    endcase
    j.predict(store);
    void'(j.model_cfg.check(unit, why));
    return j.model_cfg.code;
  endfunction

  function automatic void closure_expect_code(fb_job j, int code);
    if (j.record == null || j.record.status != STATUS_DESCRIPTOR) return;
    $display("tb_top: job %s: check code %0d, expected %0d", j.name, j.record.err_info[31:24], code);
    if (j.record.err_info[31:24] != code) begin
      sb.fail(j, $sformatf("check code %0d in err_info %h, expected %0d", j.record.err_info[31:24],
                           j.record.err_info, code));
    end
  endfunction

  // header faults in both classes, watchdog ends in both classes, a writer overflow in the urgent
  // class, each sampled into the job and fault covergroups
  class closure_faults_test extends top_test;
    virtual task run();
      fb_desc_check_e checks[5] = '{CHECK_MAGIC, CHECK_LENGTH, CHECK_ENTRIES, CHECK_CLUSTERS_ZERO,
                                    CHECK_CLUSTERS_LONG};
      fb_job          jobs[$];
      fb_desc_check_e kinds[$];
      int             slot = 0;
      setup(.uq(3), .wdog(3000), .urgent(4'b1000));

      for (int cls = 0; cls < 2; cls++) begin
        foreach (checks[k]) begin
          fb_job j = new_job($sformatf("%s_%s", cls ? "urgent" : "normal", checks[k].name()), slot++, case_job(4));
          j.build();
          if (cls) j.cls = CLASS_URGENT;
          case (checks[k])
            CHECK_MAGIC: j.desc.magic = 16'hFB5B;
            CHECK_LENGTH: j.desc.len_override = j.desc.bytes() + 8;
            CHECK_ENTRIES: j.desc.entries_override = j.desc.entries() + 1;
            CHECK_CLUSTERS_ZERO: j.desc.clusters = 0;
            default: j.desc.clusters = cls ? 2 : 4;
          endcase
          submit(j);
          j.exp_status = STATUS_DESCRIPTOR;
          j.check_outputs = 0;
          jobs.push_back(j);
          kinds.push_back(checks[k]);
        end
      end
      collect();
      foreach (jobs[i]) begin
        closure_sample_job(jobs[i]);
        if (jobs[i].record != null && jobs[i].record.status == STATUS_DESCRIPTOR) begin
          u_cov.fault_cg.sample(INJECT_DESC_CHECK, kinds[i]);
        end
      end

      // a hung job of each class, then a job of the class on the same cluster
      for (int cls = 0; cls < 2; cls++) begin
        fb_job hang = hang_job($sformatf("hang_%s", cls ? "urgent" : "normal"), slot++, case_job(4));
        fb_job next = new_job($sformatf("after_hang_%s", cls ? "urgent" : "normal"), slot++, case_job(4));
        next.build();
        hang.cls = cls ? CLASS_URGENT : CLASS_NORMAL;
        next.cls = hang.cls;
        submit(hang);
        if (hang.exp_status != STATUS_TIMEOUT) sb.fail(hang, $sformatf("model predicts %s", hang.exp_status.name()));
        submit(next);
        collect();
        closure_sample_job(hang);
        closure_sample_job(next);
        if (hang.record != null && hang.record.status == STATUS_TIMEOUT) u_cov.fault_cg.sample(INJECT_HANG, 0);
      end

      // an urgent writer one element short of its count
      begin
        fb_job        j = new_job("urgent_overflow", slot++, case_job(4));
        fb_sparse_mem scratch = new();
        j.build();
        j.cls = CLASS_URGENT;
        j.store(scratch);
        j.predict(scratch);
        j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CRD_CAP, j.model.count(1, ARRAY_CRD) - 1);
        submit(j);
        if (j.exp_status != STATUS_OVERFLOW) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
        collect();
        closure_sample_job(j);
        if (j.record != null && j.record.status == STATUS_OVERFLOW) u_cov.fault_cg.sample(INJECT_OVERFLOW, 0);
      end
    endtask
  endclass

  // doorbells back to back and after short gaps, one entry or several each
  class closure_doorbells_test extends top_test;
    virtual task run();
      int batch[4] = '{1, 2, 1, 2};
      int gap[4] = '{0, 0, 20, 20};
      int slot = 0;
      setup(.nq(4), .uq(3));
      foreach (batch[k]) begin
        for (int round = 0; round < 2; round++) begin
          for (int b = 0; b < batch[k]; b++) begin
            fb_job j = new_job($sformatf("bell%0d_%0d_%0d", k, round, b), slot++, case_job(4));
            j.build();
            j.cls = (b == 1) ? CLASS_URGENT : CLASS_NORMAL;
            cover_post(j);
          end
          if (batch[k] > 1) drv.wr(REG_UQ_TAIL, uq_tail);
          drv.wr(REG_NQ_TAIL, nq_tail);
          u_cov.submit_cg.sample(batch[k], gap[k]);
          wait_cycles(gap[k]);
        end
        collect();
      end

      // TAIL rewritten about every four cycles from a spread of starting phases while the entry
      // of the doorbell before is read, so that one write meets the HEAD advance
      for (int phase = 0; phase < 5; phase++) begin
        fb_job j = new_job($sformatf("bell_head%0d", phase), slot++, case_job(4));
        j.build();
        cover_post(j);
        drv.wr(REG_NQ_TAIL, nq_tail);
        wait_cycles(phase);
        for (int n = 0; n < 120; n++) drv.wr(REG_NQ_TAIL, nq_tail);
      end
      collect();
    endtask
  endclass

  // resets of one cycle and of a few cycles, early after the doorbell, each followed by a read in
  // the first cycle the slave accepts and a job from scratch
  class closure_resets_test extends top_test;
    virtual task run();
      int delay[3] = '{60, 250, 480};
      int length[3] = '{1, 3, 8};
      int slot = 0;
      foreach (delay[k]) begin
        fb_job victim = new_job($sformatf("reset_victim%0d", k), slot++, case_job(4));
        fb_job after = new_job($sformatf("after_reset%0d", k), slot++, case_job(4));
        victim.build();
        submit(victim);
        wait_cycles(delay[k]);
        @(posedge clk);
        #(CLK_PERIOD / 4);
        drv.idle();
        rst_n = 1'b0;
        wait_cycles(length[k]);
        @(negedge clk);
        rst_n = 1'b1;
        first_read_after_reset($sformatf("closure_reset%0d", k));
        pending.delete();
        u_mem.clear_ranges();
        u_cov.reset_cg.sample(delay[k], length[k]);
        $display("tb_top: %0d reset of %0d cycles, %0d cycles after the doorbell", cycle, length[k], delay[k]);
        wait_cycles(2);
        setup();
        after.build();
        submit(after);
        collect();
        if (after.record != null && after.record.job == 0 && after.record.status != STATUS_OK) begin
          sb.fail(after, "the first job after the reset did not run");
        end
      end
    endtask
  endclass

  // descriptors with different configuration faults loaded back to back on the one normal
  // cluster, each reporting its own check code, then a clean job on the cluster
  class closure_cfg_pairs_test extends top_test;
    virtual task run();
      string kinds[4] = '{"unrouted", "out_size0", "overlap", "fill_kind"};
      int    codes[4];
      fb_job jobs[4];
      fb_job clean;
      setup(.nq(4), .urgent(4'b1110));
      foreach (kinds[k]) begin
        jobs[k] = new_job($sformatf("cfg_%s", kinds[k]), k, case_job(4));
        jobs[k].build();
        codes[k] = closure_cfg_fault(jobs[k], kinds[k]);
        if (k > 0 && codes[k] == codes[k-1]) $fatal(1, "tb_top: faults %s and %s give one code", kinds[k-1], kinds[k]);
        cover_post(jobs[k]);
        jobs[k].exp_status = STATUS_DESCRIPTOR;
        jobs[k].check_outputs = 0;
      end
      clean = new_job("cfg_clean", 4, case_job(4));
      clean.build();
      drv.wr(REG_NQ_TAIL, nq_tail);
      submit(clean);
      collect();
      foreach (jobs[k]) closure_expect_code(jobs[k], codes[k]);
    endtask
  endclass

  // a reset, then the watchdog end of the running job, landing from 2 to 32 cycles before the
  // record write of a rejected descriptor, timed from its last descriptor beat by a run without
  // either; so they fall into its check whatever the check's latency. A clean job follows at once
  // on the same cluster
  class closure_cfg_interrupt_test extends top_test;
    virtual task run();
      int              ahead[3] = '{2, 8, 32};
      int              slot = 0;
      int              code;
      longint unsigned window;

      // the window from the last descriptor beat to the record write
      begin
        fb_job bad = closure_late_fault("check_alone", slot++, code);
        setup(.nq(4), .urgent(4'b1110));
        u_mem.backpressure = 0;
        u_mem.set_latency(100, 100);
        closure_watch_desc(bad);
        submit(bad);
        bad.exp_status = STATUS_DESCRIPTOR;
        bad.check_outputs = 0;
        collect();
        closure_expect_code(bad, code);
        window = closure_record_aw - closure_desc_done;
        $display("MEASURE closure_check_desc_to_record=%0d", window);
        if (closure_record_aw == 0 || window < 50) $fatal(1, "tb_top: no record write after the descriptor");
      end

      // reset while the faulty job is checked
      foreach (ahead[k]) begin
        fb_job       bad = closure_late_fault($sformatf("check_reset%0d", k), slot++, code);
        fb_job       clean = new_job($sformatf("after_check_reset%0d", k), slot++, case_job(4));
        logic [31:0] tail;
        setup(.nq(4), .urgent(4'b1110));
        u_mem.backpressure = 0;
        u_mem.set_latency(100, 100);
        closure_watch_desc(bad);
        submit(bad);
        closure_wait_desc(bad);
        wait_cycles(window - ahead[k]);
        #(CLK_PERIOD / 4);
        drv.idle();
        rst_n = 1'b0;
        wait_cycles(2);
        @(negedge clk);
        rst_n = 1'b1;
        pending.delete();
        u_mem.clear_ranges();
        wait_cycles(2);
        setup(.nq(4), .urgent(4'b1110));
        u_mem.set_latency(100, 400);
        u_mem.backpressure = 1;
        clean.build();
        submit(clean);
        collect();
        drv.rd(REG_CQ_TAIL, tail);
        if (tail != 1) sb.fail(clean, $sformatf("CQ_TAIL %0d after one job following the reset", tail));
      end

      // the running job ends by the watchdog while the faulty job behind it is checked
      foreach (ahead[k]) begin
        fb_job hang = hang_job($sformatf("check_abort%0d", k), slot++, case_job(4));
        fb_job bad = closure_late_fault($sformatf("check_behind%0d", k), slot++, code);
        fb_job clean = new_job($sformatf("after_check_abort%0d", k), slot++, case_job(4));
        setup(.nq(4), .urgent(4'b1110), .wdog(1000000));
        u_mem.backpressure = 0;
        u_mem.set_latency(100, 100);
        submit(hang);
        wait_cycles(3000);
        closure_watch_desc(bad);
        cover_post(bad);
        bad.exp_status = STATUS_DESCRIPTOR;
        bad.check_outputs = 0;
        clean.build();
        cover_post(clean);
        drv.wr(REG_NQ_TAIL, nq_tail);
        closure_wait_desc(bad);
        // the write takes about four cycles to land, and the idle job ends within four more
        wait_cycles(window > ahead[k] + 8 ? window - ahead[k] - 8 : 0);
        drv.wr(REG_WDOG_LIMIT, 1);
        drv.wr(REG_WDOG_LIMIT, 20000);
        u_mem.set_latency(100, 400);
        u_mem.backpressure = 1;
        collect();
        closure_expect_code(bad, code);
      end
    endtask
  endclass

  // directed tests for cover points the regression leaves open, included in tb_top

  // ring entry without its doorbell, so that several entries can share one
  task automatic cover_post(fb_job j);
    logic [47:0] at = next_entry_addr(j.cls);
    j.store(store);
    j.predict(store);
    store.wr32(at + 0, j.desc_addr[31:0]);
    store.wr32(at + 4, 32'(j.desc_addr[47:32]));
    store.wr32(at + 8, j.desc.ring_len());
    store.wr32(at + 12, j.tag);
    store.wr32(at + 16, 32'hC0DE_0000 | j.slot);
    for (int k = 5; k < 8; k++) store.wr32(at + 4 * k, 0);
    j.submit_cycle = cycle;
    pending.push_back(j);
    if (j.cls == CLASS_URGENT) uq_tail = (uq_tail + 1) % (1 << uq_log2);
    else nq_tail = (nq_tail + 1) % (1 << nq_log2);
  endtask

  // element-wise add with one operand entirely zero: that side of the inner union gets no
  // coordinate, and with empty rows dropped neither does its side of the outer union
  class union_empty_level_test extends top_test;
    virtual task run();
      fb_operand_e zero_side[4] = '{OPERAND_B, OPERAND_C, OPERAND_B, OPERAND_C};
      fb_vtype_e   vtype[4] = '{VT_BF16, VT_INT16, VT_INT16, VT_BF16};
      bit          keep[4] = '{0, 1, 0, 1};
      for (int i = 0; i < 4; i++) begin
        fb_rand_tensor tensor = new();
        fb_job         j;
        tensor.kernel       = KERNEL_ADD;
        tensor.vtype        = vtype[i];
        tensor.rows         = 12 + 4 * i;
        tensor.inner        = 40 + 20 * i;
        tensor.cols         = tensor.inner;
        tensor.density_ppm  = 150000;
        tensor.skew         = i[0];
        tensor.keep         = keep[i];
        tensor.zero_operand = zero_side[i];
        tensor.top_coords   = 0;
        tensor.edge_fit     = 0;
        tensor.subnormal    = 0;
        tensor.wide_int     = 1;
        tensor.scale        = 0;
        tensor.build();
        j = new_job($sformatf("union_zero_%s%0d", zero_side[i] == OPERAND_B ? "b" : "c", i), i, tensor.data);
        j.build();
        submit(j);
        if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
        if (j.data.ref_count == 0) sb.fail(j, "the other operand is empty too");
      end
      collect();
    endtask
  endclass

  // each abort kind on cluster 0, the only normal cluster, then a job on the same cluster at once
  class abort_kinds_test extends top_test;
    virtual task run();
      fb_inject_e kinds[3] = '{INJECT_FILL, INJECT_WRITEBACK, INJECT_HANG};
      int slot = 0;
      setup(.wdog(3000), .urgent(4'b1110));
      foreach (kinds[k]) begin
        fb_job first;
        fb_job next;
        if (kinds[k] == INJECT_HANG) begin
          first = hang_job($sformatf("abort_%s", kinds[k].name()), slot++, case_job(0));
        end else begin
          first = new_job($sformatf("abort_%s", kinds[k].name()), slot++, case_job(0));
          first.build();
        end
        next = new_job($sformatf("after_%s", kinds[k].name()), slot++, case_job(0));
        next.build();
        case (kinds[k])
          INJECT_FILL: u_mem.add_err_range(first.addr[A_B_I_SEG], first.addr[A_B_I_SEG] + 31, AXI_SLVERR, 1, 0);
          INJECT_WRITEBACK: u_mem.add_err_range(first.addr[A_X_I_SEG], first.addr[A_X_I_SEG] + 31, AXI_DECERR, 0, 1);
          default: ;
        endcase
        submit(first);
        case (kinds[k])
          INJECT_FILL: first.exp_status = STATUS_READ;
          INJECT_WRITEBACK: first.exp_status = STATUS_WRITE;
          default: if (first.exp_status != STATUS_TIMEOUT) sb.fail(first, "model does not predict a hang");
        endcase
        first.check_outputs = 0;
        submit(next);
        collect();
        u_mem.clear_ranges();
        if (first.record != null && next.record != null) u_cov.abort_cg.sample(kinds[k], next.record.status);
      end
    endtask
  endclass

  // intersect 1 takes B's k level beside intersect 0, so each of scanner 2's outputs forks three
  // ways; its own outputs are disabled and drop their tokens
  class fork_three_test extends top_test;
    virtual task run();
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_job j = new_job($sformatf("fork_three%0d", i), i, case_job(i));
        j.build();
        j.desc.add(0, UNIT_ISECT + 1, 0, 32'h1);
        j.route(DST_ISECT + 4, SRC_SCANNER + 4);
        j.route(DST_ISECT + 5, SRC_SCANNER + 5);
        j.route(DST_ISECT + 6, SRC_SCANNER + 4);
        j.route(DST_ISECT + 7, SRC_SCANNER + 5);
        submit(j);
        if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
      end
      collect();
    endtask
  endclass

  // every read tag in flight: normal fills hold 56, an urgent job's fills take the four tags the
  // normal class must leave, and four urgent ring entries rung at once take the four kept for them
  class reads_64_test extends top_test;
    virtual task run();
      int unsigned n = num_case_jobs();
      int unsigned slot = 0;
      fb_job       urgent_fill;
      int unsigned k;

      setup(.nq(4), .uq(3), .wdog(200000), .urgent(4'b1000));
      u_mem.backpressure = 0;
      u_mem.set_latency(400, 400);

      // long fills stay in flight for 2,000 cycles while the tags fill up
      for (int i = 0; i < 3; i++) begin
        fb_job j = new_job($sformatf("normal%0d", i), slot++, case_job(i));
        j.build();
        u_mem.add_slow_range(j.base + 48'h9000, j.base + JOB_SLOT - 1, 1600);
        submit(j);
      end
      for (k = 0; k < 20000 && u_mem.rd_outstanding < CLASS_TAG_CAP; k++) wait_cycles(1);
      $display("MEASURE reads_64_normal_in_flight=%0d", u_mem.rd_outstanding);
      if (u_mem.rd_outstanding < CLASS_TAG_CAP) $error("reads_64: normal reads never reached %0d", CLASS_TAG_CAP);

      urgent_fill = new_job("urgent_fill", slot++, case_job(n - 1));
      urgent_fill.cls = CLASS_URGENT;
      urgent_fill.build();
      u_mem.add_slow_range(urgent_fill.base + 48'h9000, urgent_fill.base + JOB_SLOT - 1, 1600);
      submit(urgent_fill);
      for (k = 0; k < 20000 && u_mem.rd_outstanding < NUM_TAGS - 4; k++) wait_cycles(1);
      $display("MEASURE reads_64_before_entries=%0d", u_mem.rd_outstanding);

      // four urgent entries behind one doorbell
      for (int i = 0; i < 4; i++) begin
        fb_job j = new_job($sformatf("urgent%0d", i), slot++, case_job(n - 2));
        j.cls = CLASS_URGENT;
        j.build();
        cover_post(j);
      end
      drv.wr(REG_UQ_TAIL, uq_tail);
      for (k = 0; k < 2000 && u_mem.rd_outstanding_max < NUM_TAGS; k++) wait_cycles(1);
      $display("MEASURE reads_64_in_flight_max=%0d", u_mem.rd_outstanding_max);
      if (u_mem.rd_outstanding_max != NUM_TAGS) begin
        $error("reads_64: at most %0d reads in flight, target %0d", u_mem.rd_outstanding_max, NUM_TAGS);
      end

      u_mem.clear_ranges();
      u_mem.set_latency(100, 400);
      u_mem.backpressure = 1;
      collect(400000);
    endtask
  endclass

  // intersect 0 is a union whose reference outputs carry EMPTY, and intersect 1 takes them as its
  // coordinates, which the interface reports as SERR_RESERVED; scanners 2 and 3 give positions
  // rather than values so that those coordinates still rise within each fiber
  class serr_reserved_test extends top_test;
    virtual task run();
      fb_job bad = new_job("serr_reserved", 0, case_job(0));
      fb_job next = new_job("after_serr", 1, case_job(0));
      setup(.urgent(4'b1110));
      bad.build();
      bad.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (1 << 6) | (1 << 7));
      bad.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (1 << 6) | (1 << 7));
      bad.desc.add(0, UNIT_ISECT + 0, 0, 32'h1 | (1 << 1) | (1 << 2) | (1 << 3) | (1 << 4));
      bad.desc.add(0, UNIT_ISECT + 1, 0, 32'h1);
      bad.route(DST_ISECT + 4, SRC_ISECT + 1);
      bad.route(DST_ISECT + 5, SRC_ISECT + 1);
      bad.route(DST_ISECT + 6, SRC_ISECT + 2);
      bad.route(DST_ISECT + 7, SRC_ISECT + 2);
      next.build();
      submit(bad);
      if (bad.model == null || bad.exp_status != STATUS_STREAM || bad.model.res.unit != 7) begin
        sb.fail(bad, $sformatf("model predicts %s, expected a stream error of intersect 1", bad.exp_status.name()));
      end
      submit(next);
      collect();
      if (bad.record != null && bad.record.status == STATUS_STREAM) begin
        if (bad.record.err_unit[5:0] != UNIT_ISECT + 1 || bad.record.err_unit[9:8] != 0) begin
          sb.fail(bad, $sformatf("err_unit %h, expected intersect 1 of logical cluster 0", bad.record.err_unit));
        end
        if (bad.record.err_info[2:0] != 3'd1) begin
          sb.fail(bad, $sformatf("err_info %h, expected SERR_RESERVED (1)", bad.record.err_info));
        end
      end
    endtask
  endclass

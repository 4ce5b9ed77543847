// gathered SpMM and SDDMM tests, included in tb_top

  fb_gather_row_cov u_gather_row_cov ();

  fb_gather_watch gather_watches[$];

  // each row read starts at address + reference x stride; later bursts of a row never do
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      foreach (gather_watches[k]) begin
        if (araddr >= gather_watches[k].lo && araddr < gather_watches[k].hi &&
            (araddr - gather_watches[k].lo) % gather_watches[k].stride == 0) begin
          gather_row_seen(gather_watches[k], araddr);
        end
      end
    end
  end

  function automatic void gather_row_seen(fb_gather_watch w, logic [47:0] addr);
    int unsigned at = (w.seen * w.row_lines) % w.region_lines;
    int place = (at + w.row_lines < w.region_lines) ? 0 : (at + w.row_lines == w.region_lines) ? 1 : 2;
    u_gather_row_cov.row_cg.sample(place);
    if (w.seen >= w.expect_rows.size()) begin
      w.wrong++;
      if (w.wrong <= 4) sb.fail(w.job, $sformatf("gather %0d: row read %0d at %h, the model issues %0d rows",
                                                 w.operand, w.seen, addr, w.expect_rows.size()));
    end else if (w.expect_rows[w.seen] != addr) begin
      w.wrong++;
      if (w.wrong <= 4) sb.fail(w.job, $sformatf("gather %0d: row read %0d at %h, expected %h", w.operand, w.seen,
                                                 addr, w.expect_rows[w.seen]));
    end
    w.seen++;
  endfunction

  function automatic void watch_gather(fb_job j);
    fb_gather_data d = j.data.gather;
    for (int g = 0; g < d.operands; g++) begin
      fb_gather_watch w = new();
      w.job = j;
      w.operand = g;
      w.lo = d.addr[g];
      w.hi = d.addr[g] + GATHER_OPERAND;
      w.stride = d.stride[g];
      w.row_lines = d.row_bytes[g] / 32;
      w.region_lines = d.lines[g];
      fb_gather::expected_rows(j, g, w.expect_rows);
      gather_watches.push_back(w);
    end
  endfunction

  // the model predicts before the doorbell, so the row reads can be followed from the first
  task automatic gather_submit(fb_job j, bit do_predict = 1);
    j.store(store);
    if (do_predict) j.predict(store);
    watch_gather(j);
    submit(j, 0);
  endtask

  // a finished job read every row once, in reference order
  function automatic void check_gather_rows();
    foreach (gather_watches[k]) begin
      fb_gather_watch w = gather_watches[k];
      if (!w.job.done || w.checked) continue;
      w.checked = 1;
      if (w.job.record.status == STATUS_OK && w.job.exp_status == STATUS_OK && w.seen != w.expect_rows.size()) begin
        sb.fail(w.job, $sformatf("gather %0d: %0d rows read, the model issues %0d", w.operand, w.seen,
                                 w.expect_rows.size()));
      end
      $display("tb_top: job %s gather %0d: %0d of %0d rows read, region of %0d lines, rows of %0d lines",
               w.job.name, w.operand, w.seen, w.expect_rows.size(), w.region_lines, w.row_lines);
    end
  endfunction

  function automatic fb_job gather_job(string name, int slot, int index);
    fb_job j = new_job(name, slot, case_job(index));
    if (j.data.gather == null) $fatal(1, "tb_top: case job %0d is not a gathered job", index);
    return j;
  endfunction

  function automatic void show_rate(fb_job j);
    if (j.record == null || j.record.cycles == 0) return;
    $display("tb_top: job %s: %0d multiplies in %0d cycles, %0.3f a cycle", j.name, fb_gather::products(j),
             j.record.cycles, real'(fb_gather::products(j)) / real'(j.record.cycles));
  endfunction

  // every job of the case, submitted together
  class gather_test extends top_test;
    virtual task run();
      fb_job jobs[$];
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_job j = gather_job($sformatf("%s%0d", test_name, i), i, i);
        j.build();
        gather_submit(j);
        jobs.push_back(j);
      end
      collect();
      check_gather_rows();
      foreach (jobs[i]) show_rate(jobs[i]);
    endtask
  endclass

  // one job at a time, so that the rates are the job's own
  class gather_measure_test extends top_test;
    virtual task run();
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_job j = gather_job($sformatf("measure%0d", i), i, i);
        longint unsigned beats;
        string tag;
        j.build();
        beats = u_mem.r_beats;
        gather_submit(j);
        collect();
        check_gather_rows();
        beats = u_mem.r_beats - beats;
        if (j.data.kernel == KERNEL_GSPMM) tag = $sformatf("gather_spmm_n%0d", j.data.cols);
        else if (fb_gather::even_rows(j) != 0)
          tag = $sformatf("gather_sddmm_k%0d_row%0d", j.data.inner, fb_gather::even_rows(j));
        else tag = $sformatf("gather_sddmm_k%0d", j.data.inner);
        $display("tb_top: %s: BF16, K %0d, %0d rows of B, %0d nonzeros, read latency %0d to %0d cycles, %s, region of %0d lines",
                 tag, j.data.inner, j.data.rows, j.data.arr[A_B_K_CRD].size(), u_mem.lat_min, u_mem.lat_max,
                 u_mem.backpressure ? "backpressure on" : "no backpressure", j.data.gather.lines[0]);
        if (j.record != null && j.record.status == STATUS_OK && j.record.cycles != 0) begin
          $display("MEASURE %s_mults_per_cycle=%0.3f", tag, real'(fb_gather::products(j)) / real'(j.record.cycles));
          $display("MEASURE %s_read_beats_per_cycle=%0.4f", tag, real'(beats) / real'(j.record.cycles));
        end
      end
    endtask
  endclass

`ifndef FB_GATE_LEVEL
  // words of X the write path takes from the output regions while writes are held
  bit hold_counting = 0;
  int unsigned hold_words = 0;

  always @(posedge clk) begin
    if (hold_counting) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int t = 0; t < NUM_TILES; t++) begin
          hold_words += int'(u_dut.u_dma.u_wr.drain_o[c][t].valid);
        end
      end
    end
  end

  // writes held for thousands of cycles: the merge, then scanner 2 stall, and gather rows land until
  // the region of two rows and a line is full; the output region and the 16 staging buffers of the
  // class take about 17 rows of X first, so the job must have more rows than that after the hold
  class gather_stall_test extends top_test;
    virtual task run();
      fb_job a;
      fb_gather_watch w;
      int index = 0;
      int unsigned row_words;
      void'($value$plusargs("job=%d", index));
      setup(.wdog(40000));
      a = gather_job("gather_stall", 0, index);
      a.place.out_lines = MIN_OUT_LINES;
      a.data.gather.region_lines[0] = 2 * a.data.gather.row_vals[0] * 2 / 32 + 1;
      a.build();
      fork_wait_max = 0;
      fork_wait_drained = 0;
      gather_wait_max = 0;
      gather_submit(a);
      w = gather_watches[$];
      for (int k = 0; k < 100000 && w.seen < w.expect_rows.size() / 4; k++) wait_cycles(1);
      $display("tb_top: gather_stall: writes held from row read %0d of %0d", w.seen, w.expect_rows.size());
      u_mem.stall_writes(15000);
      hold_words = 0;
      hold_counting = 1;
      wait_cycles(15000);
      hold_counting = 0;
      row_words = a.data.gather.row_vals[0] * 4 / 8;
      $display("tb_top: gather_stall: %0d words of X taken during the hold, %0d rows of %0d words",
               hold_words, hold_words / row_words, row_words);
      $display("MEASURE gather_stall_rows_absorbed=%0d", hold_words / row_words);
      collect();
      check_gather_rows();
      $display("MEASURE gather_stall_job_cycles=%0d", a.done_cycle - a.submit_cycle);
      $display("MEASURE gather_stall_fork_wait_cycles=%0d", fork_wait_max);
      $display("MEASURE gather_stall_other_branch_tokens=%0d", fork_wait_drained);
      $display("MEASURE gather_stall_input_wait_cycles=%0d", gather_wait_max);
      if (fork_wait_max < 3000) $error("gather_stall: longest fork wait %0d cycles, expected thousands", fork_wait_max);
      if (gather_wait_max < 1000) $error("gather_stall: the gather input waited at most %0d cycles, so the region never filled",
                                         gather_wait_max);
    endtask
  endclass
`endif

  // an address of a row that the model reads about halfway through the job
  function automatic logic [47:0] middle_row(fb_job j, int g);
    logic [47:0] rows[$];
    fb_gather::expected_rows(j, g, rows);
    if (rows.size() == 0) $fatal(1, "tb_top: job %s reads no row of operand %0d", j.name, g);
    return rows[rows.size()/2];
  endfunction

  function automatic void expect_read_error(fb_job j, logic [47:0] addr);
    j.exp_status = STATUS_READ;
    j.check_outputs = 0;
    j.check_scipy = 0;
  endfunction

  function automatic void check_err_addr(fb_job j, logic [47:0] addr);
    if (j.record == null || j.record.status != STATUS_READ) return;
    if (j.record.err_addr != addr) sb.fail(j, $sformatf("error address %h, expected the row's burst at %h",
                                                        j.record.err_addr, addr));
  endfunction

  // a job ended in mid-gather, then at once a job on the same cluster
  class gather_abort_test extends top_test;
    virtual task run();
      fb_job a;
      fb_job b;
      fb_job c;
      fb_job d;
      logic [47:0] row;
      setup(.wdog(3000), .urgent(4'b1110));

      // watchdog: one row held back far longer than the limit
      a = gather_job("slow_row", 0, 0);
      a.build();
      a.store(store);
      a.predict(store);
      row = middle_row(a, 0);
      u_mem.add_slow_range(row, row + 31, 9000);
      a.exp_status = STATUS_TIMEOUT;
      a.check_outputs = 0;
      a.check_scipy = 0;
      gather_submit(a, 0);
      b = gather_job("after_timeout", 1, 1);
      b.build();
      gather_submit(b);
      collect();
      u_mem.clear_ranges();

      // error response on a row of the second gather stream
      c = gather_job("bad_row", 2, 2);
      c.build();
      c.store(store);
      c.predict(store);
      row = middle_row(c, 1);
      u_mem.add_err_range(row, row + 31, AXI_SLVERR, 1, 0);
      expect_read_error(c, row);
      gather_submit(c, 0);
      d = gather_job("after_read_error", 3, 3);
      d.build();
      gather_submit(d);
      collect();
      check_err_addr(c, row);
      u_mem.clear_ranges();
      check_gather_rows();
    endtask
  endclass

  // read errors, rows outside their stream, and a job on logical cluster 1
  class gather_err_test extends top_test;
    virtual task run();
      fb_job j;
      logic [47:0] row;

      j = gather_job("decerr_row", 0, 0);
      j.build();
      j.store(store);
      j.predict(store);
      row = middle_row(j, 0);
      u_mem.add_err_range(row, row + 31, AXI_DECERR, 1, 0);
      expect_read_error(j, row);
      gather_submit(j, 0);
      collect();
      check_err_addr(j, row);
      u_mem.clear_ranges();

      j = gather_job("slverr_row", 1, 2);
      j.build();
      j.store(store);
      j.predict(store);
      row = middle_row(j, 1);
      u_mem.add_err_range(row, row + 31, AXI_SLVERR, 1, 0);
      expect_read_error(j, row);
      gather_submit(j, 0);
      collect();
      check_err_addr(j, row);
      u_mem.clear_ranges();

      // rows one beat apart from their stride, so that some cross a 256-byte boundary; the error
      // hits the last beat of such a row, which its second burst reads
      j = gather_job("decerr_split_row", 6, 0);
      j.data.gather.pad_bytes[0] = 32;
      j.build();
      j.store(store);
      j.predict(store);
      begin
        logic [47:0] rows[$];
        logic [47:0] beat;
        fb_gather::expected_rows(j, 0, rows);
        row = '0;
        foreach (rows[i]) if (row == '0 && i >= rows.size() / 2 && rows[i][7:0] >= 8'd160) row = rows[i];
        if (row == '0) $fatal(1, "tb_top: no row of job %s crosses a 256-byte boundary", j.name);
        beat = row + 48'(j.data.gather.row_bytes[0]) - 32;
        u_mem.add_err_range(beat, beat + 31, AXI_DECERR, 1, 0);
        expect_read_error(j, beat);
        gather_submit(j, 0);
        collect();
        check_err_addr(j, beat & ~48'hFF);
        u_mem.clear_ranges();
      end

      // the largest referenced row ends one beat past the stream's length
      for (int k = 0; k < 3; k++) begin
        int g = (k == 1) ? 1 : 0;
        int lc = (k == 2) ? 1 : 0;
        fb_gather_data d;
        j = gather_job($sformatf("row_out_g%0d_lc%0d", g, lc), 2 + k, (k == 1) ? 3 : 1);
        d = j.data.gather;
        d.len_bytes[g] = 1;
        j.build();
        d.len_bytes[g] = longint'(d.max_row(g)) * d.stride[g] + d.row_bytes[g] - 32;
        j.desc.add(0, UNIT_RDSTREAM, 8 * (GATHER_STREAM + g) + 2, 32'(d.len_bytes[g]));
        j.store(store);
        j.predict(store);
        if (j.exp_status != STATUS_STREAM) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
        j.exp_status = STATUS_STREAM;
        if (lc == 1) begin
          j.desc.clusters = 2;
          foreach (j.desc.lc[i]) j.desc.lc[i] = 2'd1;
        end
        gather_submit(j, 0);
        collect();
        if (j.record != null && j.record.status == STATUS_STREAM) begin
          logic [15:0] unit = (16'(lc) << 8) | 16'(UNIT_RDSTREAM);
          if (j.record.err_unit != unit || j.record.err_info[2:0] != SERR_REGION) begin
            sb.fail(j, $sformatf("err_unit %h err_info %h, expected unit %h and code %0d", j.record.err_unit,
                                 j.record.err_info, unit, SERR_REGION));
          end
        end
      end

      j = gather_job("after_errors", 5, 1);
      j.build();
      gather_submit(j);
      collect();
      check_gather_rows();
    endtask
  endclass

  // configuration check 10
  class gather_desc_test extends top_test;
    virtual task run();
      int slot = 0;
      string kinds[] = '{"stream_region", "row_zero", "row_unaligned", "row_above_region", "stride_unaligned",
                         "past_2_48", "shared_source", "unread_input", "unrouted_input", "no_stream", "no_scanner",
                         "root", "dim", "scanner_source", "two_scanners"};
      foreach (kinds[k]) begin
        fb_job j = gather_job($sformatf("gdesc_%s", kinds[k]), slot++, 0);
        fb_gather_data d = j.data.gather;
        int s = 8 * GATHER_STREAM;
        int unit;
        string why;
        if (kinds[k] == "row_above_region") d.region_lines[0] = d.row_vals[0] * 2 / 32 - 1;
        j.build();
        case (kinds[k])
          "stream_region": j.desc.add(0, UNIT_RDSTREAM, s + 3, 32'(RD_GATHER) | (32'(j.place.tile[A_B_VAL]) << 2) |
                                      (32'(j.place.region[A_B_VAL]) << 4));
          "row_zero": j.desc.add(0, UNIT_RDSTREAM, s + 5, 0);
          "row_unaligned": j.desc.add(0, UNIT_RDSTREAM, s + 5, d.row_bytes[0] + 8);
          "stride_unaligned": j.desc.add(0, UNIT_RDSTREAM, s + 6, d.stride[0] + 16);
          "past_2_48": begin
            j.desc.add(0, UNIT_RDSTREAM, s + 0, 32'hFFF0_0000);
            j.desc.add(0, UNIT_RDSTREAM, s + 1, 32'h0000_FFFF);
            j.desc.add(0, UNIT_RDSTREAM, s + 2, 32'h0100_0000);
          end
          "shared_source": begin
            for (int n = 0; n < 7; n++) begin
              int i = j.desc.addr.size() - 1;
              while (!(j.desc.addr[i] == cfg_addr(UNIT_RDSTREAM, s + n))) i--;
              j.desc.add(0, UNIT_RDSTREAM, s - 8 + n, j.desc.data[i]);
            end
          end
          "unread_input": j.route(DST_GATHER + 1, SRC_SCANNER + 2);
          "unrouted_input": j.route(DST_GATHER + 0, XBAR_NONE);
          "scanner_source": j.route(DST_SCANNER + 2, SRC_SCANNER + 3);
          "no_stream": j.desc.add(0, UNIT_RDSTREAM, s + 3, 32'(RD_OFF));
          "no_scanner": j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_DENSE_VAL << 1) | (1 << 6) |
                                   (1 << 7));
          "root": j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_GATHER << 1) | (ROOT_PER_TOKEN << 4) |
                             (1 << 6) | (1 << 7));
          "dim": j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_DIM, d.row_vals[0] + 16);
          "two_scanners": begin
            j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_GATHER << 1));
            j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_DIM, d.row_vals[0]);
            j.desc.add(0, UNIT_SCANNER + 3, SCAN_REG_VAL, 32'(d.loc[0]));
            j.route(DST_SCANNER + 3, SRC_SCANNER + 2);
          end
          default: ;
        endcase
        j.store(store);
        j.predict(store);
        if (j.exp_status != STATUS_DESCRIPTOR || !j.model_cfg.check(unit, why) || j.model_cfg.code != 10) begin
          sb.fail(j, $sformatf("model predicts %s with check %0d (%s), the case needs check 10", j.exp_status.name(),
                               j.model_cfg.code, why));
        end
        j.exp_status = STATUS_DESCRIPTOR;
        j.check_outputs = 0;
        submit(j, 0);
        collect();
        if (j.record != null) show_desc_fields(j, kinds[k]);
      end
      begin
        fb_job j = gather_job("gdesc_good", slot++, 0);
        j.build();
        gather_submit(j);
        collect();
        check_gather_rows();
      end
    endtask
  endclass

  // a union's reference output feeds a GATHER scanner, so EMPTY references reach the gather input;
  // checked against the model only
  class gather_union_test extends top_test;
    virtual task run();
      fb_job j = gather_job("gather_union", 0, 2);
      fb_gather_data d = j.data.gather;
      int empties = 0;
      int routed[$];
      j.cap_slack = 4096;
      j.build();
      j.check_scipy = 0;
      j.desc.add(0, UNIT_TILE + d.loc[1].tile, 2 * int'(d.loc[1].region) + 1, 0);
      j.desc.add(0, UNIT_RDSTREAM, 8 * (GATHER_STREAM + 1) + 3, 32'(RD_OFF));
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
      j.route(DST_GATHER + 0, SRC_ISECT + 1);
      j.route(DST_WRITER + 2, SRC_SCANNER + 4);
      j.route(DST_WRITER + 3, SRC_SCANNER + 5);
      j.store(store);
      j.predict(store);
      if (j.model != null) begin
        fb_tokq_t refs = j.model.src_q[SRC_ISECT+1];
        foreach (refs[i]) if (refs[i].ctl == CTL_EMPTY) empties++;
      end
      $display("tb_top: gather_union: %0d EMPTY references at gather input 0, model status %s", empties,
               j.exp_status.name());
      if (empties == 0 || j.exp_status != STATUS_OK) sb.fail(j, "the case gives no EMPTY reference or does not run");
      watch_gather(j);
      submit(j, 0);
      collect();
      check_gather_rows();
    endtask
  endclass

  // an urgent gathered job while normal gathered jobs hold the read tags
  class gather_urgent_test extends top_test;
    virtual task run();
      fb_job u;
      for (int i = 0; i < 3; i++) begin
        fb_job j = gather_job($sformatf("normal%0d", i), i, i % 2);
        j.data.gather.region_lines[0] = 480;
        j.data.gather.region_lines[1] = 480;
        j.build();
        gather_submit(j);
      end
      u = gather_job("urgent", 3, 1);
      u.cls = CLASS_URGENT;
      u.build();
      for (int k = 0; k < 4000 && u_mem.rd_outstanding < 40; k++) wait_cycles(5);
      $display("MEASURE gather_urgent_background_rd_outstanding=%0d", u_mem.rd_outstanding);
      watch_addr = next_entry_addr(CLASS_URGENT);
      watch_armed = 1;
      gather_submit(u);
      for (int k = 0; k < 4000 && watch_armed; k++) wait_cycles(1);
      if (watch_armed) begin
        $display("MEASURE gather_urgent_doorbell_to_ar=none");
        $error("no AXI read of the urgent ring entry within 4000 cycles of the doorbell");
      end else begin
        $display("MEASURE gather_urgent_doorbell_to_ar=%0d", watch_ar_cycle - uq_doorbell_cycle);
        if (watch_ar_cycle - uq_doorbell_cycle > 40) begin
          $error("urgent doorbell to first AR took %0d cycles, target 40", watch_ar_cycle - uq_doorbell_cycle);
        end
      end
      collect();
      check_gather_rows();
    endtask
  endclass

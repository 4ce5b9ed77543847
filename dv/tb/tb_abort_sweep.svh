  // aborts across a job's fills and write-back, each followed at once by a job on the same cluster,
  // and error responses in long write trains, included in tb_top

  // beats of the job's fills in address order
  function automatic void sweep_fill_beats(fb_job j, ref logic [47:0] beats[$]);
    beats.delete();
    for (int a = 0; a < NUM_IN_ARRAYS; a++) begin
      for (int unsigned b = 0; b < (j.alloc[a] + 31) / 32; b++) beats.push_back(j.addr[a] + 48'(32 * b));
    end
  endfunction

  // beats the job's write streams will write, from the model's outputs
  function automatic void sweep_write_beats(fb_job j, ref logic [47:0] beats[$]);
    beats.delete();
    foreach (j.model.cfg.wr[s]) begin
      int unsigned bytes;
      if (!j.model.cfg.wr[s].enable) continue;
      bytes = j.model.count(j.model.cfg.wr[s].writer, j.model.cfg.wr[s].array) *
              j.model.writer[j.model.cfg.wr[s].writer].elem_bytes(j.model.cfg.wr[s].array);
      for (int unsigned b = 0; b < (bytes + 31) / 32; b++) beats.push_back(j.model.cfg.wr[s].addr + 48'(32 * b));
    end
    beats.sort();
  endfunction

  // the failed burst holds the faulty beat and starts in its 256-byte block
  function automatic void sweep_check_addr(fb_job j, logic [47:0] beat);
    if (j.record == null || j.record.status != j.exp_status) return;
    if (j.record.err_addr > beat || j.record.err_addr < (beat & ~48'hFF) || j.record.err_addr[4:0] != 0) begin
      sb.fail(j, $sformatf("error address %h, expected the burst that holds %h", j.record.err_addr, beat));
    end
  endfunction

  // a job with an error response on one beat, and a job of the same case loaded behind it; the
  // normal class owns cluster 0 alone, so the second job waits in its shadow configuration and
  // starts in the cycle after the flush
  task automatic sweep_pair(string name, ref int slot, input int index, input bit on_write, input int k,
                          input int points);
    fb_job       victim = new_job($sformatf("%s_%0d", name, k), slot++, case_job(index));
    fb_job       after = new_job($sformatf("%s_%0d_after", name, k), slot++, case_job(index));
    fb_sparse_mem scratch = new();
    logic [47:0] beats[$];
    logic [47:0] beat;
    logic [ 1:0] resp = (k % 2 == 1) ? AXI_DECERR : AXI_SLVERR;
    victim.build();
    after.build();
    victim.store(scratch);
    victim.predict(scratch);
    if (on_write) sweep_write_beats(victim, beats);
    else sweep_fill_beats(victim, beats);
    if (beats.size() == 0) begin
      $error("tb_top: %s: the job has no %s beats", name, on_write ? "write" : "fill");
      return;
    end
    beat = beats[(k * (beats.size() - 1)) / (points - 1)];
    u_mem.add_err_range(beat, beat + 31, resp, !on_write, on_write);
    $display("tb_top: %s: %s on %s beat %0d of %0d at %h", victim.name, (resp == AXI_DECERR) ? "DECERR" : "SLVERR",
             on_write ? "write" : "fill", (k * (beats.size() - 1)) / (points - 1), beats.size(), beat);
    submit(victim);
    victim.exp_status = on_write ? STATUS_WRITE : STATUS_READ;
    victim.check_outputs = 0;
    victim.check_scipy = 0;
    submit(after);
    collect();
    u_mem.clear_ranges();
    sweep_check_addr(victim, beat);
    if (!after.done) $error("tb_top: %s did not complete", after.name);
  endtask

  class abort_sweep_test extends top_test;
    virtual task run();
      int slot = 0;
      int points = 5;
      setup(.urgent(4'b1110));
      for (int k = 0; k < points; k++) sweep_pair("fill_err", slot, 0, 0, k, points);
      for (int k = 0; k < points; k++) sweep_pair("write_err", slot, 0, 1, k, points);
    endtask
  endclass

  // a job that never finishes, with long fills into all four tiles; once its fills stream, the
  // watchdog limit is lowered to a few cycles, so the job ends at the first short pause of its
  // beats and tokens while fills are still in flight. The next job on cluster 0 is submitted once
  // the limit is back, because a limit of a few cycles would end it during its first fill
  class abort_wdog_fill_test extends top_test;
    virtual task run();
      fb_job        hang;
      fb_job        after;
      logic [47:0]  beats[$];
      int           tiles[int];
      longint unsigned lowered;
      int unsigned  fills_before;
      int unsigned  fills_after;
      rand_ar_watch fills = new();
      setup(.wdog(50000), .urgent(4'b1110));
      hang = hang_job("wdog_fill", 0, case_job(0));
      after = new_job("wdog_fill_after", 1, case_job(3));
      after.build();
      for (int a = 0; a < NUM_IN_ARRAYS; a++) if (hang.alloc[a] > 0) tiles[hang.place.tile[a]] = 1;
      if (tiles.num() != NUM_TILES) $error("tb_top: the job fills %0d tiles, expected %0d", tiles.num(), NUM_TILES);
      sweep_fill_beats(hang, beats);
      fills.add(hang.addr[0], hang.addr[A_X_I_SEG]);
      rand_ar_watches.push_back(fills);
      submit(hang);
      hang.exp_status = STATUS_TIMEOUT;
      hang.check_outputs = 0;
      hang.check_scipy = 0;

      // the limit falls once a quarter of the fill bursts have their addresses
      for (int k = 0; k < 40000 && fills.seen.size() < beats.size() / 32; k++) wait_cycles(1);
      lowered = cycle;
      fills_before = fills.seen.size();
      drv.wr(REG_WDOG_LIMIT, 4);
      collect();
      fills_after = fills.seen.size();
      rand_ar_watches.delete();
      drv.wr(REG_WDOG_LIMIT, 50000);
      submit(after);
      collect();
      $display("tb_top: wdog_fill: limit lowered at cycle %0d after %0d fill bursts, %0d fill bursts in all, %0d beats",
               lowered, fills_before, fills_after, beats.size());
      if (fills_before == 0 || fills_before * 8 >= beats.size()) begin
        $error("tb_top: wdog_fill: the limit fell after %0d fill bursts of %0d beats, not while the fills streamed",
               fills_before, beats.size());
      end
      if (hang.record != null && hang.record.status == STATUS_TIMEOUT && fills_after * 8 >= beats.size()) begin
        $display("tb_top: wdog_fill: every fill burst had its address before the end");
      end
      if (!after.done) $error("tb_top: %s did not complete", after.name);
    endtask
  endclass

  // jobs of long dense outputs on all four clusters at 400 cycles of write latency, so that each
  // class has many more bursts to send than responses return in a round trip. One job gets an
  // error on one burst of its value array: SLVERR on the last, then DECERR on the first
  task automatic train_run(string name, ref int slot, input int victim_index, input bit first);
    fb_job       jobs[$];
    fb_sparse_mem scratch = new();
    logic [47:0] beats[$];
    logic [47:0] beat = 'x;
    int          n = num_case_jobs();
    for (int i = 0; i < NUM_CLUSTERS; i++) begin
      fb_job j = new_job($sformatf("%s_%0d", name, i), slot++, case_job(i % n));
      j.build();
      jobs.push_back(j);
    end
    jobs[victim_index].store(scratch);
    jobs[victim_index].predict(scratch);
    sweep_write_beats(jobs[victim_index], beats);
    foreach (beats[b]) begin
      if (beats[b] < jobs[victim_index].addr[A_X_VAL]) continue;
      if (!first || beat === 'x) beat = beats[b];
      if (first) break;
    end
    u_mem.add_err_range(beat, beat + 31, first ? AXI_DECERR : AXI_SLVERR, 0, 1);
    $display("tb_top: %s: %s on the %s of %0d value beats of %s at %h", name, first ? "DECERR" : "SLVERR",
             first ? "first" : "last", beats.size(), jobs[victim_index].name, beat);
    foreach (jobs[i]) submit(jobs[i]);
    jobs[victim_index].exp_status = STATUS_WRITE;
    jobs[victim_index].check_outputs = 0;
    jobs[victim_index].check_scipy = 0;
    collect(400000);
    u_mem.clear_ranges();
    sweep_check_addr(jobs[victim_index], beat);
    foreach (jobs[i]) if (!jobs[i].done) $error("tb_top: %s did not complete", jobs[i].name);
  endtask

  class write_train_test extends top_test;
    virtual task run();
      int slot = 0;
      setup(.urgent(4'b0000));
      u_mem.wr_outstanding_max = 0;
      train_run("train_last", slot, 1, 0);
      train_run("train_first", slot, 2, 1);
      $display("MEASURE write_train_bursts_in_flight_max=%0d", u_mem.wr_outstanding_max);
    endtask
  endclass

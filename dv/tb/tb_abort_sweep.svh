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

  // runs of cycles without an AXI handshake or a crossbar token, for a watchdog limit; the token
  // count of the monitors is read a cycle late, so a run counts once one cycle longer than needed
  bit              quiet_watch;
  int unsigned     quiet_need;
  longint unsigned quiet_run;
  longint unsigned quiet_at[$];
  longint unsigned quiet_moves;
  longint unsigned last_r_beat;

  always @(posedge clk) begin
    bit moved;
    moved = (arvalid && arready) || (rvalid && rready) || (awvalid && awready) || (wvalid && wready) ||
            (bvalid && bready) || fb_tb_pkg::xbar_moves != quiet_moves;
    quiet_moves = fb_tb_pkg::xbar_moves;
    if (rvalid && rready) last_r_beat = cycle;
    if (!quiet_watch || moved) quiet_run = 0;
    else quiet_run++;
    if (quiet_watch && quiet_run == quiet_need + 1) quiet_at.push_back(cycle);
  end

  // 256-byte blocks of the job's fills, the fewest bursts that read them
  function automatic int unsigned sweep_fill_blocks(const ref logic [47:0] beats[$]);
    bit blocks[logic [47:0]];
    foreach (beats[b]) blocks[beats[b] >> 8] = 1;
    return blocks.num();
  endfunction

  // a job that never finishes, with long fills into all four tiles and the first burst of B's root
  // segment held, so that no token moves and only its fill beats restart the watchdog. Once a
  // quarter of the fill beats have returned, the limit is lowered to 2, and the job ends at the
  // first pause of two cycles on R while its fills stream. The next job on cluster 0 is submitted
  // once the limit is back, because such a limit would end it during its first fill. Only this job
  // reads data, and its descriptor has arrived before its first fill address, so every R beat from
  // then on is one of its fills
  class abort_wdog_fill_test extends top_test;
    function new();
      uses_monitors = 1;
    endfunction

    virtual task run();
      fb_job           hang;
      fb_job           after;
      logic     [47:0] beats[$];
      int              tiles[int];
      longint unsigned mark;
      longint unsigned lowered;
      longint unsigned returned;
      int unsigned     blocks;
      longint unsigned desc_done;
      rand_ar_watch    fills = new();
      setup(.wdog(50000), .urgent(4'b1110));
      hang = hang_job("wdog_fill", 0, case_job(0));
      after = new_job("wdog_fill_after", 1, case_job(3));
      after.build();
      for (int a = 0; a < NUM_IN_ARRAYS; a++) if (hang.alloc[a] > 0) tiles[hang.place.tile[a]] = 1;
      if (tiles.num() != NUM_TILES) $error("tb_top: the job fills %0d tiles, expected %0d", tiles.num(), NUM_TILES);
      sweep_fill_beats(hang, beats);
      blocks = sweep_fill_blocks(beats);
      fills.add(hang.addr[0], hang.addr[A_X_I_SEG]);
      rand_ar_watches.push_back(fills);
      u_mem.add_slow_range(hang.addr[A_B_I_SEG], hang.addr[A_B_I_SEG] + 31, 20000);
      submit(hang);
      hang.exp_status = STATUS_TIMEOUT;
      hang.check_outputs = 0;
      hang.check_scipy = 0;

      // the descriptor has arrived by the first fill address, then a quarter of the fill beats
      for (int k = 0; k < 40000 && fills.seen.size() == 0; k++) wait_cycles(1);
      mark = u_mem.r_beats;
      desc_done = last_r_beat;
      for (int k = 0; k < 40000 && u_mem.r_beats < mark + beats.size() / 4; k++) wait_cycles(1);
      lowered = cycle;
      returned = u_mem.r_beats - mark;
      // the runs are counted from 16 cycles after the write, which leaves the register time to reach
      // the watchdog
      drv.wr(REG_WDOG_LIMIT, 2);
      wait_cycles(16);
      quiet_at.delete();
      quiet_need = 2;
      quiet_watch = 1;
      collect();
      quiet_watch = 0;
      rand_ar_watches.delete();
      u_mem.clear_ranges();
      drv.wr(REG_WDOG_LIMIT, 50000);
      submit(after);
      collect();

      // fewer fill addresses than 256-byte blocks means the job ended with fills still to issue
      $display("tb_top: wdog_fill: limit lowered at cycle %0d after %0d of %0d fill beats, %0d fill bursts issued for %0d blocks",
               lowered, returned, beats.size(), fills.seen.size(), blocks);
      if (returned == 0 || returned >= beats.size()) begin
        $error("tb_top: wdog_fill: the limit fell after %0d of %0d fill beats, not while the fills streamed",
               returned, beats.size());
      end
      if (hang.record != null && hang.record.status == STATUS_TIMEOUT && fills.seen.size() >= blocks) begin
        $error("tb_top: wdog_fill: every fill burst was issued before the end, so the fills did not stream at the end");
      end

      // the job starts after its descriptor's last beat, so it ended no earlier than that plus its
      // cycle count, and it must end within four cycles of two quiet ones
      if (hang.record != null) begin
        longint unsigned ended = desc_done + longint'(hang.record.cycles);
        longint unsigned early[$];
        foreach (quiet_at[q]) if (quiet_at[q] + 4 < ended) early.push_back(quiet_at[q]);
        $display("tb_top: wdog_fill: job ended at cycle %0d or later, %0d quiet runs of 2 cycles more than 4 cycles before that",
                 ended, early.size());
        if (early.size() > 0) begin
          $error("tb_top: wdog_fill: no AXI handshake and no token from cycle %0d to %0d with WDOG_LIMIT 2, but the job ran on to cycle %0d or later",
                 early[0] - quiet_need, early[0], ended);
        end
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
    logic [47:0] beat = '0;
    bit          found = 0;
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
      // a flag rather than an unknown beat, because Verilator has no unknown values
      if (!first || !found) beat = beats[b];
      found = 1;
      if (first) break;
    end
    if (!found) $fatal(1, "tb_top: %s: %s has no value beats", name, jobs[victim_index].name);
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

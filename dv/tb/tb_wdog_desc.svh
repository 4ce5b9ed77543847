  // the watchdog beside back-to-back normal descriptor loads, included in tb_top

  // descriptor reads of the pad jobs: each pad's byte range, its first and last read, and every read
  logic     [47:0] wdesc_lo   [$];
  logic     [47:0] wdesc_hi   [$];
  longint unsigned wdesc_first[$];
  longint unsigned wdesc_last [$];
  longint unsigned wdesc_reads[$];

  // the watched job on cluster 0, from its start to the flush of its end
  bit              wdesc_armed;
  bit              wdesc_on;
  logic     [47:0] wdesc_base;
  longint unsigned wdesc_start;
  longint unsigned wdesc_flush;
  longint unsigned wdesc_progress;
  longint unsigned wdesc_progress_gap;
  longint unsigned wdesc_last_b;
  bit              wdesc_b_ours[2][$];
  longint unsigned wdesc_moves;
  longint unsigned wdesc_flushes;
  bit              wdesc_tag_ours[int];
  bit              wdesc_burst_ours[longint unsigned];
  longint unsigned wdesc_burst_w[longint unsigned];
  longint unsigned wdesc_aw_bursts;
  longint unsigned wdesc_w_bursts;
  longint unsigned wdesc_tag_wait;
  longint unsigned wdesc_queued_run;
  longint unsigned wdesc_queued_max;

  function automatic bit wdesc_in_job(logic [47:0] addr);
    return addr >= wdesc_base && addr < wdesc_base + JOB_SLOT &&
           !(addr >= wdesc_base + 48'h8000 && addr < wdesc_base + 48'h9000);
  endfunction

  function automatic void wdesc_note(longint unsigned at);
    if (!wdesc_on || at < wdesc_start) return;
    if (at > wdesc_progress && at - wdesc_progress > wdesc_progress_gap) wdesc_progress_gap = at - wdesc_progress;
    if (at > wdesc_progress) wdesc_progress = at;
  endfunction

  // a read stream of cluster 0 with bytes left and room under its own tag cap
  function automatic bit wdesc_queued();
    for (int s = 0; s < RD_STREAMS; s++) begin
      if (u_dut.u_dma.u_rd_req.active_q[s] && u_dut.u_dma.u_rd_req.burst_q[s] != '0 &&
          u_dut.u_dma.u_rd_req.count_q[s] != STREAM_TAG_CAP && !u_dut.u_dma.u_rd_req.stream_urgent[s]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // start and end of the watched job
      if (wdesc_armed && u_dut.job_start.valid && u_dut.job_start.cls == CLASS_NORMAL && u_dut.job_start.clusters[0]) begin
        wdesc_armed = 0;
        wdesc_on = 1;
        wdesc_start = cycle;
        wdesc_progress = cycle;
        wdesc_progress_gap = 0;
        wdesc_flushes = fb_tb_pkg::xbar_flushes_cluster[0];
      end
      if (wdesc_on && fb_tb_pkg::xbar_flushes_cluster[0] != wdesc_flushes) begin
        wdesc_on = 0;
        wdesc_flush = cycle;
      end

      // tokens of cluster 0, seen a cycle late
      if (fb_tb_pkg::xbar_moves_cluster[0] != wdesc_moves) wdesc_note(cycle - 1);
      wdesc_moves = fb_tb_pkg::xbar_moves_cluster[0];

      // AXI beats of the watched job; a W beat may come before its address
      if (arvalid && arready) begin
        wdesc_tag_ours[int'(arid)] = wdesc_in_job(araddr);
        if (wdesc_in_job(araddr)) wdesc_note(cycle);
        foreach (wdesc_lo[p]) begin
          if (araddr <= wdesc_hi[p] && araddr + 32 * (arlen + 1) > wdesc_lo[p]) begin
            if (wdesc_first[p] == 0) wdesc_first[p] = cycle;
            wdesc_last[p] = cycle;
            wdesc_reads.push_back(cycle);
          end
        end
      end
      if (rvalid && rready && wdesc_tag_ours.exists(int'(rid)) && wdesc_tag_ours[int'(rid)]) wdesc_note(cycle);
      // write responses come in address order per AWID; they are not progress by the interface's
      // rule, and only the last one of the job is kept for the report
      if (bvalid && bready && wdesc_b_ours[bid[0]].size() > 0) begin
        if (wdesc_b_ours[bid[0]].pop_front() && wdesc_on) wdesc_last_b = cycle;
      end
      if (awvalid && awready) begin
        wdesc_b_ours[awid[0]].push_back(wdesc_in_job(awaddr));
        wdesc_burst_ours[wdesc_aw_bursts] = wdesc_in_job(awaddr);
        if (wdesc_in_job(awaddr)) begin
          wdesc_note(cycle);
          if (wdesc_burst_w.exists(wdesc_aw_bursts)) wdesc_note(wdesc_burst_w[wdesc_aw_bursts]);
        end
        wdesc_burst_w.delete(wdesc_aw_bursts);
        wdesc_aw_bursts++;
      end
      if (wvalid && wready) begin
        if (wdesc_burst_ours.exists(wdesc_w_bursts)) begin
          if (wdesc_burst_ours[wdesc_w_bursts]) wdesc_note(cycle);
        end else begin
          wdesc_burst_w[wdesc_w_bursts] = cycle;
        end
        if (wlast) begin
          wdesc_burst_ours.delete(wdesc_w_bursts);
          wdesc_w_bursts++;
        end
      end

      // cycles in which a stream of the job waits while the normal class holds its cap
      if (wdesc_on && wdesc_queued()) begin
        wdesc_queued_run++;
        if (wdesc_queued_run > wdesc_queued_max) wdesc_queued_max = wdesc_queued_run;
        if (u_dut.u_dma.u_rd_req.normal_used_q == CLASS_TAG_CAP) wdesc_tag_wait++;
      end else begin
        wdesc_queued_run = 0;
      end
    end
  end

  function automatic void wdesc_watch(fb_job j);
    wdesc_base = j.base;
    wdesc_armed = 1;
    wdesc_on = 0;
    wdesc_start = 0;
    wdesc_flush = 0;
    wdesc_tag_wait = 0;
    wdesc_queued_run = 0;
    wdesc_queued_max = 0;
    wdesc_last_b = 0;
  endfunction

  // a small job with a descriptor of 4,096 entries
  function automatic fb_job wdesc_pad(int slot);
    fb_job j = new_job($sformatf("wdesc_pad%0d", slot), slot, case_job(6));
    j.build();
    closure_pad(j, 4096);
    wdesc_lo.push_back(j.desc_addr);
    wdesc_hi.push_back(j.desc_addr + j.desc.bytes() - 1);
    wdesc_first.push_back(0);
    wdesc_last.push_back(0);
    return j;
  endfunction

  function automatic int wdesc_unread();
    int n = 0;
    foreach (wdesc_first[p]) n += (wdesc_first[p] == 0);
    return n;
  endfunction

  // pads are rung so that two always wait whose descriptors have not been read, until the watched
  // job has its record; the driver serves one caller at a time, so a side thread only stops the
  // collection when a pad is due
  task automatic wdesc_load_beside(fb_job watched, ref int slot, input int unsigned budget);
    longint unsigned from = cycle;
    while (!watched.done && cycle - from < budget) begin
      fb_job stop = new("wdesc_stop", 0, null);
      while (wdesc_unread() < 2) submit(wdesc_pad(slot++));
      fork
        begin
          while (wdesc_unread() >= 2 && !watched.done) wait_cycles(1);
          stop.done = 1;
        end
      join_none
      collect(budget, 1, stop);
    end
    collect(budget);
  endtask

  // pad descriptor loads wholly inside a window, and the longest run in it without a pad read
  function automatic int wdesc_loads_within(longint unsigned lo, longint unsigned hi);
    int n = 0;
    foreach (wdesc_first[p]) n += (wdesc_first[p] >= lo && wdesc_last[p] != 0 && wdesc_last[p] <= hi);
    return n;
  endfunction

  function automatic longint unsigned wdesc_read_gap(longint unsigned lo, longint unsigned hi);
    longint unsigned prev = lo;
    longint unsigned gap = 0;
    foreach (wdesc_reads[k]) begin
      if (wdesc_reads[k] < lo || wdesc_reads[k] > hi) continue;
      if (wdesc_reads[k] - prev > gap) gap = wdesc_reads[k] - prev;
      prev = wdesc_reads[k];
    end
    if (hi - prev > gap) gap = hi - prev;
    return gap;
  endfunction

  // Normal jobs of 4,096-entry descriptors are kept queued on the normal ring, so that the
  // normal front end reads descriptors without pause, beside a normal job with long fills on
  // cluster 0 whose streams wait for normal tags, at 400 cycles of latency with backpressure and
  // under WDOG_LIMIT 130,000, above the architecture's bound on the longest legal stall. The job
  // must end with STATUS_OK and its outputs equal the model's, and at least one pad descriptor
  // must be read wholly within its run. Then a hung job on cluster 0 beside the same load, under
  // WDOG_LIMIT 20,000 to keep the run short, must end with STATUS_TIMEOUT, and its flush must
  // reach the crossbar no earlier than the limit after its last token or AXI beat and no later
  // than the limit plus 10 cycles: the counter sees progress two cycles late, the end follows
  // within four cycles of the limit, the flush reaches the clusters three cycles after the end,
  // and the testbench reads the token count one cycle late
  class wdog_desc_test extends top_test;
    virtual task run();
      localparam int unsigned LIMIT = 130000;
      localparam int unsigned HANG_LIMIT = 20000;
      localparam int unsigned SLACK = 10;
      fb_job                  normal;
      fb_job                  hang;
      int                     slot = 0;
      longint unsigned        ended;

      setup(.nq(4), .uq(2), .wdog(LIMIT), .urgent(4'b1000));
      u_mem.set_latency(400, 400);
      u_mem.backpressure = 1;
      if (fb_tb_pkg::xbar_mons_placed == 0) $fatal(1, "tb_top: no crossbar monitor found its cluster");

      // the waiting job, then the load
      normal = new_job("wdesc_normal", slot++, case_job(0));
      normal.build();
      wdesc_watch(normal);
      submit(normal);
      wdesc_load_beside(normal, slot, 600000);
      $display("MEASURE wdog_desc_normal_cycles=%0d", normal.done_cycle - normal.submit_cycle);
      if (normal.record == null || wdesc_flush == 0) begin
        $error("tb_top: wdog_desc: the normal job has no record or no end on cluster 0");
      end else begin
        int loads = wdesc_loads_within(wdesc_start, wdesc_flush);
        $display("MEASURE wdog_desc_normal_run_cycles=%0d", wdesc_flush - wdesc_start);
        $display("MEASURE wdog_desc_loads_within=%0d", loads);
        $display("MEASURE wdog_desc_read_gap_max=%0d", wdesc_read_gap(wdesc_start, wdesc_flush));
        $display("MEASURE wdog_desc_tag_wait_cycles=%0d", wdesc_tag_wait);
        $display("MEASURE wdog_desc_queued_run_max=%0d", wdesc_queued_max);
        $display("MEASURE wdog_desc_progress_gap_max=%0d", wdesc_progress_gap);
        if (normal.record.status == STATUS_TIMEOUT) $error("tb_top: wdog_desc: false watchdog end beside descriptor load");
        if (loads < 1) $error("tb_top: wdog_desc: no whole descriptor load fell within the normal job's run");
        if (wdesc_tag_wait == 0) $error("tb_top: wdog_desc: no stream of the normal job waited with the normal class at its tag cap");
        if (wdesc_progress_gap >= 130000) $error("tb_top: wdog_desc: %0d cycles without progress, above the architecture's bound", wdesc_progress_gap);
      end

      // a hung job beside the same load
      drv.wr(REG_WDOG_LIMIT, HANG_LIMIT);
      hang = hang_job("wdesc_hang", slot++, case_job(0));
      wdesc_watch(hang);
      submit(hang);
      if (hang.exp_status != STATUS_TIMEOUT) sb.fail(hang, $sformatf("model predicts %s", hang.exp_status.name()));
      wdesc_load_beside(hang, slot, 600000);
      if (hang.record == null || wdesc_flush == 0) begin
        $error("tb_top: wdog_desc: the hung job has no record or no end on cluster 0");
      end else begin
        ended = wdesc_flush - wdesc_progress;
        $display("MEASURE wdog_desc_hang_cycles=%0d", hang.record.cycles);
        $display("MEASURE wdog_desc_hang_loads_within=%0d", wdesc_loads_within(wdesc_start, wdesc_flush));
        $display("MEASURE wdog_desc_hang_tag_wait_cycles=%0d", wdesc_tag_wait);
        $display("MEASURE wdog_desc_hang_flush_after_progress=%0d", ended);
        if (wdesc_last_b > wdesc_progress) $display("MEASURE wdog_desc_hang_flush_after_last_b=%0d", wdesc_flush - wdesc_last_b);
        if (hang.record.cycles < HANG_LIMIT) begin
          sb.fail(hang, $sformatf("ended after %0d cycles, below WDOG_LIMIT %0d", hang.record.cycles, HANG_LIMIT));
        end
        if (ended < HANG_LIMIT || ended > HANG_LIMIT + SLACK) begin
          sb.fail(hang, $sformatf("flush %0d cycles after its last progress, expected %0d to %0d", ended, HANG_LIMIT,
                                  HANG_LIMIT + SLACK));
        end
        if (wdesc_loads_within(wdesc_start, wdesc_flush) < 1) $error("tb_top: wdog_desc: no whole descriptor load fell within the hung job's run");
      end
    endtask
  endclass

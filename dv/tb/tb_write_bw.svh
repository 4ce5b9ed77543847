  // write-back of several clusters at once, included in tb_top

  int unsigned wbw_max_busy;
  bit          wbw_sampling;

  always @(posedge clk) begin
    if (rst_n && wbw_sampling) begin
      int busy;
      busy = 0;
      for (int c = 0; c < NUM_CLUSTERS; c++) busy += u_dut.u_cmd_proc.cluster_status[c].busy;
      if (busy > wbw_max_busy) wbw_max_busy = busy;
    end
  end

  // a SLVERR on one beat in the middle of the job's value array fails the burst that holds it
  function automatic logic [47:0] wbw_error_beat(fb_job j);
    logic [47:0] lo = j.addr[A_X_VAL] + 48'h2860;
    u_mem.add_err_range(lo, lo + 31, AXI_SLVERR, 0, 1);
    j.exp_status = STATUS_WRITE;
    j.check_outputs = 0;
    return lo;
  endfunction

  function automatic void wbw_check_error(fb_job j, logic [47:0] lo);
    if (j.record == null) return;
    if (j.record.status != STATUS_WRITE) return;
    if (j.record.err_addr < (lo & ~48'hFF) || j.record.err_addr > (lo | 48'hFF)) begin
      sb.fail(j, $sformatf("error address %h, expected the burst of %h", j.record.err_addr, lo));
    end
  endfunction

  task automatic wbw_run(string name, int slot, bit with_urgent, int unsigned busy_want);
    fb_job jobs[$];
    logic [47:0] lo;
    int n = num_case_jobs();
    int normal_jobs = with_urgent ? 6 : 8;
    longint unsigned mark = u_mem.w_beats;
    wbw_max_busy = 0;
    wbw_sampling = 0;
    for (int i = 0; i < normal_jobs; i++) begin
      fb_job j = new_job($sformatf("%s_n%0d", name, i), slot + i, case_job(i % n));
      j.build();
      jobs.push_back(j);
    end
    lo = wbw_error_beat(jobs[2]);
    foreach (jobs[i]) submit(jobs[i]);
    if (with_urgent) begin
      fb_job u = new_job($sformatf("%s_u", name), slot + normal_jobs, case_job(n - 1));
      u.cls = CLASS_URGENT;
      u.build();
      jobs.push_back(u);
      submit(u);
    end

    // W held back for a while once the jobs write
    wbw_sampling = 1;
    for (int k = 0; k < 20000 && u_mem.w_beats < mark + 1000; k++) wait_cycles(1);
    u_mem.stall_writes(1500);
    collect(400000);
    wbw_sampling = 0;
    u_mem.clear_ranges();
    wbw_check_error(jobs[2], lo);
    foreach (jobs[i]) begin
      if (!jobs[i].done) $error("tb_top: write_bw: %s did not complete", jobs[i].name);
    end
    $display("tb_top: write_bw: %s, at most %0d clusters busy", name, wbw_max_busy);
    if (wbw_max_busy < busy_want) begin
      $error("tb_top: write_bw: %s ran on at most %0d clusters at once, expected %0d", name,
             wbw_max_busy, busy_want);
    end
  endtask

  // allocation fills a busy cluster's free shadow first, so two jobs a cluster keep every
  // cluster running at once
  class write_bw_test extends top_test;
    virtual task run();
      // four normal jobs on all four clusters
      drv.wr(REG_URGENT_CLUSTERS, 32'h0);
      wbw_run("four", 0, 0, 4);
      // three normal jobs beside an urgent one on its reserved cluster
      drv.wr(REG_URGENT_CLUSTERS, 32'(URGENT_CLUSTERS_RESET));
      wbw_run("urgent", 8, 1, 4);
    endtask
  endclass

  // urgent-class isolation under normal load, included in tb_top

  // entry reads of urgent doorbells
  typedef struct {
    string           name;
    logic [47:0]     addr;
    longint unsigned doorbell;
    longint unsigned stalled;
  } iso_watch_t;

  iso_watch_t      iso_watch      [$];
  int unsigned     iso_doorbells;
  longint unsigned iso_worst_ar;
  string           iso_worst_name;
  longint unsigned iso_ar_cycles  [string];

  always @(posedge clk) begin
    if (rst_n && axil.wvalid && axil.wready && axil.awaddr == REG_UQ_TAIL) begin
      foreach (iso_watch[i]) begin
        if (iso_watch[i].doorbell == 0) iso_watch[i].doorbell = cycle;
      end
    end
    // an address of either class already on AR when the entry read is ready keeps it off the
    // channel until its handshake, so those cycles do not count
    if (rst_n && arvalid && !arready) begin
      foreach (iso_watch[i]) begin
        if (iso_watch[i].doorbell != 0 && araddr != iso_watch[i].addr) iso_watch[i].stalled++;
      end
    end
    if (rst_n && arvalid && arqos[0]) begin
      for (int i = 0; i < iso_watch.size(); i++) begin
        if (iso_watch[i].doorbell != 0 && araddr == iso_watch[i].addr) begin
          longint unsigned wait_cycles_ar;
          wait_cycles_ar = cycle - iso_watch[i].doorbell - iso_watch[i].stalled;
          iso_ar_cycles[iso_watch[i].name] = wait_cycles_ar;
          iso_doorbells++;
          if (wait_cycles_ar > iso_worst_ar) begin
            iso_worst_ar   = wait_cycles_ar;
            iso_worst_name = iso_watch[i].name;
          end
          $display("tb_top: %0d urgent %s: doorbell to entry read %0d cycles, %0d more with AR held",
                   cycle, iso_watch[i].name, wait_cycles_ar, iso_watch[i].stalled);
          iso_watch.delete(i);
          break;
        end
      end
    end
  end

  // read beats of one job, by the address of each tag's burst
  bit                     iso_tag_counted  [NUM_TAGS];
  logic            [47:0] iso_area;
  longint unsigned        iso_urgent_beats;
  longint unsigned        iso_urgent_first;
  longint unsigned        iso_urgent_last;

  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      iso_tag_counted[arid] = arqos[0] && araddr >= iso_area && araddr < iso_area + JOB_SLOT;
    end
    if (rst_n && rvalid && rready && iso_tag_counted[rid]) begin
      if (iso_urgent_beats == 0) iso_urgent_first = cycle;
      iso_urgent_last = cycle;
      iso_urgent_beats++;
    end
  end

  // job starts per cluster and class, counted from a mark
  int unsigned iso_starts[2][NUM_CLUSTERS];

  always @(posedge clk) begin
    if (rst_n && u_dut.job_start.valid) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (u_dut.job_start.clusters[c]) iso_starts[u_dut.job_start.cls][c]++;
      end
    end
  end

  // normal reads hold all 56 normal tags and more normal bursts wait
  function automatic bit iso_normal_saturated();
    bit queued = 1'b0;
    for (int s = 0; s < NUM_CLUSTERS * RD_STREAMS; s++) begin
      if (u_dut.u_dma.u_rd_req.active_q[s] && u_dut.u_dma.u_rd_req.burst_q[s] != '0 &&
          u_dut.u_dma.u_rd_req.count_q[s] != STREAM_TAG_CAP &&
          !u_dut.u_dma.u_rd_req.stream_urgent[s]) begin
        queued = 1'b1;
      end
    end
    return u_dut.u_dma.u_rd_req.normal_used_q == CLASS_TAG_CAP && queued;
  endfunction

  task automatic iso_wait_saturated(string what);
    int unsigned k;
    for (k = 0; k < 20000 && !iso_normal_saturated(); k++) wait_cycles(1);
    if (!iso_normal_saturated()) begin
      $error("tb_top: isolation: normal reads not saturated before %s (%0d normal tags)", what,
             u_dut.u_dma.u_rd_req.normal_used_q);
    end
  endtask

  task automatic iso_submit(fb_job j);
    if (j.cls == CLASS_URGENT) iso_watch.push_back('{j.name, next_entry_addr(CLASS_URGENT), 0, 0});
    submit(j);
  endtask

  function automatic fb_job iso_job(string name, int slot, int index, fb_class_e cls);
    fb_job j = new_job(name, slot, case_job(index));
    j.cls = cls;
    j.build();
    return j;
  endfunction

  task automatic iso_wait(fb_job j);
    collect(400000, 1, j, 2);
    if (!j.done) $error("tb_top: isolation: %s did not complete", j.name);
  endtask

  function automatic longint unsigned iso_run(fb_job j);
    return j.done_cycle - j.submit_cycle;
  endfunction

  function automatic string iso_rate(longint unsigned beats, longint unsigned cycles);
    return $sformatf("%0d.%02d", (beats * 100 / cycles) / 100, (beats * 100 / cycles) % 100);
  endfunction

  task automatic iso_rate_start(int slot);
    iso_area = JOB_AREA + JOB_SLOT * slot;
    iso_urgent_beats = 0;
    iso_urgent_first = 0;
    iso_urgent_last = 0;
  endtask

  class isolation_test extends top_test;
    virtual task run();
      int slot = 0;
      int load_jobs = 6;
      fb_job small_alone;
      fb_job big_alone;
      fb_job normal[$];
      fb_job u[$];
      fb_job big;
      string rate_alone;
      string rate_loaded;
      longint unsigned mark;

      setup(.nq(5), .uq(3), .wdog(WDOG_LIMIT_RESET));

      // urgent jobs alone
      iso_rate_start(slot);
      big_alone = iso_job("u_big_alone", slot++, load_jobs + 1, CLASS_URGENT);
      iso_submit(big_alone);
      iso_wait(big_alone);
      rate_alone  = iso_rate(iso_urgent_beats, iso_urgent_last - iso_urgent_first + 1);
      small_alone = iso_job("u_small_alone", slot++, load_jobs, CLASS_URGENT);
      iso_submit(small_alone);
      iso_wait(small_alone);

      // normal jobs on every normal cluster, more of them queued
      for (int i = 0; i < 2 * load_jobs; i++) begin
        normal.push_back(iso_job($sformatf("n_load%0d", i), slot++, i % load_jobs, CLASS_NORMAL));
        submit(normal[$]);
      end

      // a single doorbell
      iso_wait_saturated("a single doorbell");
      u.push_back(iso_job("u_single", slot++, load_jobs, CLASS_URGENT));
      iso_submit(u[$]);
      iso_wait(u[$]);

      // back-to-back doorbells
      iso_wait_saturated("back-to-back doorbells");
      u.push_back(iso_job("u_pair0", slot++, load_jobs, CLASS_URGENT));
      u.push_back(iso_job("u_pair1", slot++, load_jobs, CLASS_URGENT));
      iso_submit(u[$-1]);
      iso_submit(u[$]);
      iso_wait(u[$-1]);
      iso_wait(u[$]);

      // a doorbell while the previous urgent descriptor loads
      iso_wait_saturated("a doorbell during a load");
      u.push_back(iso_job("u_loading", slot++, load_jobs, CLASS_URGENT));
      u.push_back(iso_job("u_during_load", slot++, load_jobs, CLASS_URGENT));
      iso_submit(u[$-1]);
      for (int k = 0; k < 5000 && !u_dut.cfg_wr[3].valid; k++) wait_cycles(1);
      if (!u_dut.cfg_wr[3].valid) $error("tb_top: isolation: urgent descriptor load not seen");
      iso_submit(u[$]);
      iso_wait(u[$-1]);
      iso_wait(u[$]);

      // a doorbell while urgent fills hold every tag they may take
      iso_wait_saturated("the long urgent job");
      iso_rate_start(slot);
      big = iso_job("u_big_loaded", slot++, load_jobs + 1, CLASS_URGENT);
      iso_submit(big);
      mark = cycle;
      while (u_dut.u_dma.u_rd_req.urgent_other_q != CLASS_TAG_CAP - ENTRY_TAGS &&
             cycle - mark < 40000) begin
        wait_cycles(1);
      end
      if (u_dut.u_dma.u_rd_req.urgent_other_q != CLASS_TAG_CAP - ENTRY_TAGS) begin
        $error("tb_top: isolation: urgent fills held at most %0d tags",
               u_dut.u_dma.u_rd_req.urgent_other_q);
      end
      $display("tb_top: %0d urgent fills hold %0d tags, normal reads %0d", cycle,
               u_dut.u_dma.u_rd_req.urgent_other_q, u_dut.u_dma.u_rd_req.normal_used_q);
      // four doorbells 10 cycles apart, each with its own kept tag
      for (int k = 0; k < ENTRY_TAGS; k++) begin
        u.push_back(iso_job($sformatf("u_beside_full_%0d", k), slot++, load_jobs, CLASS_URGENT));
        iso_submit(u[$]);
        wait_cycles(10);
      end
      iso_wait(big);
      rate_loaded = iso_rate(iso_urgent_beats, iso_urgent_last - iso_urgent_first + 1);
      for (int k = ENTRY_TAGS; k > 0; k--) iso_wait(u[u.size()-k]);

      collect();

      test_isolation_owner(slot, load_jobs);

      $display("MEASURE isolation_doorbell_to_ar_max=%0d", iso_worst_ar);
      $display("MEASURE isolation_doorbells=%0d", iso_doorbells);
      if (iso_worst_ar > 40) begin
        $error("tb_top: isolation: urgent doorbell to first AR took %0d cycles (%s), target 40",
               iso_worst_ar, iso_worst_name);
      end
      if (iso_watch.size() != 0) begin
        $error("tb_top: isolation: %0d urgent entry reads not seen", iso_watch.size());
      end
      $display("MEASURE isolation_urgent_small_run_alone=%0d", iso_run(small_alone));
      foreach (u[i]) $display("MEASURE isolation_urgent_run_%s=%0d", u[i].name, iso_run(u[i]));
      $display("MEASURE isolation_urgent_big_run_alone=%0d", iso_run(big_alone));
      $display("MEASURE isolation_urgent_big_run_loaded=%0d", iso_run(big));
      $display("MEASURE isolation_urgent_beats_per_cycle_alone=%s", rate_alone);
      $display("MEASURE isolation_urgent_beats_per_cycle_loaded=%s", rate_loaded);
    endtask
  endclass

  // URGENT_CLUSTERS written while jobs of both classes run and wait
  task automatic test_isolation_owner(int slot, int load_jobs);
    fb_job running;
    fb_job loaded;
    fb_job waiting;
    fb_job queued;
    fb_job grow;
    int k;
    int shadow_normal;

    // the urgent class gives up its cluster: running and loaded jobs finish, waiting ones fail
    for (int i = 0; i < 5; i++) begin
      submit(iso_job($sformatf("n_own%0d", i), slot++, load_jobs, CLASS_NORMAL));
    end
    running = iso_job("u_own_running", slot++, load_jobs + 1, CLASS_URGENT);
    loaded  = iso_job("u_own_loaded", slot++, load_jobs, CLASS_URGENT);
    waiting = iso_job("u_own_waiting", slot++, load_jobs, CLASS_URGENT);
    queued  = iso_job("u_own_queued", slot++, load_jobs, CLASS_URGENT);
    iso_submit(running);
    iso_submit(loaded);
    iso_submit(waiting);
    iso_submit(queued);
    for (
        k = 0;
        k < 20000 && !(u_dut.u_cmd_proc.g_front[1].u_front.alloc_req_o &&
                               u_dut.u_cmd_proc.u_jobs.owned_q[3] &&
                               u_dut.u_cmd_proc.cluster_status[3].busy);
        k++
    ) begin
      wait_cycles(1);
    end
    if (!u_dut.u_cmd_proc.g_front[1].u_front.alloc_req_o || running.done) begin
      $error("tb_top: isolation: no urgent job waiting at allocation behind a running one");
    end
    drv.wr(REG_URGENT_CLUSTERS, 32'h0);
    foreach (iso_starts[k2, c]) iso_starts[k2][c] = 0;
    waiting.exp_status = STATUS_DESCRIPTOR;
    waiting.check_outputs = 0;
    queued.exp_status = STATUS_DESCRIPTOR;
    queued.check_outputs = 0;
    submit(iso_job("n_own_after", slot++, load_jobs, CLASS_NORMAL));
    collect(400000, 1, null, 20);
    if (iso_starts[CLASS_URGENT][3] != 1 || iso_starts[CLASS_URGENT].sum() != 1) begin
      $error(
          "tb_top: isolation: %0d urgent starts after the urgent class lost its cluster, expected the loaded job on cluster 3",
          iso_starts[CLASS_URGENT].sum());
    end

    // cluster 2 moves to the urgent class under a running normal job
    for (int i = 0; i < 6; i++) begin
      submit(iso_job($sformatf("n_grow%0d", i), slot++, (i < 4) ? i : load_jobs, CLASS_NORMAL));
    end
    for (
        k = 0;
        k < 20000 && !(u_dut.u_cmd_proc.cluster_status[2].busy &&
                               !u_dut.u_cmd_proc.cluster_status[2].urgent &&
                               !u_dut.u_cmd_proc.g_front[0].u_front.busy_o);
        k++
    ) begin
      wait_cycles(1);
    end
    drv.wr(REG_URGENT_CLUSTERS, 32'h4);
    shadow_normal = u_dut.u_cmd_proc.u_jobs.owned_q[2];
    foreach (iso_starts[k2, c]) iso_starts[k2][c] = 0;
    grow = iso_job("u_grow", slot++, load_jobs, CLASS_URGENT);
    iso_submit(grow);
    collect(400000, 1, null, 20);
    if (iso_starts[CLASS_URGENT][2] != 1 || iso_starts[CLASS_URGENT].sum() != 1) begin
      $error("tb_top: isolation: urgent starts per cluster %p, expected one on cluster 2",
             iso_starts[CLASS_URGENT]);
    end
    if (iso_starts[CLASS_NORMAL][2] > shadow_normal) begin
      $error("tb_top: isolation: %0d normal starts on cluster 2 after it moved, %0d loaded before",
             iso_starts[CLASS_NORMAL][2], shadow_normal);
    end
    $display("tb_top: isolation: starts after the move, normal %p, urgent %p",
             iso_starts[CLASS_NORMAL], iso_starts[CLASS_URGENT]);
    drv.wr(REG_URGENT_CLUSTERS, 32'(URGENT_CLUSTERS_RESET));
  endtask

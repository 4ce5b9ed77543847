  // register and AXI rules checked at the block's ports, included in tb_top

  typedef struct {
    longint unsigned     seen;
    logic [AXI_ID_W-1:0] id;
    logic [47:0]         addr;
    int unsigned         beats;
  } port_burst_t;

  typedef struct {
    logic [31:0] tag;
    fb_class_e   cls;
    fb_status_e  status;
  } port_job_t;

  // handshakes by edge, from port_log on
  bit              port_log;
  port_burst_t     port_ar[$];
  port_burst_t     port_aw[$];
  logic [47:0]     port_ar_addr[logic [AXI_ID_W-1:0]];
  int unsigned     port_r_beat[logic [AXI_ID_W-1:0]];
  longint unsigned port_ar_edge[logic [47:0]];
  longint unsigned port_r_edge[logic [47:0]];
  longint unsigned port_aw_edge[logic [47:0]];
  longint unsigned port_b_edge[logic [47:0]];
  logic [47:0]     port_b_wait[2][$];
  int unsigned     port_aw_count[2];
  int unsigned     port_b_count[2];

  // entry reads and record responses by class, for the busy flags
  longint unsigned port_entry_edges[2][$];
  longint unsigned port_record_edges[2][$];

  // last AXI4-Lite write, at the edge of its later handshake
  bit              port_lite_aw_done;
  bit              port_lite_w_done;
  logic [15:0]     port_lite_addr;
  longint unsigned port_lite_aw_at;
  longint unsigned port_lite_w_at;
  longint unsigned port_lite_wr_edge;
  logic [15:0]     port_lite_wr_addr;

  // write queue test: W beats in order, each marked when 64 urgent bursts waited
  bit              queue_watch;
  bit              port_w_full[$];
  longint unsigned queue_full_cycles;
  int unsigned     queue_normal_aw_full;
  int unsigned     queue_urgent_refills;
  longint unsigned queue_full_b_edge;
  longint unsigned queue_first_normal_aw;

  // empty jobs written by these tests
  port_job_t       port_jobs[$];
  int unsigned     port_job_count;

  function automatic void port_fail(string msg);
    sb.errors++;
    $error("tb_top: %s", msg);
  endfunction

  function automatic int unsigned port_waiting(int id);
    return port_aw_count[id] - port_b_count[id];
  endfunction

  function automatic int port_ring_class(logic [47:0] addr);
    if (addr >= NQ_BASE && addr < NQ_BASE + 32 * (48'h1 << nq_log2)) return 0;
    if (addr >= UQ_BASE && addr < UQ_BASE + 32 * (48'h1 << uq_log2)) return 1;
    return -1;
  endfunction

  function automatic void port_clear();
    port_ar.delete();
    port_aw.delete();
    port_ar_edge.delete();
    port_r_edge.delete();
    port_aw_edge.delete();
    port_b_edge.delete();
    port_w_full.delete();
    port_ar_addr.delete();
    foreach (port_entry_edges[c]) begin
      port_entry_edges[c].delete();
      port_record_edges[c].delete();
      port_b_wait[c].delete();
      port_aw_count[c] = 0;
      port_b_count[c] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && port_log) begin
      automatic bit urgent_full = port_waiting(1) >= 64;

      // reads
      if (arvalid && arready) begin
        port_burst_t b;
        b.seen = cycle;
        b.id = arid;
        b.addr = araddr;
        b.beats = int'(arlen) + 1;
        port_ar.push_back(b);
        port_ar_addr[arid] = araddr;
        port_r_beat[arid] = 0;
        port_ar_edge[araddr] = cycle;
        if (port_ring_class(araddr) >= 0) port_entry_edges[port_ring_class(araddr)].push_back(cycle);
      end
      if (rvalid && rready && port_ar_addr.exists(rid)) begin
        port_r_edge[port_ar_addr[rid] + 32 * port_r_beat[rid]] = cycle;
        port_r_beat[rid]++;
      end

      // writes
      if (awvalid && awready) begin
        port_burst_t b;
        b.seen = cycle;
        b.id = awid;
        b.addr = awaddr;
        b.beats = int'(awlen) + 1;
        port_aw.push_back(b);
        port_aw_edge[awaddr] = cycle;
        port_b_wait[awid[0]].push_back(awaddr);
        port_aw_count[awid[0]]++;
        if (queue_watch && awid == 0 && urgent_full) begin
          queue_normal_aw_full++;
          if (queue_first_normal_aw == 0) queue_first_normal_aw = cycle;
        end
        if (awid == 1 && queue_full_b_edge != 0 && cycle - queue_full_b_edge <= 4) queue_urgent_refills++;
      end
      if (wvalid && wready) port_w_full.push_back(urgent_full);
      if (bvalid && bready && port_b_wait[bid[0]].size() > 0) begin
        automatic logic [47:0] a = port_b_wait[bid[0]].pop_front();
        port_b_edge[a] = cycle;
        port_b_count[bid[0]]++;
        if (a >= CQ_BASE && a < CQ_BASE + 32 * (48'h1 << cq_log2)) begin
          automatic logic [31:0] w1 = store.rd32(a + 4);
          port_record_edges[w1[8]].push_back(cycle);
        end
        if (bid == 1 && urgent_full) queue_full_b_edge = cycle;
      end
      if (queue_watch && urgent_full) queue_full_cycles++;
    end

    // register writes
    if (rst_n) begin
      if (axil.awvalid && axil.awready) begin
        port_lite_aw_done = 1;
        port_lite_aw_at = cycle;
        port_lite_addr = axil.awaddr;
      end
      if (axil.wvalid && axil.wready) begin
        port_lite_w_done = 1;
        port_lite_w_at = cycle;
      end
      if (port_lite_aw_done && port_lite_w_done) begin
        port_lite_wr_edge = (port_lite_aw_at > port_lite_w_at) ? port_lite_aw_at : port_lite_w_at;
        port_lite_wr_addr = port_lite_addr;
        port_lite_aw_done = 0;
        port_lite_w_done = 0;
      end
    end
  end

  // a write whose address and data are offered from this falling edge
  task automatic port_write_now(logic [15:0] addr, logic [31:0] data);
    bit aw_done = 0;
    bit w_done = 0;
    axil.awaddr = addr;
    axil.awprot = 3'h0;
    axil.awvalid = 1'b1;
    axil.wdata = data;
    axil.wstrb = 4'hF;
    axil.wvalid = 1'b1;
    axil.bready = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axil.awvalid && axil.awready) aw_done = 1;
      if (axil.wvalid && axil.wready) w_done = 1;
      @(negedge clk);
      if (aw_done) axil.awvalid = 1'b0;
      if (w_done) axil.wvalid = 1'b0;
    end
    while (1) begin
      @(posedge clk);
      if (axil.bvalid) begin
        if (axil.bresp != AXI_OKAY) $error("tb_top: register write %h: resp %0d", addr, axil.bresp);
        break;
      end
    end
    @(negedge clk);
    axil.bready = 1'b0;
  endtask

  // a job whose descriptor has no entries, or one entry for logical cluster 1 of a one-cluster job
  // when bad; the doorbell is left to the caller
  function automatic logic [47:0] port_empty_entry(fb_class_e cls, bit bad);
    port_job_t j;
    logic [47:0] desc = JOB_AREA + JOB_SLOT * (100 + port_job_count);
    logic [47:0] summary = desc + 48'h8000;
    logic [47:0] at = (cls == CLASS_URGENT) ? UQ_BASE + 32 * uq_tail : NQ_BASE + 32 * nq_tail;
    j.tag = 32'h9E00_0000 | port_job_count;
    j.cls = cls;
    j.status = bad ? STATUS_DESCRIPTOR : STATUS_OK;
    port_job_count++;
    store.wr32(desc, {DESC_MAGIC, 13'd0, 3'd1});
    store.wr32(desc + 4, bad ? 1 : 0);
    store.wr32(desc + 8, summary[31:0]);
    store.wr32(desc + 12, 32'(summary[47:32]));
    for (int k = 4; k < 8; k++) store.wr32(desc + 4 * k, 0);
    store.wr32(desc + 32, {2'd1, 14'd0, cfg_addr(UNIT_REPEAT, 0)});
    store.wr32(desc + 36, 1);
    store.wr32(at + 0, desc[31:0]);
    store.wr32(at + 4, 32'(desc[47:32]));
    store.wr32(at + 8, bad ? 40 : 32);
    store.wr32(at + 12, j.tag);
    for (int k = 4; k < 8; k++) store.wr32(at + 4 * k, 0);
    port_jobs.push_back(j);
    if (cls == CLASS_URGENT) uq_tail = (uq_tail + 1) % (1 << uq_log2);
    else nq_tail = (nq_tail + 1) % (1 << nq_log2);
    return at;
  endfunction

  task automatic port_doorbell(fb_class_e cls);
    if (cls == CLASS_URGENT) drv.wr(REG_UQ_TAIL, uq_tail);
    else drv.wr(REG_NQ_TAIL, nq_tail);
  endtask

  // checks the record at a slot against the empty jobs and the pending jobs
  function automatic void port_check_record(logic [47:0] at);
    fb_record rec = new();
    int hit = -1;
    rec.load(store, at);
    foreach (port_jobs[i]) if (port_jobs[i].tag == rec.tag) hit = i;
    if (hit >= 0) begin
      port_job_t j = port_jobs[hit];
      port_jobs.delete(hit);
      if (rec.status != j.status || rec.cls != j.cls || rec.reserved_bits != 0) begin
        $error("tb_top: record %s, expected %s class %0d", rec.str(), j.status.name(), j.cls);
        unknown_records++;
      end
      return;
    end
    foreach (pending[i]) if (pending[i].tag == rec.tag) hit = i;
    if (hit < 0) begin
      unknown_records++;
      $error("tb_top: record with unknown tag at %h: %s", at, rec.str());
    end else begin
      fb_job j = pending[hit];
      pending.delete(hit);
      j.record = rec;
      j.done = 1;
      j.done_cycle = cycle;
      $display("tb_top: %0d job %s done: %s", cycle, j.name, rec.str());
      sb.check_record(j);
      sb.check_outputs(j, store);
    end
  endfunction

  // count records in ring order, releasing each
  task automatic port_take_records(int unsigned count, int unsigned budget = 30000);
    longint unsigned start = cycle;
    int unsigned got = 0;
    while (got < count) begin
      logic [31:0] tail;
      drv.rd(REG_CQ_TAIL, tail);
      while (cq_head != tail && got < count) begin
        port_check_record(CQ_BASE + 32 * cq_head);
        cq_head = (cq_head + 1) % (1 << cq_log2);
        drv.wr(REG_CQ_HEAD, cq_head);
        got++;
      end
      if (got == count) break;
      if (cycle - start > budget) begin
        $error("tb_top: %0d of %0d records after %0d cycles", got, count, budget);
        unknown_records++;
        break;
      end
      wait_cycles(20);
    end
  endtask

  task automatic port_expect_reg(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] v;
    drv.rd(addr, v);
    if (v !== expected) begin
      $error("tb_top: %s: register %h reads %h, expected %h", what, addr, v, expected);
      sb.errors++;
    end
  endtask

  // An urgent SpMM job on cluster 2 writes while every urgent write response is held, so the
  // urgent queue of 64 bursts fills and further urgent bursts stay staged. A normal job on
  // cluster 0 then writes with responses after 40 cycles, and its addresses and beats must pass
  // while 64 urgent bursts wait. The urgent responses are let go once the normal
  // class has sent 32 bursts, or 8,000 cycles after the normal doorbells.
  class write_queues_test extends top_test;
    virtual task run();
      fb_job jobs[$];
      int unsigned normal_beats = 0;
      int unsigned beat = 0;
      longint unsigned normal_start;
      setup(.urgent(4'hC), .wdog(200000));
      u_mem.hold_writes_id(1);
      u_mem.set_write_latency_id(0, 40);
      port_clear();
      port_log = 1;
      queue_watch = 1;

      jobs.push_back(new_job("queue_urgent", 0, case_job(2)));
      jobs[0].cls = CLASS_URGENT;
      jobs[0].build();
      submit(jobs[0]);
      for (int k = 0; k < 30000 && port_waiting(1) < 64; k++) wait_cycles(1);
      $display("MEASURE write_queues_urgent_full_at=%0d", cycle);
      if (port_waiting(1) < 64) port_fail("the urgent class never had 64 bursts waiting");

      // further urgent bursts are staged by then
      wait_cycles(500);
      normal_start = cycle;
      jobs.push_back(new_job("queue_normal", 1, case_job(2)));
      jobs[1].build();
      submit(jobs[1]);
      fork
        begin
          for (int k = 0; k < 8000 && port_aw_count[0] < 32; k++) wait_cycles(1);
          queue_watch = 0;
          $display("MEASURE write_queues_normal_window=%0d", cycle - normal_start);
          $display("MEASURE write_queues_urgent_waiting_at_release=%0d", port_waiting(1));
          u_mem.release_writes_id(1);
          u_mem.set_write_latency_id(1, 40);
        end
      join_none
      collect(200000);

      // W beats follow the order of the addresses
      foreach (port_aw[i]) begin
        for (int b = 0; b < port_aw[i].beats && beat < port_w_full.size(); b++) begin
          if (port_aw[i].id == 0 && port_w_full[beat]) normal_beats++;
          beat++;
        end
      end
      $display("MEASURE write_queues_urgent_full_cycles=%0d", queue_full_cycles);
      $display("MEASURE write_queues_normal_aw_while_full=%0d", queue_normal_aw_full);
      $display("MEASURE write_queues_normal_w_while_full=%0d", normal_beats);
      $display("MEASURE write_queues_urgent_aw_after_b=%0d", queue_urgent_refills);
      if (queue_first_normal_aw != 0) begin
        $display("MEASURE write_queues_first_normal_aw_after=%0d", queue_first_normal_aw - normal_start);
      end
      if (queue_normal_aw_full < 16) begin
        port_fail($sformatf("%0d normal addresses while 64 urgent bursts waited, expected 16 or more",
                            queue_normal_aw_full));
      end
      if (queue_urgent_refills == 0) port_fail("no urgent address within four cycles of a response to a full queue");
      if (normal_beats < 128) begin
        port_fail($sformatf("%0d normal W beats while 64 urgent bursts waited, expected 128 or more",
                            normal_beats));
      end
      port_log = 0;
    endtask
  endclass

  // STATUS read every second cycle from the doorbell until the records are written, each group
  // of jobs at two phases of the reads
  longint unsigned busy_read_edge[$];
  logic [31:0]     busy_read_value[$];

  task automatic busy_poll(int unsigned records, int unsigned budget = 20000);
    longint unsigned start = cycle;
    longint unsigned ar_edge;
    longint unsigned stop_at = 0;
    bit              outstanding = 0;
    bit              stopping = 0;
    @(negedge clk);
    axil.araddr = REG_STATUS;
    axil.arprot = 3'h0;
    axil.arvalid = 1'b1;
    axil.rready = 1'b1;
    forever begin
      bit drop = 0;
      @(posedge clk);
      if (axil.rvalid && axil.rready) begin
        busy_read_edge.push_back(ar_edge);
        busy_read_value.push_back(axil.rdata);
        outstanding = 0;
      end
      if (axil.arvalid && axil.arready) begin
        ar_edge = cycle;
        outstanding = 1;
        drop = stopping;
      end
      if (stop_at == 0 && port_record_edges[0].size() + port_record_edges[1].size() >= records) begin
        stop_at = cycle + 40;
      end
      if ((stop_at != 0 && cycle >= stop_at) || cycle - start > budget) stopping = 1;
      @(negedge clk);
      if (drop) axil.arvalid = 1'b0;
      if (!axil.arvalid && !outstanding) break;
    end
    axil.rready = 1'b0;
    if (stop_at == 0) $error("tb_top: %0d records not written within %0d cycles", records, budget);
  endtask

  // A read handshaken at edge A returns the state of a cycle from A - 1 to A + 1, so a class must
  // read busy when each cycle from A - 2 to A + 2 lies after one of its entry reads and not after
  // the write response of that job's record. Entry reads and records are counted per class.
  function automatic int busy_check(string what);
    int checked = 0;
    foreach (busy_read_edge[i]) begin
      for (int c = 0; c < 2; c++) begin
        bit must = 1;
        for (longint t = longint'(busy_read_edge[i]) - 2; t <= longint'(busy_read_edge[i]) + 2; t++) begin
          int started = 0;
          int ended = 0;
          foreach (port_entry_edges[c][k]) if (port_entry_edges[c][k] <= t) started++;
          foreach (port_record_edges[c][k]) if (port_record_edges[c][k] < t) ended++;
          if (started <= ended) must = 0;
        end
        if (!must) continue;
        checked++;
        if (!busy_read_value[i][1+c]) begin
          sb.errors++;
          if (sb.errors <= 20) begin
            $display("tb_top: %s: entry reads at %p, record responses at %p", what, port_entry_edges[c],
                     port_record_edges[c]);
            $error("tb_top: %s: STATUS %h read at edge %0d, %s busy expected", what, busy_read_value[i],
                   busy_read_edge[i], c ? "urgent" : "normal");
          end
        end
      end
    end
    return checked;
  endfunction

  class status_busy_test extends top_test;
    task run_group(string what, int phase);
      int checked;
      logic [31:0] v;
      int records = port_jobs.size() + pending.size();
      if (phase != 0) wait_cycles(phase);
      busy_poll(records);
      port_take_records(records);
      checked = busy_check(what);
      $display("MEASURE status_busy_%s_phase%0d_reads=%0d_checked=%0d", what, phase, busy_read_edge.size(),
               checked);
      if (checked == 0) $error("tb_top: %s: no read fell inside a busy window", what);
      drv.rd(REG_STATUS, v);
      if (v[2:1] != 0) $error("tb_top: %s: STATUS %h after every record was taken", what, v);
    endtask

    task start_group();
      wait_cycles(20);
      port_clear();
      busy_read_edge.delete();
      busy_read_value.delete();
    endtask

    virtual task run();
      int slot = 0;
      port_log = 1;
      for (int phase = 0; phase < 2; phase++) begin
        // jobs without entries, alone and two behind one doorbell, for each class
        for (int c = 0; c < 2; c++) begin
          fb_class_e cls = fb_class_e'(c);
          for (int n = 1; n <= 2; n++) begin
            start_group();
            for (int k = 0; k < n; k++) void'(port_empty_entry(cls, 0));
            port_doorbell(cls);
            run_group($sformatf("%s_%0d", c ? "urgent" : "normal", n), phase);
          end
        end

        // rejected at the check: an entry past the job's one cluster, in each class
        start_group();
        void'(port_empty_entry(CLASS_NORMAL, 1));
        port_doorbell(CLASS_NORMAL);
        void'(port_empty_entry(CLASS_URGENT, 1));
        port_doorbell(CLASS_URGENT);
        run_group("rejected_empty", phase);

        // rejected by the configuration check: an output region of size 0
        begin
          fb_job j = new_job($sformatf("busy_bad%0d", phase), slot++, case_job(0));
          start_group();
          j.build();
          j.desc.add(0, UNIT_TILE + j.place.tile[A_X_I_SEG], 2 * j.place.region[A_X_I_SEG] + 1,
                     32'(REGION_OUTPUT) << 16);
          submit(j);
          j.exp_status = STATUS_DESCRIPTOR;
          j.check_outputs = 0;
          run_group("rejected_config", phase);
        end

        // a small job of each class
        begin
          fb_job n = new_job($sformatf("busy_normal%0d", phase), slot++, case_job(0));
          fb_job u = new_job($sformatf("busy_urgent%0d", phase), slot++, case_job(0));
          start_group();
          u.cls = CLASS_URGENT;
          n.build();
          u.build();
          submit(n);
          submit(u);
          run_group("jobs", phase);
        end
      end
      port_log = 0;
    endtask
  endclass

  // SIZE writes of a submission ring and of the completion ring with CONTROL.enable clear, while
  // entry reads or a record write are on the bus. HEAD and TAIL, or CQ_TAIL, must read 0 after
  // the write until the new ring is used, and the jobs already read must still run.
  class ring_size_test extends top_test;

    task check_zero(logic [15:0] head, logic [15:0] tail, string what);
      logic [31:0] h;
      logic [31:0] t;
      drv.rd(head, h);
      drv.rd(tail, t);
      if (h != 0 || t != 0) begin
        $error("tb_top: %s: HEAD %0d TAIL %0d after the SIZE write, expected 0", what, h, t);
        sb.errors++;
      end
    endtask

    // lag < 0: the write while all four entry reads wait, else lag cycles after the first R beat
    task nq_case(int lag);
      logic [47:0] entries[4];
      longint unsigned enable_edge;
      logic [31:0] v;
      string what = (lag < 0) ? "nq_in_flight" : $sformatf("nq_after_r%0d", lag);
      drv.wr(REG_CONTROL, 1);
      for (int k = 0; k < 4; k++) begin
        entries[k] = port_empty_entry(CLASS_NORMAL, 0);
        u_mem.hold_read(entries[k]);
        port_ar_edge.delete(entries[k]);
      end
      port_doorbell(CLASS_NORMAL);
      for (int n = 0; n < 200 && !port_ar_edge.exists(entries[3]); n++) wait_cycles(1);
      if (!port_ar_edge.exists(entries[3])) $error("tb_top: %s: the four entries were not read", what);
      drv.wr(REG_CONTROL, 0);

      if (lag < 0) begin
        wait_cycles(20);
        drv.wr(REG_NQ_SIZE, nq_log2);
        wait_cycles(280);
        foreach (entries[k]) u_mem.release_read(entries[k]);
      end else begin
        // released before edge P, the beat is handshaken at P + 1
        wait_cycles(30);
        @(negedge clk);
        u_mem.release_read(entries[0]);
        repeat (lag + 1) @(negedge clk);
        port_write_now(REG_NQ_SIZE, nq_log2);
        $display("MEASURE ring_size_%s_write_after_r=%0d", what,
                 longint'(port_lite_wr_edge) - longint'(port_r_edge[entries[0]]));
        if (port_lite_wr_edge != port_r_edge[entries[0]] + lag) begin
          $error("tb_top: %s: the write landed at edge %0d, the R beat at %0d", what, port_lite_wr_edge,
                 port_r_edge[entries[0]]);
        end
        wait_cycles(10);
        for (int k = 1; k < 4; k++) u_mem.release_read(entries[k]);
      end
      nq_tail = 0;

      // the four jobs run and publish, and the indices stay 0
      for (int n = 0; n < 10; n++) begin
        check_zero(REG_NQ_HEAD, REG_NQ_TAIL, what);
        wait_cycles(30);
      end
      port_take_records(4);
      check_zero(REG_NQ_HEAD, REG_NQ_TAIL, what);
      drv.rd(REG_STATUS, v);
      if (v[1]) begin
        $error("tb_top: %s: STATUS %h, normal busy after the four records", what, v);
        sb.errors++;
      end

      // the new ring is read from index 0
      enable_edge = cycle;
      drv.wr(REG_CONTROL, 1);
      entries[0] = port_empty_entry(CLASS_NORMAL, 0);
      entries[1] = port_empty_entry(CLASS_NORMAL, 0);
      port_doorbell(CLASS_NORMAL);
      port_take_records(2);
      foreach (port_ar[i]) begin
        if (port_ar[i].seen > enable_edge && port_ring_class(port_ar[i].addr) == 0 &&
            port_ar[i].addr != NQ_BASE && port_ar[i].addr != NQ_BASE + 32) begin
          $error("tb_top: %s: entry %h read after the new doorbell", what, port_ar[i].addr);
          sb.errors++;
        end
      end
      if (port_ar_edge[NQ_BASE] < enable_edge || port_ar_edge[NQ_BASE + 32] < enable_edge) begin
        $error("tb_top: %s: entries 0 and 1 of the new ring not read", what);
        sb.errors++;
      end
      port_expect_reg(REG_NQ_HEAD, 2, what);
      port_expect_reg(REG_NQ_TAIL, 2, what);
    endtask

    // the CQ_SIZE write lands lead cycles before the record's write response
    task cq_case(int lead);
      logic [47:0] slot = CQ_BASE + 32 * cq_head;
      logic [31:0] tag;
      string what = $sformatf("cq_lead%0d", lead);
      drv.wr(REG_CONTROL, 1);
      u_mem.hold_write(slot);
      port_aw_edge.delete(slot);
      tag = 32'h9E00_0000 | port_job_count;
      void'(port_empty_entry(CLASS_NORMAL, 0));
      port_doorbell(CLASS_NORMAL);
      for (int n = 0; n < 3000 && !port_aw_edge.exists(slot); n++) wait_cycles(1);
      if (!port_aw_edge.exists(slot)) $error("tb_top: %s: no record write", what);
      drv.wr(REG_CONTROL, 0);
      wait_cycles(30);

      // released before edge P, the response is handshaken at P + 1
      @(negedge clk);
      if (lead == 0) begin
        u_mem.release_write(slot);
        @(negedge clk);
        port_write_now(REG_CQ_SIZE, cq_log2);
      end else begin
        fork
          port_write_now(REG_CQ_SIZE, cq_log2);
          begin
            repeat (lead - 1) @(negedge clk);
            u_mem.release_write(slot);
          end
        join
      end
      wait_cycles(4);
      $display("MEASURE ring_size_%s_b_after_write=%0d", what,
               longint'(port_b_edge[slot]) - longint'(port_lite_wr_edge));
      if (port_b_edge[slot] != port_lite_wr_edge + lead) begin
        $error("tb_top: %s: the write landed at edge %0d, the response at %0d", what, port_lite_wr_edge,
               port_b_edge[slot]);
      end
      cq_head = 0;
      for (int n = 0; n < 10; n++) begin
        check_zero(REG_CQ_HEAD, REG_CQ_TAIL, what);
        wait_cycles(10);
      end

      // the record went to its slot in the old ring
      port_check_record(slot);

      // the next record goes to slot 0 of the new ring
      drv.wr(REG_CONTROL, 1);
      void'(port_empty_entry(CLASS_NORMAL, 0));
      port_doorbell(CLASS_NORMAL);
      port_take_records(1);
      port_expect_reg(REG_CQ_TAIL, 1, what);
    endtask

    // each case from reset, with CQ_TAIL at 2 and the rings' indices at 2
    task fresh_start();
      do_reset();
      wait_cycles(5);
      setup(.nq(3), .cq(4));
      port_jobs.delete();
      port_clear();
      u_mem.clear_ranges();
      for (int k = 0; k < 2; k++) void'(port_empty_entry(CLASS_NORMAL, 0));
      port_doorbell(CLASS_NORMAL);
      port_take_records(2);
    endtask

    virtual task run();
      u_mem.backpressure = 0;
      u_mem.set_latency(20, 20);
      port_log = 1;
      for (int lag = -1; lag <= 4; lag++) begin
        fresh_start();
        nq_case(lag);
      end
      for (int lead = 3; lead >= 0; lead--) begin
        fresh_start();
        cq_case(lead);
      end
      port_log = 0;
    endtask
  endclass

  // STATUS_FETCH with one beat of a descriptor burst answered SLVERR: err_addr must be the
  // address of that burst on AR, not of the beat
  class fetch_err_addr_test extends top_test;
    virtual task run();
      logic [47:0] desc = 48'h4C_3200;
      logic [47:0] beats[3] = '{desc + 5 * 32, desc + 256 + 3 * 32, desc};
      int slot = 0;
      port_clear();
      port_log = 1;
      foreach (beats[b]) begin
        fb_job j = new_job($sformatf("fetch_beat_%h", beats[b]), slot++, case_job(0));
        logic [47:0] expected = '0;
        j.desc_addr = desc;
        j.build();
        while (j.desc.entries() < 60) begin
          j.desc.addr.push_back(j.desc.addr[$]);
          j.desc.lc.push_back(j.desc.lc[$]);
          j.desc.data.push_back(j.desc.data[$]);
        end
        if (j.desc.bytes() <= 256 + 4 * 32) $fatal(1, "tb_top: descriptor of %0d bytes", j.desc.bytes());
        u_mem.add_beat_err_range(beats[b], beats[b] + 31, AXI_SLVERR);
        port_ar.delete();
        submit(j);
        j.exp_status = STATUS_FETCH;
        j.check_outputs = 0;
        collect();
        u_mem.clear_ranges();

        // the first descriptor burst on AR that holds the beat
        foreach (port_ar[i]) begin
          if (expected == 0 && port_ar[i].addr <= beats[b] && beats[b] < port_ar[i].addr + 32 * port_ar[i].beats &&
              port_ring_class(port_ar[i].addr) < 0) begin
            expected = port_ar[i].addr;
          end
        end
        $display("tb_top: descriptor of %0d entries, SLVERR on beat %h of the burst at %h", j.desc.entries(),
                 beats[b], expected);
        if (expected == 0) begin
          $error("tb_top: no read burst held beat %h", beats[b]);
        end else if (j.record != null && j.record.err_addr != expected) begin
          sb.fail(j, $sformatf("err_addr %h, expected %h, the burst of beat %h", j.record.err_addr, expected,
                               beats[b]));
        end
      end
      begin
        fb_job j = new_job("fetch_after", slot++, case_job(0));
        j.desc_addr = desc;
        j.build();
        submit(j);
        collect();
      end
      port_log = 0;
    endtask
  endclass

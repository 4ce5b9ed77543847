  // the watchdog under sustained urgent load, and levels stored out of order, included in tb_top

  // AXI activity of watched jobs, by their memory slots: the last beat and the longest gap
  localparam int CLOSURE_WATCHED = 4;

  logic            [47:0] closure_slot_base[CLOSURE_WATCHED];
  bit                     closure_slot_on  [CLOSURE_WATCHED];
  longint unsigned        closure_slot_last[CLOSURE_WATCHED];
  longint unsigned        closure_slot_gap [CLOSURE_WATCHED];
  int                     closure_tag_slot [int];

  // the summary is written after the job's end, so its beats do not count
  function automatic int closure_slot_of(logic [47:0] addr);
    for (int w = 0; w < CLOSURE_WATCHED; w++) begin
      if (closure_slot_on[w] && addr >= closure_slot_base[w] && addr < closure_slot_base[w] + JOB_SLOT &&
          !(addr >= closure_slot_base[w] + 48'h8000 && addr < closure_slot_base[w] + 48'h9000)) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic void closure_slot_beat(int w);
    if (w < 0) return;
    if (closure_slot_last[w] != 0 && cycle - closure_slot_last[w] > closure_slot_gap[w]) begin
      closure_slot_gap[w] = cycle - closure_slot_last[w];
    end
    closure_slot_last[w] = cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) begin
        closure_tag_slot[int'(arid)] = closure_slot_of(araddr);
        closure_slot_beat(closure_slot_of(araddr));
      end
      if (rvalid && rready && closure_tag_slot.exists(int'(rid))) closure_slot_beat(closure_tag_slot[int'(rid)]);
      if (awvalid && awready) closure_slot_beat(closure_slot_of(awaddr));
    end
  end

  function automatic void closure_watch_slot(int w, fb_job j);
    closure_slot_base[w] = j.base;
    closure_slot_on[w] = 1;
    closure_slot_last[w] = 0;
    closure_slot_gap[w] = 0;
  endfunction

  // an urgent job with long fills and a descriptor of 4,096 entries
  function automatic fb_job closure_urgent_load(string name, int slot);
    fb_job j = new_job(name, slot, case_job(7));
    j.cls = CLASS_URGENT;
    j.build();
    closure_pad(j, 4096);
    return j;
  endfunction

  // urgent jobs back to back on cluster 3 at 400 cycles of latency with backpressure, beside a
  // normal job with long fills that waits for tags, for longer than one urgent job; WDOG_LIMIT is
  // 130,000, above the architecture's bound on the longest legal stall. Then a hung normal job
  // beside the same load must end by the watchdog within the limit after its last progress; the
  // limit is 20,000 there to keep the run short
  class closure_wdog_load_test extends top_test;
    virtual task run();
      localparam int unsigned LIMIT = 130000;
      localparam int unsigned URGENT_JOBS = 3;
      localparam int unsigned HANG_LIMIT = 20000;
      fb_job                  urgent[$];
      fb_job                  normal;
      fb_job                  hang;
      int                     slot = 0;
      longint unsigned        hang_start;
      longint unsigned        hang_end;

      setup(.nq(4), .uq(3), .wdog(LIMIT), .urgent(4'b1000));
      u_mem.set_latency(400, 400);
      u_mem.backpressure = 1;

      // the normal job with long fills beside the urgent load
      normal = new_job("load_normal", slot++, case_job(0));
      normal.build();
      closure_watch_slot(0, normal);
      for (int i = 0; i < URGENT_JOBS; i++) begin
        fb_job u = closure_urgent_load($sformatf("load_urgent%0d", i), slot++);
        cover_post(u);
        urgent.push_back(u);
      end
      drv.wr(REG_UQ_TAIL, uq_tail);
      wait_cycles(200);
      submit(normal);
      collect(600000);
      $display("MEASURE closure_wdog_load_normal_cycles=%0d", normal.done_cycle - normal.submit_cycle);
      $display("MEASURE closure_wdog_load_urgent_cycles=%0d", urgent[URGENT_JOBS-1].done_cycle - urgent[0].submit_cycle);
      $display("MEASURE closure_wdog_load_normal_axi_gap_max=%0d", closure_slot_gap[0]);
      if (normal.record != null && normal.record.status == STATUS_TIMEOUT) $error("false watchdog end of a normal job under urgent load");
      if (normal.done_cycle < urgent[0].submit_cycle || normal.submit_cycle > urgent[URGENT_JOBS-1].done_cycle) begin
        $error("the normal job did not run beside the urgent load");
      end

      // a hung normal job beside the same load
      urgent.delete();
      for (int i = 0; i < URGENT_JOBS; i++) begin
        fb_job u = closure_urgent_load($sformatf("hang_urgent%0d", i), slot++);
        cover_post(u);
        urgent.push_back(u);
      end
      drv.wr(REG_WDOG_LIMIT, HANG_LIMIT);
      drv.wr(REG_UQ_TAIL, uq_tail);
      wait_cycles(200);
      hang = hang_job("load_hang", slot++, case_job(0));
      closure_watch_slot(1, hang);
      submit(hang);
      if (hang.exp_status != STATUS_TIMEOUT) sb.fail(hang, $sformatf("model predicts %s", hang.exp_status.name()));
      collect(600000);
      if (hang.record == null) return;
      hang_end = hang.done_cycle;
      $display("MEASURE closure_wdog_load_hang_cycles=%0d", hang.record.cycles);
      $display("MEASURE closure_wdog_load_hang_last_axi_to_record=%0d", hang_end - closure_slot_last[1]);
      if (hang.record.cycles < HANG_LIMIT) begin
        sb.fail(hang, $sformatf("ended after %0d cycles, below WDOG_LIMIT %0d", hang.record.cycles, HANG_LIMIT));
      end
      // its end lies at most LIMIT + 4 after its last progress; tokens of its last beats move for at
      // most the reorder-buffer term of the bound (1,060 cycles) after the beat, and the record is
      // written within the poll interval and two write round trips after the end
      if (hang_end > closure_slot_last[1] + HANG_LIMIT + 4 + 1063 + 3000) begin
        sb.fail(hang, $sformatf("record %0d cycles after its last AXI beat, bound %0d", hang_end - closure_slot_last[1],
                                HANG_LIMIT + 4 + 1063 + 3000));
      end
    endtask
  endclass

  // one array of a job's level out of order: the first fiber of two or more coordinates gets
  // its first two swapped
  function automatic bit closure_break_order(fb_job_data d, int seg, int crd);
    int n = d.arr[seg].size();
    for (int f = 0; f + 1 < n; f++) begin
      int unsigned lo = d.arr[seg][f];
      if (d.arr[seg][f+1] >= lo + 2) begin
        logic [31:0] tmp = d.arr[crd][lo];
        d.arr[crd][lo] = d.arr[crd][lo+1];
        d.arr[crd][lo+1] = tmp;
        return 1;
      end
    end
    return 0;
  endfunction

  // a level stored out of order for each kernel whose output order depends on it; the job must end
  // with STATUS_STREAM and SERR_ORDER from the first unit downstream that checks order. C's j level
  // of inner products passes the dropper's outer input on its way to writer 1, so it runs alone
  typedef struct {
    string name;
    int    index;
    int    seg;
    int    crd;
  } closure_order_case_t;

  class closure_order_test extends top_test;
    bit through_dropper;

    function new(bit through_dropper);
      this.through_dropper = through_dropper;
    endfunction

    virtual task run();
      closure_order_case_t cases[$];
      if (through_dropper) begin
        cases.push_back('{"inner_c_j", 4, A_C_J_SEG, A_C_J_CRD});
      end else begin
        cases.push_back('{"inner_b_i", 4, A_B_I_SEG, A_B_I_CRD});
        cases.push_back('{"inner_b_k", 4, A_B_K_SEG, A_B_K_CRD});
        cases.push_back('{"inner_c_k", 4, A_C_K_SEG, A_C_K_CRD});
        cases.push_back('{"ew_add_b_i", 2, A_B_I_SEG, A_B_I_CRD});
        cases.push_back('{"ew_add_c_j", 2, A_C_K_SEG, A_C_K_CRD});
        cases.push_back('{"ew_mul_b_i", 5, A_B_I_SEG, A_B_I_CRD});
        cases.push_back('{"rowwise_a_i", 6, A_B_I_SEG, A_B_I_CRD});
        cases.push_back('{"rowwise_b_j", 6, A_C_J_SEG, A_C_J_CRD});
      end
      setup(.urgent(4'b1110));
      foreach (cases[k]) begin
        fb_job_data d = case_job(cases[k].index);
        fb_job      j;
        if (!closure_break_order(d, cases[k].seg, cases[k].crd)) $fatal(1, "tb_top: %s has no fiber to reorder", cases[k].name);
        j = new_job($sformatf("order_%s", cases[k].name), k, d);
        j.check_scipy = 0;
        j.build();
        submit(j);
        if (j.exp_status != STATUS_STREAM) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
        collect();
        if (j.record != null && j.record.status == STATUS_STREAM && j.model != null) begin
          $display("tb_top: job %s: err_unit %h err_info %h, model unit %0d", j.name, j.record.err_unit,
                   j.record.err_info, j.model.res.unit);
          closure_expect_serr(j, 0, j.model.res.unit, SERR_ORDER);
        end
      end
      begin
        fb_job j = new_job("after_order", cases.size(), case_job(4));
        j.build();
        submit(j);
        collect();
      end
    endtask
  endclass

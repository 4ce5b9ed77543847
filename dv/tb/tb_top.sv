`timescale 1ns / 1ps

module tb_top;
  import fb_pkg::*;
  import fb_mem_pkg::*;
  import fb_model_pkg::*;
  import fb_tb_pkg::*;

  localparam time CLK_PERIOD = 2ns;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // AXI4 between the block and the memory model
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awlock;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic [3:0]            awqos;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic [3:0]            arqos;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  fb_axil_if axil (.clk(clk));

  assign axil.rst_n = rst_n;

  fb_top u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_awaddr_i  (axil.awaddr),
    .s_axil_awprot_i  (axil.awprot),
    .s_axil_awvalid_i (axil.awvalid),
    .s_axil_awready_o (axil.awready),
    .s_axil_wdata_i   (axil.wdata),
    .s_axil_wstrb_i   (axil.wstrb),
    .s_axil_wvalid_i  (axil.wvalid),
    .s_axil_wready_o  (axil.wready),
    .s_axil_bresp_o   (axil.bresp),
    .s_axil_bvalid_o  (axil.bvalid),
    .s_axil_bready_i  (axil.bready),
    .s_axil_araddr_i  (axil.araddr),
    .s_axil_arprot_i  (axil.arprot),
    .s_axil_arvalid_i (axil.arvalid),
    .s_axil_arready_o (axil.arready),
    .s_axil_rdata_o   (axil.rdata),
    .s_axil_rresp_o   (axil.rresp),
    .s_axil_rvalid_o  (axil.rvalid),
    .s_axil_rready_i  (axil.rready),
    .m_axi_awid_o     (awid),
    .m_axi_awaddr_o   (awaddr),
    .m_axi_awlen_o    (awlen),
    .m_axi_awsize_o   (awsize),
    .m_axi_awburst_o  (awburst),
    .m_axi_awlock_o   (awlock),
    .m_axi_awcache_o  (awcache),
    .m_axi_awprot_o   (awprot),
    .m_axi_awqos_o    (awqos),
    .m_axi_awvalid_o  (awvalid),
    .m_axi_awready_i  (awready),
    .m_axi_wdata_o    (wdata),
    .m_axi_wstrb_o    (wstrb),
    .m_axi_wlast_o    (wlast),
    .m_axi_wvalid_o   (wvalid),
    .m_axi_wready_i   (wready),
    .m_axi_bid_i      (bid),
    .m_axi_bresp_i    (bresp),
    .m_axi_bvalid_i   (bvalid),
    .m_axi_bready_o   (bready),
    .m_axi_arid_o     (arid),
    .m_axi_araddr_o   (araddr),
    .m_axi_arlen_o    (arlen),
    .m_axi_arsize_o   (arsize),
    .m_axi_arburst_o  (arburst),
    .m_axi_arlock_o   (arlock),
    .m_axi_arcache_o  (arcache),
    .m_axi_arprot_o   (arprot),
    .m_axi_arqos_o    (arqos),
    .m_axi_arvalid_o  (arvalid),
    .m_axi_arready_i  (arready),
    .m_axi_rid_i      (rid),
    .m_axi_rdata_i    (rdata),
    .m_axi_rresp_i    (rresp),
    .m_axi_rlast_i    (rlast),
    .m_axi_rvalid_i   (rvalid),
    .m_axi_rready_o   (rready),
    .irq_o            (axil.irq)
  );

  fb_axi_mem u_mem (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .awid_i    (awid),
    .awaddr_i  (awaddr),
    .awlen_i   (awlen),
    .awsize_i  (awsize),
    .awburst_i (awburst),
    .awlock_i  (awlock),
    .awcache_i (awcache),
    .awprot_i  (awprot),
    .awqos_i   (awqos),
    .awvalid_i (awvalid),
    .awready_o (awready),
    .wdata_i   (wdata),
    .wstrb_i   (wstrb),
    .wlast_i   (wlast),
    .wvalid_i  (wvalid),
    .wready_o  (wready),
    .bid_o     (bid),
    .bresp_o   (bresp),
    .bvalid_o  (bvalid),
    .bready_i  (bready),
    .arid_i    (arid),
    .araddr_i  (araddr),
    .arlen_i   (arlen),
    .arsize_i  (arsize),
    .arburst_i (arburst),
    .arlock_i  (arlock),
    .arcache_i (arcache),
    .arprot_i  (arprot),
    .arqos_i   (arqos),
    .arvalid_i (arvalid),
    .arready_o (arready),
    .rid_o     (rid),
    .rdata_o   (rdata),
    .rresp_o   (rresp),
    .rlast_o   (rlast),
    .rvalid_o  (rvalid),
    .rready_i  (rready)
  );

  // cycle count, reset checks and the watchdog

  longint unsigned cycle;
  longint unsigned max_cycles = 400000;
  int unsigned     reset_violations;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "tb_top: watchdog at cycle %0d", cycle);
  end

  // nothing is accepted or offered while the block is in reset
  always @(negedge clk) begin
    if (!rst_n) begin
      if (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.arready !== 1'b0 ||
          axil.bvalid !== 1'b0 || axil.rvalid !== 1'b0 || arvalid !== 1'b0 || awvalid !== 1'b0 ||
          wvalid !== 1'b0 || rready !== 1'b0 || bready !== 1'b0 || axil.irq !== 1'b0) begin
        reset_violations++;
        if (reset_violations <= 5) begin
          $error("tb_top: %0t handshake signal high in reset: axil aw%b w%b ar%b b%b r%b axi ar%b aw%b w%b r%b b%b irq%b",
                 $time, axil.awready, axil.wready, axil.arready, axil.bvalid, axil.rvalid, arvalid, awvalid,
                 wvalid, rready, bready, axil.irq);
        end
      end
    end
  end

  // RREADY and BREADY stay high from the fourth cycle after release
  int unsigned since_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_release <= 0;
    end else begin
      if (since_release < 1000) since_release <= since_release + 1;
      if (since_release >= 3 && (rready !== 1'b1 || bready !== 1'b1)) begin
        reset_violations++;
        if (reset_violations <= 5) $error("tb_top: rready %b bready %b after reset", rready, bready);
      end
    end
  end

  // doorbell and AR timing for the urgent-latency figure
  longint unsigned uq_doorbell_cycle;
  longint unsigned nq_doorbell_cycle;
  logic [47:0]     watch_addr;
  longint unsigned watch_ar_cycle;
  bit              watch_armed;

  always @(posedge clk) begin
    if (rst_n && axil.wvalid && axil.wready) begin
      if (axil.awaddr == REG_UQ_TAIL) uq_doorbell_cycle <= cycle;
      if (axil.awaddr == REG_NQ_TAIL) nq_doorbell_cycle <= cycle;
    end
    // blocking writes, because the urgent test arms the watch with one and Verilator refuses both
    // kinds on one variable
    if (rst_n && arvalid && watch_armed && araddr <= watch_addr && watch_addr < araddr + 32 * (arlen + 1)) begin
      watch_ar_cycle = cycle;
      watch_armed = 1'b0;
    end
  end

  // environment

  fb_axil_driver  drv;
  fb_irq_monitor  irq_mon;
  fb_scoreboard   sb;
  string          test_name;
  string          case_dir;
  logic [31:0]    meta[$];
  int unsigned    nq_log2;
  int unsigned    uq_log2;
  int unsigned    cq_log2;
  int unsigned    nq_tail;
  int unsigned    uq_tail;
  int unsigned    cq_head;
  fb_job          pending[$];
  int unsigned    unknown_records;
  int unsigned    irq_errors;

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // A read of ID offered from the release of rst_ni, which is called at that falling edge. The
  // slave must take it at the fourth rising edge after the release and at none before.
  task automatic first_read_after_reset(string what);
    int n = 0;
    axil.araddr  = REG_ID;
    axil.arprot  = 3'h0;
    axil.arvalid = 1'b1;
    axil.rready  = 1'b1;
    #1;
    while (!axil.arready) begin
      @(negedge clk);
      #1;
      if (++n > 20) $fatal(1, "tb_top: %s: no read handshake after reset", what);
    end
    $display("MEASURE %s_release_to_arready=%0d", what, n);
    if (n != 3) $error("%s: arready first high %0d cycles after release, expected 3", what, n);
    @(negedge clk);
    axil.arvalid = 1'b0;
    while (!axil.rvalid) @(negedge clk);
    if (axil.rdata != ID_VALUE || axil.rresp != AXI_OKAY) begin
      $error("%s: first read after reset: %h resp %0d", what, axil.rdata, axil.rresp);
    end
    @(negedge clk);
    axil.rready = 1'b0;
  endtask

  // reset is asserted after time 0, so the asynchronous reset sees an edge
  task automatic do_reset(int unsigned cycles = 20);
    drv.idle();
    #(CLK_PERIOD / 8);
    rst_n = 1'b0;
    wait_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void load_meta();
    logic [31:0] tmp[int];
    int unsigned n;
    int fd = $fopen({case_dir, "/meta.hex"}, "r");
    if (fd == 0) $fatal(1, "tb_top: no %s/meta.hex (run the generator first)", case_dir);
    $fclose(fd);
    $readmemh({case_dir, "/meta.hex"}, tmp);
    n = tmp[0];
    meta.delete();
    for (int i = 0; i < 16 * (n + 1); i++) meta.push_back(tmp.exists(i) ? tmp[i] : 32'd0);
  endfunction

  function automatic int num_case_jobs();
    return meta[0];
  endfunction

  function automatic fb_job_data case_job(int index);
    fb_job_data d = new();
    void'(d.load(case_dir, index, meta));
    return d;
  endfunction

  // A module task is copied by Verilator into each of its callers, so the steps that nearly every
  // test calls keep their bodies in a class, whose methods are compiled once. The module tasks of
  // the same names only pass their arguments on.
  class top_steps;
    static task setup(int unsigned nq = 4, int unsigned uq = 2, int unsigned cq = 4,
                      logic [31:0] wdog = 20000, logic [3:0] urgent = 4'b1000);
      nq_log2 = nq;
      uq_log2 = uq;
      cq_log2 = cq;
      nq_tail = 0;
      uq_tail = 0;
      cq_head = 0;
      drv.wr(REG_CONTROL, 0);
      drv.wr(REG_URGENT_CLUSTERS, 32'(urgent));
      drv.wr(REG_WDOG_LIMIT, wdog);
      drv.wr(REG_NQ_BASE_LO, NQ_BASE[31:0]);
      drv.wr(REG_NQ_BASE_HI, 32'(NQ_BASE[47:32]));
      drv.wr(REG_NQ_SIZE, nq);
      drv.wr(REG_UQ_BASE_LO, UQ_BASE[31:0]);
      drv.wr(REG_UQ_BASE_HI, 32'(UQ_BASE[47:32]));
      drv.wr(REG_UQ_SIZE, uq);
      drv.wr(REG_CQ_BASE_LO, CQ_BASE[31:0]);
      drv.wr(REG_CQ_BASE_HI, 32'(CQ_BASE[47:32]));
      drv.wr(REG_CQ_SIZE, cq);
      drv.wr(REG_INT_ENABLE, 32'hF);
      drv.wr(REG_INT_STATUS, 32'hF);
      drv.wr(REG_CONTROL, 1);
    endtask

    // ring entry, then the doorbell
    static task submit(fb_job j, bit do_predict = 1);
      logic [47:0] at;
      j.store(store);
      if (do_predict) j.predict(store);
      if (j.cls == CLASS_URGENT) at = UQ_BASE + 32 * uq_tail;
      else at = NQ_BASE + 32 * nq_tail;
      store.wr32(at + 0, j.desc_addr[31:0]);
      store.wr32(at + 4, 32'(j.desc_addr[47:32]));
      store.wr32(at + 8, j.desc.ring_len());
      store.wr32(at + 12, j.tag);
      store.wr32(at + 16, 32'hC0DE_0000 | j.slot);
      for (int k = 5; k < 8; k++) store.wr32(at + 4 * k, 0);
      j.submit_cycle = cycle;
      pending.push_back(j);
      if (j.cls == CLASS_URGENT) begin
        uq_tail = (uq_tail + 1) % (1 << uq_log2);
        drv.wr(REG_UQ_TAIL, uq_tail);
      end else begin
        nq_tail = (nq_tail + 1) % (1 << nq_log2);
        drv.wr(REG_NQ_TAIL, nq_tail);
      end
    endtask

    // completion records in ring order; jobs may finish in any order
    static task collect(int unsigned budget = 150000, bit advance = 1, fb_job stop_at = null,
                        int unsigned poll = 100);
      longint unsigned start = cycle;
      while (pending.size() > 0 && (stop_at == null || !stop_at.done)) begin
        logic [31:0] tail;
        bit saw[INT_BITS];
        foreach (saw[b]) saw[b] = 0;
        drv.rd(REG_CQ_TAIL, tail);
        if (cq_head != tail) begin
          check_irq_pending();
        end
        while (cq_head != tail) begin
          fb_record rec = new();
          int hit = -1;
          rec.load(store, CQ_BASE + 32 * cq_head);
          foreach (pending[i]) if (pending[i].tag == rec.tag) hit = i;
          if (hit < 0) begin
            foreach (pending[i]) if (pending[i].exp_status == STATUS_FETCH && pending[i].exp_any_error) hit = i;
          end
          if (hit < 0) begin
            unknown_records++;
            $error("tb_top: record with unknown tag: %s", rec.str());
          end else begin
            fb_job j = pending[hit];
            pending.delete(hit);
            j.record = rec;
            j.done = 1;
            if (rec.tag == 0 && !(j.exp_status == STATUS_FETCH && j.exp_any_error)) begin
              sb.fail(j, "record tag zero");
            end
            if (j.exp_status == STATUS_FETCH && j.exp_any_error && rec.tag != 0) begin
              sb.fail(j, $sformatf("record of a failed entry read has tag %h, expected 0", rec.tag));
            end
            j.done_cycle = cycle;
            $display("tb_top: %0d job %s done after %0d cycles: %s", cycle, j.name,
                     cycle - j.submit_cycle, rec.str());
            if (j.exp_status == STATUS_FETCH && j.exp_any_error) begin
              if (rec.status != STATUS_FETCH) sb.fail(j, $sformatf("status %s, expected STATUS_FETCH",
                                                                   rec.status.name()));
            end else begin
              sb.check_record(j);
            end
            sb.check_outputs(j, store);
            sb.check_scipy(j);
          end
          cq_head = (cq_head + 1) % (1 << cq_log2);
          if (advance) drv.wr(REG_CQ_HEAD, cq_head);
        end
        if (cycle - start > budget) begin
          foreach (pending[i]) $error("tb_top: job %s not completed after %0d cycles", pending[i].name, budget);
          pending.delete();
          break;
        end
        if (stop_at == null || !stop_at.done) wait_cycles(poll);
      end
    endtask

    // a published record sets INT_STATUS, and irq_o follows INT_STATUS & INT_ENABLE
    static task check_irq_pending();
      logic [31:0] st;
      logic [31:0] again;
      drv.rd(REG_INT_STATUS, st);
      if (st[INT_NORMAL_DONE] == 0 && st[INT_URGENT_DONE] == 0) begin
        $error("tb_top: a record was published but INT_STATUS is %h", st);
        irq_errors++;
      end
      if (st != 0 && axil.irq !== 1'b1) begin
        $error("tb_top: INT_STATUS %h with INT_ENABLE 0xF but irq_o %b", st, axil.irq);
        irq_errors++;
      end
      drv.wr(REG_INT_STATUS, st);
      drv.rd(REG_INT_STATUS, again);
      if ((again & st) == st && st != 0) begin
        $error("tb_top: INT_STATUS %h not cleared by a write of ones", again);
        irq_errors++;
      end
      if (again == 0 && axil.irq !== 1'b0) begin
        $error("tb_top: irq_o %b with INT_STATUS clear", axil.irq);
        irq_errors++;
      end
    endtask
  endclass

  task automatic setup(int unsigned nq = 4, int unsigned uq = 2, int unsigned cq = 4,
                       logic [31:0] wdog = 20000, logic [3:0] urgent = 4'b1000);
    top_steps::setup(nq, uq, cq, wdog, urgent);
  endtask

  task automatic submit(fb_job j, bit do_predict = 1);
    top_steps::submit(j, do_predict);
  endtask

  task automatic collect(int unsigned budget = 150000, bit advance = 1, fb_job stop_at = null,
                         int unsigned poll = 100);
    top_steps::collect(budget, advance, stop_at, poll);
  endtask

  task automatic check_irq_pending();
    top_steps::check_irq_pending();
  endtask

  function automatic fb_job new_job(string name, int slot, fb_job_data d);
    fb_job j = new(name, slot, d);
    return j;
  endfunction

  function automatic logic [47:0] next_entry_addr(fb_class_e cls);
    return (cls == CLASS_URGENT) ? UQ_BASE + 32 * uq_tail : NQ_BASE + 32 * nq_tail;
  endfunction

  task automatic finish();
    logic [31:0] v;
    wait_cycles(10);
    if (u_mem.protocol_errors != 0) $error("tb_top: %0d AXI protocol errors", u_mem.protocol_errors);
    $display("MEASURE %s_rd_outstanding_max=%0d", test_name, u_mem.rd_outstanding_max);
    $display("tb_top: %s: %0d jobs checked, %0d elements against SciPy, worst error/bound %0.3f, %0d irq rises",
             test_name, sb.checked_jobs, sb.checked_elems, sb.worst_ratio, irq_mon.rises);
    if (sb.errors != 0 || unknown_records != 0 || reset_violations != 0 || irq_errors != 0) begin
      $fatal(1, "FAIL tb_top %s: %0d scoreboard errors", test_name, sb.errors);
    end
    $display("PASS tb_top %s", test_name);
    $finish;
  endtask

  // tests

  // A test is a class that extends top_test and overrides run, which starts after reset and
  // setup(). It is added to the registry under its +test= name in register_tests(), and a test
  // that needs no generated case, no setup() or no block at all clears the flag in its new(). A test
  // that reads the counters of the monitors bound inside the block sets uses_monitors, and a test
  // that names signals inside the block is left out of the gate-level build, whose netlist has
  // neither.
  virtual class top_test;
    bit uses_case = 1;
    bit uses_setup = 1;
    bit uses_block = 1;
    bit uses_monitors = 0;

    pure virtual task run();
  endclass

  top_test tests[string];

  // the model runs before the first clock edge and needs no block
  class model_test extends top_test;
    function new();
      uses_block = 0;
    endfunction

    virtual task run();
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_job j = new_job($sformatf("model%0d", i), i, case_job(i));
        fb_sparse_mem m = new();
        j.build();
        j.store(m);
        j.predict(m);
        if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model status %s: %s", j.exp_status.name(),
                                                            j.model.res.why));
        sb.check_scipy(j);
        $display("tb_top: model job %0d: %0d x %0d x %0d, %0d outputs, %0d tokens", i, j.data.rows,
                 j.data.inner, j.data.cols, j.data.ref_count, j.model.tokens);
      end
      if (sb.errors != 0) $fatal(1, "FAIL tb_top model: %0d errors", sb.errors);
      $display("tb_top: model: %0d elements against SciPy, worst error/bound %0.3f", sb.checked_elems,
               sb.worst_ratio);
      $display("PASS tb_top model");
    endtask
  endclass

  class regs_test extends top_test;
    function new();
      uses_case  = 0;
      uses_setup = 0;
    endfunction

    virtual task run();
      logic [31:0] v;
      logic [1:0] resp;
      drv.rd(REG_ID, v);
      if (v != ID_VALUE) $error("ID %h", v);
      drv.rd(REG_CAPABILITY, v);
      if (v[3:0] != NUM_CLUSTERS || v[7:4] != NUM_TILES || v[15:8] != NUM_TAGS || v[31:16] != 0) begin
        $error("CAPABILITY %h", v);
      end
      drv.rd(REG_URGENT_CLUSTERS, v);
      if (v != 32'(URGENT_CLUSTERS_RESET)) $error("URGENT_CLUSTERS reset %h", v);
      drv.rd(REG_WDOG_LIMIT, v);
      if (v != WDOG_LIMIT_RESET) $error("WDOG_LIMIT reset %0d", v);
      drv.rd(REG_STATUS, v);
      if (v != 0) $error("STATUS after reset %h", v);
      drv.rd(REG_INT_STATUS, v);
      if (v != 0) $error("INT_STATUS after reset %h", v);
      drv.read(16'h0FF0, v, resp);
      if (resp != AXI_SLVERR) $error("unmapped read resp %0d", resp);
      drv.write(16'h0FF0, 32'h1234, resp);
      if (resp != AXI_SLVERR) $error("unmapped write resp %0d", resp);
      drv.wr(REG_NQ_BASE_LO, 32'h1234_5660);
      drv.rd(REG_NQ_BASE_LO, v);
      if (v != 32'h1234_5660) $error("NQ_BASE_LO %h", v);
      drv.rd(REG_CYCLES, v);
      begin
        logic [31:0] w;
        wait_cycles(50);
        drv.rd(REG_CYCLES, w);
        if (w - v < 50) $error("CYCLES does not count: %0d then %0d", v, w);
      end
      if (axil.irq !== 1'b0) $error("irq_o high with nothing pending");
    endtask
  endclass

  `include "tb_top_regs.svh"

  task automatic run_case(int first_slot = 0, bit exact = 0, bit shuffle = 0);
    for (int i = 0; i < num_case_jobs(); i++) begin
      fb_job j = new_job($sformatf("%s%0d", test_name, i), first_slot + i, case_job(i));
      j.place.exact = exact;
      j.place.shuffle = shuffle;
      j.build();
      submit(j);
    end
    collect();
  endtask

  // every job of the generated case, placed as the test name asks
  class case_test extends top_test;
    bit exact;
    bit shuffle;

    function new(bit exact = 0, bit shuffle = 0);
      this.exact   = exact;
      this.shuffle = shuffle;
    endfunction

    virtual task run();
      run_case(0, exact, shuffle);
    endtask
  endclass

  class multi_test extends top_test;
    virtual task run();
      int max_busy = 0;
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_job j = new_job($sformatf("multi%0d", i), i, case_job(i));
        j.place.shuffle = (i % 2 == 1);
        j.build();
        submit(j);
      end
      for (int k = 0; k < 200 && pending.size() > 0; k++) begin
        int busy = 0;
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          logic [31:0] v;
          drv.rd(REG_CLUSTER_STATUS + 16'(4 * c), v);
          busy += v[0];
        end
        if (busy > max_busy) max_busy = busy;
        wait_cycles(50);
      end
      $display("MEASURE multi_max_busy_clusters=%0d", max_busy);
      if (max_busy < 2) $error("no two normal jobs ran at once (max busy clusters %0d)", max_busy);
      collect();
    endtask
  endclass

  // error fields of a rejected job are diagnostic only, so they are shown and not checked
  function automatic void show_desc_fields(fb_job j, string kind);
    int unit;
    string why;
    void'(j.model_cfg.check(unit, why));
    $display("tb_top: desc_%s: err_unit %h err_info %h (model: code %0d unit %0d, %s)", kind,
             j.record.err_unit, j.record.err_info, j.model_cfg.code, unit, why);
  endfunction

  // two-cluster jobs whose values cross the ring and come back, beside one-cluster jobs; the
  // urgent class owns clusters 2 and 3, so its two-cluster jobs run beside the normal ones
  class ring_test extends top_test;
    function new();
      uses_monitors = 1;
    endfunction

    virtual task run();
      int max_busy = 0;
      drv.wr(REG_URGENT_CLUSTERS, 32'hC);
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_job j = new_job($sformatf("ring%0d", i), i, case_job(i));
        j.ring_detour = (i % 2 == 0) && j.data.kernel == KERNEL_INNER;
        if (i % 4 == 0) j.cls = CLASS_URGENT;
        j.build();
        submit(j);
      end
      for (int k = 0; k < 200 && pending.size() > 0; k++) begin
        int busy = 0;
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          logic [31:0] v;
          drv.rd(REG_CLUSTER_STATUS + 16'(4 * c), v);
          busy += v[0];
        end
        if (busy > max_busy) max_busy = busy;
        wait_cycles(50);
      end
      collect();

      // lane 0 leaves logical cluster 0 toward a stop that does not receive it
      begin
        fb_job j = new_job("ring_break", num_case_jobs(), case_job(0));
        j.ring_detour = 1;
        j.ring_break = 1;
        j.build();
        submit(j);
        if (j.exp_status != STATUS_DESCRIPTOR) $error("the model accepts a broken lane");
        collect();
      end
      $display("MEASURE ring_busy_clusters=%0d", max_busy);
      $display("tb_top: ring: %0d tokens left the ring", fb_tb_pkg::ring_tokens);
      if (max_busy < 3) $error("no two-cluster job ran beside another job (max busy clusters %0d)", max_busy);
      if (fb_tb_pkg::ring_tokens == 0) $error("no token crossed the ring");
    endtask
  endclass

  class desc_err_test extends top_test;
    virtual task run();
      int slot = 0;
      string kinds[] = '{"magic", "length", "clusters0", "clusters4", "address", "unrouted",
                         "logical", "entries", "ring", "gather_region", "gather_route", "lookup_out0",
                         "out_size0", "val_in_input", "small_out", "merge_columns0",
                         "merge_columns_big", "merge_spill_input", "merge_spill_size0",
                         "scanner_spill"};
      foreach (kinds[k]) begin
        fb_job j = new_job($sformatf("desc_%s", kinds[k]), slot++, case_job(0));
        j.build();
        case (kinds[k])
          "magic": j.desc.magic = 16'hFB5B;
          "length": j.desc.len_override = j.desc.bytes() + 8;
          "clusters0": j.desc.clusters = 0;
          "clusters4": j.desc.clusters = 4;
          "address": j.desc.add(0, 30, 0, 1);
          "unrouted": j.route(DST_REPEAT + 1, XBAR_NONE);
          "logical": j.desc.add(1, UNIT_REPEAT, 0, 1);
          "entries": j.desc.entries_override = j.desc.entries() + 1;
          // a lane that leaves a one-cluster job, as the last entry; only the ring check sees it
          "ring": j.desc.add(0, UNIT_RING, 0, 32'(LANE_PASS));
          "gather_region": begin
            j.desc.add(0, UNIT_CLUSTER, 0, 32'h7);
            j.desc.add(0, UNIT_TILE + 3, 2 * (NUM_REGIONS - 1), 32'd1020);
            j.desc.add(0, UNIT_TILE + 3, 2 * (NUM_REGIONS - 1) + 1, (32'(REGION_GATHER) << 16) | 32'd4);
          end
          "gather_route": j.route(DST_GATHER, SRC_SCANNER + 0);
          "lookup_out0": j.desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL, 32'h1 | (SCAN_LOOKUP << 1) |
                                    (ROOT_ONCE << 4) | (1 << 6) | (1 << 7));
          "out_size0": j.desc.add(0, UNIT_TILE + j.place.tile[A_X_I_SEG], 2 * j.place.region[A_X_I_SEG] + 1,
                                  32'(REGION_OUTPUT) << 16);
          "val_in_input": j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_VAL, 32'(j.loc(A_B_VAL)));
          "small_out": j.desc.add(0, UNIT_TILE + j.place.tile[A_X_J_CRD], 2 * j.place.region[A_X_J_CRD] + 1,
                                  (32'(REGION_OUTPUT) << 16) | 32'(MIN_OUT_LINES - 1));
          "merge_columns0", "merge_columns_big", "merge_spill_input", "merge_spill_size0",
              "scanner_spill":
          fb_rowwise::bad_merge(j, kinds[k]);
          default: ;
        endcase
        submit(j);
        if (j.exp_status != STATUS_DESCRIPTOR) sb.fail(j, $sformatf("model predicts %s", j.exp_status.name()));
        j.exp_status = STATUS_DESCRIPTOR;
        j.check_outputs = 0;
        collect();
        if (j.record != null) show_desc_fields(j, kinds[k]);
      end

      // output regions under 8 lines that hold their arrays' capacity, and the 8-line minimum
      begin
        fb_job j = new_job("desc_small_ok", slot++, case_job(0));
        j.place.out_lines = 2;
        j.build();
        for (int a = A_X_I_SEG; a < NUM_IP_ARRAYS; a++) begin
          $display("tb_top: desc_small_ok: %s region of %0d lines, capacity %0d bytes", array_name(a),
                   j.place.size[a], j.place.need_bytes[a]);
        end
        submit(j);
        collect();
      end
      begin
        fb_job j = new_job("desc_good", slot++, case_job(0));
        j.build();
        submit(j);
        collect();
      end
    endtask
  endclass

  class axi_err_test extends top_test;
    virtual task run();
      int slot = 0;
      string kinds[5] = '{"entry", "descriptor", "fill", "writeback", "summary"};
      foreach (kinds[k]) begin
        fb_job j = new_job($sformatf("axi_%s", kinds[k]), slot++, case_job(0));
        logic [47:0] lo;
        j.build();
        case (kinds[k])
          "entry": begin
            lo = next_entry_addr(CLASS_NORMAL);
            u_mem.add_err_range(lo, lo + 31, AXI_SLVERR, 1, 0);
          end
          "descriptor": u_mem.add_err_range(j.desc_addr + 32, j.desc_addr + 63, AXI_DECERR, 1, 0);
          "fill": u_mem.add_err_range(j.addr[A_C_K_CRD], j.addr[A_C_K_CRD] + 31, AXI_SLVERR, 1, 0);
          "writeback": u_mem.add_err_range(j.addr[A_X_J_CRD], j.addr[A_X_J_CRD] + 31, AXI_SLVERR, 0, 1);
          "summary": u_mem.add_err_range(j.summary_addr, j.summary_addr + 31, AXI_DECERR, 0, 1);
          default: ;
        endcase
        submit(j);
        j.check_outputs = 0;
        case (kinds[k])
          "entry": begin
            j.exp_status = STATUS_FETCH;
            j.exp_any_error = 1;
          end
          "descriptor": j.exp_status = STATUS_FETCH;
          "fill": j.exp_status = STATUS_READ;
          "writeback": j.exp_status = STATUS_WRITE;
          "summary": j.exp_status = STATUS_WRITE;
          default: ;
        endcase
        collect();
        u_mem.clear_ranges();
        if (j.record != null && kinds[k] inside {"fill", "writeback"} && j.record.status != STATUS_OK) begin
          logic [47:0] a = (kinds[k] == "fill") ? j.addr[A_C_K_CRD] : j.addr[A_X_J_CRD];
          if (j.record.err_addr < (a & ~48'hFF) || j.record.err_addr > a + 255) begin
            sb.fail(j, $sformatf("error address %h, expected near %h", j.record.err_addr, a));
          end
        end
      end
      begin
        fb_job j = new_job("axi_good", slot++, case_job(0));
        j.build();
        submit(j);
        collect();
      end
    endtask
  endclass

  class reset_test extends top_test;
    virtual task run();
      logic [31:0] v;
      logic [1:0] resp;
      fb_job j = new_job("reset_victim", 0, case_job(0));
      j.build();
      submit(j);
      pending.delete();
      wait_cycles(1500 + $urandom_range(500));

      // asynchronous assertion away from the clock edge
      #(CLK_PERIOD / 4);
      drv.idle();
      rst_n = 1'b0;
      wait_cycles(15);
      @(negedge clk);
      rst_n = 1'b1;

      // a read and a write offered from the release, first taken at the fourth edge after it
      axil.araddr = REG_ID;
      axil.arvalid = 1;
      axil.rready = 1;
      axil.awaddr = REG_INT_ENABLE;
      axil.awvalid = 1;
      axil.wdata = 32'h5;
      axil.wstrb = 4'hF;
      axil.wvalid = 1;
      axil.bready = 1;
      fork
        begin
          int n = 0;
          bit aw_done = 0;
          bit w_done = 0;
          while (!(aw_done && w_done)) begin
            #1;
            if (axil.awvalid && axil.awready) begin
              $display("MEASURE reset_release_to_awready=%0d", n);
              if (n != 3) $error("first awready %0d cycles after release, expected 3", n);
              aw_done = 1;
            end
            if (axil.wvalid && axil.wready) begin
              if (n != 3) $error("first wready %0d cycles after release, expected 3", n);
              w_done = 1;
            end
            @(negedge clk);
            if (aw_done) axil.awvalid = 0;
            if (w_done) axil.wvalid = 0;
            if (++n > 100) $fatal(1, "tb_top: no write handshake after reset");
          end
          while (1) begin
            #1;
            if (axil.bvalid) begin
              if (axil.bresp != AXI_OKAY) $error("first write after reset: resp %0d", axil.bresp);
              @(negedge clk);
              axil.bready = 0;
              break;
            end
            @(negedge clk);
            if (++n > 200) $fatal(1, "tb_top: no write response after reset");
          end
        end
        begin
          int n = 0;
          while (1) begin
            #1;
            if (axil.arready) begin
              $display("MEASURE reset_release_to_arready=%0d", n);
              if (n != 3) $error("first arready %0d cycles after release, expected in the cycle after the third edge", n);
              @(negedge clk);
              axil.arvalid = 0;
              break;
            end
            @(negedge clk);
            n++;
          end
          while (1) begin
            #1;
            if (axil.rvalid) begin
              if (axil.rdata != ID_VALUE || axil.rresp != AXI_OKAY) begin
                $error("first read after reset: %h resp %0d", axil.rdata, axil.rresp);
              end
              @(negedge clk);
              axil.rready = 0;
              break;
            end
            @(negedge clk);
          end
        end
      join
      drv.rd(REG_INT_ENABLE, v);
      if (v != 32'h5) $error("INT_ENABLE %h after the first write after reset, expected 5", v);
      drv.rd(REG_WDOG_LIMIT, v);
      if (v != WDOG_LIMIT_RESET) $error("WDOG_LIMIT after reset %0d", v);
      drv.rd(REG_NQ_HEAD, v);
      if (v != 0) $error("NQ_HEAD after reset %0d", v);

      // the block runs a job from scratch
      setup();
      begin
        fb_job k = new_job("after_reset", 1, case_job(0));
        k.build();
        submit(k);
        collect();
      end
    endtask
  endclass

  // Writer 0's coordinates come from value unit 1, whose second operand is its own output, so it
  // never emits. The stream that fed writer 0 ends at value unit 1 and stalls there. Writer 0 keeps
  // its own arrays and streams, so the descriptor keeps the write streams' placement rules.
  function automatic fb_job hang_job(string name, int slot, fb_job_data d);
    fb_job j = new_job(name, slot, d);
    int    feed = -1;
    j.build();
    foreach (j.desc.addr[i]) begin
      if (j.desc.lc[i] == 0 && j.desc.addr[i] == cfg_addr(UNIT_XBAR, DST_WRITER + 0)) feed = int'(j.desc.data[i]);
    end
    if (feed < 0) $fatal(1, "tb_top: %s has no route to writer 0", name);
    j.desc.add(0, UNIT_VALUE + 1, 0, 32'h1 | (OP_ADD << 1) | (VT_FP32 << 3) | (VT_FP32 << 5));
    j.route(DST_VALUE + 2, feed);
    j.route(DST_VALUE + 3, SRC_VALUE + 1);
    j.route(DST_WRITER + 0, SRC_VALUE + 1);
    return j;
  endfunction

  class wdog_test extends top_test;
    virtual task run();
      fb_job a;
      fb_job b;
      setup(.wdog(3000), .urgent(4'b1110));
      a = hang_job("hang", 0, case_job(0));
      b = new_job("after_abort", 1, case_job(0));
      b.build();
      submit(a);
      if (a.exp_status != STATUS_TIMEOUT) $error("model does not predict a hang: %s", a.exp_status.name());
      submit(b);
      collect();
    endtask
  endclass

  class cq_full_test extends top_test;
    virtual task run();
      logic [31:0] v;
      setup(.cq(1), .wdog(2000));
      for (int i = 0; i < 3; i++) begin
        fb_job j = new_job($sformatf("held%0d", i), i, case_job(i % num_case_jobs()));
        j.build();
        submit(j);
      end
      wait_cycles(30000);
      drv.rd(REG_CQ_TAIL, v);
      if (v != 1) $error("CQ_TAIL %0d with a ring of two entries and none consumed", v);
      collect();
    endtask
  endclass

  class fork_stall_test extends top_test;
    function new();
      uses_monitors = 1;
    endfunction

    virtual task run();
      fb_job a;
      fb_job b;
      setup(.wdog(40000));

      // write-back held for 16000 cycles: writer 1 fills its 8-line regions and the class's 16
      // staging buffers, then stalls one fork branch
      a = new_job("out_stall", 0, case_job(0));
      a.place.out_lines = MIN_OUT_LINES;
      a.build();
      if (a.cap[A_X_J_CRD] * 4 <= 3 * MIN_OUT_LINES * 32) begin
        $error("fork_stall: the j level (%0d elements) cannot fill its region", a.cap[A_X_J_CRD]);
      end
      fork_wait_max = 0;
      fork_wait_drained = 0;
      submit(a);
      wait_cycles(200);
      u_mem.stall_writes(16000);
      collect();
      $display("MEASURE fork_stall_job_cycles=%0d", a.done_cycle - a.submit_cycle);
      $display("MEASURE fork_stall_wait_cycles=%0d", fork_wait_max);
      $display("MEASURE fork_stall_other_branch_tokens=%0d", fork_wait_drained);
      if (fork_wait_max < 4000) $error("fork_stall: longest fork wait %0d cycles, expected thousands", fork_wait_max);
      if (fork_wait_drained == 0) $error("fork_stall: no other branch moved a token while a branch stalled");
      b = new_job("in_stall", 1, case_job(num_case_jobs() - 1));
      b.build();
      u_mem.add_slow_range(b.addr[A_C_VAL], b.addr[A_C_VAL] + 31, 6000);
      submit(b);
      collect();
      u_mem.clear_ranges();
    endtask
  endclass

  class fill_in_flight_test extends top_test;
    virtual task run();
      fb_job a;
      fb_job b;
      int t;
      int r;
      logic [47:0] junk = JOB_AREA + JOB_SLOT * 15;
      setup(.urgent(4'b1110));
      b = new_job("after_fill", 1, case_job(0));
      b.place.region_start[3] = 3;
      b.build();
      a = new_job("slow_fill", 0, case_job(0));
      a.build();
      t = 3;
      r = a.place.used_regions[t];
      if (r != b.place.region[A_C_K_SEG] || b.place.tile[A_C_K_SEG] != t) begin
        $error("fill_in_flight: regions do not line up (%0d vs %0d)", r, b.place.region[A_C_K_SEG]);
      end
      a.desc.add(0, UNIT_TILE + t, 2 * r, 32'(a.place.used_lines[t]));
      a.desc.add(0, UNIT_TILE + t, 2 * r + 1, (32'(REGION_INPUT) << 16) | 32'd64);
      a.add_fill(15, junk, 2048, fb_array_loc_t'({3'(r), 2'(t)}));
      store.fill(junk, 2048, 8'h5C);
      u_mem.add_slow_range(junk, junk + 2047, 5000);
      submit(a);
      submit(b);
      collect();
      u_mem.clear_ranges();
    endtask
  endclass

  class urgent_test extends top_test;
    virtual task run();
      fb_job u;
      int n = num_case_jobs();
      for (int i = 0; i < n - 1; i++) begin
        fb_job j = new_job($sformatf("load%0d", i), i, case_job(i));
        j.build();
        submit(j);
      end
      u = new_job("urgent", n - 1, case_job(n - 1));
      u.cls = CLASS_URGENT;
      u.build();
      for (int k = 0; k < 2000 && u_mem.rd_outstanding < 40; k++) wait_cycles(5);
      $display("MEASURE urgent_background_rd_outstanding=%0d", u_mem.rd_outstanding);
      watch_addr = next_entry_addr(CLASS_URGENT);
      watch_armed = 1;
      submit(u);
      for (int k = 0; k < 4000 && watch_armed; k++) wait_cycles(1);
      if (watch_armed) begin
        $display("MEASURE urgent_doorbell_to_ar=none");
        $error("no AXI read of the urgent ring entry within 4000 cycles of the doorbell");
      end else begin
        $display("MEASURE urgent_doorbell_to_ar=%0d", watch_ar_cycle - uq_doorbell_cycle);
        if (watch_ar_cycle - uq_doorbell_cycle > 40) begin
          $error("urgent doorbell to first AR took %0d cycles, target 40", watch_ar_cycle - uq_doorbell_cycle);
        end
      end
      collect();
    endtask
  endclass

`ifndef FB_GATE_LEVEL
  `include "tb_isolation.svh"
`endif
  `include "tb_gather.svh"
  `include "tb_spmm_measure.svh"

  fb_cov u_cov ();
  fb_ring_cov u_ring_cov ();

  `include "fb_rand_test.svh"

  `include "tb_mttkrp.svh"
  `include "tb_cover.svh"
  `include "tb_cover2.svh"
`ifndef FB_GATE_LEVEL
  `include "tb_write_bw.svh"
`endif
  `include "tb_closure.svh"
  `include "tb_closure_faults.svh"
  `include "tb_closure_load.svh"
  `include "tb_abort_sweep.svh"
`ifndef FB_GATE_LEVEL
  `include "tb_wdog_desc.svh"
`endif
  `include "tb_drain_tile.svh"
  `include "tb_stopfree.svh"
  `include "tb_cfg_wr.svh"
  `include "tb_bv.svh"
  `include "tb_port_rules.svh"

  function automatic void register_tests();
    case_test                  exact_case = new(1, 0);
    case_test                  shuffled_case = new(0, 1);
    model_test                 model = new();
    regs_test                  regs = new();
    multi_test                 multi = new();
    ring_test                  ring = new();
    desc_err_test              desc_err = new();
    axi_err_test               axi_err = new();
    reset_test                 reset = new();
    wdog_test                  wdog = new();
    cq_full_test               cq_full = new();
    fork_stall_test            fork_stall = new();
    fill_in_flight_test        fill_in_flight = new();
    urgent_test                urgent = new();
`ifndef FB_GATE_LEVEL
    isolation_test             isolation = new();
`endif
    reg_map_test               reg_map = new();
    reg_timing_test            reg_timing = new();
    reg_size_field_test        reg_size_field = new();
    reg_read_latency_test      reg_read_latency = new();
    reg_irq_test               reg_irq = new();
    reg_reset_test             reg_reset = new();
    rand_test                  random_jobs = new();
    mttkrp_test                mttkrp = new();
    mttkrp_model_test          mttkrp_model = new();
    ring_abort_test            ring_abort = new();
    ring_fork_stall_test       ring_fork_stall = new();
    gather_test                gather = new();
    gather_measure_test        gather_measure = new();
    spmm_measure_test          spmm_measure = new();
`ifndef FB_GATE_LEVEL
    write_bw_test              write_bw = new();
    gather_stall_test          gather_stall = new();
`endif
    gather_abort_test          gather_abort = new();
    gather_err_test            gather_err = new();
    gather_desc_test           gather_desc = new();
    gather_union_test          gather_union = new();
    gather_urgent_test         gather_urgent = new();
    union_empty_level_test     union_empty_level = new();
    abort_kinds_test           abort_kinds = new();
    fork_three_test            fork_three = new();
    reads_64_test              reads_64 = new();
    serr_reserved_test         serr_reserved = new();
    closure_deep_test          closure_deep = new();
    closure_scanner_s3_test    closure_scanner_s3 = new();
    closure_union_empty_test   closure_union_empty = new();
    closure_gather_empty_test  closure_gather_empty = new();
    closure_fp32_test          closure_fp32 = new();
    closure_faults_test        closure_faults = new();
    closure_doorbells_test     closure_doorbells = new();
    closure_resets_test        closure_resets = new();
    closure_cfg_pairs_test     closure_cfg_pairs = new();
    closure_cfg_interrupt_test closure_cfg_interrupt = new();
    closure_wdog_load_test     closure_wdog_load = new();
    closure_order_test         closure_order = new(0);
    closure_order_test         closure_order_dropper = new(1);
    abort_sweep_test           abort_sweep = new();
    abort_wdog_fill_test       abort_wdog_fill = new();
    write_train_test           write_train = new();
`ifndef FB_GATE_LEVEL
    wdog_desc_test             wdog_desc = new();
`endif
    drain_tile_test            drain_tile = new();
    cover_faults_test          cover_faults = new();
    cover_gather_decerr_test   cover_gather_decerr = new();
    cover_smallest_normal_test cover_smallest_normal = new();
    cover_deep_lead_test       cover_deep_lead = new();
    cover_urgent_cap_test      cover_urgent_cap = new();
    cover_tile_crowd_test      cover_tile_crowd = new();
    cover_tile_nine_test       cover_tile_nine = new();
    stopfree_scalar_test       stopfree_scalar = new();
    stopfree_two_test          stopfree_two = new();
    cfg_wr_test                cfg_wr_region = new("region", 16);
    cfg_wr_test                cfg_wr_two_streams = new("two_streams", 17);
    cfg_wr_test                cfg_wr_shared_region = new("shared_region", 18);
    cfg_wr_test                cfg_wr_no_drain = new("no_drain", 19);
    cfg_wr_test                cfg_wr_disabled_writer = new("disabled_writer", 16, 0);
    cfg_wr_test                cfg_wr_writer_mode = new("writer_mode", 16, 5);
    cover_urgent_rowwise_test  cover_urgent_rowwise = new();
    cover_doorbell_head_test   cover_doorbell_head = new();
    bv_kernel_test             bv_kernel = new();
    bv_errors_test             bv_errors = new();
    bv_corner_test             bv_corner = new();
    write_queues_test          write_queues = new();
    status_busy_test           status_busy = new();
    ring_size_test             ring_size = new();
    fetch_err_addr_test        fetch_err_addr = new();
    string                     plain_cases[] = '{"smoke", "random", "zero", "empty_fibers", "max_coord",
                                                 "elementwise", "rowwise", "subnormal"};

    foreach (plain_cases[i]) begin
      case_test t = new();
      tests[plain_cases[i]] = t;
    end
    tests["region_edge"] = exact_case;
    tests["shuffle"] = shuffled_case;
    tests["model"] = model;
    tests["regs"] = regs;
    tests["multi"] = multi;
    tests["ring"] = ring;
    tests["desc_err"] = desc_err;
    tests["axi_err"] = axi_err;
    tests["reset"] = reset;
    tests["wdog"] = wdog;
    tests["cq_full"] = cq_full;
    tests["fork_stall"] = fork_stall;
    tests["fill_in_flight"] = fill_in_flight;
    tests["urgent"] = urgent;
`ifndef FB_GATE_LEVEL
    tests["isolation"] = isolation;
`endif
    tests["reg_map"] = reg_map;
    tests["reg_timing"] = reg_timing;
    tests["reg_size_field"] = reg_size_field;
    tests["reg_read_latency"] = reg_read_latency;
    tests["reg_irq"] = reg_irq;
    tests["reg_reset"] = reg_reset;
    tests["rand"] = random_jobs;
    tests["mttkrp"] = mttkrp;
    tests["mttkrp_model"] = mttkrp_model;
    tests["ring_abort"] = ring_abort;
    tests["ring_fork_stall"] = ring_fork_stall;
    tests["gather"] = gather;
    tests["gather_measure"] = gather_measure;
    tests["spmm_measure"] = spmm_measure;
`ifndef FB_GATE_LEVEL
    tests["write_bw"] = write_bw;
    tests["gather_stall"] = gather_stall;
`endif
    tests["gather_abort"] = gather_abort;
    tests["gather_err"] = gather_err;
    tests["gather_desc"] = gather_desc;
    tests["gather_union"] = gather_union;
    tests["gather_urgent"] = gather_urgent;
    tests["union_empty_level"] = union_empty_level;
    tests["abort_kinds"] = abort_kinds;
    tests["fork_three"] = fork_three;
    tests["reads_64"] = reads_64;
    tests["serr_reserved"] = serr_reserved;
    tests["closure_deep"] = closure_deep;
    tests["closure_scanner_s3"] = closure_scanner_s3;
    tests["closure_union_empty"] = closure_union_empty;
    tests["closure_gather_empty"] = closure_gather_empty;
    tests["closure_fp32"] = closure_fp32;
    tests["closure_faults"] = closure_faults;
    tests["closure_doorbells"] = closure_doorbells;
    tests["closure_resets"] = closure_resets;
    tests["closure_cfg_pairs"] = closure_cfg_pairs;
    tests["closure_cfg_interrupt"] = closure_cfg_interrupt;
    tests["closure_wdog_load"] = closure_wdog_load;
    tests["closure_order"] = closure_order;
    tests["closure_order_dropper"] = closure_order_dropper;
    tests["abort_sweep"] = abort_sweep;
    tests["abort_wdog_fill"] = abort_wdog_fill;
    tests["write_train"] = write_train;
`ifndef FB_GATE_LEVEL
    tests["wdog_desc"] = wdog_desc;
`endif
    tests["drain_tile"] = drain_tile;
    tests["cover_faults"] = cover_faults;
    tests["cover_gather_decerr"] = cover_gather_decerr;
    tests["cover_smallest_normal"] = cover_smallest_normal;
    tests["cover_deep_lead"] = cover_deep_lead;
    tests["cover_urgent_cap"] = cover_urgent_cap;
    tests["cover_tile_crowd"] = cover_tile_crowd;
    tests["cover_tile_nine"] = cover_tile_nine;
    tests["stopfree_scalar"] = stopfree_scalar;
    tests["stopfree_two"] = stopfree_two;
    tests["cfg_wr_region"] = cfg_wr_region;
    tests["cfg_wr_two_streams"] = cfg_wr_two_streams;
    tests["cfg_wr_shared_region"] = cfg_wr_shared_region;
    tests["cfg_wr_no_drain"] = cfg_wr_no_drain;
    tests["cfg_wr_disabled_writer"] = cfg_wr_disabled_writer;
    tests["cfg_wr_writer_mode"] = cfg_wr_writer_mode;
    tests["cover_urgent_rowwise"] = cover_urgent_rowwise;
    tests["cover_doorbell_head"] = cover_doorbell_head;
    tests["bv_kernel"] = bv_kernel;
    tests["bv_errors"] = bv_errors;
    tests["bv_corner"] = bv_corner;
    tests["write_queues"] = write_queues;
    tests["status_busy"] = status_busy;
    tests["ring_size"] = ring_size;
    tests["fetch_err_addr"] = fetch_err_addr;
  endfunction

  initial begin
    automatic int unsigned seed = 1;
    top_test test;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "build/verif/case";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    register_tests();
    if (!tests.exists(test_name)) $fatal(1, "tb_top: unknown test %s", test_name);
    test = tests[test_name];
`ifdef FB_GATE_LEVEL
    if (test.uses_monitors) $fatal(1, "tb_top: %s reads monitors inside the block, not in the gate-level build", test_name);
`endif
    drv = new(axil);
    irq_mon = new(axil);
    sb = new();
    drv.idle();
    fork
      irq_mon.run();
    join_none
    if (test.uses_case) load_meta();
    if (!test.uses_block) begin
      test.run();
      $finish;
    end
    do_reset();
    wait_cycles(5);
    if (test.uses_setup) setup();
    test.run();
    finish();
  end

endmodule

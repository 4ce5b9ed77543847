module tb_cmd;
  import fb_pkg::*;
  import fb_cmd_pkg::*;

  localparam int unsigned MEM_BEATS = 16384;
  localparam int unsigned READ_LATENCY = 24;
  localparam int unsigned LONG_READ_LATENCY = 400;
  localparam int unsigned RATE_ENTRIES = 300;
  localparam int unsigned RATE_SLACK = 40;
  localparam int unsigned LOG_DEPTH = 512;
  localparam int unsigned WRITE_LATENCY = 12;
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned CYCLE_LIMIT = 400000;

  localparam logic [47:0] NQ_BASE = 48'h1000;
  localparam logic [47:0] UQ_BASE = 48'h2000;
  localparam logic [47:0] CQ_BASE = 48'h3000;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int errors;

  // register slave
  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;

  // DMA side
  fb_cmd_rd_req_t [1:0] entry_req;
  logic [1:0] entry_ready;
  fb_cmd_rd_req_t [1:0] desc_req;
  logic [1:0] desc_ready;
  fb_cmd_rd_beat_t [1:0] rd_beat;
  fb_cmd_wr_req_t wr_req;
  logic wr_ready;
  fb_cmd_wr_rsp_t wr_rsp;
  fb_job_start_t job_start;
  logic job_discard;
  logic [JOB_W-1:0] job_discard_job;
  logic [NUM_JOBS-1:0] job_idle;
  logic [NUM_JOBS-1:0] job_writes_done;
  logic [NUM_JOBS-1:0] job_active;
  fb_dma_err_t dma_err;
  logic [NUM_CLUSTERS-1:0] urgent_clusters;

  // cluster side
  fb_cfg_wr_t [NUM_CLUSTERS-1:0] cfg_wr;
  logic [NUM_CLUSTERS-1:0] cfg_clear;
  logic [NUM_CLUSTERS-1:0] cfg_start;
  logic [NUM_CLUSTERS-1:0] flush;
  logic [NUM_CLUSTERS-1:0][JOB_W-1:0] cluster_job;
  fb_cluster_err_t [NUM_CLUSTERS-1:0] shadow_err;
  logic [NUM_CLUSTERS-1:0] sinks_done;
  fb_cluster_err_t [NUM_CLUSTERS-1:0] cluster_err;
  logic [NUM_CLUSTERS-1:0] cluster_active;
  fb_array_count_t [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count;
  logic irq;

  fb_cmd_proc dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  (awaddr),
      .s_axil_awprot_i  (3'd0),
      .s_axil_awvalid_i (awvalid),
      .s_axil_awready_o (awready),
      .s_axil_wdata_i   (wdata),
      .s_axil_wstrb_i   (wstrb),
      .s_axil_wvalid_i  (wvalid),
      .s_axil_wready_o  (wready),
      .s_axil_bresp_o   (bresp),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (1'b1),
      .s_axil_araddr_i  (araddr),
      .s_axil_arprot_i  (3'd0),
      .s_axil_arvalid_i (arvalid),
      .s_axil_arready_o (arready),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (1'b1),
      .cmd_entry_req_o  (entry_req),
      .cmd_entry_ready_i(entry_ready),
      .cmd_desc_req_o   (desc_req),
      .cmd_desc_ready_i (desc_ready),
      .cmd_rd_beat_i    (rd_beat),
      .cmd_wr_req_o     (wr_req),
      .cmd_wr_ready_i   (wr_ready),
      .cmd_wr_rsp_i     (wr_rsp),
      .job_start_o      (job_start),
      .job_discard_o    (job_discard),
      .job_discard_job_o(job_discard_job),
      .job_idle_i       (job_idle),
      .job_writes_done_i(job_writes_done),
      .job_active_i     (job_active),
      .dma_err_i        (dma_err),
      .urgent_clusters_o(urgent_clusters),
      .cfg_wr_o         (cfg_wr),
      .cfg_clear_o      (cfg_clear),
      .cfg_link_up_o    (),
      .cfg_start_o      (cfg_start),
      .flush_o          (flush),
      .cluster_job_o    (cluster_job),
      .shadow_err_i     (shadow_err),
      .sinks_done_i     (sinks_done),
      .cluster_err_i    (cluster_err),
      .cluster_active_i (cluster_active),
      .array_count_i    (array_count),
      .irq_o            (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "tb_cmd: cycle limit reached");
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("tb_cmd: %s (cycle %0d)", what, cycle);
  endtask

  // memory image
  logic [255:0] mem[MEM_BEATS];
  logic read_error[MEM_BEATS];
  logic write_error[MEM_BEATS];

  function automatic int unsigned beat_index(logic [47:0] addr);
    return int'(addr[18:5]);
  endfunction

  task automatic put_word(input logic [47:0] addr, input logic [31:0] value);
    mem[beat_index(addr)][32*addr[4:2]+:32] = value;
  endtask

  function automatic logic [31:0] get_word(logic [47:0] addr);
    return mem[beat_index(addr)][32*addr[4:2]+:32];
  endfunction

  // DMA stand-in: command reads
  logic [47:0] rd_addr_q[2][QUEUE_DEPTH];
  logic rd_entry_q[2][QUEUE_DEPTH];
  int unsigned rd_due_q[2][QUEUE_DEPTH];
  int unsigned rd_head[2];
  int unsigned rd_tail[2];
  int unsigned rd_requests[2];
  int unsigned entry_requests[2];
  logic [47:0] entry_log[$];
  int unsigned doorbell_cycle;
  int unsigned urgent_latency;
  logic urgent_waiting;
  int unsigned read_latency;
  logic [47:0] watch_addr;
  logic watch_seen;
  int unsigned watch_cycle;

  always @(negedge clk) begin
    entry_ready[0] = rst_n && ($urandom_range(0, 3) != 0);
    desc_ready[0]  = rst_n && ($urandom_range(0, 3) != 0);
    entry_ready[1] = rst_n;
    desc_ready[1]  = rst_n;
  end

  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      fb_cmd_rd_req_t taken[$];
      taken.delete();
      rd_beat[k] <= '0;

      // both kinds in one cycle go out entry first, as the DMA issues them
      if (rst_n && entry_req[k].valid && entry_ready[k]) begin
        if (!entry_req[k].entry) fail("descriptor burst on the entry port");
        taken.push_back(entry_req[k]);
      end
      if (rst_n && desc_req[k].valid && desc_ready[k]) begin
        if (desc_req[k].entry) fail("entry read on the descriptor port");
        taken.push_back(desc_req[k]);
      end
      foreach (taken[i]) begin
        rd_requests[k]++;
        entry_requests[k] += int'(taken[i].entry);
        if (k == CLASS_NORMAL && taken[i].entry) entry_log.push_back(taken[i].addr);
        if (taken[i].beats == 0 || taken[i].beats > 8 ||
            int'(taken[i].addr[7:5]) + int'(taken[i].beats) > 8) begin
          fail("command read crosses a 256-byte block");
        end
        if (!taken[i].entry && !watch_seen && taken[i].addr == watch_addr) begin
          watch_seen  = 1'b1;
          watch_cycle = cycle;
        end
        for (int b = 0; b < int'(taken[i].beats); b++) begin
          rd_addr_q[k][rd_tail[k]%QUEUE_DEPTH] = taken[i].addr + 48'(32 * b);
          rd_entry_q[k][rd_tail[k]%QUEUE_DEPTH] = taken[i].entry;
          rd_due_q[k][rd_tail[k]%QUEUE_DEPTH]  = cycle + read_latency + 32'(k == 0 ? b : 0);
          rd_tail[k]++;
        end
      end
      if (rd_head[k] != rd_tail[k] && rd_due_q[k][rd_head[k]%QUEUE_DEPTH] <= cycle) begin
        rd_beat[k].valid <= 1'b1;
        rd_beat[k].data  <= mem[beat_index(rd_addr_q[k][rd_head[k]%QUEUE_DEPTH])];
        rd_beat[k].err   <= read_error[beat_index(rd_addr_q[k][rd_head[k]%QUEUE_DEPTH])];
        rd_beat[k].last  <= 1'b0;
        rd_beat[k].entry <= rd_entry_q[k][rd_head[k]%QUEUE_DEPTH];
        rd_head[k]++;
      end
    end
  end

  // doorbell write to the urgent entry request
  always @(posedge clk) begin
    if (rst_n && dut.u_regs.write_fire && dut.u_regs.write_addr == REG_UQ_TAIL) begin
      doorbell_cycle <= cycle;
      urgent_waiting <= 1'b1;
    end else if (urgent_waiting && entry_req[CLASS_URGENT].valid) begin
      urgent_latency <= cycle - doorbell_cycle;
      urgent_waiting <= 1'b0;
    end
  end

  // DMA stand-in: summary and record writes
  logic [47:0] wr_addr_q[QUEUE_DEPTH];
  int unsigned wr_due_q[QUEUE_DEPTH];
  logic wr_cls_q[QUEUE_DEPTH];
  int unsigned wr_head;
  int unsigned wr_tail;
  int unsigned records_written;
  int unsigned summaries_written;
  int unsigned write_latency = WRITE_LATENCY;
  int unsigned summary_take_cycle;
  int unsigned record_take_cycle;
  logic [RING_IDX_W-1:0] tail_seen;
  logic [NUM_JOBS-1:0] discarded;

  always @(negedge clk) begin
    wr_ready = rst_n && ($urandom_range(0, 2) != 0);
  end

  function automatic logic is_record(logic [47:0] addr);
    return addr >= CQ_BASE && addr < CQ_BASE + 48'h1000;
  endfunction

  always @(posedge clk) begin
    wr_rsp <= '0;
    if (rst_n && wr_req.valid && wr_ready) begin
      if (wr_req.strb != '1) begin
        fail("summary or record write without every strobe");
      end
      if (is_record(wr_req.addr)) begin
        fb_record_t record;
        record = fb_record_t'(wr_req.data);
        records_written++;
        record_take_cycle = cycle;
        if (wr_head != wr_tail) begin
          fail("record written before the summary's write response");
        end
        if (record.status != STATUS_DESCRIPTOR && record.status != STATUS_FETCH) begin
          if (!job_idle[record.job] || !discarded[record.job]) begin
            fail("record written before the job's discard drained");
          end
        end
      end else begin
        summaries_written++;
        summary_take_cycle = cycle;
      end
      if (!write_error[beat_index(wr_req.addr)]) begin
        mem[beat_index(wr_req.addr)] = wr_req.data;
      end
      wr_addr_q[wr_tail%QUEUE_DEPTH] = wr_req.addr;
      wr_cls_q[wr_tail%QUEUE_DEPTH]  = wr_req.cls;
      wr_due_q[wr_tail%QUEUE_DEPTH]  = cycle + write_latency;
      wr_tail++;
    end
    if (wr_head != wr_tail && wr_due_q[wr_head%QUEUE_DEPTH] <= cycle) begin
      wr_rsp.valid <= 1'b1;
      wr_rsp.cls   <= fb_class_e'(wr_cls_q[wr_head%QUEUE_DEPTH]);
      wr_rsp.err   <= write_error[beat_index(wr_addr_q[wr_head%QUEUE_DEPTH])];
      wr_head++;
    end
  end

  // the tail moves only once every write has its response, or to 0 at a CQ_SIZE write
  int unsigned cq_clear_cycle;

  always @(posedge clk) begin
    if (rst_n && dut.u_cpl.cq_tail_o != tail_seen) begin
      if (wr_head != wr_tail && !(dut.u_cpl.cq_tail_o == '0 && cycle - cq_clear_cycle <= 1)) begin
        fail("completion tail moved before the record's write response");
      end
      tail_seen <= dut.u_cpl.cq_tail_o;
    end
  end

  // cycles from a flush to the next start on the same clusters
  logic [NUM_CLUSTERS-1:0] restart_flush;
  int unsigned restart_flush_cycle;
  int unsigned restart_gap;

  always @(posedge clk) begin
    if (rst_n && flush != '0) begin
      restart_flush <= flush;
      restart_flush_cycle <= cycle;
    end
    if (rst_n && (cfg_start & restart_flush) != '0 && restart_gap == 0) begin
      restart_gap <= cycle - restart_flush_cycle;
    end
  end

  // DMA stand-in: job state
  int unsigned idle_until[NUM_JOBS];
  int unsigned writes_done_at[NUM_JOBS];
  int unsigned dma_error_at;
  logic [JOB_W-1:0] dma_error_job;
  logic no_dma_writes = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      discarded <= '0;
    end else begin
      // a started job is busy in the DMA until its discard has drained
      if (job_start.valid) begin
        // without write streams the DMA adds no cover, so only the guard holds the end back
        writes_done_at[job_start.job] = no_dma_writes ? cycle : cycle + 20;
        idle_until[job_start.job] = '1;
        discarded[job_start.job] <= 1'b0;
        if (job_start.clusters != dut.u_jobs.cfg_start_o) begin
          fail("job start and cluster start disagree");
        end
      end
      if (job_discard) begin
        idle_until[job_discard_job] = cycle + 60;
        discarded[job_discard_job] <= 1'b1;
        if (flush == '0) begin
          fail("discard without a flush");
        end
      end else if (flush != '0) begin
        fail("flush without a discard");
      end
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      job_idle[j] = idle_until[j] <= cycle;
      job_writes_done[j] = writes_done_at[j] <= cycle;
    end
    job_active = '0;
    dma_err = '0;
    if (dma_error_at == cycle) begin
      dma_err.valid = 1'b1;
      dma_err.job   = dma_error_job;
      dma_err.kind  = DMA_ERR_READ;
      dma_err.addr  = 48'h0000_dead_0000;
    end
  end

  // cluster stand-ins
  int unsigned run_cycles;
  logic [NUM_CLUSTERS-1:0] hang;
  logic [NUM_CLUSTERS-1:0] inject_err;
  logic [NUM_CLUSTERS-1:0] shadow_bad;
  logic [NUM_CLUSTERS-1:0] ring_pending;
  fb_cluster_err_t [NUM_CLUSTERS-1:0] shadow_found;
  int unsigned walk_left[NUM_CLUSTERS];
  logic [NUM_CLUSTERS-1:0] running;
  logic [NUM_CLUSTERS-1:0] cleared;
  int unsigned countdown[NUM_CLUSTERS];
  logic [CFG_ADDR_W-1:0] cfg_log_addr[NUM_CLUSTERS][LOG_DEPTH];
  logic [31:0] cfg_log_data[NUM_CLUSTERS][LOG_DEPTH];
  int unsigned cfg_log_count[NUM_CLUSTERS];
  int unsigned starts_seen[NUM_CLUSTERS];
  logic early_end_check = 1'b0;

  // the cluster stand-ins see the command processor's outputs after the control tree, and
  // register sinks done and the shadow finding at their outputs
  fb_cfg_wr_t [CTL_LATENCY:0][NUM_CLUSTERS-1:0] wr_pipe;
  logic [CTL_LATENCY:0][NUM_CLUSTERS-1:0] clear_pipe;
  logic [CTL_LATENCY:0][NUM_CLUSTERS-1:0] start_pipe;
  logic [CTL_LATENCY:0][NUM_CLUSTERS-1:0] flush_pipe;
  fb_cfg_wr_t [NUM_CLUSTERS-1:0] unit_wr;
  logic [NUM_CLUSTERS-1:0] unit_clear;
  logic [NUM_CLUSTERS-1:0] unit_start;
  logic [NUM_CLUSTERS-1:0] unit_flush;
  fb_cluster_err_t [NUM_CLUSTERS-1:0] shadow_err_unit;
  logic [NUM_CLUSTERS-1:0] sinks_done_unit;

  assign wr_pipe[0] = cfg_wr;
  assign clear_pipe[0] = cfg_clear;
  assign start_pipe[0] = cfg_start;
  assign flush_pipe[0] = flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= CTL_LATENCY; i++) begin
        wr_pipe[i] <= '0;
        clear_pipe[i] <= '0;
        start_pipe[i] <= '0;
        flush_pipe[i] <= '0;
      end
      shadow_err <= '0;
      sinks_done <= '1;
    end else begin
      for (int i = 1; i <= CTL_LATENCY; i++) begin
        wr_pipe[i] <= wr_pipe[i-1];
        clear_pipe[i] <= clear_pipe[i-1];
        start_pipe[i] <= start_pipe[i-1];
        flush_pipe[i] <= flush_pipe[i-1];
      end
      shadow_err <= shadow_err_unit;
      sinks_done <= sinks_done_unit;
    end
  end

  assign unit_wr = wr_pipe[CTL_LATENCY];
  assign unit_clear = clear_pipe[CTL_LATENCY];
  assign unit_start = start_pipe[CTL_LATENCY];
  assign unit_flush = flush_pipe[CTL_LATENCY];

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_bad[c] <= 1'b0;
        running[c] <= 1'b0;
        cleared[c] <= 1'b0;
        shadow_found[c] <= '0;
        walk_left[c] <= 0;
        ring_pending[c] <= 1'b0;
        cluster_err[c] <= '0;
        countdown[c] <= 0;
        cfg_log_count[c] <= 0;
      end else begin
        // every ring write stands for a lane that leaves the run, found as the ring check is
        ring_pending[c] <= unit_wr[c].valid && unit_wr[c].addr[15:10] == UNIT_RING;
        if (ring_pending[c] && !shadow_found[c].valid) begin
          shadow_found[c].valid  <= 1'b1;
          shadow_found[c].status <= STATUS_DESCRIPTOR;
          shadow_found[c].unit   <= UNIT_RING;
          shadow_found[c].info   <= {8'd14, 24'd1 << 16};
        end

        // findings show only once the walk after the last write or clear has ended
        if (unit_wr[c].valid || unit_clear[c]) begin
          walk_left[c] <= SHADOW_CHECK_CYCLES - 1;
        end else if (walk_left[c] != 0) begin
          walk_left[c] <= walk_left[c] - 1;
        end
        if (unit_clear[c]) begin
          shadow_bad[c] <= 1'b0;
          shadow_found[c] <= '0;
          ring_pending[c] <= 1'b0;
          cleared[c] <= 1'b1;
          cfg_log_count[c] <= 0;
        end
        if (unit_wr[c].valid) begin
          if (!cleared[c]) begin
            fail("configuration write before the shadow clear");
          end
          cfg_log_addr[c][cfg_log_count[c]%LOG_DEPTH] <= unit_wr[c].addr;
          cfg_log_data[c][cfg_log_count[c]%LOG_DEPTH] <= unit_wr[c].data;
          cfg_log_count[c] <= cfg_log_count[c] + 1;
          if (unit_wr[c].addr[15:10] >= CFG_UNIT_W'(NUM_CFG_UNITS)) begin
            shadow_found[c].valid  <= 1'b1;
            shadow_found[c].status <= STATUS_DESCRIPTOR;
            shadow_found[c].unit   <= unit_wr[c].addr[15:10];
            shadow_found[c].info   <= 32'(unit_wr[c].addr);
          end
        end
        if (unit_start[c]) begin
          if (running[c]) begin
            fail("start on a cluster that still runs a job");
          end
          if (shadow_found[c].valid) begin
            fail("start of a shadow copy with an error");
          end
          if (walk_left[c] != 0) begin
            fail("start of a shadow copy whose walk has not ended");
          end
          running[c] <= 1'b1;
          cleared[c] <= 1'b0;
          countdown[c] <= run_cycles;
          starts_seen[c] <= starts_seen[c] + 1;
        end else if (running[c] && countdown[c] != 0 && !hang[c]) begin
          countdown[c] <= countdown[c] - 1;
        end
        if (running[c] && inject_err[c]) begin
          cluster_err[c].valid  <= 1'b1;
          cluster_err[c].status <= STATUS_STREAM;
          cluster_err[c].unit   <= 6'd6;
          cluster_err[c].info   <= 32'(SERR_STOP);
        end
        if (unit_flush[c]) begin
          if (early_end_check && running[c] && countdown[c] != 0) begin
            fail($sformatf("cluster %0d flushed with %0d cycles of its job left", c, countdown[c]));
          end
          running[c] <= 1'b0;
          cluster_err[c] <= '0;
        end
      end
    end

    assign shadow_err_unit[c] = walk_left[c] == 0 ? shadow_found[c] : '0;
    // the idle configuration of a flushed cluster has no sink, which counts as done
    assign sinks_done_unit[c] = !running[c] || (countdown[c] == 0 && !hang[c]);
    assign cluster_active[c] = running[c] && countdown[c] != 0 && !hang[c];

    for (genvar w = 0; w < NUM_WRITERS; w++) begin : g_writer
      for (genvar a = 0; a < 3; a++) begin : g_array
        assign array_count[c][w][a].final_count = sinks_done_unit[c];
        assign array_count[c][w][a].elements = {8'hA0 + 8'(c), 8'(cluster_job[c]), 8'(w), 8'(a)};
        assign array_count[c][w][a].elem_bytes = 3'd4;
      end
    end
  end

  // A class counts as busy from the take of each of its entry reads until its record is
  // published. class_busy_i is what a STATUS read sampled in that cycle returns.
  logic busy_check = 1'b0;
  int unsigned busy_base[2];
  int unsigned busy_published[2];
  int unsigned busy_gaps[2];
  int unsigned busy_first_gap[2];
  logic [RING_IDX_W-1:0] busy_tail;
  logic [1:0] status_expect;

  always @(negedge clk) begin
    if (rst_n && busy_check) begin
      if (dut.u_cpl.cq_tail_o != busy_tail) begin
        busy_published[dut.u_cpl.class_q]++;
        busy_tail = dut.u_cpl.cq_tail_o;
      end
      for (int k = 0; k < 2; k++) begin
        if (entry_requests[k] - busy_base[k] > busy_published[k] &&
            !dut.u_regs.class_busy_i[k]) begin
          if (busy_gaps[k] == 0) begin
            busy_first_gap[k] = cycle;
          end
          busy_gaps[k]++;
        end
      end
      if (dut.u_regs.ar_held_q && dut.u_regs.ar_addr_q == REG_STATUS) begin
        for (int k = 0; k < 2; k++) begin
          status_expect[k] = entry_requests[k] - busy_base[k] > busy_published[k];
        end
      end
    end
  end

  // cycles of the ring clears, of the entries reaching the front end and of the record's issue
  // and response, as the units see them
  int unsigned nq_clear_cycle;
  int unsigned nq_entry_cycle;
  int unsigned record_issue_cycle;
  int unsigned record_rsp_cycle;

  always @(negedge clk) begin
    if (rst_n) begin
      if (dut.g_front[CLASS_NORMAL].u_front.ring_clear_i) nq_clear_cycle = cycle;
      if (dut.g_front[CLASS_NORMAL].u_front.entry_in) nq_entry_cycle = cycle;
      if (dut.u_cpl.cq_clear_i) cq_clear_cycle = cycle;
      if (dut.u_cpl.state_q == 3'd2) record_issue_cycle = cycle;
      if (dut.u_cpl.state_q == 3'd3 && wr_rsp.valid) record_rsp_cycle = cycle;
    end
  end

  // configuration writes of the measured load
  int unsigned load_writes;
  int unsigned first_write_cycle;
  int unsigned last_write_cycle;

  always @(posedge clk) begin
    if (rst_n && watch_seen && cfg_wr != '0) begin
      if (load_writes == 0) begin
        first_write_cycle <= cycle;
      end
      last_write_cycle <= cycle;
      load_writes <= load_writes + 1;
    end
  end

  // The slave serves one write and one read at a time, so a ready must stay low from the handshake
  // of its channel until the response handshake. Both response readies are tied high here.
  logic aw_open;
  logic w_open;
  logic ar_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_open && awready) begin
        fail("AWREADY high while a write waits for its response");
      end
      if (w_open && wready) begin
        fail("WREADY high while a write waits for its response");
      end
      if (ar_open && arready) begin
        fail("ARREADY high while a read waits for its data");
      end

      if (bvalid) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end
      if (awvalid && awready) begin
        aw_open <= 1'b1;
      end
      if (wvalid && wready) begin
        w_open <= 1'b1;
      end
      if (rvalid) begin
        ar_open <= 1'b0;
      end
      if (arvalid && arready) begin
        ar_open <= 1'b1;
      end
    end
  end

  // register access, the address or data offered the given number of cycles late
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] expect_resp = 2'b00, input int unsigned aw_delay = 0,
                           input int unsigned w_delay = 0);
    logic aw_done;
    logic w_done;
    logic aw_hs;
    logic w_hs;
    int unsigned waited;
    aw_done = 1'b0;
    w_done  = 1'b0;
    waited  = 0;
    @(negedge clk);
    awaddr  = addr;
    awvalid = aw_delay == 0;
    wdata   = data;
    wstrb   = 4'hF;
    wvalid  = w_delay == 0;
    while (!(aw_done && w_done)) begin
      aw_hs = awvalid && awready;
      w_hs  = wvalid && wready;
      @(negedge clk);
      waited++;
      if (aw_hs) begin
        awvalid = 1'b0;
        aw_done = 1'b1;
      end else if (!aw_done && waited >= aw_delay) begin
        awvalid = 1'b1;
      end
      if (w_hs) begin
        wvalid = 1'b0;
        w_done = 1'b1;
      end else if (!w_done && waited >= w_delay) begin
        wvalid = 1'b1;
      end
    end
    while (!bvalid) begin
      @(negedge clk);
    end
    if (bresp != expect_resp) begin
      fail($sformatf("write 0x%04h: response %0d, expected %0d", addr, bresp, expect_resp));
    end
    @(negedge clk);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] expect_resp = 2'b00);
    logic ar_hs;
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    do begin
      ar_hs = arready;
      @(negedge clk);
    end while (!ar_hs);
    arvalid = 1'b0;
    while (!rvalid) begin
      @(negedge clk);
    end
    data = rdata;
    if (rresp != expect_resp) begin
      fail($sformatf("read 0x%04h: response %0d, expected %0d", addr, rresp, expect_resp));
    end
    @(negedge clk);
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [1:0] expect_resp = 2'b00);
    logic [31:0] value;
    reg_read(addr, value, expect_resp);
    if (value !== expected) begin
      fail($sformatf("read 0x%04h: 0x%08h, expected 0x%08h", addr, value, expected));
    end
  endtask

  // descriptors and rings
  typedef struct {
    logic [47:0] addr;
    int unsigned clusters;
    int unsigned entries;
    logic [15:0] magic;
    int len_delta;
    int header_entries_delta;
    int bad_logical;
    int bad_unit;
    int bad_lane;
  } desc_t;

  function automatic desc_t desc_default(logic [47:0] addr, int unsigned clusters,
                                         int unsigned entries);
    desc_t desc;
    desc.addr = addr;
    desc.clusters = clusters;
    desc.entries = entries;
    desc.magic = DESC_MAGIC;
    desc.len_delta = 0;
    desc.header_entries_delta = 0;
    desc.bad_logical = -1;
    desc.bad_unit = -1;
    desc.bad_lane = -1;
    return desc;
  endfunction

  function automatic logic [47:0] summary_addr(logic [47:0] desc_addr);
    return desc_addr + 48'h4_0000;
  endfunction

  function automatic logic [15:0] entry_addr(int unsigned index);
    return {6'(index % 17), 10'(index)};
  endfunction

  function automatic logic [31:0] entry_data(logic [47:0] desc_addr, int unsigned index);
    return {desc_addr[23:8], 16'(index)};
  endfunction

  task automatic write_desc(input desc_t desc);
    logic [47:0] summary;
    logic [15:0] addr;
    summary = summary_addr(desc.addr);
    for (int w = 0; w < 8; w++) begin
      put_word(desc.addr + 48'(4 * w), 32'd0);
    end
    put_word(desc.addr, {desc.magic, 13'd0, 3'(desc.clusters)});
    put_word(desc.addr + 4, 32'(int'(desc.entries) + desc.header_entries_delta));
    put_word(desc.addr + 8, summary[31:0]);
    put_word(desc.addr + 12, 32'(summary[47:32]));
    for (int e = 0; e < int'(desc.entries); e++) begin
      addr = entry_addr(e);
      if (e == desc.bad_unit) begin
        addr = {6'd40, 10'd3};
      end
      if (e == desc.bad_lane) begin
        addr = {UNIT_RING, 10'd1};
      end
      put_word(desc.addr + 48'(32 + 8 * e), {
               (e == desc.bad_logical) ? 2'(desc.clusters) : 2'(e % desc.clusters), 14'd0, addr});
      put_word(desc.addr + 48'(36 + 8 * e), entry_data(desc.addr, e));
    end
  endtask

  task automatic put_entry(input fb_class_e cls, input int unsigned slot, input desc_t desc,
                           input logic [31:0] tag);
    logic [47:0] base;
    base = (cls == CLASS_URGENT) ? UQ_BASE : NQ_BASE;
    base = base + 48'(32 * slot);
    put_word(base, desc.addr[31:0]);
    put_word(base + 4, 32'(desc.addr[47:32]));
    put_word(base + 8, 32'(32 + 8 * int'(desc.entries) + desc.len_delta));
    put_word(base + 12, tag);
    put_word(base + 16, 32'hFFFF_0000 | tag);
    put_word(base + 20, 32'd0);
    put_word(base + 24, 32'd0);
    put_word(base + 28, 32'd0);
  endtask

  task automatic wait_tail(input int unsigned target, input int unsigned limit = 20000,
                           input logic consume = 1'b1);
    int unsigned start;
    start = cycle;
    while (dut.u_cpl.cq_tail_o != RING_IDX_W'(target)) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        $display("tb_cmd: front %0d %0d, loaded %b run %b owned %b active %b, cpl %0d, pending %b",
                 dut.g_front[0].u_front.state_q, dut.g_front[1].u_front.state_q,
                 dut.u_jobs.loaded_q, dut.u_jobs.run_q, dut.u_jobs.owned_q, dut.u_jobs.active_q,
                 dut.u_cpl.state_q, dut.u_cpl.pending_valid);
        fail($sformatf("completion tail stuck at %0d, waiting for %0d", dut.u_cpl.cq_tail_o, target
             ));
        return;
      end
    end
    if (consume) begin
      reg_write(REG_CQ_HEAD, 32'(target));
    end
  endtask

  task automatic check_record_at(input int unsigned slot, input logic [31:0] tag,
                                 input fb_status_e status);
    fb_record_t record;
    record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*slot))]);
    if (record.tag != tag || record.status != status) begin
      fail($sformatf(
           "record slot %0d: tag 0x%0h status %0d, expected 0x%0h %0d",
           slot,
           record.tag,
           record.status,
           tag,
           status
           ));
    end
  endtask

  // look a record up by tag in the completion ring
  task automatic check_record(input logic [31:0] tag, input fb_status_e status,
                              input fb_class_e cls, input int unsigned slots = 8);
    fb_record_t record;
    logic found;
    found = 1'b0;
    for (int s = 0; s < int'(slots); s++) begin
      record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*s))]);
      if (record.tag == tag) begin
        found = 1'b1;
        if (record.status != status) begin
          fail($sformatf("record of tag 0x%0h: status %0d, expected %0d", tag, record.status, status
               ));
        end
        if (record.cls != cls) begin
          fail($sformatf("record of tag 0x%0h: class %0d", tag, record.cls));
        end
      end
    end
    if (!found) begin
      fail($sformatf("no record of tag 0x%0h", tag));
    end
  endtask

  task automatic clear_records();
    for (int s = 0; s < 16; s++) begin
      mem[beat_index(CQ_BASE+48'(32*s))] = '0;
    end
  endtask

  // summary beats of a finished job
  task automatic check_summary(input logic [47:0] desc_addr, input int unsigned clusters,
                               input int unsigned base, input logic [JOB_W-1:0] job);
    logic [255:0] beat;
    for (int l = 0; l < int'(clusters); l++) begin
      beat = mem[beat_index(summary_addr(desc_addr)+48'(32*l))];
      for (int w = 0; w < 6; w++) begin
        if (beat[32*w+:32] != {8'hA0 + 8'(base + l), 8'(job), 8'(w / 3), 8'(w % 3)}) begin
          fail($sformatf("summary of cluster %0d word %0d: 0x%08h", l, w, beat[32*w+:32]));
        end
      end
      if (beat[255:192] != '0) begin
        fail("summary words 6 and 7 not zero");
      end
    end
  endtask

  // load order and contents on the clusters of a job
  task automatic check_load(input desc_t desc, input int unsigned base);
    int unsigned count[NUM_CLUSTERS];
    int unsigned c;
    for (int i = 0; i < NUM_CLUSTERS; i++) begin
      count[i] = 0;
    end
    for (int e = 0; e < int'(desc.entries); e++) begin
      c = base + (e % desc.clusters);
      if (cfg_log_addr[c][count[c]] != entry_addr(
              e
          ) || cfg_log_data[c][count[c]] != entry_data(
              desc.addr, e
          )) begin
        fail($sformatf(
             "entry %0d on cluster %0d: 0x%04h 0x%08h",
             e,
             c,
             cfg_log_addr[c][count[c]],
             cfg_log_data[c][count[c]]
             ));
      end
      count[c]++;
    end
    for (int l = 0; l < int'(desc.clusters); l++) begin
      if (cfg_log_count[base+l] != count[base+l]) begin
        fail($sformatf(
             "cluster %0d got %0d writes, expected %0d",
             base + l,
             cfg_log_count[base+l],
             count[base+l]
             ));
      end
    end
  endtask

  // W1C against a hardware set, on a second register block
  logic [15:0] w1c_awaddr;
  logic w1c_valid;
  logic [31:0] w1c_wdata;
  logic [INT_BITS-1:0] w1c_set;
  logic w1c_awready;
  logic w1c_wready;
  logic w1c_bvalid;
  logic [1:0] w1c_bresp;
  logic w1c_arready;
  logic [31:0] w1c_rdata;
  logic [1:0] w1c_rresp;
  logic w1c_rvalid;
  logic [15:0] w1c_araddr;
  logic w1c_arvalid;
  logic w1c_irq;
  /* verilator lint_off UNUSEDSIGNAL */
  logic w1c_enable;
  logic [NUM_CLUSTERS-1:0] w1c_urgent;
  logic [31:0] w1c_limit;
  logic [31:0] w1c_cycles;
  fb_cmd_ring_cfg_t [1:0] w1c_ring_cfg;
  logic [1:0][RING_IDX_W-1:0] w1c_ring_tail;
  logic [1:0] w1c_ring_clear;
  fb_cmd_ring_cfg_t w1c_cq_cfg;
  logic [RING_IDX_W-1:0] w1c_cq_head;
  logic w1c_cq_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  fb_cmd_regs u_w1c_regs (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  (w1c_awaddr),
      .s_axil_awprot_i  (3'd0),
      .s_axil_awvalid_i (w1c_valid),
      .s_axil_awready_o (w1c_awready),
      .s_axil_wdata_i   (w1c_wdata),
      .s_axil_wstrb_i   (4'hF),
      .s_axil_wvalid_i  (w1c_valid),
      .s_axil_wready_o  (w1c_wready),
      .s_axil_bresp_o   (w1c_bresp),
      .s_axil_bvalid_o  (w1c_bvalid),
      .s_axil_bready_i  (1'b1),
      .s_axil_araddr_i  (w1c_araddr),
      .s_axil_arprot_i  (3'd0),
      .s_axil_arvalid_i (w1c_arvalid),
      .s_axil_arready_o (w1c_arready),
      .s_axil_rdata_o   (w1c_rdata),
      .s_axil_rresp_o   (w1c_rresp),
      .s_axil_rvalid_o  (w1c_rvalid),
      .s_axil_rready_i  (1'b1),
      .enable_o         (w1c_enable),
      .urgent_clusters_o(w1c_urgent),
      .wdog_limit_o     (w1c_limit),
      .cycles_o         (w1c_cycles),
      .ring_cfg_o       (w1c_ring_cfg),
      .ring_tail_o      (w1c_ring_tail),
      .ring_clear_o     (w1c_ring_clear),
      .cq_cfg_o         (w1c_cq_cfg),
      .cq_head_o        (w1c_cq_head),
      .cq_clear_o       (w1c_cq_clear),
      .ring_head_i      ('0),
      .cq_tail_i        ('0),
      .fatal_i          (1'b0),
      .fatal_addr_i     ('0),
      .class_busy_i     ('0),
      .int_set_i        (w1c_set),
      .cluster_status_i ('0),
      .irq_o            (w1c_irq)
  );

  task automatic w1c_cycle(input logic [INT_BITS-1:0] set, input logic [31:0] clear);
    @(negedge clk);
    w1c_awaddr = REG_INT_STATUS;
    w1c_wdata = clear;
    w1c_valid = 1'b1;
    w1c_set = set;
    if (!w1c_awready || !w1c_wready) begin
      fail("second register block not ready");
    end
    @(negedge clk);
    w1c_valid = 1'b0;
    w1c_set   = '0;
    @(negedge clk);
  endtask

  task automatic check_w1c();
    w1c_cycle(4'b0101, 32'd0);
    if (u_w1c_regs.int_status_q != 4'b0101) begin
      fail("hardware set of INT_STATUS lost");
    end
    w1c_cycle(4'b0001, 32'h0000_0005);
    if (u_w1c_regs.int_status_q != 4'b0001) begin
      fail($sformatf(
           "W1C and hardware set in one cycle: INT_STATUS 0x%0h, expected 0x1",
           u_w1c_regs.int_status_q
           ));
    end
    w1c_cycle(4'b0000, 32'h0000_0001);
    if (u_w1c_regs.int_status_q != 4'b0000) begin
      fail("W1C did not clear");
    end
  endtask

  // reset values and access types
  task automatic check_registers();
    logic [31:0] value;
    reg_expect(REG_ID, ID_VALUE);
    reg_expect(REG_CAPABILITY, 32'h0000_4044);
    reg_expect(REG_CONTROL, 32'd0);
    reg_expect(REG_STATUS, 32'd0);
    reg_expect(REG_INT_STATUS, 32'd0);
    reg_expect(REG_INT_ENABLE, 32'd0);
    reg_expect(REG_URGENT_CLUSTERS, 32'd8);
    reg_expect(REG_WDOG_LIMIT, 32'd1_000_000);
    reg_expect(REG_FATAL_ADDR_LO, 32'd0);
    reg_expect(REG_FATAL_ADDR_HI, 32'd0);
    for (int r = 0; r < 5; r++) begin
      reg_expect(REG_NQ_BASE_LO + 16'(4 * r), 32'd0);
      reg_expect(REG_UQ_BASE_LO + 16'(4 * r), 32'd0);
      reg_expect(REG_CQ_BASE_LO + 16'(4 * r), 32'd0);
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      reg_expect(REG_CLUSTER_STATUS + 16'(4 * c), 32'd0);
    end
    reg_read(REG_CYCLES, value);
    if (value == 0) begin
      fail("CYCLES does not count");
    end

    // read-only registers ignore writes
    $display("tb_cmd: cycle %0d: read-only registers ignore writes", cycle);
    reg_write(REG_ID, 32'h1234_5678);
    reg_expect(REG_ID, ID_VALUE);
    reg_write(REG_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_STATUS, 32'd0);
    reg_write(REG_NQ_HEAD, 32'd3);
    reg_expect(REG_NQ_HEAD, 32'd0);
    reg_write(REG_CQ_TAIL, 32'd3);
    reg_expect(REG_CQ_TAIL, 32'd0);
    reg_write(REG_FATAL_ADDR_LO, 32'hFFFF_FFFF);
    reg_expect(REG_FATAL_ADDR_LO, 32'd0);

    // unmapped offsets
    $display("tb_cmd: cycle %0d: unmapped offsets", cycle);
    reg_write(16'h0030, 32'hFFFF_FFFF, 2'b10);
    reg_expect(16'h0030, 32'd0, 2'b10);
    reg_expect(16'h00D0, 32'd0, 2'b10);
    reg_expect(16'hFFFC, 32'd0, 2'b10);

    // read-write fields and reserved bits
    $display("tb_cmd: cycle %0d: read-write fields and reserved bits", cycle);
    reg_write(REG_INT_ENABLE, 32'hFFFF_FFFF);
    reg_expect(REG_INT_ENABLE, 32'h0000_000F);
    reg_write(REG_INT_ENABLE, 32'd0);
    reg_write(REG_URGENT_CLUSTERS, 32'hFFFF_FFF5);
    reg_expect(REG_URGENT_CLUSTERS, 32'h5);
    reg_write(REG_URGENT_CLUSTERS, 32'h8);
    reg_write(REG_WDOG_LIMIT, 32'hA5A5_5A5A);
    reg_expect(REG_WDOG_LIMIT, 32'hA5A5_5A5A);
    reg_write(REG_WDOG_LIMIT, 32'd1_000_000);
    reg_write(REG_NQ_BASE_LO, 32'hFFFF_FFFF);
    reg_expect(REG_NQ_BASE_LO, 32'hFFFF_FFE0);
    reg_write(REG_NQ_BASE_HI, 32'hFFFF_FFFF);
    reg_expect(REG_NQ_BASE_HI, 32'h0000_FFFF);
    reg_write(REG_NQ_SIZE, 32'd31);
    reg_expect(REG_NQ_SIZE, 32'd16);
    reg_write(REG_NQ_SIZE, 32'd2);
    reg_write(REG_NQ_TAIL, 32'd7);
    reg_expect(REG_NQ_TAIL, 32'd3);
    reg_write(REG_NQ_SIZE, 32'd2);
    reg_expect(REG_NQ_TAIL, 32'd0);
    reg_write(REG_CQ_SIZE, 32'd3);
    reg_write(REG_CQ_HEAD, 32'd13);
    reg_expect(REG_CQ_HEAD, 32'd5);
    reg_write(REG_CQ_SIZE, 32'd3);
    reg_expect(REG_CQ_HEAD, 32'd0);
    reg_write(REG_CONTROL, 32'hFFFF_FFFF);
    reg_expect(REG_CONTROL, 32'd1);

    // ring placement is frozen while enabled
    $display("tb_cmd: cycle %0d: ring placement is frozen while enabled", cycle);
    reg_write(REG_UQ_BASE_LO, 32'h0000_4000);
    reg_expect(REG_UQ_BASE_LO, 32'd0);
    reg_write(REG_CONTROL, 32'd0);

    // INT_STATUS clears only what is set
    reg_write(REG_INT_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_INT_STATUS, 32'd0);

    // address and data apart, in either order
    $display("tb_cmd: cycle %0d: address and data apart", cycle);
    reg_write(REG_WDOG_LIMIT, 32'h0000_1234, 2'b00, 0, 4);
    reg_expect(REG_WDOG_LIMIT, 32'h0000_1234);
    reg_write(REG_WDOG_LIMIT, 32'h0000_5678, 2'b00, 3, 0);
    reg_expect(REG_WDOG_LIMIT, 32'h0000_5678);
    reg_write(16'h0030, 32'hFFFF_FFFF, 2'b10, 0, 2);
    reg_write(REG_WDOG_LIMIT, 32'd1_000_000, 2'b00, 1, 0);
    reg_expect(REG_WDOG_LIMIT, 32'd1_000_000);
  endtask

  task automatic setup_rings(input int unsigned cq_log2 = 3);
    reg_write(REG_CONTROL, 32'd0);
    reg_write(REG_NQ_BASE_LO, NQ_BASE[31:0]);
    reg_write(REG_NQ_BASE_HI, 32'd0);
    reg_write(REG_NQ_SIZE, 32'd4);
    reg_write(REG_UQ_BASE_LO, UQ_BASE[31:0]);
    reg_write(REG_UQ_BASE_HI, 32'd0);
    reg_write(REG_UQ_SIZE, 32'd3);
    reg_write(REG_CQ_BASE_LO, CQ_BASE[31:0]);
    reg_write(REG_CQ_BASE_HI, 32'd0);
    reg_write(REG_CQ_SIZE, 32'(cq_log2));
    reg_write(REG_CONTROL, 32'd1);
    tail_seen = '0;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int j = 0; j < NUM_JOBS; j++) begin
      idle_until[j] = 0;
      writes_done_at[j] = 0;
    end
    for (int k = 0; k < 2; k++) begin
      rd_head[k] = 0;
      rd_tail[k] = 0;
      rd_requests[k] = 0;
      entry_requests[k] = 0;
    end
    wr_head = 0;
    wr_tail = 0;
    records_written = 0;
    summaries_written = 0;
    tail_seen = '0;
    hang = '0;
    inject_err = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      starts_seen[c] = 0;
    end
  endtask

  int unsigned normal_slot;
  int unsigned urgent_slot;
  int unsigned records;

  task automatic ring_normal(input desc_t desc, input logic [31:0] tag);
    put_entry(CLASS_NORMAL, normal_slot, desc, tag);
    normal_slot = (normal_slot + 1) % 16;
  endtask

  // err_addr of the record with the given tag
  function automatic logic [47:0] record_err_addr(input logic [31:0] tag);
    fb_record_t record;
    for (int s = 0; s < 8; s++) begin
      record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*s))]);
      if (record.tag == tag) begin
        return {record.err_addr_hi[15:0], record.err_addr_lo};
      end
    end
    return '1;
  endfunction

  // a ring's SIZE write whose clear reaches the units in the given cycle
  task automatic size_write_at(input logic [15:0] addr, input int unsigned clear_cycle);
    if (cycle + 2 > clear_cycle) begin
      fail($sformatf("SIZE write for a clear in cycle %0d planned too late", clear_cycle));
    end
    while (cycle + 2 < clear_cycle) begin
      @(negedge clk);
    end
    reg_write(addr, 32'd3);
  endtask

  // entries of a ring of eight read at 300 cycles of latency, and NQ_SIZE written with enable
  // clear while all their reads are in flight
  task automatic size_write_behind_entries(input int unsigned count, input logic [31:0] tag_base);
    desc_t desc;
    int unsigned base;
    setup_rings();
    normal_slot = 0;
    records = 0;
    clear_records();
    reg_write(REG_CONTROL, 32'd0);
    reg_write(REG_NQ_SIZE, 32'd3);
    reg_write(REG_CONTROL, 32'd1);
    for (int d = 0; d < int'(count); d++) begin
      desc = desc_default(48'h3_8000 + 48'(d * 48'h100), 1, 3);
      write_desc(desc);
      put_entry(CLASS_NORMAL, d, desc, tag_base + 32'(d));
    end
    base = entry_requests[CLASS_NORMAL];
    read_latency = 300;
    reg_write(REG_NQ_TAIL, count);
    while (entry_requests[CLASS_NORMAL] - base < count) begin
      @(negedge clk);
    end
    read_latency = READ_LATENCY;
    reg_write(REG_CONTROL, 32'd0);
    repeat (20) @(negedge clk);
    reg_write(REG_NQ_SIZE, 32'd3);
  endtask

  // one entry that reaches the front end the given number of cycles after NQ_SIZE's clear
  task automatic nq_size_round(input int after_clear);
    desc_t desc;
    logic [31:0] tag;
    int unsigned base;
    int unsigned take;
    desc = desc_default(48'h3_9000 + 48'(after_clear + 8) * 48'h100, 1, 3);
    tag = 32'hB20 + 32'(after_clear + 8);
    write_desc(desc);
    reg_write(REG_CONTROL, 32'd0);
    reg_write(REG_NQ_SIZE, 32'd3);
    reg_write(REG_CONTROL, 32'd1);
    put_entry(CLASS_NORMAL, 0, desc, tag);
    base = entry_requests[CLASS_NORMAL];
    read_latency = 60;
    reg_write(REG_NQ_TAIL, 32'd1);
    while (entry_requests[CLASS_NORMAL] == base) begin
      @(negedge clk);
    end
    take = cycle - 1;
    read_latency = READ_LATENCY;
    reg_write(REG_CONTROL, 32'd0);
    // the beat leaves the stand-in after the latency and the boundary register
    size_write_at(REG_NQ_SIZE, take + 62 - after_clear);
    wait_tail((records + 1) % 8);
    records += 1;
    check_record(tag, STATUS_OK, CLASS_NORMAL);
    if (int'(nq_entry_cycle) - int'(nq_clear_cycle) != after_clear) begin
      fail($sformatf("entry arrived %0d cycles after the clear, planned %0d",
                     int'(nq_entry_cycle) - int'(nq_clear_cycle), after_clear));
    end
    reg_expect(REG_NQ_HEAD, 32'd0);
    reg_expect(REG_NQ_TAIL, 32'd0);
    repeat (80) @(negedge clk);
    reg_expect(REG_STATUS, 32'd0);

    // the first entry of the new ring moves HEAD
    desc = desc_default(48'h3_9F00, 1, 3);
    write_desc(desc);
    put_entry(CLASS_NORMAL, 0, desc, tag + 32'h100);
    reg_write(REG_CONTROL, 32'd1);
    reg_write(REG_NQ_TAIL, 32'd1);
    wait_tail((records + 1) % 8);
    records += 1;
    check_record(tag + 32'h100, STATUS_OK, CLASS_NORMAL);
    reg_expect(REG_NQ_HEAD, 32'd1);
  endtask

  // CQ_SIZE's clear reaches the completion engine at the given offset from the record's issue,
  // or from its write response, while the record of the second of two jobs is written
  task automatic cq_size_round(input logic at_response, input int offset,
                               input logic fail_write = 1'b0);
    desc_t desc;
    int unsigned base;
    int unsigned clear_at;
    int unsigned slot;
    reg_write(REG_CONTROL, 32'd0);
    reg_write(REG_CQ_SIZE, 32'd3);
    reg_write(REG_CONTROL, 32'd1);
    tail_seen = '0;
    records = 0;
    clear_records();
    desc = desc_default(48'h3_A000, 1, 3);
    write_desc(desc);
    ring_normal(desc, 32'hB40);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    wait_tail(1, 20000, 1'b0);
    records = 1;
    reg_write(REG_INT_STATUS, 32'hF);

    write_latency = 40;
    write_error[beat_index(CQ_BASE+48'd32)] = fail_write;
    desc = desc_default(48'h3_A800, 1, 3);
    write_desc(desc);
    ring_normal(desc, 32'hB41);
    base = summaries_written;
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    while (summaries_written == base) begin
      @(negedge clk);
    end
    reg_write(REG_CONTROL, 32'd0);
    base = records_written;
    if (!at_response) begin
      // the summary's response in T + 41, the record issued in the next cycle
      clear_at = summary_take_cycle + write_latency + 2 + offset;
    end else begin
      while (records_written == base) begin
        @(negedge clk);
      end
      clear_at = record_take_cycle + write_latency + 1 + offset;
    end
    size_write_at(REG_CQ_SIZE, clear_at);
    while (records_written == base || wr_head != wr_tail) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    write_latency = WRITE_LATENCY;
    write_error[beat_index(CQ_BASE+48'd32)] = 1'b0;
    $display("tb_cmd: CQ_SIZE clear in cycle %0d, record issued in %0d, response in %0d",
             cq_clear_cycle, record_issue_cycle, record_rsp_cycle);
    if (cq_clear_cycle != clear_at) begin
      fail($sformatf("CQ_SIZE clear in cycle %0d, planned %0d", cq_clear_cycle, clear_at));
    end
    if (fail_write) begin
      reg_expect(REG_STATUS, 32'd1);
      reg_expect(REG_FATAL_ADDR_LO, CQ_BASE[31:0] + 32'd32);
      reg_expect(REG_CQ_TAIL, 32'd0);
      return;
    end

    // a record issued before the clear stays in the old ring and moves no index of the new one
    slot = (cq_clear_cycle >= record_issue_cycle) ? 0 : 1;
    reg_expect(REG_CQ_TAIL, 32'(slot));
    reg_expect(REG_INT_STATUS, 32'h1);
    check_record_at(1 - slot, 32'hB41, STATUS_OK);
    reg_write(REG_CONTROL, 32'd1);
    desc = desc_default(48'h3_B000, 1, 3);
    write_desc(desc);
    ring_normal(desc, 32'hB42);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    wait_tail(slot + 1, 20000, 1'b0);
    check_record_at(slot, 32'hB42, STATUS_OK);
  endtask

  // STATUS polled as fast as the slave serves reads until the tail reaches the target
  task automatic busy_arm();
    busy_base = entry_requests;
    busy_published = '{0, 0};
    busy_gaps = '{0, 0};
    busy_tail = dut.u_cpl.cq_tail_o;
    status_expect = '0;
    busy_check = 1'b1;
  endtask

  task automatic busy_poll(input int unsigned target, input string what);
    logic [31:0] value;
    int unsigned start;
    start = cycle;
    while (dut.u_cpl.cq_tail_o != RING_IDX_W'(target) && cycle - start < 20000) begin
      reg_read(REG_STATUS, value);
      if ((value[2:1] & status_expect) != status_expect) begin
        fail($sformatf("%s: STATUS 0x%0h read while classes %b hold jobs", what, value,
                       status_expect));
      end
    end
    wait_tail(target);
    busy_check = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (busy_gaps[k] != 0) begin
        fail($sformatf("%s: class %0d not busy in %0d cycles while it held a job, first in cycle %0d",
                       what, k, busy_gaps[k], busy_first_gap[k]));
      end
      if (busy_published[k] != entry_requests[k] - busy_base[k]) begin
        fail($sformatf("%s: class %0d published %0d records of %0d entries read", what, k,
                       busy_published[k], entry_requests[k] - busy_base[k]));
      end
    end
  endtask

  initial begin
    logic [31:0] value;
    fb_record_t record;
    desc_t desc;
    desc_t descs[6];
    int unsigned base_requests;
    int unsigned fetch_slot;
    logic first_b;
    logic first_r;
    int unsigned busy_clusters;
    real load_rate;
    int unsigned load_cycles;

    errors = 0;
    cycle = 0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    w1c_valid = 1'b0;
    w1c_awaddr = '0;
    w1c_wdata = '0;
    w1c_set = '0;
    w1c_araddr = '0;
    w1c_arvalid = 1'b0;
    run_cycles = 40;
    read_latency = READ_LATENCY;
    watch_addr = '1;
    watch_seen = 1'b0;
    watch_cycle = 0;
    load_writes = 0;
    first_write_cycle = 0;
    last_write_cycle = 0;
    dma_error_at = 0;
    dma_error_job = '0;
    for (int i = 0; i < MEM_BEATS; i++) begin
      mem[i] = '0;
      read_error[i] = 1'b0;
      write_error[i] = 1'b0;
    end
    apply_reset();

    // ready low in reset and in the cycle of the release, and a read and a write offered from
    // the release, taken at the second edge after it
    if (awready || wready || arready || bvalid || rvalid || irq) begin
      fail("ready or valid high in reset");
    end
    awaddr  = REG_INT_ENABLE;
    wdata   = 32'h0000_0003;
    wstrb   = 4'hF;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    araddr  = REG_ID;
    arvalid = 1'b1;
    rst_n   = 1'b1;
    #1;
    if (awready || wready || arready) begin
      fail("slave ready before the first edge after the release");
    end
    @(negedge clk);
    if (!awready || !wready || !arready) begin
      fail("slave not ready after the first edge after the release");
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    first_b = 1'b0;
    first_r = 1'b0;
    repeat (6) begin
      if (bvalid) begin
        first_b = bresp == 2'b00;
      end
      if (rvalid) begin
        first_r = rdata == ID_VALUE && rresp == 2'b00;
      end
      @(negedge clk);
    end
    if (!first_b || !first_r) begin
      fail("first access after reset failed");
    end
    reg_expect(REG_INT_ENABLE, 32'h3);
    reg_write(REG_INT_ENABLE, 32'd0);

    check_registers();
    check_w1c();

    // one job from doorbell to interrupt
    $display("tb_cmd: cycle %0d: one job from doorbell to interrupt", cycle);
    setup_rings();
    reg_write(REG_INT_ENABLE, 32'hF);
    normal_slot = 0;
    urgent_slot = 0;
    desc = desc_default(48'h1_0000, 1, 6);
    write_desc(desc);
    ring_normal(desc, 32'h111);
    reg_write(REG_NQ_TAIL, 32'd1);
    while (!irq && cycle < 20000) begin
      @(negedge clk);
    end
    if (!irq) begin
      fail("no interrupt after a job");
    end
    record = fb_record_t'(mem[beat_index(CQ_BASE)]);
    if (record.status != STATUS_OK) begin
      fail($sformatf(
           "first record: status %0d unit 0x%0h info 0x%0h",
           record.status,
           record.err_unit,
           record.err_info
           ));
    end
    reg_expect(REG_INT_STATUS, 32'h1);
    reg_expect(REG_CQ_TAIL, 32'd1);
    reg_write(REG_CQ_HEAD, 32'd1);
    reg_expect(REG_NQ_HEAD, 32'd1);
    record = fb_record_t'(mem[beat_index(CQ_BASE)]);
    if (record.tag != 32'h111 || record.status != STATUS_OK || record.cls != CLASS_NORMAL ||
        record.err_unit != 0 || record.err_info != 0 || record.cycles == 0) begin
      fail("record of the first job");
    end
    check_summary(desc.addr, 1, 0, record.job);
    check_load(desc, 0);
    reg_write(REG_INT_STATUS, 32'h1);
    reg_expect(REG_INT_STATUS, 32'h0);
    repeat (3) @(negedge clk);
    if (irq) begin
      fail("interrupt still high after W1C");
    end
    records = 1;

    // descriptor errors, then a good job: the ring goes on
    $display("tb_cmd: cycle %0d: descriptor errors, then a good job: the ring goes on", cycle);
    reg_write(REG_INT_ENABLE, 32'd0);
    clear_records();
    descs[0] = desc_default(48'h1_1000, 1, 4);
    descs[0].magic = 16'hFB5B;
    descs[1] = desc_default(48'h1_2000, 1, 4);
    descs[1].len_delta = 4;
    descs[2] = desc_default(48'h1_3000, 0, 4);
    descs[3] = desc_default(48'h1_4000, 4, 4);
    descs[4] = desc_default(48'h1_5000, 2, 9);
    descs[4].bad_unit = 5;
    descs[5] = desc_default(48'h1_6000, 2, 9);
    descs[5].bad_logical = 7;
    for (int d = 0; d < 6; d++) begin
      if (d == 2) begin
        write_desc(desc_default(descs[d].addr, 1, 4));
        put_word(descs[d].addr, {DESC_MAGIC, 16'd0});
      end else begin
        write_desc(descs[d]);
      end
      ring_normal(descs[d], 32'h200 + 32'(d));
    end
    desc = desc_default(48'h1_7000, 3, 12);
    write_desc(desc);
    ring_normal(desc, 32'h2FF);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    wait_tail((records + 7) % 8);
    records += 7;
    for (int d = 0; d < 6; d++) begin
      check_record(32'h200 + 32'(d), STATUS_DESCRIPTOR, CLASS_NORMAL);
    end
    check_record(32'h2FF, STATUS_OK, CLASS_NORMAL);
    check_load(desc, 0);
    reg_expect(REG_INT_STATUS, 32'h5);
    reg_write(REG_INT_STATUS, 32'hF);

    // a bad lane write as the last entry fails its ring check, shown only as its walk ends
    $display("tb_cmd: cycle %0d: last entry a bad lane write, clusters idle", cycle);
    begin
      int unsigned starts_before[NUM_CLUSTERS];
      clear_records();
      starts_before = starts_seen;
      descs[0] = desc_default(48'h1_F000, 2, 6);
      descs[0].bad_lane = 5;
      write_desc(descs[0]);
      ring_normal(descs[0], 32'h280);
      reg_write(REG_NQ_TAIL, 32'(normal_slot));
      wait_tail((records + 1) % 8);
      records += 1;
      check_record(32'h280, STATUS_DESCRIPTOR, CLASS_NORMAL);
      if (starts_seen != starts_before) begin
        fail("a job whose last entry fails the ring check started");
      end
      reg_write(REG_INT_STATUS, 32'hF);
    end

    // two descriptors back to back on one cluster, each with its own fault
    $display("tb_cmd: cycle %0d: two faulty descriptors back to back on one cluster", cycle);
    begin
      logic [31:0] expected_info[2];
      logic [15:0] expected_unit[2];
      clear_records();
      descs[0] = desc_default(48'h1_E000, 1, 7);
      descs[0].bad_unit = 2;
      descs[1] = desc_default(48'h1_E800, 1, 5);
      descs[1].bad_lane = 4;
      expected_unit[0] = 16'd40;
      expected_info[0] = {16'd0, 6'd40, 10'd3};
      expected_unit[1] = 16'(UNIT_RING);
      expected_info[1] = {8'd14, 8'd1, 16'd0};
      for (int d = 0; d < 2; d++) begin
        write_desc(descs[d]);
        ring_normal(descs[d], 32'h290 + 32'(d));
      end
      reg_write(REG_NQ_TAIL, 32'(normal_slot));
      wait_tail((records + 2) % 8);
      records += 2;
      for (int d = 0; d < 2; d++) begin
        check_record(32'h290 + 32'(d), STATUS_DESCRIPTOR, CLASS_NORMAL);
        for (int slot = 0; slot < 8; slot++) begin
          fb_record_t record;
          record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*slot))]);
          if (record.tag == 32'h290 + 32'(d)
              && (record.err_unit != expected_unit[d] || record.err_info != expected_info[d])) begin
            fail($sformatf("back-to-back descriptor %0d: unit 0x%0h info 0x%0h, expected 0x%0h 0x%0h",
                           d, record.err_unit, record.err_info, expected_unit[d], expected_info[d]));
          end
        end
      end
      reg_write(REG_INT_STATUS, 32'hF);
    end

    // fetch errors: entry read and descriptor read
    $display("tb_cmd: cycle %0d: fetch errors: entry read and descriptor read", cycle);
    clear_records();
    fetch_slot = normal_slot;
    read_error[beat_index(NQ_BASE+48'(32*normal_slot))] = 1'b1;
    ring_normal(desc_default(48'h1_8000, 1, 2), 32'h300);
    desc = desc_default(48'h1_9000, 1, 20);
    write_desc(desc);
    read_error[beat_index(desc.addr+48'd64)] = 1'b1;
    ring_normal(desc, 32'h301);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    wait_tail((records + 2) % 8);
    check_record_at(records % 8, 32'h0, STATUS_FETCH);
    check_record_at((records + 1) % 8, 32'h301, STATUS_FETCH);
    record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*(records%8)))]);
    if ({record.err_addr_hi[15:0], record.err_addr_lo} != NQ_BASE + 48'(32 * fetch_slot)) begin
      fail("entry fetch error address");
    end
    record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*((records+1)%8)))]);
    if ({record.err_addr_hi[15:0], record.err_addr_lo} != 48'h1_9000) begin
      fail("descriptor fetch error address");
    end
    records += 2;
    reg_write(REG_INT_STATUS, 32'hF);

    // urgent and normal jobs side by side
    $display("tb_cmd: cycle %0d: urgent and normal jobs side by side", cycle);
    clear_records();
    desc = desc_default(48'h1_A000, 3, 30);
    write_desc(desc);
    ring_normal(desc, 32'h400);
    descs[0] = desc_default(48'h1_B000, 1, 5);
    write_desc(descs[0]);
    put_entry(CLASS_URGENT, 0, descs[0], 32'h401);
    run_cycles = 200;
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    reg_write(REG_UQ_TAIL, 32'd1);
    wait_tail((records + 2) % 8);
    records += 2;
    check_record(32'h400, STATUS_OK, CLASS_NORMAL);
    check_record(32'h401, STATUS_OK, CLASS_URGENT);
    check_load(desc, 0);
    check_load(descs[0], 3);
    reg_expect(REG_INT_STATUS, 32'h3);
    reg_write(REG_INT_STATUS, 32'hF);

    // descriptor load rate behind a long read latency
    $display("tb_cmd: cycle %0d: descriptor load rate behind a long read latency", cycle);
    clear_records();
    read_latency = LONG_READ_LATENCY;
    desc = desc_default(48'h2_8000, 2, RATE_ENTRIES);
    write_desc(desc);
    load_writes = 0;
    watch_addr = desc.addr;
    watch_seen = 1'b0;
    ring_normal(desc, 32'h450);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    wait_tail((records + 1) % 8);
    records += 1;
    watch_addr = '1;
    watch_seen = 1'b0;
    read_latency = READ_LATENCY;
    check_record(32'h450, STATUS_OK, CLASS_NORMAL);
    check_load(desc, 0);
    if (load_writes != RATE_ENTRIES) begin
      fail($sformatf("measured load has %0d writes, expected %0d", load_writes, RATE_ENTRIES));
    end else begin
      load_rate = real'(load_writes) / real'(last_write_cycle - first_write_cycle + 1);
      load_cycles = last_write_cycle - watch_cycle + 1;
      $display("MEASURE desc_load_writes_per_cycle=%0.3f", load_rate);
      $display("MEASURE desc_load_cycles=%0d", load_cycles);
      if (load_cycles > RATE_ENTRIES + LONG_READ_LATENCY + RATE_SLACK) begin
        fail($sformatf("descriptor of %0d entries loaded in %0d cycles, expected at most %0d",
                       RATE_ENTRIES, load_cycles, RATE_ENTRIES + LONG_READ_LATENCY + RATE_SLACK));
      end
    end
    reg_write(REG_INT_STATUS, 32'hF);

    // a job in the middle of its load keeps its cluster when URGENT_CLUSTERS takes it
    $display("tb_cmd: cycle %0d: URGENT_CLUSTERS written during a load", cycle);
    clear_records();
    desc = desc_default(48'h3_4000, 1, 480);
    write_desc(desc);
    load_writes = 0;
    watch_addr = desc.addr;
    watch_seen = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) starts_seen[c] = 0;
    ring_normal(desc, 32'h460);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    while (load_writes < 200 && cycle < CYCLE_LIMIT) @(negedge clk);
    reg_write(REG_URGENT_CLUSTERS, 32'h9);
    if (load_writes >= 480) fail("load ended before the URGENT_CLUSTERS write");
    wait_tail((records + 1) % 8);
    records += 1;
    watch_addr = '1;
    watch_seen = 1'b0;
    check_record(32'h460, STATUS_OK, CLASS_NORMAL);
    check_load(desc, 0);
    if (starts_seen[0] != 1 || starts_seen[1] != 0 || starts_seen[2] != 0) begin
      fail($sformatf("job loaded across an URGENT_CLUSTERS write started on clusters %0d %0d %0d",
                     starts_seen[0], starts_seen[1], starts_seen[2]));
    end
    reg_write(REG_URGENT_CLUSTERS, 32'h8);
    reg_write(REG_INT_STATUS, 32'hF);

    // an urgent descriptor behind a long read latency, and a second urgent doorbell during its load
    $display("tb_cmd: cycle %0d: urgent load rate, and a second urgent doorbell during the load",
             cycle);
    clear_records();
    read_latency = LONG_READ_LATENCY;
    run_cycles = 200;
    urgent_slot = 1;
    descs[0] = desc_default(48'h3_C000, 1, RATE_ENTRIES);
    descs[1] = desc_default(48'h3_E000, 1, 6);
    write_desc(descs[0]);
    write_desc(descs[1]);
    put_entry(CLASS_URGENT, urgent_slot % 8, descs[0], 32'h460);
    urgent_slot++;
    load_writes = 0;
    watch_addr = descs[0].addr;
    watch_seen = 1'b0;
    reg_write(REG_UQ_TAIL, 32'(urgent_slot % 8));
    while (load_writes < 20 && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
    end
    put_entry(CLASS_URGENT, urgent_slot % 8, descs[1], 32'h461);
    urgent_slot++;
    reg_write(REG_UQ_TAIL, 32'(urgent_slot % 8));
    while (urgent_waiting && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
    end
    $display("MEASURE urgent_doorbell_during_load_to_request=%0d", urgent_latency);
    if (urgent_latency > 3) begin
      fail($sformatf("urgent entry read %0d cycles after a doorbell during a load", urgent_latency));
    end
    while (load_writes < RATE_ENTRIES && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
    end
    watch_seen = 1'b0;
    watch_addr = '1;
    load_rate = real'(load_writes) / real'(last_write_cycle - first_write_cycle + 1);
    load_cycles = last_write_cycle - watch_cycle + 1;
    $display("MEASURE urgent_desc_load_writes_per_cycle=%0.3f", load_rate);
    if (load_cycles > RATE_ENTRIES + LONG_READ_LATENCY + RATE_SLACK) begin
      fail($sformatf("urgent descriptor of %0d entries loaded in %0d cycles, expected at most %0d",
                     RATE_ENTRIES, load_cycles, RATE_ENTRIES + LONG_READ_LATENCY + RATE_SLACK));
    end
    wait_tail((records + 2) % 8);
    check_record_at(records % 8, 32'h460, STATUS_OK);
    check_record_at((records + 1) % 8, 32'h461, STATUS_OK);
    records += 2;
    check_load(descs[1], 3);
    read_latency = READ_LATENCY;
    run_cycles = 40;
    reg_write(REG_INT_STATUS, 32'hF);

    // watchdog, a stream error and a DMA error
    $display("tb_cmd: cycle %0d: watchdog, a stream error and a DMA error", cycle);
    clear_records();
    reg_write(REG_WDOG_LIMIT, 32'd100);
    hang = 4'b0001;
    desc = desc_default(48'h1_C000, 1, 3);
    write_desc(desc);
    ring_normal(desc, 32'h500);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    wait_tail((records + 1) % 8);
    records += 1;
    check_record(32'h500, STATUS_TIMEOUT, CLASS_NORMAL);
    hang = '0;
    run_cycles = 400;
    inject_err = 4'b0010;
    desc = desc_default(48'h1_D000, 2, 3);
    write_desc(desc);
    ring_normal(desc, 32'h501);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    wait_tail((records + 1) % 8);
    records += 1;
    check_record(32'h501, STATUS_STREAM, CLASS_NORMAL);
    record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*((records-1)%8)))]);
    if (record.err_unit != 16'h0106 || record.err_info != 32'(SERR_STOP)) begin
      fail($sformatf("stream error unit 0x%04h info 0x%0h", record.err_unit, record.err_info));
    end
    inject_err = '0;
    desc = desc_default(48'h1_E000, 1, 3);
    write_desc(desc);
    ring_normal(desc, 32'h502);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    while (job_start.valid !== 1'b1) begin
      @(negedge clk);
    end
    dma_error_job = job_start.job;
    dma_error_at  = cycle + 30;
    wait_tail((records + 1) % 8);
    records += 1;
    check_record(32'h502, STATUS_READ, CLASS_NORMAL);
    record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*((records-1)%8)))]);
    if (record.err_addr_lo != 32'hdead_0000) begin
      fail("DMA error address");
    end
    reg_write(REG_WDOG_LIMIT, 32'd1_000_000);
    run_cycles = 40;
    reg_write(REG_INT_STATUS, 32'hF);

    // a waiting job is rejected when URGENT_CLUSTERS shrinks its class
    $display("tb_cmd: cycle %0d: a waiting job is rejected when URGENT_CLUSTERS shrinks its class",
             cycle);
    clear_records();
    run_cycles = 600;
    for (int d = 0; d < 3; d++) begin
      descs[d] = desc_default(48'h2_0000 + 48'(d * 48'h1000), 3, 6);
      write_desc(descs[d]);
      ring_normal(descs[d], 32'h600 + 32'(d));
    end
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    repeat (300) @(negedge clk);
    if (!dut.g_front[0].u_front.alloc_req_o) begin
      fail("third job is not waiting at allocation");
    end
    reg_write(REG_URGENT_CLUSTERS, 32'h2);
    repeat (40) @(negedge clk);
    reg_write(REG_URGENT_CLUSTERS, 32'h8);
    wait_tail((records + 3) % 8, 40000);
    records += 3;
    check_record(32'h600, STATUS_OK, CLASS_NORMAL);
    check_record(32'h601, STATUS_OK, CLASS_NORMAL);
    check_record(32'h602, STATUS_DESCRIPTOR, CLASS_NORMAL);
    run_cycles = 40;
    reg_write(REG_INT_STATUS, 32'hF);

    // a full completion ring holds records but not the clusters, and a held job is not timed out
    $display("tb_cmd: cycle %0d: full completion ring", cycle);
    reg_write(REG_CONTROL, 32'd0);
    reg_write(REG_CQ_SIZE, 32'd1);
    reg_write(REG_CONTROL, 32'd1);
    clear_records();
    tail_seen = '0;
    reg_write(REG_WDOG_LIMIT, 32'd150);
    for (int d = 0; d < 4; d++) begin
      descs[d] = desc_default(48'h3_0000 + 48'(d * 48'h1000), 1, 4);
      write_desc(descs[d]);
      ring_normal(descs[d], 32'h700 + 32'(d));
    end
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    wait_tail(1, 20000, 1'b0);
    repeat (1500) @(negedge clk);
    reg_expect(REG_CQ_TAIL, 32'd1);
    busy_clusters = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      reg_read(REG_CLUSTER_STATUS + 16'(4 * c), value);
      busy_clusters += int'(value[0]);
    end
    if (busy_clusters != 1) begin
      fail($sformatf("%0d clusters busy behind a full completion ring, expected 1", busy_clusters));
    end
    reg_expect(REG_STATUS, 32'h2);
    reg_write(REG_CQ_HEAD, 32'd1);
    wait_tail(0, 20000, 1'b0);
    check_record_at(1, 32'h701, STATUS_OK);
    repeat (200) @(negedge clk);
    reg_expect(REG_CQ_TAIL, 32'd0);
    reg_write(REG_CQ_HEAD, 32'd0);
    wait_tail(1, 20000, 1'b0);
    reg_write(REG_CQ_HEAD, 32'd1);
    wait_tail(0, 20000, 1'b0);
    reg_write(REG_CQ_HEAD, 32'd0);
    repeat (50) @(negedge clk);
    reg_expect(REG_STATUS, 32'h0);
    check_record_at(0, 32'h702, STATUS_OK);
    check_record_at(1, 32'h703, STATUS_OK);
    reg_write(REG_WDOG_LIMIT, 32'd1_000_000);

    // a failed record write is fatal
    $display("tb_cmd: cycle %0d: a failed record write is fatal", cycle);
    reg_write(REG_CONTROL, 32'd0);
    reg_write(REG_CQ_SIZE, 32'd3);
    reg_write(REG_CONTROL, 32'd1);
    reg_write(REG_INT_STATUS, 32'hF);
    reg_write(REG_INT_ENABLE, 32'h8);
    tail_seen = '0;
    write_error[beat_index(CQ_BASE)] = 1'b1;
    desc = desc_default(48'h3_8000, 1, 2);
    write_desc(desc);
    ring_normal(desc, 32'h800);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    while (!irq && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
    end
    // the failed job's pending entry is dropped, so the normal class goes idle
    repeat (5) @(negedge clk);
    reg_expect(REG_STATUS, 32'h1);
    reg_expect(REG_INT_STATUS, 32'h8);
    reg_expect(REG_FATAL_ADDR_LO, CQ_BASE[31:0]);
    reg_expect(REG_CQ_TAIL, 32'd0);
    reg_write(REG_INT_STATUS, 32'hF);
    reg_expect(REG_INT_STATUS, 32'h8);
    base_requests = rd_requests[0];
    ring_normal(desc, 32'h801);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    repeat (200) @(negedge clk);
    if (rd_requests[0] != base_requests) begin
      fail("ring fetched after a fatal error");
    end
    if (!irq) begin
      fail("interrupt dropped while fatal");
    end

    // reset clears the fatal state
    write_error[beat_index(CQ_BASE)] = 1'b0;
    apply_reset();
    rst_n = 1'b1;
    reg_expect(REG_STATUS, 32'h0);
    reg_expect(REG_INT_STATUS, 32'h0);

    // after a fatal error, jobs running and read ahead still end and free their clusters
    $display("tb_cmd: cycle %0d: fatal error with jobs running and read ahead", cycle);
    setup_rings();
    reg_write(REG_INT_ENABLE, 32'h8);
    normal_slot = 0;
    run_cycles = 400;
    for (int e = 0; e < 16; e++) read_error[beat_index(NQ_BASE+48'(32*e))] = 1'b0;
    write_error[beat_index(CQ_BASE)] = 1'b1;
    for (int d = 0; d < 10; d++) begin
      desc = desc_default(48'h3_C000 + 48'(d * 48'h400), 1, 4);
      write_desc(desc);
      ring_normal(desc, 32'h900 + 32'(d));
    end
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    while (!irq && cycle < CYCLE_LIMIT) @(negedge clk);
    base_requests = entry_requests[0];
    busy_clusters = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      reg_read(REG_CLUSTER_STATUS + 16'(4 * c), value);
      busy_clusters += int'(value[0]);
    end
    $display("tb_cmd: %0d clusters busy when the record write failed", busy_clusters);
    if (busy_clusters < 2) fail("fewer than two jobs running at the fatal error");
    repeat (4000) @(negedge clk);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      reg_read(REG_CLUSTER_STATUS + 16'(4 * c), value);
      if (value[0]) fail($sformatf("cluster %0d still busy after the fatal error", c));
    end
    reg_expect(REG_STATUS, 32'h1);
    reg_expect(REG_CQ_TAIL, 32'd0);
    if (records_written != 1) fail($sformatf("%0d records written, expected 1", records_written));
    if (entry_requests[0] != base_requests) fail("ring entry read after the fatal error");
    busy_clusters = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) busy_clusters += starts_seen[c];
    $display("tb_cmd: %0d jobs started of %0d ring entries read", busy_clusters,
             entry_requests[0]);
    if (busy_clusters != entry_requests[0] || busy_clusters < 5) begin
      fail($sformatf("%0d jobs ran, expected those read before the fatal error", busy_clusters));
    end
    write_error[beat_index(CQ_BASE)] = 1'b0;
    apply_reset();
    rst_n = 1'b1;
    run_cycles = 40;

    // a doorbell that moves TAIL by three reads all three entries before the first returns
    $display("tb_cmd: cycle %0d: doorbell moving TAIL by three", cycle);
    setup_rings();
    normal_slot = 0;
    records = 0;
    fetch_slot = normal_slot;
    for (int d = 0; d < 3; d++) begin
      descs[d] = desc_default(48'h3_6000 + 48'(d * 48'h100), 1, 4);
      write_desc(descs[d]);
      ring_normal(descs[d], 32'h470 + 32'(d));
    end
    entry_log.delete();
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    repeat (READ_LATENCY - 8) @(negedge clk);
    if (entry_log.size() != 3) fail($sformatf("%0d entries read ahead, expected 3", entry_log.size()));
    foreach (entry_log[i]) begin
      if (entry_log[i] != NQ_BASE + 48'(32 * ((fetch_slot + i) % 16))) begin
        fail($sformatf("entry read %0d at 0x%0h, out of ring order", i, entry_log[i]));
      end
    end
    wait_tail((records + 3) % 8);
    records += 3;
    for (int d = 0; d < 3; d++) check_record(32'h470 + 32'(d), STATUS_OK, CLASS_NORMAL);
    reg_write(REG_INT_STATUS, 32'hF);

    // A stream error ends a job while the next one is loaded behind it on the same
    // cluster. The next job starts in the cycle after the end, while the old error is
    // still on its way back, and must not take it as its own.
    $display("tb_cmd: cycle %0d: a stream error, then the loaded job at once", cycle);
    clear_records();
    run_cycles = 2000;
    descs[0] = desc_default(48'h1_F000, 1, 3);
    descs[1] = desc_default(48'h1_F800, 1, 3);
    write_desc(descs[0]);
    write_desc(descs[1]);
    ring_normal(descs[0], 32'h510);
    ring_normal(descs[1], 32'h511);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    while (job_start.valid !== 1'b1) begin
      @(negedge clk);
    end
    restart_flush = '0;
    restart_gap = 0;
    while (dut.u_jobs.loaded_q == '0) begin
      @(negedge clk);
    end
    run_cycles = 400;
    inject_err = '1;
    repeat (CTL_LATENCY + 2) @(negedge clk);
    inject_err = '0;
    wait_tail((records + 2) % 8);
    records += 2;
    check_record(32'h510, STATUS_STREAM, CLASS_NORMAL);
    check_record(32'h511, STATUS_OK, CLASS_NORMAL);
    if (restart_gap != 1) begin
      fail($sformatf("the loaded job started %0d cycles after the flush, expected 1",
                     restart_gap));
    end
    run_cycles = 40;
    reg_write(REG_INT_STATUS, 32'hF);

    // The same restart with a second job that has no write streams, so the DMA reports its
    // writes done at once. Only the guard keeps the controller from reading the idle
    // configuration that the cluster showed before the start took effect.
    $display("tb_cmd: cycle %0d: a restart at once with no DMA writes and a long run", cycle);
    clear_records();
    run_cycles = 2000;
    descs[0] = desc_default(48'h1_E000, 1, 3);
    descs[1] = desc_default(48'h1_E800, 1, 3);
    write_desc(descs[0]);
    write_desc(descs[1]);
    ring_normal(descs[0], 32'h520);
    ring_normal(descs[1], 32'h521);
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    while (job_start.valid !== 1'b1) begin
      @(negedge clk);
    end
    restart_flush = '0;
    restart_gap = 0;
    while (dut.u_jobs.loaded_q == '0) begin
      @(negedge clk);
    end
    run_cycles = 400;
    no_dma_writes = 1'b1;
    inject_err = '1;
    repeat (CTL_LATENCY + 2) @(negedge clk);
    inject_err = '0;
    while (restart_gap == 0) begin
      @(negedge clk);
    end
    repeat (CTL_LATENCY + 1) @(negedge clk);
    early_end_check = 1'b1;
    wait_tail((records + 2) % 8);
    records += 2;
    check_record(32'h520, STATUS_STREAM, CLASS_NORMAL);
    check_record(32'h521, STATUS_OK, CLASS_NORMAL);
    if (restart_gap != 1) begin
      fail($sformatf("the loaded job started %0d cycles after the flush, expected 1",
                     restart_gap));
    end
    no_dma_writes = 1'b0;
    early_end_check = 1'b0;
    run_cycles = 40;
    reg_write(REG_INT_STATUS, 32'hF);

    // the busy bits hold from the entry read to the publication of the record, through every
    // hand-over between the units
    $display("tb_cmd: cycle %0d: busy bits from entry read to record", cycle);
    setup_rings();
    normal_slot = 0;
    urgent_slot = 0;
    records = 0;
    clear_records();
    for (int n = 1; n <= 2; n++) begin
      for (int d = 0; d < n; d++) begin
        descs[d] = desc_default(48'h3_6000 + 48'(d * 48'h100), 1, 3);
        write_desc(descs[d]);
        ring_normal(descs[d], 32'hA00 + 32'(d));
      end
      busy_arm();
      reg_write(REG_NQ_TAIL, 32'(normal_slot));
      busy_poll((records + n) % 8, $sformatf("%0d normal jobs", n));
      records += n;
      for (int d = 0; d < n; d++) check_record(32'hA00 + 32'(d), STATUS_OK, CLASS_NORMAL);
      clear_records();
      for (int d = 0; d < n; d++) begin
        descs[d] = desc_default(48'h3_6800 + 48'(d * 48'h100), 1, 3);
        write_desc(descs[d]);
        put_entry(CLASS_URGENT, urgent_slot % 8, descs[d], 32'hA10 + 32'(d));
        urgent_slot++;
      end
      busy_arm();
      reg_write(REG_UQ_TAIL, 32'(urgent_slot % 8));
      busy_poll((records + n) % 8, $sformatf("%0d urgent jobs", n));
      records += n;
      for (int d = 0; d < n; d++) check_record(32'hA10 + 32'(d), STATUS_OK, CLASS_URGENT);
      clear_records();
    end
    for (int d = 0; d < 2; d++) begin
      descs[d] = desc_default(48'h3_7000 + 48'(d * 48'h100), 1, 4);
      descs[d].bad_unit = 2;
      write_desc(descs[d]);
    end
    ring_normal(descs[0], 32'hA20);
    put_entry(CLASS_URGENT, urgent_slot % 8, descs[1], 32'hA21);
    urgent_slot++;
    busy_arm();
    reg_write(REG_NQ_TAIL, 32'(normal_slot));
    reg_write(REG_UQ_TAIL, 32'(urgent_slot % 8));
    busy_poll((records + 2) % 8, "rejected jobs");
    records += 2;
    check_record(32'hA20, STATUS_DESCRIPTOR, CLASS_NORMAL);
    check_record(32'hA21, STATUS_DESCRIPTOR, CLASS_URGENT);
    reg_write(REG_INT_STATUS, 32'hF);

    // a SIZE write with enable clear clears HEAD and TAIL, or CQ_TAIL, for good, while entries
    // read and records written before it are still in flight
    $display("tb_cmd: cycle %0d: NQ_SIZE written while four entry reads are in flight", cycle);
    size_write_behind_entries(4, 32'hB00);
    reg_expect(REG_NQ_HEAD, 32'd0);
    reg_expect(REG_NQ_TAIL, 32'd0);
    wait_tail((records + 4) % 8);
    records += 4;
    for (int d = 0; d < 4; d++) check_record(32'hB00 + 32'(d), STATUS_OK, CLASS_NORMAL);
    reg_expect(REG_NQ_HEAD, 32'd0);
    reg_expect(REG_NQ_TAIL, 32'd0);
    repeat (80) @(negedge clk);
    reg_expect(REG_STATUS, 32'd0);
    desc = desc_default(48'h3_8800, 1, 3);
    write_desc(desc);
    put_entry(CLASS_NORMAL, 0, desc, 32'hB10);
    entry_log.delete();
    reg_write(REG_CONTROL, 32'd1);
    reg_write(REG_NQ_TAIL, 32'd1);
    wait_tail((records + 1) % 8);
    records += 1;
    check_record(32'hB10, STATUS_OK, CLASS_NORMAL);
    if (entry_log.size() != 1 || entry_log[0] != NQ_BASE) begin
      fail("the first entry of the new ring was not read at index 0");
    end
    reg_expect(REG_NQ_HEAD, 32'd1);

    // an entry read in flight across SIZE and BASE writes reports the address it was read from
    $display("tb_cmd: cycle %0d: a failed entry read behind NQ_SIZE and NQ_BASE writes", cycle);
    read_error[beat_index(NQ_BASE+48'd64)] = 1'b1;
    size_write_behind_entries(3, 32'hB40);
    reg_write(REG_NQ_BASE_LO, NQ_BASE[31:0] + 32'h400);
    wait_tail(3);
    records = 3;
    check_record(32'hB40, STATUS_OK, CLASS_NORMAL);
    check_record(32'hB41, STATUS_OK, CLASS_NORMAL);
    fetch_slot = 8;
    for (int r = 0; r < 3; r++) begin
      record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*r))]);
      if (record.status == STATUS_FETCH) fetch_slot = r;
    end
    if (fetch_slot == 8) begin
      fail("no STATUS_FETCH record for the entry read behind a SIZE write");
    end
    record = fb_record_t'(mem[beat_index(CQ_BASE+48'(32*fetch_slot))]);
    if ({record.err_addr_hi[15:0], record.err_addr_lo} != NQ_BASE + 48'd64) begin
      fail($sformatf("entry read behind a SIZE write reported err_addr %h, expected %h",
                     {record.err_addr_hi[15:0], record.err_addr_lo}, NQ_BASE + 48'd64));
    end
    reg_expect(REG_NQ_HEAD, 32'd0);
    reg_expect(REG_NQ_TAIL, 32'd0);
    read_error[beat_index(NQ_BASE+48'd64)] = 1'b0;
    reg_write(REG_NQ_BASE_LO, NQ_BASE[31:0]);
    reg_write(REG_INT_STATUS, 32'hF);

    $display("tb_cmd: cycle %0d: an entry reaching the front end around NQ_SIZE's clear", cycle);
    for (int after_clear = -3; after_clear <= 4; after_clear++) begin
      nq_size_round(after_clear);
    end

    $display("tb_cmd: cycle %0d: CQ_SIZE written around a record's issue and response", cycle);
    setup_rings();
    normal_slot = 0;
    for (int offset = -1; offset <= 1; offset++) begin
      cq_size_round(1'b0, offset);
    end
    for (int offset = -3; offset <= 1; offset++) begin
      cq_size_round(1'b1, offset);
    end
    reg_write(REG_INT_STATUS, 32'hF);

    // a failed record write names its own slot, also after the ring was cleared under it
    $display("tb_cmd: cycle %0d: a failed record write behind a CQ_SIZE write", cycle);
    cq_size_round(1'b1, -2, 1'b1);
    apply_reset();
    rst_n = 1'b1;

    // a descriptor read error is reported with the address of its burst, not of its beat
    $display("tb_cmd: cycle %0d: descriptor read errors inside a burst", cycle);
    setup_rings();
    normal_slot = 0;
    records = 0;
    clear_records();
    begin
      logic [47:0] error_beat[3];
      logic [47:0] error_burst[3];
      // 60 entries at 0x4C3200: two bursts of eight beats, SLVERR on beat 5 of the first
      descs[0] = desc_default(48'h4C_3200, 1, 60);
      error_beat[0] = 48'h4C_32A0;
      error_burst[0] = 48'h4C_3200;
      // 60 entries at 0x4C3460: bursts of five, eight and three beats, an error in the second
      descs[1] = desc_default(48'h4C_3460, 1, 60);
      error_beat[1] = 48'h4C_3540;
      error_burst[1] = 48'h4C_3500;
      // four entries at 0x4C3760: one burst of two beats, an error on the second
      descs[2] = desc_default(48'h4C_3760, 1, 4);
      error_beat[2] = 48'h4C_3780;
      error_burst[2] = 48'h4C_3760;
      for (int d = 0; d < 3; d++) begin
        write_desc(descs[d]);
        read_error[beat_index(error_beat[d])] = 1'b1;
        ring_normal(descs[d], 32'hC00 + 32'(d));
      end
      reg_write(REG_NQ_TAIL, 32'(normal_slot));
      wait_tail((records + 3) % 8);
      records += 3;
      for (int d = 0; d < 3; d++) begin
        check_record(32'hC00 + 32'(d), STATUS_FETCH, CLASS_NORMAL);
        if (record_err_addr(32'hC00 + 32'(d)) != error_burst[d]) begin
          fail($sformatf("descriptor read error at 0x%0h reported at 0x%0h, expected its burst 0x%0h",
                         error_beat[d], record_err_addr(32'hC00 + 32'(d)), error_burst[d]));
        end
        read_error[beat_index(error_beat[d])] = 1'b0;
      end
    end
    reg_write(REG_INT_STATUS, 32'hF);

    $display("tb_cmd: urgent doorbell to entry request %0d cycles", urgent_latency);
    if (errors == 0) begin
      $display("PASS tb_cmd");
    end else begin
      $display("FAIL tb_cmd: %0d errors", errors);
    end
    $finish;
  end

endmodule

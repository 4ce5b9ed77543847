`timescale 1ns / 1ps

module tb_dma;
  import fb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned PHASE_CYCLES = 60000;
  localparam int unsigned NUM_TILE_REGIONS = NUM_CLUSTERS * NUM_TILES * NUM_REGIONS;
  localparam int unsigned CMD_KEY = 10000;
  localparam int unsigned URGENT_OTHER_CAP = CLASS_TAG_CAP - ENTRY_TAGS;
  localparam int unsigned SHARED_TAGS = NUM_TAGS - ENTRY_TAGS;

  // error windows of the memory model
  localparam longint unsigned R_SLVERR_BASE = 64'h0000_E000_0000;
  localparam longint unsigned R_DECERR_BASE = 64'h0000_E100_0000;
  localparam longint unsigned B_SLVERR_BASE = 64'h0000_E200_0000;
  localparam longint unsigned B_DECERR_BASE = 64'h0000_E300_0000;
  localparam longint unsigned WINDOW_BYTES = 64'h0001_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_dma: watchdog expired at cycle %0d", cycle);
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("tb_dma: %s (cycle %0d)", what, cycle);
  endtask

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // memory image: every 64-bit word is a function of its address
  function automatic logic [63:0] mem_word(input longint unsigned addr);
    logic [47:0] a;
    a = addr[47:0];
    return {a[31:0] ^ 32'h9E37_79B9, 16'hC0DE, a[47:32]};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] mem_beat(input longint unsigned addr);
    logic [AXI_DATA_W-1:0] beat;
    for (int k = 0; k < 4; k++) begin
      beat[k*64+:64] = mem_word(addr + 64'(8 * k));
    end
    return beat;
  endfunction

  function automatic logic [1:0] read_resp(input longint unsigned addr);
    if (addr >= R_SLVERR_BASE && addr < R_SLVERR_BASE + WINDOW_BYTES) return 2'b10;
    if (addr >= R_DECERR_BASE && addr < R_DECERR_BASE + WINDOW_BYTES) return 2'b11;
    return 2'b00;
  endfunction

  function automatic logic [1:0] write_resp(input longint unsigned addr);
    if (addr >= B_SLVERR_BASE && addr < B_SLVERR_BASE + WINDOW_BYTES) return 2'b10;
    if (addr >= B_DECERR_BASE && addr < B_DECERR_BASE + WINDOW_BYTES) return 2'b11;
    return 2'b00;
  endfunction

  // device under test
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic arready_port;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  fb_cmd_rd_req_t [1:0] cmd_entry_req;
  logic [1:0] cmd_entry_ready;
  fb_cmd_rd_req_t [1:0] cmd_desc_req;
  logic [1:0] cmd_desc_ready;
  fb_cmd_rd_beat_t [1:0] cmd_rd_beat;
  fb_cmd_wr_req_t cmd_wr_req;
  logic cmd_wr_ready;
  fb_cmd_wr_rsp_t cmd_wr_rsp;
  fb_job_start_t job_start;
  logic job_discard;
  logic [JOB_W-1:0] job_discard_job;
  // the discard as the clusters see it, with their flush, after the control latency
  logic [CTL_LATENCY-1:0] discard_pipe;
  logic [CTL_LATENCY-1:0][JOB_W-1:0] discard_job_pipe;
  logic flush_discard;
  logic [JOB_W-1:0] flush_discard_job;
  logic [NUM_JOBS-1:0] job_idle;
  logic [NUM_JOBS-1:0] job_writes_done;
  logic [NUM_JOBS-1:0] job_active;
  fb_dma_err_t dma_err;
  fb_rd_stream_cfg_t [NUM_CLUSTERS-1:0][RD_STREAMS-1:0] rd_stream;
  fb_wr_stream_cfg_t [NUM_CLUSTERS-1:0][WR_STREAMS-1:0] wr_stream;
  fb_stream_table_t [NUM_CLUSTERS-1:0] stream_table;
  fb_array_count_t [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count;
  fb_tile_fill_t [NUM_CLUSTERS-1:0][NUM_TILES-1:0] fill;
  logic [NUM_CLUSTERS-1:0][NUM_TILES-1:0] fill_credit;
  fb_tile_pop_t [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain;
  logic [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain_credit;
  fb_tile_rsp_t [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain_rsp;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_valid;
  fb_gather_req_t [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_req;
  logic [NUM_CLUSTERS-1:0][NUM_GATHERS-1:0] gather_ready;

  fb_dma dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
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
      .m_axi_arready_i  (arready_port),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .cmd_entry_req_i  (cmd_entry_req),
      .cmd_entry_ready_o(cmd_entry_ready),
      .cmd_desc_req_i   (cmd_desc_req),
      .cmd_desc_ready_o (cmd_desc_ready),
      .cmd_rd_beat_o    (cmd_rd_beat),
      .cmd_wr_req_i     (cmd_wr_req),
      .cmd_wr_ready_o   (cmd_wr_ready),
      .cmd_wr_rsp_o     (cmd_wr_rsp),
      .job_start_i      (job_start),
      .job_discard_i    (job_discard),
      .job_discard_job_i(job_discard_job),
      .job_idle_o       (job_idle),
      .job_writes_done_o(job_writes_done),
      .job_active_o     (job_active),
      .err_o            (dma_err),
      .table_i          (stream_table),
      .array_count_i    (array_count),
      .fill_o           (fill),
      .fill_credit_i    (fill_credit),
      .drain_o          (drain),
      .drain_credit_i   (drain_credit),
      .drain_rsp_i      (drain_rsp),
      .gather_valid_i   (gather_valid),
      .gather_req_i     (gather_req),
      .gather_ready_o   (gather_ready),
      .urgent_clusters_i(URGENT_CLUSTERS_RESET)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_pipe <= '0;
      discard_job_pipe <= '0;
    end else begin
      discard_pipe <= {discard_pipe[CTL_LATENCY-2:0], job_discard};
      discard_job_pipe <= {discard_job_pipe[CTL_LATENCY-2:0], job_discard_job};
    end
  end

  assign flush_discard = discard_pipe[CTL_LATENCY-1];
  assign flush_discard_job = discard_job_pipe[CTL_LATENCY-1];

  // memory model settings, changed per phase
  int unsigned lat_min = 100;
  int unsigned lat_max = 400;
  bit reorder = 1'b1;
  int unsigned arready_rate = 80;
  int unsigned awready_rate = 80;
  int unsigned wready_rate = 80;
  int unsigned fill_rate = 60;
  int unsigned drain_rate = 70;
  int unsigned r_rate = 100;
  int unsigned gather_rate = 70;
  int unsigned writer_rate = 60;
  bit [NUM_CLUSTERS-1:0] fill_hold = '0;

  function automatic longint unsigned latency();
    return longint'($urandom_range(lat_max, lat_min));
  endfunction

  // address ranges of the streams, for the tag-cap checks
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int key;
  } range_t;
  range_t ranges[$];

  function automatic int stream_key(input longint unsigned addr, input logic urgent);
    foreach (ranges[i]) begin
      if (addr >= ranges[i].lo && addr < ranges[i].hi) return ranges[i].key;
    end
    return CMD_KEY + int'(urgent);
  endfunction

  // read side of the memory model
  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int sent;
    longint unsigned ready;
    int key;
    logic urgent;
    logic entry;
  } rd_burst_t;

  typedef struct {
    int unsigned cycle;
    logic urgent;
    int key;
    longint unsigned addr;
  } ar_log_t;

  // bursts every live gather stream must issue, in order
  typedef struct {
    longint unsigned addr;
    int beats;
    logic urgent;
  } burst_t;

  rd_burst_t rd_q[$];
  burst_t burst_expect[int][$];
  bit gather_live[int];
  int unsigned gather_bursts = 0;
  ar_log_t ar_log[$];
  bit id_busy[NUM_TAGS];
  int out_key[int];
  int unsigned out_normal = 0;
  int unsigned out_urgent = 0;
  int unsigned out_urgent_fill = 0;
  int unsigned max_urgent_seen = 0;
  int unsigned max_urgent_other_seen = 0;
  bit entry_addrs[longint unsigned];
  // tags held from the address until the DMA frees them, by the kind recorded at the address
  int tag_kind[NUM_TAGS];
  int unsigned held_normal = 0;
  int unsigned held_urgent = 0;
  int unsigned held_urgent_other = 0;
  int unsigned max_key_seen = 0;
  int unsigned max_normal_seen = 0;

  // a fixed ARREADY wait on every address when arready_wait is set
  int arready_wait = -1;
  int unsigned ar_age = 0;
  assign arready_port = (arready_wait >= 0) ? rst_n && (ar_age >= arready_wait) : arready;

  always @(posedge clk) begin
    if (!rst_n || !arvalid || arready_port) begin
      ar_age <= 0;
    end else begin
      ar_age <= ar_age + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
    end else begin
      int eligible[$];
      eligible.delete();
      if (arvalid && arready_port) begin
        rd_burst_t b;
        longint unsigned a;
        a = 64'(araddr);
        if (arsize != 3'd5 || arburst != 2'b01 || arlock || arcache != 0 || arprot != 0) begin
          fail("AR attributes");
        end
        if (a[4:0] != 0 || (int'(a[7:5]) + int'(arlen)) > 7) begin
          fail($sformatf("AR burst %h len %0d crosses a 256-byte boundary", a, arlen));
        end
        if (id_busy[arid]) fail($sformatf("AR id %0d reused while in flight", arid));
        if (arqos != {3'b000, arqos[0]}) fail("AR qos");
        b.id = int'(arid);
        b.addr = a;
        b.beats = int'(arlen) + 1;
        b.sent = 0;
        b.ready = longint'(cycle) + latency();
        b.urgent = arqos[0];
        b.key = stream_key(a, arqos[0]);
        b.entry = b.urgent && b.key >= CMD_KEY && entry_addrs.exists(a);
        rd_q.push_back(b);
        ar_log.push_back('{cycle, arqos[0], b.key, a});
        id_busy[arid] = 1'b1;
        if (!out_key.exists(b.key)) out_key[b.key] = 0;
        out_key[b.key]++;
        if (b.key < CMD_KEY && out_key[b.key] > int'(max_key_seen)) max_key_seen = out_key[b.key];
        if (gather_live.exists(b.key) && gather_live[b.key]) begin
          gather_bursts++;
          if (burst_expect[b.key].size() == 0) begin
            fail($sformatf("unexpected gather burst %h of stream %0d", a, b.key));
          end else begin
            burst_t e;
            e = burst_expect[b.key].pop_front();
            if (e.addr != a || e.beats != b.beats || e.urgent != b.urgent) begin
              fail($sformatf(
                   "gather burst %h of %0d beats urgent %0d, expected %h of %0d urgent %0d",
                   a,
                   b.beats,
                   b.urgent,
                   e.addr,
                   e.beats,
                   e.urgent
                   ));
            end
          end
        end
        if (b.key < CMD_KEY && out_key[b.key] > STREAM_TAG_CAP) begin
          fail($sformatf("stream %0d holds %0d tags", b.key, out_key[b.key]));
        end
        if (b.urgent) begin
          out_urgent++;
          if (b.key < CMD_KEY) out_urgent_fill++;
        end else begin
          out_normal++;
        end
        tag_kind[arid] = b.urgent ? (b.entry ? 2 : 1) : 0;
        if (b.urgent) begin
          held_urgent++;
          if (!b.entry) held_urgent_other++;
          if (held_urgent > max_urgent_seen) max_urgent_seen = held_urgent;
          if (held_urgent_other > max_urgent_other_seen) max_urgent_other_seen = held_urgent_other;
        end else begin
          held_normal++;
          if (held_normal > max_normal_seen) max_normal_seen = held_normal;
        end
        if (held_normal > CLASS_TAG_CAP) fail("more than 56 normal tags held");
        if (held_urgent > CLASS_TAG_CAP) fail("more than 56 urgent tags held");
        if (held_urgent_other > URGENT_OTHER_CAP) fail("urgent reads took a kept tag");
        if (held_normal + held_urgent_other > SHARED_TAGS) fail("a kept tag was taken");
      end
      if (axi_ready_up && !rready) fail("RREADY low");
      arready <= chance(arready_rate);

      // next read beat, bursts interleaved and reordered across IDs
      rvalid  <= 1'b0;
      foreach (rd_q[i]) begin
        if (rd_q[i].ready <= longint'(cycle)) begin
          eligible.push_back(i);
          if (!reorder) break;
        end
      end
      if (eligible.size() != 0 && (r_rate >= 100 || chance(r_rate))) begin
        int i;
        rd_burst_t b;
        i = reorder ? eligible[$urandom_range(eligible.size()-1, 0)] : eligible[0];
        b = rd_q[i];
        rvalid <= 1'b1;
        rid <= AXI_ID_W'(b.id);
        rdata <= mem_beat(b.addr + 64'(32 * b.sent));
        rresp <= read_resp(b.addr);
        rlast <= (b.sent == b.beats - 1);
        rd_q[i].sent++;
        if (b.sent == b.beats - 1) begin
          id_busy[b.id] = 1'b0;
          out_key[b.key]--;
          if (b.urgent) begin
            out_urgent--;
            if (b.key < CMD_KEY) out_urgent_fill--;
          end else begin
            out_normal--;
          end
          rd_q.delete(i);
        end
      end
    end
  end

  // tags the DMA frees, observed at its tag table
  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < NUM_TAGS; g++) begin
        if (dut.u_tags.free_onehot[g]) begin
          if (tag_kind[g] == 0) begin
            held_normal--;
          end else begin
            held_urgent--;
            if (tag_kind[g] == 1) held_urgent_other--;
          end
        end
      end
    end
  end

  // urgent deliveries in a row past a ready normal beat, by the class recorded at the address
  int unsigned urgent_run = 0;
  int unsigned urgent_run_max = 0;
  int unsigned normal_after_run = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      bit normal_ready;
      bit urgent_gnt;
      bit normal_gnt;
      normal_ready = 1'b0;
      urgent_gnt   = 1'b0;
      normal_gnt   = 1'b0;
      for (int g = 0; g < NUM_TAGS; g++) begin
        if (dut.u_tags.req_o[g] && tag_kind[g] == 0) normal_ready = 1'b1;
        if (dut.deliver_gnt[g] && tag_kind[g] != 0) urgent_gnt = 1'b1;
        if (dut.deliver_gnt[g] && tag_kind[g] == 0) normal_gnt = 1'b1;
      end
      if (normal_gnt) begin
        if (urgent_run == 15) normal_after_run++;
        urgent_run = 0;
      end else if (urgent_gnt && normal_ready) begin
        urgent_run++;
        if (urgent_run > urgent_run_max) urgent_run_max = urgent_run;
        if (urgent_run > 15) fail("more than 15 urgent beats in a row past a ready normal beat");
      end
    end
  end

  // write side of the memory model
  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int got;
  } wr_burst_t;

  typedef struct {
    longint unsigned ready;
    logic [1:0] resp;
  } b_entry_t;

  typedef struct {
    int unsigned cycle;
    logic urgent;
    longint unsigned addr;
    int beats;
    int unsigned start;
    int in_flight;
  } aw_log_t;

  wr_burst_t aw_q[$];
  b_entry_t b_q[2][$];
  aw_log_t aw_log[$];
  logic [7:0] wmem[longint unsigned];
  int unsigned w_beats = 0;
  int unsigned w_last_cycle = 0;
  // W beats of a rate phase, each with its cycle and burst address
  bit w_log_on = 1'b0;
  int unsigned w_log_cycle[$];
  longint unsigned w_log_addr[$];
  int unsigned aw_start = 0;
  bit aw_waiting = 1'b0;
  // bursts of each ID from AW to B, extra response latency per ID
  int b_flight[2] = '{0, 0};
  int b_flight_max[2] = '{0, 0};
  int unsigned b_last_cycle[2] = '{0, 0};
  int unsigned b_hold[2] = '{0, 0};
  int unsigned b_hold_once[2] = '{0, 0};

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
    end else begin
      if (awvalid && awready) begin
        wr_burst_t w;
        longint unsigned a;
        a = 64'(awaddr);
        if (awsize != 3'd5 || awburst != 2'b01 || awlock || awcache != 0 || awprot != 0) begin
          fail("AW attributes");
        end
        if (a[4:0] != 0 || (int'(a[7:5]) + int'(awlen)) > 7) begin
          fail($sformatf("AW burst %h len %0d crosses a 256-byte boundary", a, awlen));
        end
        if (awid > 1 || awqos != {3'b000, awid[0]}) fail("AW id or qos");
        w.id = int'(awid);
        w.addr = a;
        w.beats = int'(awlen) + 1;
        w.got = 0;
        aw_q.push_back(w);
        b_flight[awid[0]]++;
        if (b_flight[awid[0]] > b_flight_max[awid[0]]) b_flight_max[awid[0]] = b_flight[awid[0]];
        aw_log.push_back('{cycle, awid[0], a, int'(awlen) + 1, aw_waiting ? aw_start : cycle,
                         b_flight[awid[0]]});
        if (aw_q.size() > MAX_WR_OUTSTANDING) fail("more than two bursts with W outstanding");
      end
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          fail("W beat without an address");
        end else begin
          wr_burst_t w;
          w = aw_q[0];
          for (int i = 0; i < AXI_STRB_W; i++) begin
            if (wstrb[i]) wmem[w.addr+64'(32*w.got+i)] = wdata[i*8+:8];
          end
          if (wlast != (w.got == w.beats - 1)) fail("WLAST misplaced");
          if (!wlast && wstrb != '1) fail("partial WSTRB before the last beat");
          aw_q[0].got++;
          w_beats++;
          w_last_cycle = cycle;
          if (w_log_on) begin
            w_log_cycle.push_back(cycle);
            w_log_addr.push_back(w.addr);
          end
          if (wlast) begin
            b_q[w.id].push_back(
                '{longint'(cycle) + latency() + longint'(b_hold[w.id] + b_hold_once[w.id]),
                write_resp(w.addr)});
            b_hold_once[w.id] = 0;
            void'(aw_q.pop_front());
          end
        end
      end
      // the cycle each address first appeared on AW
      if (awvalid && !awready && !aw_waiting) begin
        aw_waiting = 1'b1;
        aw_start   = cycle;
      end else if (awvalid && awready) begin
        aw_waiting = 1'b0;
      end
      awready <= chance(awready_rate);
      // the slave waits for the address before it takes data
      wready  <= chance(wready_rate) && (aw_q.size() != 0);

      if (bvalid && bready) begin
        bvalid <= 1'b0;
        b_flight[bid[0]]--;
        b_last_cycle[bid[0]] = cycle;
      end
      if (!bvalid || bready) begin
        int ids[$];
        ids.delete();
        for (int i = 0; i < 2; i++) begin
          if (b_q[i].size() != 0 && b_q[i][0].ready <= longint'(cycle)) ids.push_back(i);
        end
        if (ids.size() != 0) begin
          int i;
          b_entry_t e;
          i = ids[$urandom_range(ids.size()-1, 0)];
          e = b_q[i].pop_front();
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(i);
          bresp <= e.resp;
        end
      end
    end
  end

  // tile fill clients and the expected words of every input region
  logic [63:0] expect_q[NUM_TILE_REGIONS][$];
  int cluster_job[NUM_CLUSTERS];
  logic [NUM_CLUSTERS-1:0][NUM_TILES-1:0] fill_enable;
  int unsigned appends = 0;
  int unsigned stale_appends = 0;

  function automatic int region_index(input int c, input int t, input int r);
    return (c * NUM_TILES + t) * NUM_REGIONS + r;
  endfunction

  // the tile end of each fill port: a queue of TILE_PORT_DEPTH words, its head granted at random,
  // a credit back a cycle after each grant, all of it emptied by the cluster's flush
  fb_tile_fill_t fill_queue[NUM_CLUSTERS][NUM_TILES][$];
  int unsigned fill_port_words = 0;
  int unsigned ends_with_fills_queued = 0;
  int unsigned ends_with_pops_out = 0;

  function automatic bit cluster_flushed(input int c);
    return flush_discard && cluster_job[c] == int'(flush_discard_job);
  endfunction

  // The clusters' table ports. Each stand-in copies the tables that the test holds for the
  // cluster, from the start as the cluster's units take it, and stops at the cluster's flush.
  // The stand-ins keep the job number that reached each cluster, since the test moves
  // cluster_job on at the port, ahead of the flush of the job before.
  fb_job_start_t [CTL_LATENCY-1:0] cluster_start_pipe;
  logic [NUM_CLUSTERS-1:0][JOB_W-1:0] table_job;
  logic [NUM_CLUSTERS-1:0] cluster_start;
  logic [NUM_CLUSTERS-1:0] cluster_flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      cluster_start_pipe <= '0;
      table_job <= '0;
    end else begin
      cluster_start_pipe <= {cluster_start_pipe[CTL_LATENCY-2:0], job_start};
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (cluster_start[c]) table_job[c] <= cluster_start_pipe[CTL_LATENCY-1].job;
      end
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : gen_table
    assign cluster_start[c] = cluster_start_pipe[CTL_LATENCY-1].valid &&
        cluster_start_pipe[CTL_LATENCY-1].clusters[c];
    assign cluster_flush[c] = flush_discard && table_job[c] == flush_discard_job;

    fb_cluster_tables u_tables (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .start_i    (cluster_start[c]),
        .flush_i    (cluster_flush[c]),
        .rd_stream_i(rd_stream[c]),
        .wr_stream_i(wr_stream[c]),
        .table_o    (stream_table[c])
    );
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_enable <= '0;
      fill_credit <= '0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int t = 0; t < NUM_TILES; t++) fill_queue[c][t] = {};
      end
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int t = 0; t < NUM_TILES; t++) begin
          bit granted;
          granted = !cluster_flushed(c) && fill_queue[c][t].size() != 0 && fill_enable[c][t]
              && !fill_hold[c];
          fill_credit[c][t] <= granted;
          if (granted) begin
            fb_tile_fill_t q;
            int idx;
            q   = fill_queue[c][t].pop_front();
            idx = region_index(c, t, int'(q.region));
            appends++;
            if (int'(q.job) != cluster_job[c]) begin
              stale_appends++;
              fail($sformatf(
                   "append of job %0d reached cluster %0d running job %0d", q.job, c, cluster_job[c]
                   ));
            end else if (expect_q[idx].size() == 0) begin
              fail($sformatf("unexpected append to cluster %0d tile %0d region %0d", c, t, q.region
                   ));
            end else begin
              logic [63:0] want;
              want = expect_q[idx].pop_front();
              if (q.wdata !== want) begin
                fail($sformatf(
                     "fill word %h, expected %h (cluster %0d tile %0d region %0d)",
                     q.wdata,
                     want,
                     c,
                     t,
                     q.region
                     ));
              end
            end
          end
          if (cluster_flushed(c)) begin
            if (fill_queue[c][t].size() != 0 || fill[c][t].valid) ends_with_fills_queued++;
            fill_queue[c][t] = {};
          end else if (fill[c][t].valid) begin
            fill_port_words++;
            if (fill_queue[c][t].size() >= TILE_PORT_DEPTH) begin
              fail($sformatf("fill word without a credit, cluster %0d tile %0d", c, t));
            end
            fill_queue[c][t].push_back(fill[c][t]);
          end
          fill_enable[c][t] <= chance(fill_rate);
        end
      end

      // a discard flushes the cluster: its expected words go, later appends are stale
      if (flush_discard) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (cluster_job[c] == int'(flush_discard_job)) begin
            for (int t = 0; t < NUM_TILES; t++) begin
              for (int r = 0; r < NUM_REGIONS; r++) begin
                expect_q[region_index(c, t, r)].delete();
              end
            end
          end
        end
      end
    end
  end

  // gather front ends: rows wait per input, a flush drops those of the ended job
  typedef struct {
    int job;
    int stream;
    longint unsigned addr;
  } row_t;

  row_t row_q[NUM_CLUSTERS][NUM_GATHERS][$];
  int unsigned rows_taken = 0;

  // writers and tile drain clients
  typedef struct {
    int job;
    int c;
    int t;
    int r;
    int writer;
    int array;
    int elem_bytes;
    int elements;
    int words;
    int pushed;
    longint unsigned addr;
    int seed;
    bit active;
    int unsigned final_cycle;
  } writer_t;

  writer_t writers[$];
  logic [63:0] output_q[NUM_TILE_REGIONS][$];
  logic [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain_enable;
  logic [NUM_TILE_REGIONS-1:0] output_ready;
  fb_tile_rsp_t [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain_pipe;
  fb_tile_rsp_t [NUM_CLUSTERS-1:0][NUM_TILES-1:0] drain_read;
  fb_tile_pop_t drain_queue[NUM_CLUSTERS][NUM_TILES][$];

  function automatic logic [63:0] array_word(input int seed, input int i);
    return {16'(seed), 16'(i), 32'(seed * 32'h9E37_79B1 + i * 32'h85EB_CA6B)};
  endfunction

  function automatic logic [7:0] array_byte(input writer_t w, input int i);
    logic [63:0] word;
    word = array_word(w.seed, i / 8);
    return word[(i%8)*8+:8];
  endfunction

  // the tile end of each drain port: a queue of TILE_PORT_DEPTH pops, the head granted while its
  // region holds a word, the word three cycles after the grant, a credit one cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_enable <= '0;
      drain_pipe <= '0;
      drain_read <= '0;
      drain_rsp <= '0;
      drain_credit <= '0;
      output_ready <= '0;
      array_count <= '0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int t = 0; t < NUM_TILES; t++) drain_queue[c][t] = {};
      end
    end else begin
      drain_rsp <= drain_read;
      drain_read <= drain_pipe;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int t = 0; t < NUM_TILES; t++) begin
          bit granted;
          granted = !cluster_flushed(c) && drain_queue[c][t].size() != 0 && drain_enable[c][t]
              && output_ready[region_index(c, t, int'(drain_queue[c][t][0].region))];
          drain_credit[c][t] <= granted;
          drain_pipe[c][t] <= '0;
          if (granted) begin
            fb_tile_pop_t q;
            int idx;
            q   = drain_queue[c][t].pop_front();
            idx = region_index(c, t, int'(q.region));
            if (int'(q.job) != cluster_job[c]) fail("pop of a stale job");
            drain_pipe[c][t].valid <= 1'b1;
            drain_pipe[c][t].rdata <= output_q[idx].pop_front();
          end
          if (cluster_flushed(c)) begin
            // the flush holds back the answers of the two grants before it
            if (drain_queue[c][t].size() != 0 || drain[c][t].valid || drain_pipe[c][t].valid
                || drain_read[c][t].valid) begin
              ends_with_pops_out++;
            end
            drain_queue[c][t] = {};
            drain_read[c][t] <= '0;
            drain_rsp[c][t]  <= '0;
          end else if (drain[c][t].valid) begin
            if (drain_queue[c][t].size() >= TILE_PORT_DEPTH) begin
              fail($sformatf("pop without a credit, cluster %0d tile %0d", c, t));
            end
            drain_queue[c][t].push_back(drain[c][t]);
          end
          drain_enable[c][t] <= chance(drain_rate);
        end
      end

      foreach (writers[i]) begin
        if (writers[i].active && writers[i].pushed < writers[i].words && chance(writer_rate)) begin
          int idx;
          idx = region_index(writers[i].c, writers[i].t, writers[i].r);
          output_q[idx].push_back(array_word(writers[i].seed, writers[i].pushed));
          writers[i].pushed++;
          if (writers[i].pushed == writers[i].words) writers[i].final_cycle = cycle;
        end
        if (writers[i].active) begin
          fb_array_count_t count;
          count.elem_bytes = 3'(writers[i].elem_bytes);
          count.final_count = writers[i].pushed == writers[i].words;
          count.elements = count.final_count ? 32'(writers[i].elements) :
              32'(writers[i].pushed * 8 / writers[i].elem_bytes);
          array_count[writers[i].c][writers[i].writer][writers[i].array] <= count;
        end
      end

      if (flush_discard) begin
        foreach (writers[i]) begin
          if (writers[i].active && writers[i].job == int'(flush_discard_job)) begin
            writers[i].active = 1'b0;
            for (int t = 0; t < NUM_TILES; t++) begin
              for (int r = 0; r < NUM_REGIONS; r++) begin
                output_q[region_index(writers[i].c, t, r)].delete();
              end
            end
            array_count[writers[i].c] <= '0;
          end
        end
      end

      // pops and pushes of this edge are already applied
      for (int i = 0; i < NUM_TILE_REGIONS; i++) begin
        output_ready[i] <= output_q[i].size() != 0;
      end
    end
  end

  // command reads and writes
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic last;
    logic err;
  } cmd_beat_t;

  // by class, then descriptor (0) or ring entry (1): the two kinds may pass each other
  cmd_beat_t cmd_expect[2][2][$];
  logic cmd_wr_expect[2][$];
  int unsigned cmd_beats_seen = 0;
  int unsigned cmd_class_beats[2] = '{0, 0};
  int unsigned cmd_last_beat[2] = '{0, 0};
  int unsigned urgent_desc_first = 0;
  int unsigned cmd_writes_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 2; c++) begin
        if (cmd_rd_beat[c].valid) begin
          int k;
          k = int'(cmd_rd_beat[c].entry);
          cmd_beats_seen++;
          if (c == 1 && urgent_desc_first == 0) urgent_desc_first = cycle;
          cmd_class_beats[c]++;
          cmd_last_beat[c] = cycle;
          if (cmd_expect[c][k].size() == 0) begin
            fail($sformatf("unexpected command beat, entry %0d", k));
          end else begin
            cmd_beat_t e;
            e = cmd_expect[c][k].pop_front();
            if (cmd_rd_beat[c].data !== e.data || cmd_rd_beat[c].last !== e.last ||
                cmd_rd_beat[c].err !== e.err) begin
              fail($sformatf(
                   "command beat of class %0d: last %0d err %0d, expected %0d %0d",
                   c,
                   cmd_rd_beat[c].last,
                   cmd_rd_beat[c].err,
                   e.last,
                   e.err
                   ));
            end
          end
        end
      end
      if (cmd_wr_rsp.valid) begin
        cmd_writes_seen++;
        if (cmd_wr_expect[cmd_wr_rsp.cls].size() == 0) begin
          fail("unexpected command write response");
        end else if (cmd_wr_rsp.err !== cmd_wr_expect[cmd_wr_rsp.cls].pop_front()) begin
          fail("command write response error flag");
        end
      end
    end
  end

  // errors reported by the DMA
  typedef struct {
    int unsigned cycle;
    int job;
    fb_dma_err_e kind;
    longint unsigned addr;
    int in_flight;
  } err_log_t;

  err_log_t err_log[$];
  int unsigned active_seen[NUM_JOBS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (job_active[j]) active_seen[j]++;
        if (job_active[j] && job_idle[j] && !job_start.valid) begin
          fail($sformatf("job %0d active while idle", j));
        end
      end
    end
  end

  // cycles in which a write error waits behind a read error
  int unsigned wr_err_held = 0;
  // RREADY and BREADY rise a cycle after the reset ends
  bit axi_ready_up = 1'b0;
  int unsigned bready_low_run = 0;
  int unsigned bready_low_max = 0;

  always @(posedge clk) begin
    if (rst_n && dma_err.valid) begin
      err_log.push_back('{cycle, int'(dma_err.job), dma_err.kind, 64'(dma_err.addr),
                        b_flight[0] + b_flight[1]});
    end
    if (rst_n && dut.u_wr.wr_err_o.valid && !dut.u_wr.wr_err_taken_i) wr_err_held++;
  end

  // stream set-up
  fb_rd_stream_cfg_t [NUM_CLUSTERS-1:0][RD_STREAMS-1:0] rd_table;
  fb_wr_stream_cfg_t [NUM_CLUSTERS-1:0][WR_STREAMS-1:0] wr_table;

  function automatic longint unsigned fill_base(input int job, input int c, input int s);
    return 64'h0000_1000_0000 + 64'(job) * 64'h0100_0000 + 64'(c) * 64'h0010_0000 +
        64'(s) * 64'h0001_0000;
  endfunction

  function automatic longint unsigned write_base(input int job, input int c, input int s);
    return 64'h0000_8000_0000 + 64'(job) * 64'h0100_0000 + 64'(c) * 64'h0010_0000 +
        64'(s) * 64'h0001_0000;
  endfunction

  task automatic add_fill(input int job, input int c, input int s, input int t, input int r,
                          input longint unsigned addr, input int len);
    longint unsigned first;
    longint unsigned last;
    rd_table[c][s] = '0;
    rd_table[c][s].kind = RD_FILL;
    rd_table[c][s].dst.tile = 2'(t);
    rd_table[c][s].dst.region = 3'(r);
    rd_table[c][s].addr = 48'(addr);
    rd_table[c][s].len = 32'(len);
    first = addr & ~64'h1F;
    last = (addr + 64'(len) + 64'h1F) & ~64'h1F;
    for (longint unsigned a = first; a < last; a += 8) begin
      expect_q[region_index(c, t, r)].push_back(mem_word(a));
    end
    ranges.push_back('{first, last, job * 100 + c * RD_STREAMS + s});
  endtask

  task automatic add_write(input int job, input int c, input int s, input int t, input int r,
                           input int writer, input int array, input int elem_bytes,
                           input int elements, input longint unsigned addr);
    writer_t w;
    wr_table[c][s] = '0;
    wr_table[c][s].enable = 1'b1;
    wr_table[c][s].src.tile = 2'(t);
    wr_table[c][s].src.region = 3'(r);
    wr_table[c][s].writer = 2'(writer);
    wr_table[c][s].array = fb_array_e'(array);
    wr_table[c][s].addr = 48'(addr);
    w.job = job;
    w.c = c;
    w.t = t;
    w.r = r;
    w.writer = writer;
    w.array = array;
    w.elem_bytes = elem_bytes;
    w.elements = elements;
    w.words = (elements * elem_bytes + 7) / 8;
    w.pushed = 0;
    w.addr = addr;
    w.seed = job * 1000 + c * 100 + s;
    w.active = 1'b0;
    w.final_cycle = 0;
    writers.push_back(w);
  endtask

  // gather streams: a row r is read at base + r * stride
  typedef struct {
    int key;
    int t;
    int r;
    int input_index;
    longint unsigned base;
    int row_bytes;
    int stride;
    logic urgent;
  } gather_t;

  gather_t gathers[NUM_CLUSTERS][RD_STREAMS];

  function automatic longint unsigned gather_base(input int job, input int c, input int s);
    return 64'h0000_3000_0000 + 64'(job) * 64'h0100_0000 + 64'(c) * 64'h0010_0000 +
        64'(s) * 64'h0001_0000;
  endfunction

  task automatic add_gather(input int job, input int c, input int s, input int t, input int r,
                            input int input_index, input longint unsigned base,
                            input int array_bytes, input int row_bytes, input int stride,
                            input logic urgent);
    gather_t gs;
    rd_table[c][s] = '0;
    rd_table[c][s].kind = RD_GATHER;
    rd_table[c][s].dst.tile = 2'(t);
    rd_table[c][s].dst.region = 3'(r);
    rd_table[c][s].addr = 48'(base);
    rd_table[c][s].len = 32'(array_bytes);
    rd_table[c][s].gather_src = 8'(input_index);
    rd_table[c][s].row_bytes = 16'(row_bytes);
    rd_table[c][s].stride = 32'(stride);
    gs.key = job * 100 + c * RD_STREAMS + s;
    gs.t = t;
    gs.r = r;
    gs.input_index = input_index;
    gs.base = base;
    gs.row_bytes = row_bytes;
    gs.stride = stride;
    gs.urgent = urgent;
    gathers[c][s] = gs;
    ranges.push_back('{base, base + 64'(array_bytes), gs.key});
    gather_live[gs.key] = 1'b1;
    burst_expect[gs.key].delete();
  endtask

  // hands rows to the gather input; the words and bursts they must give come from the
  // row address alone
  task automatic add_rows(input int job, input int c, input int s, input int refs[$]);
    gather_t gs;
    gs = gathers[c][s];
    foreach (refs[i]) begin
      longint unsigned a;
      longint unsigned row_end;
      a = gs.base + 64'(refs[i]) * 64'(gs.stride);
      row_end = a + 64'(gs.row_bytes);
      row_q[c][gs.input_index].push_back('{job, s, a});
      for (longint unsigned w = a; w < row_end; w += 8) begin
        expect_q[region_index(c, gs.t, gs.r)].push_back(mem_word(w));
      end
      while (a < row_end) begin
        longint unsigned next;
        next = (a | 64'hFF) + 1;
        if (next > row_end) next = row_end;
        burst_expect[gs.key].push_back('{a, int'((next - a) / 32), gs.urgent});
        a = next;
      end
    end
  endtask

  function automatic void random_refs(output int refs[$], input int count, input int rows);
    refs.delete();
    for (int i = 0; i < count; i++) refs.push_back($urandom_range(rows - 1, 0));
  endfunction

  // random fills of one cluster into distinct tile regions
  task automatic random_fills(input int job, input int c, input int streams, input int max_len);
    int used[int];
    for (int s = 0; s < streams; s++) begin
      int t;
      int r;
      do begin
        t = $urandom_range(NUM_TILES - 1, 0);
        r = $urandom_range(3, 0);
      end while (used.exists(
          t * NUM_REGIONS + r
      ));
      used[t*NUM_REGIONS+r] = 1;
      add_fill(job, c, s, t, r, fill_base(job, c, s) + 64'(32 * $urandom_range(7, 0)),
               $urandom_range(max_len, 1));
    end
  endtask

  // called at a falling edge; the tables appear a cycle after the start, earlier than after a
  // swap, which the DMA's later copy allows
  task automatic start_job(input int job, input fb_class_e cls, input logic [3:0] clusters);
    job_start = '0;
    job_start.valid = 1'b1;
    job_start.job = JOB_W'(job);
    job_start.cls = cls;
    job_start.clusters = clusters;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clusters[c]) cluster_job[c] = job;
    end
    @(negedge clk);
    job_start = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clusters[c]) begin
        rd_stream[c] = rd_table[c];
        wr_stream[c] = wr_table[c];
        rd_table[c]  = '0;
        wr_table[c]  = '0;
      end
    end
    foreach (writers[i]) begin
      if (writers[i].job == job && clusters[writers[i].c]) writers[i].active = 1'b1;
    end
    // no gather row reaches the DMA before it has taken the start
    repeat (CTL_LATENCY + 1) @(negedge clk);
  endtask

  // The sweep below must end a job in the exact cycle of a pick it has just seen, which the
  // port cannot do behind its boundary registers. It drives the discard where the registers
  // deliver it, for the DMA and the cluster stand-ins alike.
  task automatic discard_job_now(input int job);
    force dut.discard = 1'b1;
    force dut.discard_job = JOB_W'(job);
    force flush_discard = 1'b1;
    force flush_discard_job = JOB_W'(job);
    @(negedge clk);
    release dut.discard;
    release dut.discard_job;
    release flush_discard;
    release flush_discard_job;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cluster_job[c] == job) cluster_job[c] = -1;
    end
    foreach (gather_live[k]) begin
      if (k / 100 == job) begin
        gather_live[k] = 1'b0;
        burst_expect[k].delete();
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cluster_job[c] == -1) begin
        rd_stream[c] = '0;
        wr_stream[c] = '0;
      end
    end
  endtask

  // called at a falling edge; returns once the discard has reached the DMA and the clusters
  task automatic discard_job(input int job);
    job_discard = 1'b1;
    job_discard_job = JOB_W'(job);
    @(negedge clk);
    job_discard = 1'b0;
    repeat (CTL_LATENCY) @(negedge clk);
    // cleared after the flush edge, so every tile model still sees its job at it
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cluster_job[c] == job) cluster_job[c] = -1;
    end
    foreach (gather_live[k]) begin
      if (k / 100 == job) begin
        gather_live[k] = 1'b0;
        burst_expect[k].delete();
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cluster_job[c] == -1) begin
        rd_stream[c] = '0;
        wr_stream[c] = '0;
      end
    end
  endtask

  function automatic logic fills_done(input logic [3:0] clusters);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clusters[c]) begin
        for (int i = 0; i < NUM_TILES * NUM_REGIONS; i++) begin
          if (expect_q[c*NUM_TILES*NUM_REGIONS+i].size() != 0) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_fills(input logic [3:0] clusters);
    int unsigned start;
    start = cycle;
    while (!fills_done(
        clusters
    )) begin
      @(negedge clk);
      if (cycle - start > PHASE_CYCLES) $fatal(1, "tb_dma: timeout waiting for fills");
    end
  endtask

  task automatic wait_job(input int job, input bit idle);
    int unsigned start;
    start = cycle;
    while (!(idle ? job_idle[job] : job_writes_done[job])) begin
      @(negedge clk);
      if (cycle - start > PHASE_CYCLES) begin
        $fatal(1, "tb_dma: timeout waiting for job %0d %s", job, idle ? "idle" : "writes done");
      end
    end
  endtask

  task automatic check_writes(input int job);
    foreach (writers[i]) begin
      if (writers[i].job == job) begin
        int bytes;
        int bad;
        bytes = writers[i].elements * writers[i].elem_bytes;
        bad   = 0;
        for (int b = 0; b < bytes; b++) begin
          longint unsigned a;
          a = writers[i].addr + 64'(b);
          if (!wmem.exists(a) || wmem[a] !== array_byte(writers[i], b)) bad++;
        end
        for (int b = bytes; b < ((bytes + 31) / 32) * 32; b++) begin
          if (wmem.exists(writers[i].addr + 64'(b))) bad++;
        end
        if (bad != 0) begin
          fail($sformatf(
               "job %0d array at %h: %0d bad bytes of %0d", job, writers[i].addr, bad, bytes));
        end
      end
    end
  endtask

  task automatic cmd_read(input fb_class_e cls, input longint unsigned addr, input int beats,
                          output int unsigned accepted, input bit entry = 1'b0);
    for (int k = 0; k < beats; k++) begin
      cmd_expect[cls][entry].push_back('{mem_beat(addr + 64'(32 * k)), k == beats - 1,
                                       read_resp(addr + 64'(32 * k)) != 0});
    end
    if (entry) entry_addrs[addr] = 1;
    if (entry) begin
      cmd_entry_req[cls] = '{valid: 1'b1, entry: 1'b1, addr: 48'(addr), beats: 8'(beats)};
      while (!cmd_entry_ready[cls]) @(negedge clk);
    end else begin
      cmd_desc_req[cls] = '{valid: 1'b1, entry: 1'b0, addr: 48'(addr), beats: 8'(beats)};
      while (!cmd_desc_ready[cls]) @(negedge clk);
    end
    accepted = cycle;
    @(negedge clk);
    if (entry) cmd_entry_req[cls] = '0;
    else cmd_desc_req[cls] = '0;
  endtask

  task automatic cmd_write(input fb_class_e cls, input longint unsigned addr);
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    for (int k = 0; k < AXI_DATA_W / 32; k++) data[k*32+:32] = $urandom();
    strb = $urandom();
    strb[0] = 1'b1;
    cmd_wr_expect[cls].push_back(write_resp(addr) != 0);
    cmd_wr_req = '{valid: 1'b1, cls: cls, addr: 48'(addr), data: data, strb: strb};
    while (!cmd_wr_ready) @(negedge clk);
    @(negedge clk);
    cmd_wr_req = '0;
    // checked once the response is back
    fork
      begin
        int unsigned start;
        start = cycle;
        while (cmd_wr_expect[cls].size() != 0 && cycle - start < PHASE_CYCLES) @(negedge clk);
        for (int i = 0; i < AXI_STRB_W; i++) begin
          longint unsigned a;
          a = addr + 64'(i);
          if (strb[i] && (!wmem.exists(a) || wmem[a] !== data[i*8+:8])) begin
            fail($sformatf("command write byte %0d at %h", i, addr));
          end
          if (!strb[i] && wmem.exists(a)) fail("command write byte without strobe");
        end
      end
    join_none
  endtask

  task automatic drain_cmd_checks();
    int unsigned start;
    start = cycle;
    while ((cmd_expect[0][0].size() + cmd_expect[0][1].size() + cmd_expect[1][0].size() +
            cmd_expect[1][1].size() + cmd_wr_expect[0].size() + cmd_wr_expect[1].size()) != 0) begin
      @(negedge clk);
      if (cycle - start > PHASE_CYCLES) $fatal(1, "tb_dma: timeout waiting for command traffic");
    end
  endtask

  function automatic int count_errors(input int job, input fb_dma_err_e kind,
                                      input int unsigned after);
    int n;
    n = 0;
    foreach (err_log[i]) begin
      if (err_log[i].job == job && err_log[i].kind == kind && err_log[i].cycle >= after) n++;
    end
    return n;
  endfunction

  // phases
  int unsigned measure_ar_cycles = 0;
  int unsigned measure_x100 = 0;

  task automatic phase_fills();
    int unsigned accepted;
    random_fills(1, 0, 6, 6000);
    random_fills(2, 1, 5, 4000);
    add_write(1, 0, 0, 2, 5, 0, ARRAY_CRD, 4, 301, write_base(1, 0, 0) + 64'h60);
    add_write(1, 0, 1, 3, 6, 1, ARRAY_VAL, 2, 777, write_base(1, 0, 1));
    add_write(2, 1, 0, 0, 7, 0, ARRAY_SEG, 4, 64, write_base(2, 1, 0));
    add_write(2, 1, 1, 1, 7, 1, ARRAY_VAL, 4, 3, write_base(2, 1, 1) + 64'hE0);
    @(negedge clk);
    start_job(1, CLASS_NORMAL, 4'b0001);
    start_job(2, CLASS_NORMAL, 4'b0010);
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          cmd_read(CLASS_NORMAL, 64'h0000_4000_0000 + 64'(i * 32'h1_0000) + 64'(32 * i),
                   $urandom_range(40, 1), accepted);
        end
      end
      begin
        for (int i = 0; i < 6; i++) begin
          cmd_read(CLASS_URGENT, 64'h0000_4800_0000 + 64'(i * 32'h1_0000) + 64'(32 * i), i + 1,
                   accepted);
        end
      end
      begin
        for (int i = 0; i < 4; i++) begin
          cmd_write(fb_class_e'(i % 2), 64'h0000_5000_0000 + 64'(i * 64));
        end
      end
    join
    wait_fills(4'b0011);
    wait_job(1, 1'b0);
    wait_job(2, 1'b0);
    check_writes(1);
    check_writes(2);
    drain_cmd_checks();
    if (active_seen[1] == 0 || active_seen[2] == 0) fail("job activity not reported");
    discard_job(1);
    discard_job(2);
    wait_job(1, 1'b1);
    wait_job(2, 1'b1);
    if (err_log.size() != 0) fail("error reported in the fill phase");
    $display("tb_dma: fills done, %0d appends, most tags on one stream %0d, most normal %0d",
             appends, max_key_seen, max_normal_seen);
  endtask

  task automatic phase_errors();
    int unsigned start;
    int unsigned accepted;
    start = cycle;
    add_fill(3, 2, 0, 0, 0, R_SLVERR_BASE, 1000);
    add_fill(3, 2, 1, 1, 0, R_DECERR_BASE + 64'h20, 300);
    add_fill(3, 2, 2, 2, 0, fill_base(3, 2, 2), 2000);
    add_write(3, 2, 0, 3, 1, 0, ARRAY_CRD, 4, 200, B_SLVERR_BASE);
    add_write(3, 2, 1, 3, 2, 1, ARRAY_VAL, 2, 40, B_DECERR_BASE + 64'hC0);
    @(negedge clk);
    start_job(3, CLASS_NORMAL, 4'b0100);
    cmd_read(CLASS_NORMAL, R_SLVERR_BASE + 64'h8000, 3, accepted);
    cmd_write(CLASS_URGENT, B_DECERR_BASE + 64'h8000);
    wait_fills(4'b0100);
    wait_job(3, 1'b0);
    drain_cmd_checks();
    // 1000 bytes from a block boundary are four bursts, 300 bytes from +32 are two
    if (count_errors(3, DMA_ERR_READ, start) != 6) begin
      fail($sformatf("%0d read errors, expected 6", count_errors(3, DMA_ERR_READ, start)));
    end
    // 800 bytes in four bursts, then 80 bytes from +192 in two
    if (count_errors(3, DMA_ERR_WRITE, start) != 6) begin
      fail($sformatf("%0d write errors, expected 6", count_errors(3, DMA_ERR_WRITE, start)));
    end
    foreach (err_log[i]) begin
      if (err_log[i].cycle >= start) begin
        if (err_log[i].kind == DMA_ERR_READ && !(err_log[i].addr inside {R_SLVERR_BASE,
            R_SLVERR_BASE + 256, R_SLVERR_BASE + 512, R_SLVERR_BASE + 768, R_DECERR_BASE + 32,
            R_DECERR_BASE + 256})) begin
          fail($sformatf("read error address %h", err_log[i].addr));
        end
        if (err_log[i].kind == DMA_ERR_WRITE && !(err_log[i].addr inside {B_SLVERR_BASE,
            B_SLVERR_BASE + 256, B_SLVERR_BASE + 512, B_SLVERR_BASE + 768, B_DECERR_BASE + 192,
            B_DECERR_BASE + 256})) begin
          fail($sformatf("write error address %h", err_log[i].addr));
        end
      end
    end
    discard_job(3);
    wait_job(3, 1'b1);
    $display("tb_dma: errors done, %0d reported", err_log.size());
  endtask

  task automatic phase_discard();
    int unsigned mark;
    ends_with_fills_queued = 0;
    random_fills(4, 2, 6, 16000);
    add_fill(4, 2, 6, 3, 7, R_SLVERR_BASE + 64'h4000, 8000);
    add_write(4, 2, 0, 3, 6, 0, ARRAY_CRD, 4, 3000, write_base(4, 2, 0));
    fill_rate   = 30;
    writer_rate = 30;
    @(negedge clk);
    mark = appends;
    start_job(4, CLASS_NORMAL, 4'b0100);
    while (appends < mark + 2000) @(negedge clk);
    repeat ($urandom_range(30, 0)) @(negedge clk);
    discard_job(4);
    mark = cycle;
    random_fills(5, 2, 5, 5000);
    add_write(5, 2, 0, 1, 6, 1, ARRAY_VAL, 2, 501, write_base(5, 2, 0));
    start_job(5, CLASS_NORMAL, 4'b0100);
    wait_fills(4'b0100);
    wait_job(5, 1'b0);
    check_writes(5);
    wait_job(4, 1'b1);
    if (count_errors(4, DMA_ERR_READ, mark) != 0) fail("read error of a discarded job reported");
    discard_job(5);
    wait_job(5, 1'b1);
    if (stale_appends != 0) fail("stale appends seen");
    if (ends_with_fills_queued == 0) fail("no end met fill words queued at a tile");
    fill_rate   = 60;
    writer_rate = 60;
    $display("tb_dma: discard done, %0d tiles held fill words at an end", ends_with_fills_queued);
  endtask

  // Urgent ring-entry reads of two and four doorbells. A read that finds no earlier one waiting
  // is measured from its acceptance, and a read accepted into the input slice behind another is
  // issued within two cycles of it.
  task automatic entry_burst(input longint unsigned base, input int unsigned gap,
                             input string where);
    int unsigned accepted[ENTRY_TAGS];
    int unsigned issued[ENTRY_TAGS];
    int unsigned worst;
    worst = 0;
    for (int n = 2; n <= ENTRY_TAGS; n += 2) begin
      int mark;
      mark = ar_log.size();
      for (int k = 0; k < n; k++) begin
        cmd_read(CLASS_URGENT, base + 64'(256 * n + 32 * k), 1, accepted[k], 1'b1);
        repeat (gap) @(negedge clk);
      end
      repeat (20) @(negedge clk);
      for (int k = 0; k < n; k++) begin
        int unsigned waited;
        issued[k] = 0;
        for (int i = mark; i < ar_log.size(); i++) begin
          if (ar_log[i].addr == base + 64'(256 * n + 32 * k)) issued[k] = ar_log[i].cycle;
        end
        waited = (issued[k] > accepted[k]) ? issued[k] - accepted[k] : 0;
        if (k > 0 && issued[k-1] > accepted[k]) begin
          if (issued[k] == 0 || issued[k] <= issued[k-1] || issued[k] - issued[k-1] > 2) begin
            fail($sformatf("entry read %0d of %0d %s issued %0d cycles after the one ahead", k, n,
                           where, int'(issued[k]) - int'(issued[k-1])));
          end
        end else begin
          if (waited == 0 || waited > 4) begin
            fail($sformatf("entry read %0d of %0d %s issued after %0d cycles", k, n, where,
                           waited));
          end
          if (waited > worst) worst = waited;
        end
      end
      drain_cmd_checks();
    end
    if (worst > measure_ar_cycles) measure_ar_cycles = worst;
  endtask

  task automatic phase_urgent();
    int unsigned mark;
    int unsigned accepted;
    int unsigned requested;
    int unsigned got0;
    int first;
    int run;
    bit all_urgent;
    lat_min = 400;
    lat_max = 400;
    arready_rate = 100;
    fill_hold = 4'b1111;
    measure_ar_cycles = 0;
    // one stream alone on cluster 0 runs into its own cap of sixteen
    add_fill(6, 0, 0, 0, 0, fill_base(6, 0, 0), 30000);
    for (int c = 1; c < 3; c++) begin
      for (int s = 0; s < 4; s++) begin
        add_fill(6 + c, c, s, s, 0, fill_base(6 + c, c, s), 30000);
      end
    end
    for (int s = 0; s < 4; s++) begin
      add_fill(9, 3, s, s, 0, fill_base(9, 3, s), 30000);
    end
    @(negedge clk);
    mark = ar_log.size();
    start_job(6, CLASS_NORMAL, 4'b0001);
    repeat (40) @(negedge clk);
    if (out_key[600] != STREAM_TAG_CAP) fail($sformatf("lone stream holds %0d tags", out_key[600]));
    start_job(7, CLASS_NORMAL, 4'b0010);
    start_job(8, CLASS_NORMAL, 4'b0100);
    repeat (100) @(negedge clk);
    if (out_normal != CLASS_TAG_CAP) fail($sformatf("normal class holds %0d tags", out_normal));
    start_job(9, CLASS_URGENT, 4'b1000);
    repeat (100) @(negedge clk);

    // beside 56 normal tags the urgent fills get four, the last four tags are kept
    first = -1;
    run   = 0;
    for (int i = mark; i < ar_log.size(); i++) begin
      if (ar_log[i].urgent && first < 0) first = i;
    end
    for (int i = first; i >= 0 && i < ar_log.size() && ar_log[i].urgent; i++) run++;
    if (first < 0 || run != SHARED_TAGS - CLASS_TAG_CAP) begin
      fail($sformatf("urgent fills went out in a run of %0d, expected 4", run));
    end
    if (first <= int'(mark) || ar_log[first-1].urgent)
      fail("no normal address before the urgent job");
    if (out_normal != CLASS_TAG_CAP || out_urgent_fill != SHARED_TAGS - CLASS_TAG_CAP) begin
      fail($sformatf("tags not saturated: %0d normal, %0d urgent fill", out_normal, out_urgent_fill
           ));
    end

    // every other tag is held; four ring-entry reads, 10 cycles apart, take the kept tags
    entry_burst(64'h0000_4C00_0000, 10, "beside 56 normal tags");

    // normal tags free and each goes to the urgent fills until they hold 52
    mark = ar_log.size();
    fill_hold = 4'b1000;
    requested = cycle;
    while (held_urgent_other < URGENT_OTHER_CAP && cycle - requested < PHASE_CYCLES) begin
      @(negedge clk);
    end
    all_urgent = 1'b1;
    for (
        int i = mark;
        i < mark + URGENT_OTHER_CAP - (SHARED_TAGS - CLASS_TAG_CAP) && i < ar_log.size();
        i++
    ) begin
      if (!ar_log[i].urgent) all_urgent = 1'b0;
    end
    if (!all_urgent || held_urgent_other != URGENT_OTHER_CAP) begin
      fail($sformatf(
           "freed tags: urgent first %0d, urgent fills hold %0d", all_urgent, held_urgent_other));
    end
    repeat (600) @(negedge clk);
    max_normal_seen = 0;
    repeat (1500) @(negedge clk);
    if (max_normal_seen != SHARED_TAGS - URGENT_OTHER_CAP) begin
      fail($sformatf(
           "normal class held %0d tags beside 52 urgent fills, expected 8", max_normal_seen));
    end

    // the kept tags still serve entry reads 10 cycles apart, and back to back
    max_urgent_seen = 0;
    entry_burst(64'h0000_4C00_0100, 10, "beside 52 urgent fills");
    drain_cmd_checks();
    entry_burst(64'h0000_4C00_0200, 0, "back to back beside 52 urgent fills");
    if (max_urgent_seen != CLASS_TAG_CAP) begin
      fail($sformatf("urgent class held %0d tags, expected 56", max_urgent_seen));
    end
    drain_cmd_checks();
    $display("MEASURE urgent_cmd_ar_cycles=%0d", measure_ar_cycles);

    // descriptor bursts beside normal reads holding their 56, at most 128 beats outstanding
    fill_hold = '0;
    discard_job(9);
    wait_job(9, 1'b1);
    repeat (800) @(negedge clk);
    if (max_normal_seen < CLASS_TAG_CAP - 8) fail("normal reads no longer saturate");
    got0 = cmd_class_beats[CLASS_URGENT];
    urgent_desc_first = 0;
    requested = 0;
    for (int i = 0; i < 120; i++) begin
      while (requested + 8 - (cmd_class_beats[CLASS_URGENT] - got0) > 128) @(negedge clk);
      cmd_read(CLASS_URGENT, 64'h0000_4D00_0000 + 64'(256 * i), 8, accepted);
      requested += 8;

      // a ring-entry read does not wait behind the class's descriptor bursts in flight
      if (i == 80) begin
        int mark;
        int in_flight;
        in_flight = out_key[CMD_KEY+1];
        mark = ar_log.size();
        cmd_read(CLASS_URGENT, 64'h0000_4C00_0800, 1, accepted, 1'b1);
        repeat (10) @(negedge clk);
        run = 0;
        for (int k = mark; k < ar_log.size(); k++) begin
          if (ar_log[k].addr == 64'h0000_4C00_0800) run = ar_log[k].cycle - accepted;
        end
        $display("tb_dma: entry read beside %0d descriptor bursts after %0d cycles", in_flight,
                 run);
        if (run == 0 || run > 4) fail("entry read waited behind descriptor bursts");
      end
    end
    drain_cmd_checks();
    begin
      int unsigned beats;
      int unsigned cycles;
      beats = cmd_class_beats[CLASS_URGENT] - got0;
      cycles = cmd_last_beat[CLASS_URGENT] - urgent_desc_first + 1;
      measure_x100 = (beats * 4 * 100) / cycles;
      $display("MEASURE urgent_cmd_writes_per_cycle=%0d.%02d", measure_x100 / 100,
               measure_x100 % 100);
      if (measure_x100 < 100) fail("urgent descriptor reads below one write a cycle");
    end

    // release the tiles and end every job
    lat_min = 100;
    lat_max = 400;
    arready_rate = 80;
    repeat (2000) @(negedge clk);
    discard_job(6);
    discard_job(7);
    discard_job(8);
    for (int j = 6; j <= 9; j++) wait_job(j, 1'b1);
    $display("tb_dma: urgent reads done");
  endtask

  // urgent fills take the whole read bandwidth while normal beats wait in the buffer
  task automatic phase_normal_share();
    int unsigned mark;
    lat_min = 100;
    lat_max = 100;
    arready_rate = 100;
    fill_rate = 100;
    fill_hold = 4'b0001;
    for (int s = 0; s < 2; s++) add_fill(13, 0, s, s, 2, fill_base(13, 0, s), 32768);
    for (int s = 0; s < 4; s++) add_fill(14, 3, s, s, 2, fill_base(14, 3, s), 32768);
    @(negedge clk);
    start_job(13, CLASS_NORMAL, 4'b0001);
    repeat (400) @(negedge clk);
    start_job(14, CLASS_URGENT, 4'b1000);
    repeat (300) @(negedge clk);
    urgent_run_max = 0;
    normal_after_run = 0;
    mark = cycle;
    fill_hold = '0;
    repeat (2000) @(negedge clk);
    $display("MEASURE dma_urgent_run_max=%0d", urgent_run_max);
    $display("MEASURE dma_normal_turns=%0d", normal_after_run);
    if (normal_after_run == 0) fail("no normal beat went after a run of 15 urgent beats");
    wait_fills(4'b1001);
    discard_job(13);
    discard_job(14);
    wait_job(13, 1'b1);
    wait_job(14, 1'b1);
    lat_min = 100;
    lat_max = 400;
    arready_rate = 80;
    fill_rate = 60;
    $display("tb_dma: normal share done");
  endtask

  task automatic phase_urgent_writes();
    int mark;
    int urgent_next;
    awready_rate = 0;
    writer_rate  = 100;
    drain_rate   = 100;
    add_write(10, 0, 0, 0, 4, 0, ARRAY_CRD, 4, 2048, write_base(10, 0, 0));
    add_write(11, 3, 0, 0, 4, 0, ARRAY_CRD, 4, 1536, write_base(11, 3, 0));
    @(negedge clk);
    start_job(10, CLASS_NORMAL, 4'b0001);
    repeat (60) @(negedge clk);
    start_job(11, CLASS_URGENT, 4'b1000);
    repeat (300) @(negedge clk);
    mark = aw_log.size();
    awready_rate = 100;
    repeat (60) @(negedge clk);
    // the first address was waiting in the register; both urgent staged bursts follow it
    urgent_next = 0;
    for (int i = mark + 1; i < mark + 3 && i < aw_log.size(); i++) begin
      if (aw_log[i].urgent) urgent_next++;
    end
    if (urgent_next != 2) fail($sformatf("%0d of the next two addresses urgent", urgent_next));
    awready_rate = 80;
    writer_rate  = 60;
    drain_rate   = 70;
    wait_job(10, 1'b0);
    wait_job(11, 1'b0);
    check_writes(10);
    check_writes(11);
    discard_job(10);
    discard_job(11);
    wait_job(10, 1'b1);
    wait_job(11, 1'b1);
    $display("tb_dma: urgent writes done");
  endtask

  task automatic phase_bandwidth();
    int unsigned first_append;
    int unsigned a0;
    int unsigned c0;
    lat_min = 400;
    lat_max = 400;
    reorder = 1'b0;
    arready_rate = 100;
    fill_rate = 100;
    for (int t = 0; t < NUM_TILES; t++) begin
      add_fill(12, 0, t, t, 1, fill_base(12, 0, t), 32768);
    end
    @(negedge clk);
    first_append = appends;
    start_job(12, CLASS_NORMAL, 4'b0001);
    while (appends == first_append) @(negedge clk);
    repeat (800) @(negedge clk);
    a0 = appends;
    c0 = cycle;
    repeat (2000) @(negedge clk);
    measure_x100 = ((appends - a0) * 100) / (4 * (cycle - c0));
    $display("MEASURE dma_beats_per_cycle=%0d.%02d", measure_x100 / 100, measure_x100 % 100);
    wait_fills(4'b0001);
    discard_job(12);
    wait_job(12, 1'b1);
    reorder = 1'b1;
    lat_min = 100;
    lat_max = 400;
    arready_rate = 80;
    fill_rate = 60;
  endtask

  // normal fills and descriptor bursts take turns on freed tags
  task automatic phase_grant_order();
    int unsigned accepted;
    int unsigned got0;
    int unsigned requested;
    int mark;
    int fills;
    int commands;
    int pairs;
    bit last_command;
    lat_min = 400;
    lat_max = 400;
    arready_rate = 100;
    fill_rate = 100;
    for (int s = 0; s < 4; s++) add_fill(15, 0, s, s, 0, fill_base(15, 0, s), 30000);
    @(negedge clk);
    start_job(15, CLASS_NORMAL, 4'b0001);
    repeat (100) @(negedge clk);
    if (out_normal != CLASS_TAG_CAP) fail($sformatf("normal class holds %0d tags", out_normal));

    mark = ar_log.size();
    got0 = cmd_class_beats[CLASS_NORMAL];
    requested = 0;
    for (int i = 0; i < 60; i++) begin
      while (requested + 8 - (cmd_class_beats[CLASS_NORMAL] - got0) > 128) @(negedge clk);
      cmd_read(CLASS_NORMAL, 64'h0000_4E00_0000 + 64'(256 * i), 8, accepted);
      requested += 8;
    end
    drain_cmd_checks();

    fills = 0;
    commands = 0;
    pairs = 0;
    last_command = 1'b0;
    for (int i = mark; i < ar_log.size(); i++) begin
      if (ar_log[i].urgent) continue;
      if (ar_log[i].key >= CMD_KEY) begin
        commands++;
        if (last_command) pairs++;
        last_command = 1'b1;
      end else begin
        fills++;
        last_command = 1'b0;
      end
    end
    $display("tb_dma: grant order %0d commands, %0d fills, %0d commands back to back", commands,
             fills, pairs);
    if (commands != 60) fail("descriptor bursts lost");
    if (pairs != 0) fail("two normal command reads granted while a normal fill waited");
    if (fills < commands - 1) fail("normal fills starved by descriptor bursts");

    discard_job(15);
    wait_job(15, 1'b1);
    lat_min = 100;
    lat_max = 400;
    arready_rate = 80;
    fill_rate = 60;
    $display("tb_dma: grant order done");
  endtask

  // an urgent descriptor that starts just after normal fills took 56 tags, before any frees
  task automatic cold_descriptor(input int entries, input int job);
    int unsigned accepted;
    int unsigned got0;
    int unsigned requested;
    int unsigned start;
    int bursts;
    lat_min = 400;
    lat_max = 400;
    arready_rate = 100;
    fill_rate = 100;
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < 4; s++) begin
        add_fill(job + c, c, s, s, 0, fill_base(job + c, c, s), 30000);
      end
    end
    @(negedge clk);
    start_job(job, CLASS_NORMAL, 4'b0001);
    start_job(job + 1, CLASS_NORMAL, 4'b0010);
    start = cycle;
    while (out_normal != CLASS_TAG_CAP && cycle - start < 200) @(negedge clk);
    if (out_normal != CLASS_TAG_CAP) fail("normal fills did not take 56 tags");

    bursts = (entries * 8) / BURST_BYTES;
    got0 = cmd_class_beats[CLASS_URGENT];
    urgent_desc_first = 0;
    requested = 0;
    for (int i = 0; i < bursts; i++) begin
      while (requested + 8 - (cmd_class_beats[CLASS_URGENT] - got0) > 128) @(negedge clk);
      cmd_read(CLASS_URGENT, 64'h0000_4F00_0000 + 64'(256 * i), 8, accepted);
      requested += 8;
    end
    drain_cmd_checks();
    measure_x100 = ((cmd_class_beats[CLASS_URGENT] - got0) * 4 * 100) /
        (cmd_last_beat[CLASS_URGENT] - urgent_desc_first + 1);
    $display("MEASURE urgent_cmd_writes_per_cycle_cold_%0d=%0d.%02d", entries, measure_x100 / 100,
             measure_x100 % 100);

    discard_job(job);
    discard_job(job + 1);
    wait_job(job, 1'b1);
    wait_job(job + 1, 1'b1);
    lat_min = 100;
    lat_max = 400;
    arready_rate = 80;
    fill_rate = 60;
  endtask

  // an urgent fill on AR with ARREADY low holds back the next urgent entry read, and only it
  task automatic phase_held_address();
    int unsigned accepted;
    int unsigned released;
    int mark;
    int entry_cycle;
    lat_min = 100;
    lat_max = 100;
    arready_rate = 100;
    fill_rate = 100;
    for (int s = 0; s < 4; s++) add_fill(9, 3, s, s, 0, fill_base(9, 3, s), 8000);
    @(negedge clk);
    start_job(9, CLASS_URGENT, 4'b1000);
    repeat (20) @(negedge clk);
    arready_rate = 0;
    repeat (3) @(negedge clk);
    if (!arvalid || !arqos[0]) fail("no urgent fill waiting on AR");
    mark = ar_log.size();
    cmd_read(CLASS_URGENT, 64'h0000_4C00_0C00, 1, accepted, 1'b1);
    repeat (30) @(negedge clk);
    released = cycle;
    arready_rate = 100;
    repeat (10) @(negedge clk);
    entry_cycle = -1;
    for (int i = mark; i < ar_log.size(); i++) begin
      if (ar_log[i].addr == 64'h0000_4C00_0C00) entry_cycle = int'(ar_log[i].cycle);
      if (ar_log[i].addr != 64'h0000_4C00_0C00 && entry_cycle < 0 && ar_log[i].cycle > released + 1)
        fail("a second address went ahead of the entry read");
    end
    $display("tb_dma: entry read %0d cycles after its request, ARREADY low for %0d",
             entry_cycle - int'(accepted), released - accepted);
    if (entry_cycle < 0 || entry_cycle - int'(released) > 4) begin
      fail("entry read waited longer than the address already on AR");
    end
    drain_cmd_checks();
    wait_fills(4'b1000);
    discard_job(9);
    wait_job(9, 1'b1);
    lat_min = 100;
    lat_max = 400;
    arready_rate = 80;
    fill_rate = 60;
    $display("tb_dma: held address done");
  endtask

  task automatic phase_cold_descriptor();
    cold_descriptor(256, 6);
    cold_descriptor(4096, 6);
    $display("tb_dma: cold descriptor loads done");
  endtask

  function automatic logic gathers_done();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int g = 0; g < NUM_GATHERS; g++) begin
        if (row_q[c][g].size() != 0) return 1'b0;
      end
    end
    foreach (gather_live[k]) begin
      if (gather_live[k] && burst_expect[k].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_gathers();
    int unsigned start;
    start = cycle;
    while (!gathers_done()) begin
      @(negedge clk);
      if (cycle - start > PHASE_CYCLES) $fatal(1, "tb_dma: timeout waiting for gather rows");
    end
  endtask

  // gather streams of both classes beside fills, rows of 32, 128 and 1024 bytes, strides that
  // leave rows across 256-byte boundaries, one row in a SLVERR window
  task automatic phase_gather();
    int refs[$];
    int unsigned start;
    int unsigned bursts0;
    start   = cycle;
    bursts0 = gather_bursts;
    r_rate  = 70;
    random_fills(1, 0, 2, 6000);
    add_gather(1, 0, 4, 1, 4, 0, gather_base(1, 0, 4), 65536, 32, 96, 1'b0);
    add_gather(1, 0, 5, 2, 5, 1, gather_base(1, 0, 5), 65536, 1024, 1056, 1'b0);
    random_fills(2, 3, 2, 4000);
    add_gather(2, 3, 2, 0, 6, 0, gather_base(2, 3, 2), 65536, 128, 160, 1'b1);
    add_gather(2, 3, 3, 3, 7, 1, gather_base(2, 3, 3), 65536, 1024, 1024, 1'b1);
    add_gather(3, 2, 0, 0, 4, 0, gather_base(3, 2, 0), 65536, 128, 224, 1'b0);
    add_gather(3, 2, 1, 1, 4, 1, R_SLVERR_BASE + 64'hF800, 4096, 32, 32, 1'b0);
    @(negedge clk);
    start_job(1, CLASS_NORMAL, 4'b0001);
    start_job(2, CLASS_URGENT, 4'b1000);
    start_job(3, CLASS_NORMAL, 4'b0100);
    random_refs(refs, 200, 65536 / 96 - 1);
    add_rows(1, 0, 4, refs);
    random_refs(refs, 40, 65536 / 1056 - 1);
    add_rows(1, 0, 5, refs);
    random_refs(refs, 150, 65536 / 160 - 1);
    add_rows(2, 3, 2, refs);
    random_refs(refs, 30, 64);
    add_rows(2, 3, 3, refs);
    random_refs(refs, 60, 65536 / 224 - 1);
    add_rows(3, 2, 0, refs);
    // rows 64 and up lie past the window, row 62 is its last 32 bytes
    random_refs(refs, 60, 64);
    foreach (refs[i]) refs[i] += 64;
    refs.insert(30, 62);
    add_rows(3, 2, 1, refs);
    wait_gathers();
    wait_fills(4'b1101);
    if (active_seen[3] == 0) fail("gather reads of job 3 not reported as activity");
    if (count_errors(3, DMA_ERR_READ, start) != 1) begin
      fail($sformatf("%0d gather read errors, expected 1", count_errors(3, DMA_ERR_READ, start)));
    end
    foreach (err_log[i]) begin
      if (err_log[i].cycle >= start && err_log[i].job == 3 &&
          err_log[i].addr != R_SLVERR_BASE + 64'hFFC0) begin
        fail($sformatf("gather read error address %h", err_log[i].addr));
      end
      if (err_log[i].cycle >= start && err_log[i].job != 3) fail("read error on a good gather");
    end
    discard_job(1);
    discard_job(2);
    discard_job(3);
    for (int j = 1; j <= 3; j++) wait_job(j, 1'b1);
    r_rate = 100;
    $display("tb_dma: gathers done, %0d rows, %0d bursts", rows_taken, gather_bursts - bursts0);
  endtask

  // a gather stream of each class alone on a held cluster runs into its cap of sixteen
  task automatic phase_gather_cap();
    int refs[$];
    int keys[2];
    lat_min = 400;
    lat_max = 400;
    arready_rate = 100;
    fill_hold = 4'b1001;
    add_gather(4, 0, 7, 2, 3, 1, gather_base(4, 0, 7), 65536, 256, 256, 1'b0);
    add_gather(5, 3, 9, 1, 2, 0, gather_base(5, 3, 9), 65536, 256, 512, 1'b1);
    @(negedge clk);
    start_job(4, CLASS_NORMAL, 4'b0001);
    start_job(5, CLASS_URGENT, 4'b1000);
    keys[0] = gathers[0][7].key;
    keys[1] = gathers[3][9].key;
    random_refs(refs, 64, 256);
    add_rows(4, 0, 7, refs);
    random_refs(refs, 64, 128);
    add_rows(5, 3, 9, refs);
    repeat (200) @(negedge clk);
    foreach (keys[i]) begin
      if (out_key[keys[i]] != STREAM_TAG_CAP) begin
        fail($sformatf("gather stream %0d holds %0d tags", keys[i], out_key[keys[i]]));
      end
    end
    $display("MEASURE dma_gather_stream_tags=%0d",
             out_key[keys[0]] > out_key[keys[1]] ? out_key[keys[0]] : out_key[keys[1]]);
    fill_hold = '0;
    lat_min = 100;
    lat_max = 400;
    arready_rate = 80;
    wait_gathers();
    wait_fills(4'b1001);
    discard_job(4);
    discard_job(5);
    wait_job(4, 1'b1);
    wait_job(5, 1'b1);
    $display("tb_dma: gather cap done");
  endtask

  // a discard in mid-gather, then at once a new job on the cluster with the same streams
  task automatic phase_gather_discard();
    int refs[$];
    int unsigned mark;
    int in_flight;
    fill_rate = 30;
    r_rate = 70;
    add_gather(6, 1, 0, 0, 4, 0, gather_base(6, 1, 0), 65536, 1024, 1056, 1'b0);
    add_gather(6, 1, 1, 1, 4, 1, gather_base(6, 1, 1), 65536, 128, 160, 1'b0);
    add_fill(6, 1, 2, 2, 4, fill_base(6, 1, 2), 8000);
    @(negedge clk);
    mark = appends;
    start_job(6, CLASS_NORMAL, 4'b0010);
    random_refs(refs, 60, 65536 / 1056 - 1);
    add_rows(6, 1, 0, refs);
    random_refs(refs, 200, 65536 / 160 - 1);
    add_rows(6, 1, 1, refs);
    while (appends < mark + 1500) @(negedge clk);
    repeat ($urandom_range(30, 0)) @(negedge clk);
    discard_job(6);
    in_flight = 0;
    foreach (rd_q[i]) begin
      if (rd_q[i].key >= 600 && rd_q[i].key < 700) in_flight++;
    end
    mark = cycle;
    add_gather(7, 1, 0, 0, 4, 0, gather_base(7, 1, 0), 65536, 1024, 1056, 1'b0);
    add_gather(7, 1, 1, 1, 4, 1, gather_base(7, 1, 1), 65536, 128, 160, 1'b0);
    start_job(7, CLASS_NORMAL, 4'b0010);
    if (in_flight != 0 && job_idle[6]) fail("job 6 idle with gather reads in flight");
    random_refs(refs, 20, 65536 / 1056 - 1);
    add_rows(7, 1, 0, refs);
    random_refs(refs, 80, 65536 / 160 - 1);
    add_rows(7, 1, 1, refs);
    wait_gathers();
    wait_fills(4'b0010);
    wait_job(6, 1'b1);
    if (count_errors(6, DMA_ERR_READ, mark) != 0) fail("read error of a discarded job reported");
    discard_job(7);
    wait_job(7, 1'b1);
    if (stale_appends != 0) fail("stale appends seen");
    fill_rate = 60;
    r_rate = 100;
    $display("tb_dma: gather discard done, %0d reads of the old job in flight", in_flight);
  endtask

  // write-back from many tiles: write addresses of their own, away from the earlier phases
  function automatic longint unsigned wb_base(input int key, input int c, input int s);
    return 64'h0000_A000_0000 + 64'(key) * 64'h0100_0000 + 64'(c) * 64'h0010_0000 +
        64'(s) * 64'h0001_0000;
  endfunction

  // the bursts of an array: whole beats, split at 256-byte boundaries
  typedef struct {
    longint unsigned addr;
    int beats;
  } wr_expect_t;

  function automatic void array_bursts(input longint unsigned addr, input int bytes,
                                       output wr_expect_t bursts[$]);
    longint unsigned a;
    longint unsigned stop;
    bursts.delete();
    a = addr;
    stop = addr + 64'(((bytes + 31) / 32) * 32);
    while (a < stop) begin
      longint unsigned next;
      next = (a | 64'hFF) + 1;
      if (next > stop) next = stop;
      bursts.push_back('{a, int'((next - a) / 32)});
      a = next;
    end
  endfunction

  // every burst of the job's arrays on AW once, in address order per array, in its class
  task automatic check_bursts(input int job, input logic urgent, input int unsigned since);
    foreach (writers[i]) begin
      if (writers[i].job == job) begin
        wr_expect_t want[$];
        int seen;
        longint unsigned hi;
        array_bursts(writers[i].addr, writers[i].elements * writers[i].elem_bytes, want);
        hi   = writers[i].addr + 64'(writers[i].elements * writers[i].elem_bytes);
        seen = 0;
        foreach (aw_log[k]) begin
          if (aw_log[k].cycle >= since && aw_log[k].addr >= writers[i].addr &&
              aw_log[k].addr < hi) begin
            if (seen >= want.size()) begin
              fail($sformatf("extra burst at %h", aw_log[k].addr));
            end else if (aw_log[k].addr != want[seen].addr ||
                         aw_log[k].beats != want[seen].beats || aw_log[k].urgent != urgent) begin
              fail($sformatf(
                   "burst %0d of the array at %h: %h x %0d urgent %0d, expected %h x %0d",
                   seen,
                   writers[i].addr,
                   aw_log[k].addr,
                   aw_log[k].beats,
                   aw_log[k].urgent,
                   want[seen].addr,
                   want[seen].beats
                   ));
            end
            seen++;
          end
        end
        if (seen != want.size()) begin
          fail($sformatf(
               "%0d bursts of the array at %h, expected %0d", seen, writers[i].addr, want.size()));
        end
      end
    end
  endtask

  function automatic int expected_write_errors(input int job);
    int n;
    n = 0;
    foreach (writers[i]) begin
      if (writers[i].job == job) begin
        wr_expect_t want[$];
        array_bursts(writers[i].addr, writers[i].elements * writers[i].elem_bytes, want);
        foreach (want[k]) if (write_resp(want[k].addr) != 2'b00) n++;
      end
    end
    return n;
  endfunction

  task automatic end_jobs(input int first, input int count);
    for (int j = first; j < first + count; j++) discard_job(j);
    for (int j = first; j < first + count; j++) wait_job(j, 1'b1);
  endtask

  // two streams on each of four clusters, each stream in its own tile
  task automatic four_cluster_writes(input int key, input int first_job, input int elements);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int s = 0; s < 2; s++) begin
        add_write(first_job + c, c, s, 2 * s, 4 + s, s, ARRAY_VAL, 4, elements + $urandom_range(
                  300, 0), wb_base(key, c, s) + 64'(32 * s));
      end
    end
    @(negedge clk);
    for (int c = 0; c < NUM_CLUSTERS; c++) start_job(first_job + c, CLASS_NORMAL, 4'(1 << c));
  endtask

  function automatic int unsigned rate_x100(input int unsigned beats, input int unsigned cycles);
    return (beats * 100 + cycles / 2) / cycles;
  endfunction

  task automatic phase_write_bandwidth();
    int unsigned b0;
    int unsigned c0;
    int unsigned since;
    writers.delete();
    lat_min = 100;
    lat_max = 100;
    awready_rate = 100;
    wready_rate = 100;
    writer_rate = 100;
    drain_rate = 100;

    // four clusters at once, W always ready
    since = cycle;
    b0 = w_beats;
    four_cluster_writes(1, 1, 6000);
    while (w_beats == b0) @(negedge clk);
    c0 = w_last_cycle;
    b0 = w_beats - 1;
    for (int j = 1; j <= 4; j++) wait_job(j, 1'b0);
    measure_x100 = rate_x100(w_beats - b0, w_last_cycle - c0 + 1);
    $display("MEASURE dma_w_beats_per_cycle=%0d.%02d", measure_x100 / 100, measure_x100 % 100);
    if (measure_x100 < 95) fail("write bandwidth below 0.95 beats a cycle");
    for (int j = 1; j <= 4; j++) begin
      check_writes(j);
      check_bursts(j, 1'b0, since);
    end
    end_jobs(1, 4);

    // one stream alone
    writers.delete();
    since = cycle;
    b0 = w_beats;
    add_write(5, 2, 0, 3, 2, 0, ARRAY_CRD, 4, 4000, wb_base(2, 2, 0));
    @(negedge clk);
    start_job(5, CLASS_NORMAL, 4'b0100);
    while (w_beats == b0) @(negedge clk);
    c0 = w_last_cycle;
    b0 = w_beats - 1;
    wait_job(5, 1'b0);
    measure_x100 = rate_x100(w_beats - b0, w_last_cycle - c0 + 1);
    $display("MEASURE dma_w_beats_per_cycle_one_stream=%0d.%02d", measure_x100 / 100,
             measure_x100 % 100);
    check_writes(5);
    check_bursts(5, 1'b0, since);
    end_jobs(5, 1);

    // four clusters again, W and AW held back at random, slow writers
    writers.delete();
    since = cycle;
    wready_rate = 45;
    awready_rate = 60;
    writer_rate = 70;
    drain_rate = 80;
    lat_min = 100;
    lat_max = 400;
    four_cluster_writes(3, 6, 2000);
    for (int j = 6; j <= 9; j++) wait_job(j, 1'b0);
    for (int j = 6; j <= 9; j++) begin
      check_writes(j);
      check_bursts(j, 1'b0, since);
    end
    end_jobs(6, 4);
    $display("tb_dma: write bandwidth done");
  endtask

  // SLVERR and DECERR in mid-array on one job, two clean jobs beside it, W held back
  task automatic phase_write_errors();
    int unsigned since;
    int want;
    writers.delete();
    since = cycle;
    wready_rate = 60;
    awready_rate = 80;
    writer_rate = 80;
    // three bursts ahead of the SLVERR window, then four inside; two ahead of the DECERR one
    add_write(1, 0, 0, 0, 4, 0, ARRAY_VAL, 4, 400, B_SLVERR_BASE - 64'h300);
    add_write(1, 0, 1, 1, 5, 1, ARRAY_CRD, 4, 250, B_DECERR_BASE - 64'h200 + 64'h20);
    add_write(2, 1, 0, 0, 4, 0, ARRAY_VAL, 2, 3001, wb_base(4, 1, 0));
    add_write(2, 1, 1, 2, 4, 1, ARRAY_CRD, 4, 1500, wb_base(4, 1, 1) + 64'h40);
    add_write(3, 2, 0, 1, 4, 0, ARRAY_VAL, 4, 2500, wb_base(4, 2, 0) + 64'hE0);
    @(negedge clk);
    start_job(1, CLASS_NORMAL, 4'b0001);
    start_job(2, CLASS_NORMAL, 4'b0010);
    start_job(3, CLASS_NORMAL, 4'b0100);
    for (int j = 1; j <= 3; j++) wait_job(j, 1'b0);
    want = expected_write_errors(1);
    if (want < 2) fail($sformatf("the error windows give %0d bursts", want));
    if (count_errors(1, DMA_ERR_WRITE, since) != want) begin
      fail($sformatf("%0d write errors, expected %0d", count_errors(1, DMA_ERR_WRITE, since), want
           ));
    end
    foreach (err_log[i]) begin
      if (err_log[i].cycle >= since && err_log[i].kind == DMA_ERR_WRITE && write_resp(
              err_log[i].addr
          ) == 2'b00) begin
        fail($sformatf("write error reported at %h", err_log[i].addr));
      end
    end
    for (int j = 2; j <= 3; j++) begin
      if (count_errors(j, DMA_ERR_WRITE, since) != 0) fail("write error on a clean job");
      check_writes(j);
    end
    for (int j = 1; j <= 3; j++) check_bursts(j, 1'b0, since);
    end_jobs(1, 3);
    $display("tb_dma: write errors done");
  endtask

  // a discard in mid-drain, then at once a new job on the same tiles
  task automatic phase_write_discard();
    int unsigned since;
    int unsigned b0;
    int unsigned gone;
    writers.delete();
    since = cycle;
    wready_rate = 70;
    awready_rate = 90;
    writer_rate = 100;
    drain_rate = 90;
    add_write(4, 1, 0, 0, 4, 0, ARRAY_VAL, 4, 8000, wb_base(5, 1, 0));
    add_write(4, 1, 1, 3, 4, 1, ARRAY_CRD, 4, 6000, wb_base(5, 1, 1));
    add_write(5, 3, 0, 2, 4, 0, ARRAY_VAL, 4, 3000, wb_base(5, 3, 0));
    @(negedge clk);
    start_job(4, CLASS_NORMAL, 4'b0010);
    start_job(5, CLASS_NORMAL, 4'b1000);
    b0 = w_beats;
    while (w_beats < b0 + 300) @(negedge clk);
    repeat ($urandom_range(7, 0)) @(negedge clk);
    discard_job(4);
    gone = cycle;
    add_write(6, 1, 0, 0, 4, 0, ARRAY_VAL, 4, 1200, wb_base(6, 1, 0) + 64'h20);
    add_write(6, 1, 1, 3, 5, 1, ARRAY_CRD, 2, 999, wb_base(6, 1, 1));
    start_job(6, CLASS_NORMAL, 4'b0010);
    wait_job(6, 1'b0);
    wait_job(5, 1'b0);
    wait_job(4, 1'b1);
    check_writes(6);
    check_writes(5);
    check_bursts(6, 1'b0, since);
    check_bursts(5, 1'b0, since);
    // an address already chosen in the discard cycle may still appear on AW in the next one
    foreach (aw_log[k]) begin
      if (aw_log[k].start > gone && aw_log[k].addr >= wb_base(
              5, 1, 0
          ) && aw_log[k].addr < wb_base(
              5, 1, 2
          )) begin
        fail($sformatf("address %h of the ended job at cycle %0d", aw_log[k].addr, aw_log[k].start
             ));
      end
    end
    end_jobs(5, 2);
    if (stale_appends != 0) fail("stale appends seen");

    // a discard in the very cycle one staged burst of the job gets its address, with more staged
    // behind it: that burst goes out, the others never do
    writers.delete();
    since = aw_log.size();
    awready_rate = 0;
    wready_rate = 100;
    add_write(7, 2, 0, 1, 4, 0, ARRAY_VAL, 4, 384, wb_base(6, 2, 0));
    @(negedge clk);
    start_job(7, CLASS_NORMAL, 4'b0100);
    repeat (600) @(negedge clk);
    if (!awvalid) fail("no address held on AW");
    awready_rate = 100;
    @(negedge clk);
    discard_job(7);
    wait_job(7, 1'b1);
    begin
      int sent;
      sent = 0;
      for (int k = since; k < aw_log.size(); k++) begin
        if (aw_log[k].addr >= wb_base(6, 2, 0) && aw_log[k].addr < wb_base(6, 2, 1)) sent++;
      end
      if (sent != 2) fail($sformatf("%0d addresses of a job ended as its third was chosen", sent));
    end
    awready_rate = 90;
    $display("tb_dma: write discard done");
  endtask

  // job ends that meet one burst's pick or its last beat's write in the staging RAM
  int unsigned end_at_pick = 0;
  int unsigned end_at_last_write = 0;
  int unsigned end_after_staged = 0;
  int unsigned end_after_address = 0;
  int unsigned end_at_address = 0;
  int unsigned sweep_last_write = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_wr.u_stage.write_valid_q && dut.u_wr.u_stage.write_q.last &&
        dut.u_wr.u_stage.write_q.job == JOB_W'(1)) begin
      sweep_last_write = cycle;
    end
    if (rst_n && flush_discard) begin
      if (dut.u_wr.u_pick.burst_o[CLASS_NORMAL].valid &&
          dut.u_wr.u_pick.burst_o[CLASS_NORMAL].job == flush_discard_job) begin
        end_at_pick++;
      end
      if (dut.u_wr.u_stage.write_valid_q && dut.u_wr.u_stage.write_q.last &&
          dut.u_wr.u_stage.write_q.job == flush_discard_job) begin
        end_at_last_write++;
      end
    end
    if (rst_n && dut.u_wr.u_stage.discard_i && dut.u_wr.u_stage.issue_i[CLASS_NORMAL] &&
        dut.u_wr.u_stage.staged_o[CLASS_NORMAL].job == dut.u_wr.u_stage.discard_job_i) begin
      end_at_address++;
    end
  end

  // one burst of job 1 on cluster 0, ended in each cycle from its pick to past its staging and
  // once as its address is chosen, while job 2 on cluster 1 holds most staging buffers and takes
  // each freed one at once, and job 3 starts on cluster 0 right after the end
  task automatic phase_write_end_sweep();
    ends_with_pops_out = 0;
    end_at_address = 0;
    for (int k = 0; k <= 57; k++) begin
      int unsigned since;
      int unsigned gone;
      int unsigned waited;
      int sent;
      writers.delete();
      since = cycle;
      wready_rate = 30;
      awready_rate = 100;
      writer_rate = 100;
      drain_rate = 100;
      lat_min = 100;
      lat_max = 100;
      for (int s = 0; s < NUM_TILES; s++) begin
        add_write(2, 1, s, s, 4, s % 2, ARRAY_VAL - (s / 2), 4, 500, wb_base(20 + k, 1, s));
      end
      @(negedge clk);
      start_job(2, CLASS_NORMAL, 4'b0010);
      repeat (150) @(negedge clk);

      add_write(1, 0, 0, 0, 4, 0, ARRAY_VAL, 4, 64, wb_base(20 + k, 0, 0));
      start_job(1, CLASS_NORMAL, 4'b0001);
      waited = 0;
      while (!(dut.u_wr.u_pick.burst_o[CLASS_NORMAL].valid &&
               dut.u_wr.u_pick.burst_o[CLASS_NORMAL].job == JOB_W'(1))) begin
        @(negedge clk);
        if (++waited > PHASE_CYCLES) $fatal(1, "tb_dma: the burst of job 1 was never picked");
      end
      sweep_last_write = 0;
      if (k < 56) begin
        repeat (k) @(negedge clk);
      end else if (k == 56) begin
        // Pass 56 ends the job at the last beat's write itself, because that write
        // moves by a few cycles from pass to pass with job 2's use of the staging RAM.
        while (!(dut.u_wr.u_stage.write_valid_q && dut.u_wr.u_stage.write_q.last &&
                 dut.u_wr.u_stage.write_q.job == JOB_W'(1))) begin
          @(negedge clk);
          if (++waited > PHASE_CYCLES) $fatal(1, "tb_dma: the last beat of job 1 was never written");
        end
      end else begin
        // Pass 57 ends the job in the cycle its staged burst is chosen for AW, which moves
        // with job 2's W traffic, so it waits for the issue rather than counting cycles.
        while (!(dut.u_wr.stage_issue[CLASS_NORMAL] &&
                 dut.u_wr.u_stage.staged_o[CLASS_NORMAL].job == JOB_W'(1))) begin
          @(negedge clk);
          if (++waited > PHASE_CYCLES) $fatal(1, "tb_dma: the burst of job 1 was never issued");
        end
      end
      discard_job_now(1);
      gone = cycle;
      if (sweep_last_write != 0 && sweep_last_write < gone - 1) end_after_staged++;
      add_write(3, 0, 0, 0, 4, 0, ARRAY_VAL, 4, 300, wb_base(20 + k, 0, 1));
      start_job(3, CLASS_NORMAL, 4'b0001);
      wait_job(3, 1'b0);
      wait_job(2, 1'b0);
      wait_job(1, 1'b1);
      check_writes(2);
      check_writes(3);
      check_bursts(2, 1'b0, since);
      check_bursts(3, 1'b0, since);

      // the burst of job 1 is sent whole only if its address was chosen by the end
      sent = 0;
      foreach (aw_log[i]) begin
        if (aw_log[i].cycle >= since && aw_log[i].addr >= wb_base(
                20 + k, 0, 0
            ) && aw_log[i].addr < wb_base(
                20 + k, 0, 1
            )) begin
          sent++;
          if (aw_log[i].start > gone) begin
            fail($sformatf(
                 "address %h of job 1 at cycle %0d, %0d cycles after its pick, ended at %0d",
                 aw_log[i].addr,
                 aw_log[i].start,
                 k,
                 gone - 1
                 ));
          end
        end
      end
      if (sent > 1) fail($sformatf("%0d addresses of the one burst of job 1", sent));
      if (k == 57 && sent == 0) fail("burst of job 1 chosen for AW as its job ended not sent");
      if (sent == 1) begin
        check_writes(1);
        end_after_address++;
      end
      end_jobs(2, 2);
    end
    if (end_at_pick == 0) fail("no end in the cycle of a pick");
    if (end_at_last_write == 0) fail("no end in the cycle of a last beat's write");
    if (end_after_staged == 0) fail("no end after the burst was staged");
    if (end_at_address == 0) fail("no end in the cycle a staged burst of the job got its address");
    if (ends_with_pops_out == 0) fail("no end met pops queued at a tile or answering");
    if (stale_appends != 0) fail("stale appends seen");
    $display(
        "tb_dma: write end sweep done, %0d ends at a pick, %0d at a last write, %0d after staging, %0d at the address, %0d after the address, %0d with pops out",
        end_at_pick, end_at_last_write, end_after_staged, end_at_address, end_after_address,
        ends_with_pops_out);
  endtask

  // cycles from a one-burst array's count turning final to its first address on AW
  task automatic aw_wait(input int job, input int key, input fb_class_e cls, input int c,
                         output int unsigned wait_cycles);
    int unsigned since;
    add_write(job, c, 0, 1, 6, 0, ARRAY_VAL, 4, 64, wb_base(key, c, 0));
    since = aw_log.size();
    start_job(job, cls, 4'(1 << c));
    wait_job(job, 1'b0);
    wait_cycles = 0;
    for (int k = since; k < aw_log.size(); k++) begin
      if (aw_log[k].urgent == (cls == CLASS_URGENT) && aw_log[k].addr == wb_base(key, c, 0)) begin
        wait_cycles = aw_log[k].start - writers[writers.size()-1].final_cycle;
      end
    end
    if (wait_cycles == 0) fail($sformatf("burst of job %0d not seen on AW", job));
    check_writes(job);
    check_bursts(job, cls == CLASS_URGENT, 0);
  endtask

  task automatic phase_write_urgent();
    int unsigned alone;
    int unsigned loaded;
    int unsigned b0;
    writers.delete();
    lat_min = 100;
    lat_max = 100;
    awready_rate = 100;
    wready_rate = 100;
    writer_rate = 100;
    drain_rate = 100;
    @(negedge clk);
    aw_wait(10, 7, CLASS_URGENT, 3, alone);
    end_jobs(10, 1);

    // normal bursts of eight tiles on clusters 0 and 1 fill their staged queue
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < NUM_TILES; t++) begin
        add_write(1 + c, c, t, t, 4, t % 2, fb_array_e'(t / 2 + 1), 4, 5000, wb_base(8, c, t));
      end
    end
    @(negedge clk);
    start_job(1, CLASS_NORMAL, 4'b0001);
    start_job(2, CLASS_NORMAL, 4'b0010);
    b0 = w_beats;
    while (w_beats < b0 + 400) @(negedge clk);
    aw_wait(11, 9, CLASS_URGENT, 3, loaded);
    $display("MEASURE dma_urgent_aw_wait_alone=%0d", alone);
    $display("MEASURE dma_urgent_aw_wait=%0d", loaded);
    if (loaded > alone + 18) begin
      fail($sformatf("urgent address waited %0d cycles, %0d alone", loaded, alone));
    end
    wait_job(1, 1'b0);
    wait_job(2, 1'b0);
    check_writes(1);
    check_writes(2);
    end_jobs(1, 2);
    end_jobs(11, 1);
    lat_min = 100;
    lat_max = 400;
    awready_rate = 80;
    wready_rate = 80;
    writer_rate = 60;
    drain_rate = 70;
    $display("tb_dma: urgent write wait done");
  endtask

  // eight streams, two on each cluster in tiles 0 and 2; the clusters in urgent run one urgent
  // job (first_job + 4), every other cluster a normal job of its own (first_job + c)
  function automatic int rate_job(input int first_job, input logic [3:0] urgent, input int c);
    return urgent[c] ? first_job + 4 : first_job + c;
  endfunction

  task automatic rate_writes(input int key, input int first_job, input logic [3:0] urgent,
                             input int elements, output int unsigned rate);
    int unsigned b0;
    int unsigned c0;
    int unsigned since;
    writers.delete();
    since = cycle;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int s = 0; s < 2; s++) begin
        add_write(rate_job(first_job, urgent, c), c, s, 2 * s, 4 + s, s, ARRAY_VAL, 4,
                  elements + $urandom_range(300, 0), wb_base(key, c, s) + 64'(32 * s));
      end
    end
    @(negedge clk);
    b0 = w_beats;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!urgent[c]) start_job(first_job + c, CLASS_NORMAL, 4'(1 << c));
    end
    if (urgent != '0) start_job(first_job + 4, CLASS_URGENT, urgent);
    w_log_cycle.delete();
    w_log_addr.delete();
    w_log_on = 1'b1;
    while (w_beats == b0) @(negedge clk);
    c0 = w_last_cycle;
    b0 = w_beats - 1;
    for (int j = first_job; j <= first_job + 4; j++) wait_job(j, 1'b0);
    w_log_on = 1'b0;
    rate = rate_x100(w_beats - b0, w_last_cycle - c0 + 1);
    rate_tail(key, c0);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!urgent[c]) begin
        check_writes(first_job + c);
        check_bursts(first_job + c, 1'b0, since);
      end
    end
    if (urgent != '0) begin
      check_writes(first_job + 4);
      check_bursts(first_job + 4, 1'b1, since);
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!urgent[c]) end_jobs(first_job + c, 1);
    end
    if (urgent != '0) end_jobs(first_job + 4, 1);
  endtask

  // the window split where the first stream sends its last beat: W rate while every stream
  // writes, then the tail in which fewer streams are left
  function automatic void rate_tail(input int key, input int unsigned c0);
    int unsigned first_end = '1;
    int unsigned full_beats = 0;
    int unsigned tail_beats = 0;
    int unsigned last = w_log_cycle[$];
    foreach (writers[i]) begin
      int unsigned end_cycle = 0;
      longint unsigned hi = writers[i].addr + 64'(writers[i].elements * writers[i].elem_bytes);
      foreach (w_log_addr[b]) begin
        if (w_log_addr[b] >= writers[i].addr && w_log_addr[b] < hi) end_cycle = w_log_cycle[b];
      end
      if (end_cycle < first_end) first_end = end_cycle;
    end
    foreach (w_log_cycle[b]) begin
      if (w_log_cycle[b] <= first_end) full_beats++;
      else tail_beats++;
    end
    $display("tb_dma: rate phase %0d: %0d beats in %0d cycles while all %0d streams wrote, then %0d beats in %0d cycles",
             key, full_beats, first_end - c0 + 1, writers.size(), tail_beats, last - first_end);
  endfunction

  task automatic report_rate(input string name, input int unsigned rate);
    $display("MEASURE %s=%0d.%02d", name, rate / 100, rate % 100);
    if (rate < 95) fail($sformatf("%s below 0.95 beats a cycle", name));
  endtask

  // W at one beat a cycle with every response a fixed latency after its burst's last W beat
  task automatic phase_write_latency();
    int unsigned rate;
    awready_rate = 100;
    wready_rate = 100;
    writer_rate = 100;
    drain_rate = 100;
    b_flight_max = '{0, 0};

    lat_min = 100;
    lat_max = 100;
    rate_writes(80, 1, 4'b0000, 4000, rate);
    report_rate("dma_w_beats_per_cycle_b100", rate);
    rate_writes(81, 1, 4'b1100, 4000, rate);
    report_rate("dma_w_beats_per_cycle_both_b100", rate);

    lat_min = 400;
    lat_max = 400;
    rate_writes(82, 1, 4'b0000, 4000, rate);
    report_rate("dma_w_beats_per_cycle_b400", rate);
    rate_writes(83, 1, 4'b1111, 4000, rate);
    report_rate("dma_w_beats_per_cycle_urgent_b400", rate);
    rate_writes(84, 1, 4'b1100, 4000, rate);
    report_rate("dma_w_beats_per_cycle_both_b400", rate);
    $display("MEASURE dma_w_bursts_in_flight_normal=%0d", b_flight_max[0]);
    $display("MEASURE dma_w_bursts_in_flight_urgent=%0d", b_flight_max[1]);
    $display("tb_dma: write latency done");
  endtask

  // bursts of the job on AW since an index of the address log, in order
  function automatic void job_aw(input int job, input int unsigned since, output int idx[$]);
    idx.delete();
    for (int k = since; k < aw_log.size(); k++) begin
      foreach (writers[i]) begin
        if (writers[i].job == job && aw_log[k].addr >= writers[i].addr &&
            aw_log[k].addr < writers[i].addr + 64'(writers[i].elements * writers[i].elem_bytes)) begin
          idx.push_back(k);
        end
      end
    end
  endfunction

  // writes done never while a burst of the class is in flight, once its first address is out
  task automatic wait_train(input int job, input int id);
    int unsigned start;
    start = cycle;
    while (b_flight[id] == 0) begin
      @(negedge clk);
      if (cycle - start > PHASE_CYCLES) $fatal(1, "tb_dma: train of job %0d never started", job);
    end
    while (!(job_writes_done[job] && b_flight[id] == 0)) begin
      if (job_writes_done[job] && b_flight[id] != 0) begin
        fail($sformatf("job %0d writes done with %0d bursts in flight", job, b_flight[id]));
      end
      @(negedge clk);
      if (cycle - start > PHASE_CYCLES) $fatal(1, "tb_dma: timeout waiting for job %0d", job);
    end
  endtask

  // the urgent wait while every normal response entry is taken by one job
  task automatic phase_write_b_full();
    int unsigned alone;
    int unsigned loaded;
    int unsigned quiet;
    int unsigned since;
    writers.delete();
    lat_min = 100;
    lat_max = 100;
    @(negedge clk);
    aw_wait(10, 85, CLASS_URGENT, 3, alone);
    end_jobs(10, 1);

    // one normal job of exactly 64 bursts, all sent and all waiting for their responses
    b_hold = '{2000, 0};
    for (int s = 0; s < 8; s++) begin
      add_write(1, s / 4, s % 4, s % 4, 4 + s / 4, (s / 2) % 2, ARRAY_VAL - (s % 2), 4, 8 * 64,
                wb_base(86, s / 4, s % 4));
    end
    @(negedge clk);
    since = cycle;
    start_job(1, CLASS_NORMAL, 4'b0011);
    // the first address follows its whole burst through the tile ports, over 100 cycles
    while (!(awvalid && !awid[0])) begin
      @(negedge clk);
      if (cycle - since > PHASE_CYCLES) $fatal(1, "tb_dma: no normal address sent");
    end
    quiet = 0;
    while (quiet < 100) begin
      @(negedge clk);
      quiet = (awvalid && !awid[0]) ? 0 : quiet + 1;
      if (cycle - since > PHASE_CYCLES) $fatal(1, "tb_dma: normal addresses never stopped");
    end
    $display("MEASURE dma_normal_bursts_held=%0d", b_flight[0]);
    if (b_flight[0] != 64) fail($sformatf("%0d normal bursts await responses", b_flight[0]));
    aw_wait(11, 87, CLASS_URGENT, 3, loaded);
    $display("MEASURE dma_urgent_aw_wait_b_full=%0d", loaded);
    if (loaded > alone + 18) begin
      fail($sformatf("urgent address waited %0d cycles, %0d alone", loaded, alone));
    end
    b_hold = '{0, 0};
    wait_train(1, 0);
    check_writes(1);
    check_bursts(1, 1'b0, since);
    end_jobs(1, 1);
    end_jobs(11, 1);
    $display("tb_dma: urgent wait behind full normal responses done");
  endtask

  // one write error in a train of 64 bursts of one job on clusters 0 and 1, stream 0 carrying
  // the error burst, and a clean job of the other class on cluster 2
  task automatic error_train(input int job, input fb_class_e cls, input longint unsigned base,
                             input int base_bursts, input longint unsigned err_addr,
                             input bit err_last, input int key);
    int unsigned since;
    int unsigned since_err;
    int idx[$];
    int errors_seen;
    int other;
    writers.delete();
    since = aw_log.size();
    since_err = cycle;
    other = job + 1;
    add_write(job, 0, 0, 0, 4, 0, ARRAY_VAL, 4, base_bursts * 64, base);
    // 8 bursts on six streams and 7 on one, so that stream 0's ninth is the 64th
    for (int s = 1; s < 8; s++) begin
      add_write(job, s / 4, s % 4, s % 4, 4 + s / 4, (s / 2) % 2, ARRAY_VAL - (s % 2), 4,
                (s == 7 ? 7 : 8) * 64, wb_base(key, s / 4, s % 4));
    end
    add_write(other, 2, 0, 1, 4, 0, ARRAY_VAL, 4, 900, wb_base(key, 2, 0));
    @(negedge clk);
    start_job(job, cls, 4'b0011);
    if (err_last) start_job(other, cls == CLASS_URGENT ? CLASS_NORMAL : CLASS_URGENT, 4'b0100);
    fork
      wait_train(job, int'(cls));
      begin
        // with the error first, the clean job starts once it is reported
        if (!err_last) begin
          while (count_errors(job, DMA_ERR_WRITE, since_err) == 0) @(negedge clk);
          start_job(other, cls == CLASS_URGENT ? CLASS_NORMAL : CLASS_URGENT, 4'b0100);
        end
      end
    join
    wait_job(other, 1'b0);

    errors_seen = 0;
    foreach (err_log[i]) begin
      if (err_log[i].cycle >= since_err && err_log[i].kind == DMA_ERR_WRITE) begin
        errors_seen++;
        if (err_log[i].job != job || err_log[i].addr != err_addr) begin
          fail($sformatf(
               "write error of job %0d at %h, expected job %0d at %h",
               err_log[i].job,
               err_log[i].addr,
               job,
               err_addr
               ));
        end
        if (!err_last) begin
          $display("MEASURE dma_write_error_first_in_flight=%0d", err_log[i].in_flight);
          if (err_log[i].in_flight < 50) begin
            fail($sformatf("%0d bursts in flight at the first burst's error", err_log[i].in_flight
                 ));
          end
        end
      end
    end
    if (errors_seen != 1) fail($sformatf("%0d write errors, expected 1", errors_seen));

    job_aw(job, since, idx);
    if (idx.size() != 64) fail($sformatf("%0d bursts in the train, expected 64", idx.size()));
    if (idx.size() != 0) begin
      int k;
      k = err_last ? idx[idx.size()-1] : idx[0];
      if (aw_log[k].addr != err_addr) begin
        fail($sformatf(
             "the %s burst of the train is at %h, not at the error address %h",
             err_last ? "last" : "first",
             aw_log[k].addr,
             err_addr
             ));
      end
      if (err_last) begin
        $display("MEASURE dma_write_error_last_in_flight=%0d", aw_log[k].in_flight);
        if (aw_log[k].in_flight < 50) begin
          fail($sformatf("%0d bursts in flight at the last burst", aw_log[k].in_flight));
        end
      end
    end
    check_writes(job);
    check_writes(other);
    check_bursts(job, cls == CLASS_URGENT, since_err);
    check_bursts(other, cls != CLASS_URGENT, since_err);
    if (count_errors(other, DMA_ERR_WRITE, since_err) != 0) fail("write error on the clean job");
    end_jobs(job, 2);
  endtask

  task automatic phase_write_error_trains();
    awready_rate = 100;
    wready_rate = 100;
    writer_rate = 100;
    drain_rate = 100;
    lat_min = 400;
    lat_max = 400;
    // SLVERR on the 64th burst, the last of stream 0's nine
    error_train(1, CLASS_URGENT, B_SLVERR_BASE - 64'h800, 9, B_SLVERR_BASE, 1'b1, 88);
    // DECERR on a one-beat first burst, the stream's other eight past the window; its response
    // comes at 500 cycles, because the train fills at one burst in eight cycles only after the
    // first bursts have drained
    lat_min = 500;
    lat_max = 500;
    error_train(3, CLASS_NORMAL, B_DECERR_BASE + WINDOW_BYTES - 64'h20, 8,
                B_DECERR_BASE + WINDOW_BYTES - 64'h20, 1'b0, 89);
    lat_min = 100;
    lat_max = 400;
    awready_rate = 80;
    wready_rate = 80;
    writer_rate = 60;
    drain_rate = 70;
    $display("tb_dma: write error trains done");
  endtask

  // write errors on every burst of four streams of normal job 5, returned back to back behind a
  // first response held 600 cycles; urgent job 7 writes 64 clean bursts through the same address
  // RAM after job 5's addresses and before their responses, and normal job 6 gets read errors on
  // every burst of two fills, started so that its first wave of read errors meets the write errors
  task automatic phase_error_overlap();
    int unsigned since;
    int unsigned held;
    int seen[longint unsigned];
    writers.delete();
    since = cycle;
    held = wr_err_held;
    lat_min = 100;
    lat_max = 100;
    awready_rate = 100;
    wready_rate = 100;
    writer_rate = 100;
    drain_rate = 100;
    fill_rate = 100;
    for (int s = 0; s < 4; s++) begin
      add_write(5, 0, s, s, 4, s / 2, ARRAY_VAL - (s % 2), 4, 512,
                B_SLVERR_BASE + 64'h4000 + 64'(s) * 64'h800);
      add_write(7, 2, s, s, 4, s / 2, ARRAY_VAL - (s % 2), 4, 1024, wb_base(90, 2, s));
    end
    add_fill(6, 1, 0, 0, 0, R_SLVERR_BASE + 64'h9000, 16384);
    add_fill(6, 1, 1, 1, 0, R_DECERR_BASE + 64'h9000, 16384);
    @(negedge clk);
    b_hold_once[0] = 600;
    start_job(5, CLASS_NORMAL, 4'b0001);
    repeat (300) @(negedge clk);
    start_job(7, CLASS_URGENT, 4'b0100);
    repeat (350) @(negedge clk);
    start_job(6, CLASS_NORMAL, 4'b0010);
    wait_fills(4'b0010);
    wait_job(5, 1'b0);
    wait_job(7, 1'b0);
    foreach (err_log[i]) begin
      if (err_log[i].cycle >= since && err_log[i].kind == DMA_ERR_WRITE) begin
        if (err_log[i].job != 5 || write_resp(err_log[i].addr) == 2'b00) begin
          fail($sformatf("write error of job %0d at %h", err_log[i].job, err_log[i].addr));
        end else if (seen.exists(err_log[i].addr)) begin
          fail($sformatf("second write error at %h", err_log[i].addr));
        end
        seen[err_log[i].addr] = 1;
      end
    end
    if (seen.size() != 32) fail($sformatf("%0d write errors, expected 32", seen.size()));
    $display("MEASURE dma_write_error_held_cycles=%0d", wr_err_held - held);
    if (wr_err_held == held) fail("no write error waited behind a read error");
    $display("MEASURE dma_bready_low_run_max=%0d", bready_low_max);
    check_writes(5);
    check_writes(7);
    check_bursts(5, 1'b0, since);
    check_bursts(7, 1'b1, since);
    end_jobs(5, 3);
    lat_min = 100;
    lat_max = 400;
    awready_rate = 80;
    wready_rate = 80;
    writer_rate = 60;
    drain_rate = 70;
    fill_rate = 60;
    $display("tb_dma: write errors behind read errors done");
  endtask

  // a job discarded at the port in the cycle of its start or the cycle after, as a job that
  // ends at once would be, never issues a read and leaves its clusters idle
  task automatic phase_start_discard();
    for (int d = 0; d < 2; d++) begin
      int unsigned mark;
      longint unsigned base;
      mark = ar_log.size();
      base = 64'h0000_7700_0000 + 64'(d) * 64'h0010_0000;
      rd_table[3][0] = '0;
      rd_table[3][0].kind = RD_FILL;
      rd_table[3][0].addr = 48'(base);
      rd_table[3][0].len = 32'd4096;
      @(negedge clk);
      job_start = '0;
      job_start.valid = 1'b1;
      job_start.job = JOB_W'(9);
      job_start.cls = CLASS_NORMAL;
      job_start.clusters = 4'b1000;
      cluster_job[3] = 9;
      job_discard = d == 0;
      job_discard_job = JOB_W'(9);
      @(negedge clk);
      job_start = '0;
      rd_stream[3] = rd_table[3];
      rd_table[3] = '0;
      job_discard = d == 1;
      @(negedge clk);
      job_discard = 1'b0;
      repeat (CTL_LATENCY + 1) @(negedge clk);
      rd_stream[3] = '0;
      repeat (200) @(negedge clk);
      for (int i = mark; i < ar_log.size(); i++) begin
        if (ar_log[i].addr >= base && ar_log[i].addr < base + 64'd4096) begin
          fail($sformatf("read at %h of a job discarded %0d cycles after its start",
                         ar_log[i].addr, d));
        end
      end
      if (dut.run_q[3]) fail($sformatf("cluster 3 runs a job discarded %0d cycles after its start", d));
      if (!job_idle[9] || !job_writes_done[9]) begin
        fail($sformatf("job discarded %0d cycles after its start is not idle", d));
      end
    end
    $display("tb_dma: start and discard together done");
  endtask

  // a count of an ended job that is still in the DMA's input register when the next job's start
  // passes the start registers, with a write stream on the same writer array
  bit stale_watch = 1'b0;
  int unsigned stale_since = 0;
  int stale_new = 0;
  int stale_array = 0;
  int stale_old_elements = 0;
  int unsigned stale_in_input = 0;
  int unsigned stale_load_cycle = 0;
  int unsigned stale_clear_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && stale_watch) begin
      fb_array_count_t seen;
      logic new_start;
      bit empty;
      seen = dut.array_count_q[0][0][stale_array];
      new_start = 1'b0;
      for (int i = 0; i < CTL_LATENCY + 1; i++) begin
        if (dut.start_pipe_q[i].valid && dut.start_pipe_q[i].job == JOB_W'(13)) new_start = 1'b1;
      end
      if (new_start && seen.final_count && seen.elements == 32'(stale_old_elements)) begin
        stale_in_input++;
      end
      if (stale_clear_cycle == 0 && stale_in_input != 0 && !seen.final_count) begin
        stale_clear_cycle = cycle;
      end
      if (dut.u_wr.u_pick.load_i[0]) stale_load_cycle = cycle;

      empty = writers[stale_new].pushed == 0;
      if (empty && dut.u_wr.u_pick.active_q[0] &&
          (dut.u_wr.u_pick.total_q[0] != '0 || dut.u_wr.u_pick.final_q[0] ||
           dut.u_wr.u_pick.burst_ready[0])) begin
        fail("stream of the new job holds a count before its writer appended a word");
      end
      for (int c = 0; c < 2; c++) begin
        if (empty && dut.u_wr.u_pick.burst_o[c].valid &&
            dut.u_wr.u_pick.burst_o[c].job == JOB_W'(13)) begin
          fail("burst of the new job picked on the ended job's count");
        end
      end
      if (cycle >= stale_since + 3 && job_writes_done[13] &&
          writers[stale_new].pushed != writers[stale_new].words) begin
        fail("writes of the new job done before its writer's count was final");
      end
    end
  end

  // fills that end on a beat boundary before their first burst boundary, each read as one short
  // burst of exactly its own beats
  task automatic phase_short_fills();
    int unsigned start;
    start = cycle;
    add_fill(1, 0, 0, 0, 0, fill_base(1, 0, 0), 32);
    add_fill(1, 0, 1, 1, 0, fill_base(1, 0, 1) + 64'(32 * 3), 64);
    add_fill(1, 0, 2, 2, 0, fill_base(1, 0, 2) + 64'h18, 200);
    add_fill(1, 0, 3, 3, 0, fill_base(1, 0, 3) + 64'(32 * 7), 32);
    @(negedge clk);
    start_job(1, CLASS_NORMAL, 4'b0001);
    wait_fills(4'b0001);
    wait_job(1, 1'b0);
    discard_job(1);
    wait_job(1, 1'b1);
    foreach (err_log[i]) begin
      if (err_log[i].cycle >= start) fail("error reported in the short fill phase");
    end
    $display("tb_dma: short fills done");
  endtask

  task automatic phase_write_stale_count();
    int old_elements[3] = '{0, 64, 100};
    int new_elements[3] = '{1, 10, 70};
    int arrays[3] = '{ARRAY_SEG, ARRAY_VAL, ARRAY_VAL};
    for (int k = 0; k < 3; k++) begin
      int unsigned since;
      int unsigned waited;
      writers.delete();
      since = cycle;
      wready_rate = 100;
      awready_rate = 100;
      writer_rate = 100;
      drain_rate = 100;
      stale_array = arrays[k];
      stale_old_elements = old_elements[k];
      stale_in_input = 0;
      stale_load_cycle = 0;
      stale_clear_cycle = 0;

      // the old job's array is counted to its final count, and no stream drains it
      add_write(12, 0, 0, 0, 4, 0, arrays[k], 4, old_elements[k], wb_base(100 + k, 0, 0));
      wr_table[0][0] = '0;
      @(negedge clk);
      start_job(12, CLASS_NORMAL, 4'b0001);
      waited = 0;
      while (writers[0].pushed != writers[0].words) begin
        @(negedge clk);
        if (++waited > PHASE_CYCLES) $fatal(1, "tb_dma: the old job's writer never finished");
      end
      repeat (4) @(negedge clk);

      // end and start one cycle apart at the ports, as the controller issues an end in E and a
      // start in E + 1; the new job's writer appends nothing for 60 cycles
      writer_rate = 0;
      add_write(13, 0, 0, 0, 4, 0, arrays[k], 4, new_elements[k], wb_base(100 + k, 0, 1));
      stale_new = writers.size() - 1;
      job_discard = 1'b1;
      job_discard_job = JOB_W'(12);
      @(negedge clk);
      job_discard = 1'b0;
      stale_since = cycle;
      stale_watch = 1'b1;
      start_job(13, CLASS_NORMAL, 4'b0001);
      repeat (60) @(negedge clk);
      if (stale_in_input == 0)
        fail($sformatf("pass %0d: the old count never met the new start", k));
      if (stale_load_cycle == 0) fail($sformatf("pass %0d: the new streams never loaded", k));
      $display("tb_dma: stale count pass %0d, old count cleared %0d cycles before the load", k,
               int'(stale_load_cycle) - int'(stale_clear_cycle));
      writer_rate = 100;
      wait_job(13, 1'b0);
      stale_watch = 1'b0;
      wait_job(12, 1'b1);
      check_writes(13);
      check_bursts(13, 1'b0, since);
      end_jobs(13, 1);
    end
    if (stale_appends != 0) fail("stale appends seen");
    $display("tb_dma: stale count done");
  endtask

  // The discard is driven two cycles ahead of an edge at which the buffer's output stage takes
  // a beat with the same fields as the one it holds, so the stage does not change as the discard
  // lands. Logic that reads the discard inside a function called with the stage alone misses it
  // in a simulator that wakes a continuous assignment only on its operands.
  int unsigned held_beat_kills = 0;

  function automatic logic same_beat_ahead(input int job);
    fb_dma_pkg::fb_dma_beat_t held;
    fb_dma_pkg::fb_dma_deliver_t next;
    held = dut.u_rob.read_q;
    next = dut.u_rob.deliver_i;
    return held.valid && dut.u_rob.deliver && held.job == JOB_W'(job) &&
        32'(held.dest) < fb_dma_pkg::FILL_DESTS && next.dest == held.dest &&
        next.region == held.region && next.job == held.job && next.entry == held.entry &&
        next.last == held.last && next.err == held.err;
  endfunction

  task automatic phase_held_beat_discard();
    for (int k = 0; k < 4 && held_beat_kills == 0; k++) begin
      int unsigned start;
      int job;
      job = 6 + k;
      for (int t = 0; t < NUM_TILES; t++) begin
        add_fill(job, 2, t, t, 5, fill_base(job, 2, t), 4096);
      end
      fill_rate = 100;
      @(negedge clk);
      start_job(job, CLASS_NORMAL, 4'b0100);
      start = cycle;
      while (!same_beat_ahead(job) && cycle - start < PHASE_CYCLES) @(negedge clk);
      discard_job(job);
      wait_job(job, 1'b1);
    end
    fill_rate = 60;
    if (held_beat_kills == 0) fail("no discard landed on a held beat");
    if (stale_appends != 0) fail("stale appends seen");
    $display("tb_dma: held beat discard done");
  endtask

  // four urgent entry reads queued back to back, every address held off for a fixed number of
  // cycles; the spacing of their addresses on AR
  task automatic phase_entry_queue();
    int unsigned accepted[4];
    int unsigned issued[4];
    int mark;
    for (int wait_cycles = 0; wait_cycles <= 3; wait_cycles++) begin
      mark = ar_log.size();
      arready_wait = wait_cycles;
      for (int k = 0; k < 4; k++) begin
        cmd_read(CLASS_URGENT, 64'h0000_4E00_0000 + 64'(4096 * wait_cycles + 32 * k), 1,
                 accepted[k], 1'b1);
      end
      repeat (40) @(negedge clk);
      foreach (issued[k]) begin
        issued[k] = 0;
        for (int i = mark; i < ar_log.size(); i++) begin
          if (ar_log[i].addr == 64'h0000_4E00_0000 + 64'(4096 * wait_cycles + 32 * k)) begin
            issued[k] = ar_log[i].cycle;
          end
        end
      end
      $display("MEASURE dma_entry_queue_wait%0d=%0d,%0d,%0d", wait_cycles, issued[1] - issued[0],
               issued[2] - issued[1], issued[3] - issued[2]);
      for (int k = 1; k < 4; k++) begin
        if (issued[k] - issued[k-1] != ((wait_cycles < 1) ? 2 : wait_cycles + 1)) begin
          fail($sformatf("entry read %0d accepted %0d cycles after the one ahead, wait %0d", k,
                         issued[k] - issued[k-1], wait_cycles));
        end
      end
      drain_cmd_checks();
    end
    arready_wait = -1;
    $display("tb_dma: entry queue done");
  endtask

  // load cycles of a full table copy counted from the start at the port (S + 1), and a job
  // discarded in the middle of its copy
  task automatic phase_table_copy();
    int unsigned load_offset[RD_STREAMS];
    int unsigned done_offset;
    int unsigned offset;
    int unsigned loaded;
    bit done_low;

    foreach (load_offset[s]) load_offset[s] = 0;
    @(negedge clk);
    job_start = '0;
    job_start.valid = 1'b1;
    job_start.job = JOB_W'(13);
    job_start.cls = CLASS_NORMAL;
    job_start.clusters = 4'b0100;
    cluster_job[2] = 13;
    done_offset = 0;
    done_low = 1'b0;
    for (offset = 0; offset < 40; offset++) begin
      if (offset == 1) job_start = '0;
      if (dut.stream_table[2].valid) load_offset[dut.stream_table[2].index] = offset;
      if (!job_writes_done[13]) done_low = 1'b1;
      if (done_low && job_writes_done[13] && done_offset == 0) done_offset = offset;
      @(negedge clk);
    end
    foreach (load_offset[s]) begin
      if (load_offset[s] != 5 + s) begin
        fail($sformatf("table entry %0d loaded %0d cycles after the start, expected %0d", s,
                       load_offset[s], 5 + s));
      end
    end
    $display("MEASURE dma_table_last_load=%0d", load_offset[RD_STREAMS-1]);
    $display("MEASURE dma_writes_done_after_start=%0d", done_offset);
    if (done_offset != 22) fail($sformatf("writes done %0d cycles after the start", done_offset));
    discard_job(13);
    wait_job(13, 1'b1);

    // write streams that never see a count, so the job stays open until its discard
    for (int w = 0; w < WR_STREAMS; w++) begin
      wr_table[2][w] = '0;
      wr_table[2][w].enable = 1'b1;
      wr_table[2][w].array = ARRAY_CRD;
      wr_table[2][w].addr = 48'h0000_7800_0000 + 48'(w) * 48'h1000;
    end
    @(negedge clk);
    start_job(14, CLASS_NORMAL, 4'b0100);
    loaded = 0;
    while (loaded < 6) begin
      if (dut.stream_table[2].valid) loaded++;
      @(negedge clk);
    end
    if (!dut.copy_q[2]) fail("copy over after six entries");
    discard_job(14);
    repeat (10) @(negedge clk);
    if (dut.copy_q[2] || dut.run_q[2]) fail("cluster 2 still copying after the discard");
    if (!job_idle[14] || !job_writes_done[14]) fail("job discarded in its copy is not idle");
    $display("tb_dma: table copy done");
  endtask

  // A write stream loaded in the cycle after an urgent burst is offered must start at its own
  // base. Three normal jobs load their tables one after another while an urgent job writes.
  task automatic phase_load_behind_urgent();
    int unsigned b0;
    writers.delete();
    lat_min = 100;
    lat_max = 100;
    awready_rate = 100;
    wready_rate = 100;
    writer_rate = 100;
    drain_rate = 100;
    for (int t = 0; t < NUM_TILES; t++) begin
      add_write(10, 3, t, t, 4, t % 2, fb_array_e'(t / 2 + 1), 4, 5000, wb_base(22, 3, t));
    end
    @(negedge clk);
    start_job(10, CLASS_URGENT, 4'b1000);
    b0 = w_beats;
    while (w_beats < b0 + 200) @(negedge clk);

    for (int c = 0; c < 3; c++) begin
      for (int t = 0; t < NUM_TILES; t++) begin
        add_write(11 + c, c, t, t, 4, t % 2, fb_array_e'(t / 2 + 1), 4, 600, wb_base(23, c, t));
      end
      @(negedge clk);
      start_job(11 + c, CLASS_NORMAL, 4'(1 << c));
      repeat (c + 1) @(negedge clk);
    end

    for (int j = 10; j < 14; j++) wait_job(j, 1'b0);
    for (int j = 10; j < 14; j++) check_writes(j);
    end_jobs(10, 4);
    lat_min = 100;
    lat_max = 400;
    awready_rate = 80;
    wready_rate = 80;
    writer_rate = 60;
    drain_rate = 70;
    $display("tb_dma: loads behind urgent writes done");
  endtask

  // One class's 64 response entries held for 4,000 cycles with more of its bursts staged behind
  // them, while the other class writes on clusters 0 and 1: its first address, its W rate, and a
  // DECERR on one burst of a train of 64 with responses at 500 cycles
  task automatic held_class_writes(input fb_class_e held, input int key);
    fb_class_e other;
    string held_name;
    string other_name;
    int unsigned idle;
    int unsigned loaded;
    int unsigned quiet;
    int unsigned since;
    int unsigned held_from;
    int unsigned since_err;
    int unsigned first_aw;
    int unsigned b0;
    int unsigned c0;
    int unsigned rate;
    int train[$];
    int in_flight;
    int errors_seen;
    longint unsigned err_addr;
    other = (held == CLASS_URGENT) ? CLASS_NORMAL : CLASS_URGENT;
    held_name = (held == CLASS_URGENT) ? "urgent" : "normal";
    other_name = (held == CLASS_URGENT) ? "normal" : "urgent";
    writers.delete();
    lat_min = 100;
    lat_max = 100;
    awready_rate = 100;
    wready_rate = 100;
    writer_rate = 100;
    drain_rate = 100;
    since = cycle;
    @(negedge clk);
    aw_wait(1, key, other, 0, idle);
    end_jobs(1, 1);

    // job 2 on clusters 2 and 3, 128 bursts: 64 wait for their responses, more are staged
    b_hold[int'(held)] = 4000;
    for (int s = 0; s < 8; s++) begin
      add_write(2, 2 + s / 4, s % 4, s % 4, 4, (s / 2) % 2, ARRAY_VAL - (s % 2), 4, 16 * 64,
                wb_base(key + 1, 2 + s / 4, s % 4));
    end
    @(negedge clk);
    start_job(2, held, 4'b1100);
    while (!(awvalid && awid[0] == int'(held))) begin
      @(negedge clk);
      if (cycle - since > PHASE_CYCLES) $fatal(1, "tb_dma: no %s address sent", held_name);
    end
    quiet = 0;
    while (quiet < 100) begin
      @(negedge clk);
      quiet = (awvalid && awid[0] == int'(held)) ? 0 : quiet + 1;
      if (cycle - since > PHASE_CYCLES) $fatal(1, "tb_dma: %s addresses never stopped", held_name);
    end
    if (b_flight[int'(held)] != 64) begin
      fail($sformatf("%0d %s bursts await responses, expected 64", b_flight[int'(held)], held_name
           ));
    end
    if (!dut.u_wr.staged[int'(held)].valid) fail($sformatf("no %s burst staged", held_name));
    held_from = cycle;

    // the held class picks, stages and sends nothing, so the wait is the idle one
    aw_wait(3, key + 2, other, 0, loaded);
    $display("MEASURE dma_%s_aw_wait_%s_idle=%0d", other_name, held_name, idle);
    $display("MEASURE dma_%s_aw_wait_%s_full=%0d", other_name, held_name, loaded);
    if (loaded > idle + 2) begin
      fail($sformatf(
           "%s address waited %0d cycles beside full %s responses, %0d beside none",
           other_name,
           loaded,
           held_name,
           idle
           ));
    end
    end_jobs(3, 1);

    // job 4, eight streams of 12 bursts on clusters 0 and 1
    for (int s = 0; s < 8; s++) begin
      add_write(4, s / 4, s % 4, s % 4, 4, (s / 2) % 2, ARRAY_VAL - (s % 2), 4, 12 * 64, wb_base(
                key + 3, s / 4, s % 4));
    end
    @(negedge clk);
    b0 = w_beats;
    start_job(4, other, 4'b0011);
    while (w_beats == b0) begin
      @(negedge clk);
      if (cycle - since > PHASE_CYCLES) $fatal(1, "tb_dma: no %s W beat", other_name);
    end
    c0 = w_last_cycle;
    b0 = w_beats - 1;
    wait_job(4, 1'b0);
    rate = rate_x100(w_beats - b0, w_last_cycle - c0 + 1);
    report_rate($sformatf("dma_%s_w_beats_per_cycle_%s_full", other_name, held_name), rate);
    if (b_last_cycle[int'(held)] >= held_from) begin
      fail($sformatf("%s responses returned before the %s writes were done", held_name, other_name
           ));
    end
    end_jobs(4, 1);

    // job 5, a train of 64 bursts whose first lies in the DECERR window that earlier trains wrote
    lat_min  = 500;
    lat_max  = 500;
    err_addr = B_DECERR_BASE + WINDOW_BYTES - 64'h20;
    for (int b = 0; b < 8 * 64 * 4; b++) wmem.delete(err_addr + 64'(b));
    add_write(5, 0, 0, 0, 4, 0, ARRAY_VAL, 4, 8 * 64, err_addr);
    for (int s = 1; s < 8; s++) begin
      add_write(5, s / 4, s % 4, s % 4, 4 + s / 4, (s / 2) % 2, ARRAY_VAL - (s % 2), 4,
                (s == 7 ? 7 : 8) * 64, wb_base(key + 4, s / 4, s % 4));
    end
    @(negedge clk);
    since_err = cycle;
    first_aw  = aw_log.size();
    start_job(5, other, 4'b0011);
    while (count_errors(
        5, DMA_ERR_WRITE, since_err
    ) == 0) begin
      @(negedge clk);
      if (cycle - since_err > PHASE_CYCLES) $fatal(1, "tb_dma: no %s write error", other_name);
    end
    in_flight = b_flight[int'(other)];
    $display("MEASURE dma_%s_write_error_in_flight_%s_full=%0d", other_name, held_name, in_flight);
    if (in_flight < 50) begin
      fail($sformatf(
           "%0d %s bursts in flight at the error beside full %s responses",
           in_flight,
           other_name,
           held_name
           ));
    end
    if (b_last_cycle[int'(held)] >= held_from) begin
      fail($sformatf("%s responses returned before the %s write error", held_name, other_name));
    end
    wait_train(5, int'(other));
    errors_seen = 0;
    foreach (err_log[i]) begin
      if (err_log[i].cycle >= since_err && err_log[i].kind == DMA_ERR_WRITE) begin
        errors_seen++;
        if (err_log[i].job != 5 || err_log[i].addr != err_addr) begin
          fail($sformatf(
               "write error of job %0d at %h, expected job 5 at %h",
               err_log[i].job,
               err_log[i].addr,
               err_addr
               ));
        end
      end
    end
    if (errors_seen != 1) fail($sformatf("%0d write errors, expected 1", errors_seen));
    job_aw(5, first_aw, train);
    if (train.size() != 64) fail($sformatf("%0d bursts in the train, expected 64", train.size()));
    end_jobs(5, 1);

    b_hold[int'(held)] = 0;
    wait_train(2, int'(held));
    for (int j = 1; j <= 5; j++) check_writes(j);
    check_bursts(2, held == CLASS_URGENT, since);
    for (int j = 3; j <= 5; j++) check_bursts(j, other == CLASS_URGENT, since);
    end_jobs(2, 1);
    lat_min = 100;
    lat_max = 400;
    awready_rate = 80;
    wready_rate = 80;
    writer_rate = 60;
    drain_rate = 70;
    $display("tb_dma: %s writes beside full %s responses done", other_name, held_name);
  endtask

  task automatic phase_held_class();
    held_class_writes(CLASS_URGENT, 91);
    held_class_writes(CLASS_NORMAL, 96);
  endtask

  initial begin
    cmd_entry_req = '0;
    cmd_desc_req = '0;
    cmd_wr_req = '0;
    job_start = '0;
    job_discard = 1'b0;
    job_discard_job = '0;
    rd_stream = '0;
    wr_stream = '0;
    rd_table = '0;
    wr_table = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) cluster_job[c] = -1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    phase_fills();
    phase_errors();
    phase_discard();
    phase_urgent();
    phase_normal_share();
    phase_grant_order();
    phase_cold_descriptor();
    phase_held_address();
    phase_urgent_writes();
    phase_bandwidth();
    phase_gather();
    phase_gather_cap();
    phase_gather_discard();
    phase_write_bandwidth();
    phase_write_errors();
    phase_write_discard();
    phase_write_end_sweep();
    phase_write_urgent();
    phase_write_latency();
    phase_write_b_full();
    phase_write_error_trains();
    phase_error_overlap();
    phase_start_discard();
    phase_write_stale_count();
    phase_short_fills();
    phase_held_beat_discard();
    phase_table_copy();
    phase_entry_queue();
    phase_load_behind_urgent();
    phase_held_class();

    repeat (20) @(negedge clk);
    if (job_idle != '1) fail("a job is not idle at the end");
    if (rd_q.size() != 0 || aw_q.size() != 0) fail("memory traffic left at the end");
    $display("tb_dma: %0d cycles", cycle);
    if (errors == 0) begin
      $display("PASS tb_dma");
    end else begin
      $display("FAIL tb_dma: %0d errors", errors);
    end
    $finish;
  end

  // gather input driver, declared last to leave the random streams of the other processes as
  // they were
  always @(posedge clk) begin
    if (!rst_n) begin
      gather_valid <= '0;
      gather_req   <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int g = 0; g < NUM_GATHERS; g++) begin
          bit hold;
          if (gather_valid[c][g] && gather_ready[c][g]) begin
            void'(row_q[c][g].pop_front());
            rows_taken++;
          end
          hold = gather_valid[c][g] && !gather_ready[c][g];
          if (flush_discard) begin
            for (int i = row_q[c][g].size() - 1; i >= 0; i--) begin
              if (row_q[c][g][i].job == int'(flush_discard_job)) begin
                row_q[c][g].delete(i);
                hold = 1'b0;
              end
            end
          end
          if (row_q[c][g].size() != 0 && (hold || chance(gather_rate))) begin
            gather_valid[c][g] <= 1'b1;
            gather_req[c][g].stream <= RD_STREAM_W'(row_q[c][g][0].stream);
            gather_req[c][g].addr <= 48'(row_q[c][g][0].addr);
          end else begin
            gather_valid[c][g] <= 1'b0;
          end
        end
      end
    end
  end

  // BREADY falls only while a write error waits behind a read error reported in that cycle.
  // It stays the last process so that the random streams of the others keep their seeds.
  always @(posedge clk) begin
    axi_ready_up <= rst_n;
    if (rst_n && axi_ready_up && !bready) begin
      if (!(dut.u_wr.wr_err_o.valid && dma_err.valid && dma_err.kind != DMA_ERR_WRITE)) begin
        fail("BREADY low without a write error held behind a read error");
      end
      bready_low_run++;
      if (bready_low_run > bready_low_max) bready_low_max = bready_low_run;
    end else begin
      bready_low_run = 0;
    end
  end

  // no beat of a job enters a fill queue in the cycle of its discard
  fb_dma_pkg::fb_dma_beat_t held_beat;

  always @(negedge clk) begin
    if (rst_n && dut.discard) begin
      for (int d = 0; d < fb_dma_pkg::FILL_DESTS; d++) begin
        if (dut.fill_push[d] && dut.fill_entry.job == dut.discard_job) begin
          fail($sformatf("beat of job %0d pushed to fill queue %0d as it is discarded",
                         dut.discard_job, d));
        end
      end
      if (dut.u_rob.beat_q.valid && dut.u_rob.beat_q == held_beat &&
          dut.u_rob.beat_q.job == dut.discard_job) begin
        held_beat_kills++;
      end
    end
    held_beat = dut.u_rob.beat_q;
  end

endmodule

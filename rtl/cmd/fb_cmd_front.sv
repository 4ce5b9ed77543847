`include "fb_assert.svh"

module fb_cmd_front
  import fb_pkg::*;
  import fb_cmd_pkg::*;
#(
    parameter fb_class_e CLASS = CLASS_NORMAL
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ring
    input  logic                              enable_i,
    input  fb_cmd_ring_cfg_t                  ring_cfg_i,
    input  logic             [RING_IDX_W-1:0] ring_tail_i,
    input  logic                              ring_clear_i,
    output logic             [RING_IDX_W-1:0] ring_head_o,
    output logic                              busy_o,

    // job numbers
    output logic             job_req_o,
    input  logic             job_gnt_i,
    input  logic [JOB_W-1:0] job_i,

    // command reads
    output fb_cmd_rd_req_t  entry_req_o,
    input  logic            entry_ready_i,
    output fb_cmd_rd_req_t  desc_req_o,
    input  logic            desc_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */  // beats are counted, so last is not needed
    input  fb_cmd_rd_beat_t rd_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // cluster allocation
    input  logic [CLUSTER_COUNT_W-1:0] max_run_i,
    output logic                       alloc_req_o,
    output logic [CLUSTER_COUNT_W-1:0] alloc_count_o,
    input  logic                       alloc_gnt_i,
    input  logic [      CLUSTER_W-1:0] alloc_base_i,
    input  logic [   NUM_CLUSTERS-1:0] alloc_mask_i,

    // shadow load
    output logic            [NUM_CLUSTERS-1:0] cfg_clear_o,
    output fb_cfg_wr_t      [NUM_CLUSTERS-1:0] cfg_wr_o,
    input  fb_cluster_err_t [NUM_CLUSTERS-1:0] shadow_err_i,

    // outcome
    output logic                           load_valid_o,
    output fb_cmd_job_t                    load_job_o,
    output logic        [NUM_CLUSTERS-1:0] release_o,
    output logic                           fail_valid_o,
    output fb_cmd_job_t                    fail_job_o,
    output fb_cmd_err_t                    fail_err_o,
    input  logic                           fail_ready_i
);

  // beats held or in flight cover 400 cycles of read latency at one entry a cycle
  localparam int unsigned BUFFER_BEATS = 128;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned DESC_BEATS_W = 11;
  localparam int unsigned OUT_W = BUFFER_COUNT_W + 1;
  // the checks of the last cluster written are final one cycle before the sample
  // the writes reach the shadow and the findings come back through the boundary registers
  localparam int unsigned CHECK_WAIT = CTL_LATENCY + SHADOW_CHECK_CYCLES + STATUS_LATENCY + 1;
  localparam int unsigned CHECK_WAIT_W = $clog2(CHECK_WAIT + 1);
  localparam int unsigned ENTRY_SLOTS = 4;
  localparam int unsigned SLOT_COUNT_W = $clog2(ENTRY_SLOTS + 1);
  localparam logic [DESC_LEN_W:0] DESC_LEN_MAX =
      (DESC_LEN_W + 1)'(DESC_HEADER_BYTES + DESC_ENTRY_BYTES * MAX_DESC_ENTRIES);

  typedef enum logic [3:0] {
    FRONT_IDLE,
    FRONT_HEADER,
    FRONT_ALLOC,
    FRONT_CLEAR,
    FRONT_LOAD,
    FRONT_CHECK,
    FRONT_DRAIN,
    FRONT_REPORT
  } fb_front_state_e;

  fb_front_state_e state_q;
  fb_front_state_e state_d;
  logic [RING_IDX_W-1:0] head_q;
  logic [RING_IDX_W-1:0] head_d;
  fb_cmd_job_t job_q;
  fb_cmd_job_t job_d;
  fb_cmd_err_t err_q;
  fb_cmd_err_t err_d;

  // ring entries read ahead of the loader
  logic [RING_IDX_W-1:0] fetch_q;
  logic [RING_IDX_W-1:0] fetch_d;
  logic [SLOT_COUNT_W-1:0] ahead_q;
  logic [SLOT_COUNT_W-1:0] ahead_d;
  logic [SLOT_COUNT_W-1:0] flight_q;
  logic [SLOT_COUNT_W-1:0] flight_d;
  logic [SLOT_COUNT_W-1:0] stale_q;
  logic [SLOT_COUNT_W-1:0] stale_d;
  logic entry_addr_valid;
  logic [AXI_ADDR_W-6:0] entry_addr;
  fb_cmd_rd_req_t entry_req_q;
  fb_cmd_rd_req_t entry_req_d;

  // descriptor fetch
  fb_cmd_rd_req_t req_q;
  fb_cmd_rd_req_t req_d;
  logic [AXI_ADDR_W-1:0] issue_addr_q;
  logic [AXI_ADDR_W-1:0] issue_addr_d;
  logic [DESC_BEATS_W-1:0] issue_left_q;
  logic [DESC_BEATS_W-1:0] issue_left_d;
  logic [OUT_W-1:0] outstanding_q;
  logic [OUT_W-1:0] outstanding_d;
  logic [AXI_ADDR_W-1:0] rx_addr_q;
  logic [AXI_ADDR_W-1:0] rx_addr_d;
  logic rx_first_q;
  logic rx_first_d;
  logic [2:0] rx_offset_q;
  logic [2:0] rx_offset_d;
  logic [AXI_ADDR_W-1:0] rx_burst;
  logic header_valid_q;
  logic header_valid_d;
  logic [AXI_DATA_W-1:0] header_q;
  logic [AXI_DATA_W-1:0] header_d;
  logic [2:0] header_clusters;
  logic [15:0] header_magic;
  logic [31:0] header_entries;
  logic [AXI_ADDR_W-1:0] header_summary;
  logic [ENTRY_COUNT_W-1:0] entries_q;
  logic [ENTRY_COUNT_W-1:0] entries_d;
  logic [ENTRY_COUNT_W-1:0] left_q;
  logic [ENTRY_COUNT_W-1:0] left_d;
  logic [1:0] lane_q;
  logic [1:0] lane_d;
  logic [CHECK_WAIT_W-1:0] wait_q;
  logic [CHECK_WAIT_W-1:0] wait_d;

  // outputs
  logic [NUM_CLUSTERS-1:0] clear_q;
  logic [NUM_CLUSTERS-1:0] clear_d;
  fb_cfg_wr_t [NUM_CLUSTERS-1:0] wr_q;
  fb_cfg_wr_t [NUM_CLUSTERS-1:0] wr_d;
  logic load_valid_q;
  logic load_valid_d;
  logic [NUM_CLUSTERS-1:0] release_q;
  logic [NUM_CLUSTERS-1:0] release_d;

  // entry buffer
  logic buffer_push;
  logic buffer_valid;
  logic [AXI_DATA_W-1:0] buffer_data;
  logic buffer_pop;
  logic buffer_flush;
  logic [BUFFER_COUNT_W-1:0] buffer_count;

  // fetched entry queue
  logic fetched_push;
  fb_cmd_fetched_t fetched_in;
  logic fetched_valid;
  fb_cmd_fetched_t fetched;
  logic fetched_pop;

  logic [RING_IDX_W-1:0] index_mask;
  logic req_take;
  logic entry_take;
  logic fetch_go;
  logic entry_in;
  logic beat_in;
  logic [3:0] burst;
  logic [OUT_W+1:0] credit_need;
  /* verilator lint_off UNUSEDSIGNAL */  // user word and reserved fields
  fb_ring_entry_t ring_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DESC_LEN_W-1:0] desc_len;
  logic [AXI_ADDR_W-1:0] desc_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved field
  fb_desc_entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic shadow_bad;
  /* verilator lint_off UNUSEDSIGNAL */  // valid and status are implied
  fb_cluster_err_t shadow_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CLUSTER_W-1:0] shadow_logical;

  // queued entries are loaded even after enable falls, so the class goes idle
  assign job_req_o = state_q == FRONT_IDLE && fetched_valid;
  assign index_mask = RING_IDX_W'((32'd1 << ring_cfg_i.size_log2) - 1);
  assign entry_take = entry_req_q.valid && entry_ready_i;
  assign req_take = req_q.valid && desc_ready_i;
  assign fetch_go = enable_i && fetch_q != ring_tail_i && 32'(ahead_q) < ENTRY_SLOTS &&
      (!entry_req_q.valid || entry_take);
  assign entry_in = rd_beat_i.valid && rd_beat_i.entry;
  assign beat_in = rd_beat_i.valid && !rd_beat_i.entry;
  assign ring_entry = fb_ring_entry_t'(rd_beat_i.data);
  assign desc_addr = {
    ring_entry.desc_addr_hi[AXI_ADDR_W-33:0], ring_entry.desc_addr_lo[31:5], 5'd0
  };
  assign desc_len = ring_entry.desc_len[DESC_LEN_W-1:0];

  // next burst: up to eight beats, never past a 256-byte boundary
  always_comb begin
    logic [3:0] to_boundary;
    to_boundary = 4'd8 - {1'b0, issue_addr_q[7:5]};
    burst = (issue_left_q < DESC_BEATS_W'(to_boundary)) ? issue_left_q[3:0] : to_boundary;
    credit_need = (OUT_W + 2)'(outstanding_q) + (OUT_W + 2)'(buffer_count) +
        (OUT_W + 2)'(burst) + (req_q.valid ? (OUT_W + 2)'(req_q.beats) : '0);
  end

  // header words by offset: w0 {magic, flags, vtype, clusters}, w1 entries, w2 and w3 summary
  assign header_clusters = header_q[2:0];
  assign header_magic = header_q[31:16];
  assign header_entries = header_q[63:32];
  assign header_summary = {header_q[96+:AXI_ADDR_W-32], header_q[95:69], 5'd0};

  assign entry = fb_desc_entry_t'(buffer_data[64*lane_q+:64]);

  // the first burst starts at the descriptor, every later one on a 256-byte boundary
  assign rx_burst = {rx_addr_q[AXI_ADDR_W-1:8], rx_first_q ? rx_offset_q : 3'd0, 5'd0};

  // ring entries, read as soon as TAIL passes them, one a cycle
  always_comb begin
    fetch_d = fetch_q;
    ahead_d = ahead_q;
    entry_req_d = entry_req_q;
    if (entry_take) begin
      entry_req_d.valid = 1'b0;
    end
    if (fetch_go) begin
      entry_req_d.valid = 1'b1;
      entry_req_d.entry = 1'b1;
      entry_req_d.addr = ring_cfg_i.base + AXI_ADDR_W'({fetch_q, 5'd0});
      entry_req_d.beats = 8'd1;
      fetch_d = (fetch_q + 1'b1) & index_mask;
    end
    ahead_d = ahead_q + SLOT_COUNT_W'(fetch_go) - SLOT_COUNT_W'(fetched_pop);
    flight_d = flight_q + SLOT_COUNT_W'(fetch_go) - SLOT_COUNT_W'(entry_in);
    stale_d = stale_q - SLOT_COUNT_W'(entry_in && stale_q != '0);
    // reads still in flight at a clear belong to the old ring and arrive first
    if (ring_clear_i) begin
      fetch_d = '0;
      stale_d = flight_d;
    end
  end

  // entries arrive in ring order
  always_comb begin
    fetched_push = entry_in;
    fetched_in.err = rd_beat_i.err;
    fetched_in.len_bad = ring_entry.desc_len < DESC_HEADER_BYTES ||
        ring_entry.desc_len > 32'(DESC_LEN_MAX) || ring_entry.desc_len[2:0] != 3'd0;
    fetched_in.tag = ring_entry.tag;
    fetched_in.desc_addr = desc_addr;
    fetched_in.desc_len = desc_len;
    fetched_in.entry_addr = {entry_addr, 5'd0};
  end

  // first cluster of the job that reports a shadow error
  always_comb begin
    shadow_bad = 1'b0;
    shadow_first = '0;
    shadow_logical = '0;
    for (int l = NUM_CLUSTERS - 1; l >= 0; l--) begin
      if (CLUSTER_COUNT_W'(l) < job_q.count && shadow_err_i[job_q.base+CLUSTER_W'(l)].valid) begin
        shadow_bad = 1'b1;
        shadow_first = shadow_err_i[job_q.base+CLUSTER_W'(l)];
        shadow_logical = CLUSTER_W'(l);
      end
    end
  end

  function automatic fb_cmd_err_t front_err(fb_status_e status, logic [31:0] info,
                                            logic [AXI_ADDR_W-1:0] addr);
    fb_cmd_err_t err;
    err.status = status;
    err.unit   = '0;
    err.info   = info;
    err.addr   = addr;
    return err;
  endfunction

  always_comb begin
    state_d = state_q;
    head_d = head_q;
    job_d = job_q;
    err_d = err_q;
    req_d = req_q;
    issue_addr_d = issue_addr_q;
    issue_left_d = issue_left_q;
    outstanding_d = outstanding_q;
    rx_addr_d = rx_addr_q;
    rx_first_d = rx_first_q;
    rx_offset_d = rx_offset_q;
    header_valid_d = header_valid_q;
    header_d = header_q;
    entries_d = entries_q;
    left_d = left_q;
    lane_d = lane_q;
    wait_d = wait_q;
    clear_d = '0;
    wr_d = '0;
    load_valid_d = 1'b0;
    release_d = '0;
    buffer_push = 1'b0;
    buffer_pop = 1'b0;
    buffer_flush = 1'b0;
    fetched_pop = 1'b0;

    if (entry_in && stale_q == '0) begin
      head_d = (head_q + 1'b1) & index_mask;
    end

    // request register and beat count
    if (req_take) begin
      req_d.valid = 1'b0;
    end
    outstanding_d = outstanding_q - (beat_in ? OUT_W'(1) : '0);
    if (req_take) begin
      outstanding_d = outstanding_q + OUT_W'(req_q.beats) - (beat_in ? OUT_W'(1) : '0);
    end

    // descriptor requests while the load is healthy
    if ((state_q == FRONT_HEADER || state_q == FRONT_ALLOC || state_q == FRONT_CLEAR ||
         state_q == FRONT_LOAD) && issue_left_q != '0 && (!req_q.valid || req_take) &&
        credit_need <= (OUT_W + 2)'(BUFFER_BEATS)) begin
      req_d.valid  = 1'b1;
      req_d.entry  = 1'b0;
      req_d.addr   = issue_addr_q;
      req_d.beats  = 8'(burst);
      issue_addr_d = issue_addr_q + AXI_ADDR_W'({burst, 5'd0});
      issue_left_d = issue_left_q - DESC_BEATS_W'(burst);
    end

    // descriptor beats
    if (beat_in) begin
      rx_addr_d = rx_addr_q + AXI_ADDR_W'(BEAT_BYTES);
      if (rx_addr_q[7:5] == 3'd7) begin
        rx_first_d = 1'b0;
      end
      if (state_q != FRONT_DRAIN) begin
        if (rd_beat_i.err) begin
          err_d   = front_err(STATUS_FETCH, FETCH_ERR_DESC, rx_burst);
          state_d = FRONT_DRAIN;
        end else if (!header_valid_q) begin
          header_valid_d = 1'b1;
          header_d = rd_beat_i.data;
        end else begin
          buffer_push = 1'b1;
        end
      end
    end

    unique case (state_q)
      FRONT_IDLE: begin
        if (job_req_o && job_gnt_i) begin
          fetched_pop = 1'b1;
          job_d = '0;
          job_d.cls = CLASS;
          job_d.job = job_i;
          job_d.tag = fetched.tag;
          err_d = '0;
          err_d.status = STATUS_OK;
          header_valid_d = 1'b0;
          issue_addr_d = fetched.desc_addr;
          rx_addr_d = fetched.desc_addr;
          rx_first_d = 1'b1;
          rx_offset_d = fetched.desc_addr[7:5];
          issue_left_d = DESC_BEATS_W'((32'(fetched.desc_len) + 32'd31) >> 5);
          entries_d = ENTRY_COUNT_W'((fetched.desc_len - 16'(DESC_HEADER_BYTES)) >> 3);
          if (fetched.err) begin
            err_d = front_err(STATUS_FETCH, FETCH_ERR_ENTRY, fetched.entry_addr);
            job_d.tag = '0;
            state_d = FRONT_REPORT;
          end else if (fetched.len_bad) begin
            err_d   = front_err(STATUS_DESCRIPTOR, DESC_ERR_LENGTH, fetched.desc_addr);
            state_d = FRONT_REPORT;
          end else begin
            state_d = FRONT_HEADER;
          end
        end
      end

      FRONT_HEADER: begin
        if (header_valid_q && state_d == FRONT_HEADER) begin
          job_d.count = CLUSTER_COUNT_W'(header_clusters);
          job_d.summary_addr = header_summary;
          if (header_magic != DESC_MAGIC) begin
            err_d   = front_err(STATUS_DESCRIPTOR, DESC_ERR_MAGIC, '0);
            state_d = FRONT_DRAIN;
          end else if (header_entries != 32'(entries_q)) begin
            err_d   = front_err(STATUS_DESCRIPTOR, DESC_ERR_ENTRIES, '0);
            state_d = FRONT_DRAIN;
          end else if (header_clusters == '0 || CLUSTER_COUNT_W'(header_clusters) > max_run_i) begin
            err_d   = front_err(STATUS_DESCRIPTOR, DESC_ERR_CLUSTERS, '0);
            state_d = FRONT_DRAIN;
          end else begin
            state_d = FRONT_ALLOC;
          end
        end
      end

      // the count is checked again every cycle, so a change of URGENT_CLUSTERS rejects a waiter
      // a grant is taken even in the cycle of a fetch error, so the drain releases it
      FRONT_ALLOC: begin
        if (alloc_gnt_i) begin
          job_d.base = alloc_base_i;
          job_d.mask = alloc_mask_i;
          if (state_d == FRONT_ALLOC) begin
            state_d = FRONT_CLEAR;
          end
        end else if (state_d == FRONT_ALLOC && job_q.count > max_run_i) begin
          err_d   = front_err(STATUS_DESCRIPTOR, DESC_ERR_CLUSTERS, '0);
          state_d = FRONT_DRAIN;
        end
      end

      FRONT_CLEAR: begin
        if (state_d == FRONT_CLEAR) begin
          clear_d = job_q.mask;
          left_d  = entries_q;
          lane_d  = '0;
          wait_d  = CHECK_WAIT_W'(CHECK_WAIT);
          state_d = (entries_q == '0) ? FRONT_CHECK : FRONT_LOAD;
        end
      end

      // one configuration write a cycle
      FRONT_LOAD: begin
        if (state_d == FRONT_LOAD && buffer_valid) begin
          if (CLUSTER_COUNT_W'(entry.cluster) >= job_q.count) begin
            err_d   = front_err(STATUS_DESCRIPTOR, DESC_ERR_LOGICAL, '0);
            state_d = FRONT_DRAIN;
          end else begin
            wr_d[job_q.base+entry.cluster].valid = 1'b1;
            wr_d[job_q.base+entry.cluster].addr = entry.addr;
            wr_d[job_q.base+entry.cluster].data = entry.data;
            left_d = left_q - 1'b1;
            lane_d = lane_q + 1'b1;
            if (lane_q == 2'(ENTRIES_PER_BEAT - 1) || left_q == ENTRY_COUNT_W'(1)) begin
              buffer_pop = 1'b1;
            end
            if (left_q == ENTRY_COUNT_W'(1)) begin
              state_d = FRONT_CHECK;
            end
          end
        end
      end

      // sampled once, after every cluster's walk has ended
      FRONT_CHECK: begin
        wait_d = wait_q - 1'b1;
        if (wait_q == '0) begin
          if (shadow_bad) begin
            err_d.status = STATUS_DESCRIPTOR;
            err_d.unit = unit_id(shadow_logical, shadow_first.unit);
            err_d.info = shadow_first.info;
            err_d.addr = '0;
            state_d = FRONT_DRAIN;
          end else begin
            load_valid_d = 1'b1;
            state_d = FRONT_IDLE;
          end
        end
      end

      FRONT_DRAIN: begin
        if (!req_q.valid && outstanding_q == '0) begin
          buffer_flush = 1'b1;
          release_d = job_q.mask;
          job_d.mask = '0;
          state_d = FRONT_REPORT;
        end
      end

      FRONT_REPORT: begin
        if (fail_ready_i) begin
          state_d = FRONT_IDLE;
        end
      end

      default: state_d = FRONT_IDLE;
    endcase

    if (ring_clear_i) begin
      head_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FRONT_IDLE;
      head_q <= '0;
      fetch_q <= '0;
      ahead_q <= '0;
      flight_q <= '0;
      stale_q <= '0;
      entry_req_q <= '0;
      job_q <= '0;
      err_q <= '0;
      req_q <= '0;
      issue_addr_q <= '0;
      issue_left_q <= '0;
      outstanding_q <= '0;
      rx_addr_q <= '0;
      rx_first_q <= 1'b0;
      rx_offset_q <= '0;
      header_valid_q <= 1'b0;
      header_q <= '0;
      entries_q <= '0;
      left_q <= '0;
      lane_q <= '0;
      wait_q <= '0;
      clear_q <= '0;
      wr_q <= '0;
      load_valid_q <= 1'b0;
      release_q <= '0;
    end else begin
      state_q <= state_d;
      head_q <= head_d;
      fetch_q <= fetch_d;
      ahead_q <= ahead_d;
      flight_q <= flight_d;
      stale_q <= stale_d;
      entry_req_q <= entry_req_d;
      job_q <= job_d;
      err_q <= err_d;
      req_q <= req_d;
      issue_addr_q <= issue_addr_d;
      issue_left_q <= issue_left_d;
      outstanding_q <= outstanding_d;
      rx_addr_q <= rx_addr_d;
      rx_first_q <= rx_first_d;
      rx_offset_q <= rx_offset_d;
      header_valid_q <= header_valid_d;
      header_q <= header_d;
      entries_q <= entries_d;
      left_q <= left_d;
      lane_q <= lane_d;
      wait_q <= wait_d;
      clear_q <= clear_d;
      wr_q <= wr_d;
      load_valid_q <= load_valid_d;
      release_q <= release_d;
    end
  end

  // descriptor beats, in RAM
  fb_cmd_desc_buf #(
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (buffer_flush),
      .in_valid_i (buffer_push),
      .in_data_i  (rd_beat_i.data),
      .out_valid_o(buffer_valid),
      .out_data_o (buffer_data),
      .out_ready_i(buffer_pop),
      .count_o    (buffer_count)
  );

  fb_fifo #(
      .WIDTH($bits(fb_cmd_fetched_t)),
      .DEPTH(ENTRY_SLOTS)
  ) u_fetched (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fetched_push),
      .in_data_i  (fetched_in),
      /* verilator lint_off PINCONNECTEMPTY */  // room is kept by the read-ahead count
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_valid_o(fetched_valid),
      .out_data_o (fetched),
      .out_ready_i(fetched_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Each entry keeps the address it was read from, because the ring's base and index may be
  // written while its read is in flight.
  fb_fifo #(
      .WIDTH(AXI_ADDR_W - 5),
      .DEPTH(ENTRY_SLOTS)
  ) u_entry_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (entry_take),
      .in_data_i  (entry_req_q.addr[AXI_ADDR_W-1:5]),
      /* verilator lint_off PINCONNECTEMPTY */  // room is kept by the read-ahead count
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_valid_o(entry_addr_valid),
      .out_data_o (entry_addr),
      .out_ready_i(entry_in),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic [NUM_CLUSTERS-1:0] write_valids;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      write_valids[c] = wr_q[c].valid;
    end
  end

  assign ring_head_o = head_q;
  assign busy_o = state_q != FRONT_IDLE || ahead_q != '0;
  assign entry_req_o = entry_req_q;
  assign desc_req_o = req_q;
  assign alloc_req_o = state_q == FRONT_ALLOC;
  assign alloc_count_o = job_q.count;
  assign cfg_clear_o = clear_q;
  assign cfg_wr_o = wr_q;
  assign load_valid_o = load_valid_q;
  assign load_job_o = job_q;
  assign release_o = release_q;
  assign fail_valid_o = state_q == FRONT_REPORT;
  assign fail_job_o = job_q;
  assign fail_err_o = err_q;

  `FB_ASSERT_STABLE(rd_req_stable, req_q.valid, req_take, req_q)
  `FB_ASSERT_STABLE(entry_req_stable, entry_req_q.valid, entry_take, entry_req_q)
  `FB_ASSERT(entry_expected, entry_in |-> ahead_q != '0)
  `FB_ASSERT(ahead_bound, 32'(ahead_q) <= ENTRY_SLOTS)
  `FB_ASSERT(entry_in_flight, entry_in |-> flight_q != '0 && entry_addr_valid)
  `FB_ASSERT(flight_bound, flight_q <= ahead_q && stale_q <= flight_q)
  `FB_ASSERT(desc_beat_while_loading, beat_in |-> state_q != FRONT_IDLE)
  `FB_ASSERT(buffer_room, buffer_push |-> 32'(buffer_count) < BUFFER_BEATS)
  `FB_ASSERT(beat_expected, beat_in |-> outstanding_q != '0)
  `FB_ASSERT(credit_bound, 32'(outstanding_q) + 32'(buffer_count) <= BUFFER_BEATS + 1)
  `FB_ASSERT(burst_in_block, req_q.valid |-> 32'(req_q.addr[7:5]) + 32'(req_q.beats) <= 8)
  `FB_ASSERT(one_write_a_cycle, $onehot0(write_valids))
  `FB_ASSERT(grant_when_asked, alloc_gnt_i |-> alloc_req_o)

endmodule

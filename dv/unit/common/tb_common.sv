`timescale 1ns / 1ps

module tb_common;
  import fb_pkg::*;

  localparam int unsigned FIFO_W = 16;
  localparam int unsigned MAX_DEPTH = 5;
  localparam int unsigned ARB_N = 5;
  localparam int unsigned RANDOM_CYCLES = 24000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic running = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  // traffic rates in percent, changed every phase
  int unsigned in_rate = 50;
  int unsigned out_rate = 50;
  int unsigned flush_rate = 1;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_common: watchdog expired at cycle %0d", cycle);
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("tb_common: %s (cycle %0d)", what, cycle);
  endtask

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // fifos of every depth from 1 to MAX_DEPTH
  int unsigned fifo_full_seen[MAX_DEPTH+1];
  int unsigned fifo_empty_seen[MAX_DEPTH+1];
  int unsigned fifo_pops[MAX_DEPTH+1];

  for (genvar d = 1; d <= MAX_DEPTH; d++) begin : gen_fifo
    localparam int unsigned COUNT_W = $clog2(d + 1);
    logic flush;
    logic in_valid;
    logic [FIFO_W-1:0] in_data;
    logic in_ready;
    logic out_valid;
    logic [FIFO_W-1:0] out_data;
    logic out_ready;
    logic [COUNT_W-1:0] count;
    logic [FIFO_W-1:0] model[$];

    fb_fifo #(
        .WIDTH(FIFO_W),
        .DEPTH(d)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_data_i  (in_data),
        .in_ready_o (in_ready),
        .out_valid_o(out_valid),
        .out_data_o (out_data),
        .out_ready_i(out_ready),
        .count_o    (count)
    );

    // an offered word stays offered until taken, as a producer would hold it
    always @(negedge clk) begin
      if (!running) begin
        in_valid <= 1'b0;
        out_ready <= 1'b0;
        flush <= 1'b0;
        in_data <= '0;
      end else begin
        if (!in_valid || in_ready || flush) begin
          in_valid <= chance(in_rate);
          in_data  <= FIFO_W'($urandom);
        end
        out_ready <= chance(out_rate);
        flush <= chance(flush_rate);
      end
    end

    always @(posedge clk) begin
      if (rst_n && running) begin
        if (int'(count) != model.size()) begin
          fail($sformatf("fifo%0d count %0d, model %0d", d, count, model.size()));
        end
        if (in_ready !== (model.size() < d)) begin
          fail($sformatf("fifo%0d in_ready %b with %0d entries", d, in_ready, model.size()));
        end
        if (out_valid !== (model.size() != 0)) begin
          fail($sformatf("fifo%0d out_valid %b with %0d entries", d, out_valid, model.size()));
        end
        if (out_valid && model.size() != 0 && out_data !== model[0]) begin
          fail($sformatf("fifo%0d data %h, expected %h", d, out_data, model[0]));
        end
        if (model.size() == d) begin
          fifo_full_seen[d]++;
        end
        if (model.size() == 0) begin
          fifo_empty_seen[d]++;
        end
        if (flush) begin
          model.delete();
        end else begin
          if (out_valid && out_ready) begin
            void'(model.pop_front());
            fifo_pops[d]++;
          end
          if (in_valid && in_ready) begin
            model.push_back(in_data);
          end
        end
      end
    end
  end

  // skid buffer
  logic skid_flush;
  logic skid_in_valid;
  logic [FIFO_W-1:0] skid_in_data;
  logic skid_in_ready;
  logic skid_out_valid;
  logic [FIFO_W-1:0] skid_out_data;
  logic skid_out_ready;
  logic [FIFO_W-1:0] skid_model[$];
  int unsigned skid_pops = 0;
  int unsigned skid_full_seen = 0;

  fb_skid #(
      .WIDTH(FIFO_W)
  ) u_skid (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (skid_flush),
      .in_valid_i (skid_in_valid),
      .in_data_i  (skid_in_data),
      .in_ready_o (skid_in_ready),
      .out_valid_o(skid_out_valid),
      .out_data_o (skid_out_data),
      .out_ready_i(skid_out_ready)
  );

  always @(negedge clk) begin
    if (!running) begin
      skid_in_valid <= 1'b0;
      skid_out_ready <= 1'b0;
      skid_flush <= 1'b0;
      skid_in_data <= '0;
    end else begin
      if (!skid_in_valid || skid_in_ready || skid_flush) begin
        skid_in_valid <= chance(in_rate);
        skid_in_data  <= FIFO_W'($urandom);
      end
      skid_out_ready <= chance(out_rate);
      skid_flush <= chance(flush_rate);
    end
  end

  always @(posedge clk) begin
    if (rst_n && running) begin
      if (skid_in_ready !== (skid_model.size() < 2)) begin
        fail($sformatf("skid in_ready %b with %0d entries", skid_in_ready, skid_model.size()));
      end
      if (skid_out_valid !== (skid_model.size() != 0)) begin
        fail($sformatf("skid out_valid %b with %0d entries", skid_out_valid, skid_model.size()));
      end
      if (skid_out_valid && skid_model.size() != 0 && skid_out_data !== skid_model[0]) begin
        fail($sformatf("skid data %h, expected %h", skid_out_data, skid_model[0]));
      end
      if (skid_model.size() == 2) begin
        skid_full_seen++;
      end
      if (skid_flush) begin
        skid_model.delete();
      end else begin
        if (skid_out_valid && skid_out_ready) begin
          void'(skid_model.pop_front());
          skid_pops++;
        end
        if (skid_in_valid && skid_in_ready) begin
          skid_model.push_back(skid_in_data);
        end
      end
    end
  end

  // round-robin arbiter
  logic [ARB_N-1:0] arb_req;
  logic [ARB_N-1:0] arb_gnt;
  logic arb_take;
  logic arb_take_draw;
  int unsigned arb_pointer = 0;
  int unsigned arb_wait[ARB_N];
  int unsigned arb_passed[ARB_N];
  int unsigned arb_grants[ARB_N];
  int unsigned arb_max_wait = 0;
  logic arb_take_always = 1'b0;

  fb_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (arb_req),
      .gnt_o (arb_gnt),
      .take_i(arb_take)
  );

  // a request, once raised, is held until it is granted and taken
  always @(negedge clk) begin
    if (!running) begin
      arb_req <= '0;
    end else begin
      for (int i = 0; i < ARB_N; i++) begin
        if (!arb_req[i] || (arb_gnt[i] && arb_take)) begin
          arb_req[i] <= chance(in_rate);
        end
      end
    end
  end

  always_comb begin
    arb_take = 1'b0;
    if (running && |arb_gnt) begin
      arb_take = arb_take_always || arb_take_draw;
    end
  end

  always @(negedge clk) begin
    arb_take_draw <= chance(out_rate);
  end

  always @(posedge clk) begin
    if (rst_n && running) begin
      automatic int expected = -1;
      for (int k = 0; k < ARB_N; k++) begin
        automatic int index = (arb_pointer + k) % ARB_N;
        if (expected < 0 && arb_req[index]) begin
          expected = index;
        end
      end
      for (int i = 0; i < ARB_N; i++) begin
        if (arb_gnt[i] !== (i == expected)) begin
          fail($sformatf(
               "arbiter grant %b, expected requester %0d (pointer %0d, requests %b)",
               arb_gnt,
               expected,
               arb_pointer,
               arb_req
               ));
          break;
        end
      end
      for (int i = 0; i < ARB_N; i++) begin
        if (!arb_req[i] || (arb_gnt[i] && arb_take)) begin
          if (arb_req[i] && arb_wait[i] + 1 > arb_max_wait) begin
            arb_max_wait = arb_wait[i] + 1;
          end
          arb_wait[i]   = 0;
          arb_passed[i] = 0;
        end else begin
          arb_wait[i]++;
          if (arb_take) begin
            arb_passed[i]++;
          end
          if (arb_passed[i] >= ARB_N) begin
            fail($sformatf("arbiter requester %0d passed over %0d times", i, arb_passed[i]));
          end
        end
      end
      if (arb_take && expected >= 0) begin
        arb_grants[expected]++;
        arb_pointer = (expected + 1) % ARB_N;
      end
    end
  end

  // reset synchronizer on its own asynchronous reset
  logic sync_rst_n = 1'b0;
  logic sync_rst_out_n;

  fb_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_n),
      .rst_no(sync_rst_out_n)
  );

  task automatic check_rst_sync(input int unsigned trials);
    for (int t = 0; t < trials; t++) begin
      repeat ($urandom_range(4, 1)) @(posedge clk);
      #($urandom_range(90, 10) * 0.01ns);
      sync_rst_n = 1'b0;
      #0.01ns;
      if (sync_rst_out_n !== 1'b0) begin
        fail("reset sync output did not assert at once");
      end
      repeat ($urandom_range(3, 1)) @(posedge clk);
      #($urandom_range(90, 10) * 0.01ns);
      sync_rst_n = 1'b1;
      @(posedge clk);
      #0.01ns;
      if (sync_rst_out_n !== 1'b0) begin
        fail("reset sync released after one edge");
      end
      @(posedge clk);
      #0.01ns;
      if (sync_rst_out_n !== 1'b1) begin
        fail("reset sync not released after two edges");
      end
    end
  endtask

  // rams against scoreboards
  logic tile_en;
  logic tile_we;
  logic [TILE_ADDR_W-1:0] tile_addr;
  logic [WORD_W-1:0] tile_wdata;
  logic [WORD_W-1:0] tile_rdata;
  logic [WORD_W-1:0] tile_model[int unsigned];
  logic tile_check_q = 1'b0;
  logic [WORD_W-1:0] tile_expected_q;
  int unsigned tile_reads = 0;

  fb_ram_tile u_tile (
      .clk_i  (clk),
      .en_i   (tile_en),
      .we_i   (tile_we),
      .addr_i (tile_addr),
      .wdata_i(tile_wdata),
      .rdata_o(tile_rdata)
  );

  // addresses cluster near both bank edges and the ends of the array
  function automatic logic [TILE_ADDR_W-1:0] tile_address();
    case ($urandom_range(
        3, 0
    ))
      0: return TILE_ADDR_W'($urandom_range(15, 0));
      1: return TILE_ADDR_W'($urandom_range(2047 + 8, 2047 - 8));
      2: return TILE_ADDR_W'($urandom_range(4095, 4095 - 15));
      default: return TILE_ADDR_W'($urandom);
    endcase
  endfunction

  always @(negedge clk) begin
    if (!running) begin
      tile_en <= 1'b0;
      tile_we <= 1'b0;
      tile_addr <= '0;
      tile_wdata <= '0;
    end else begin
      tile_en <= chance(70);
      tile_we <= chance(50);
      tile_addr <= tile_address();
      tile_wdata <= {$urandom, $urandom};
    end
  end

  always @(posedge clk) begin
    if (running) begin
      if (tile_check_q) begin
        if (tile_rdata !== tile_expected_q) begin
          fail($sformatf("tile read %h, expected %h", tile_rdata, tile_expected_q));
        end
        tile_reads++;
      end
      tile_check_q <= 1'b0;
      if (tile_en && tile_we) begin
        tile_model[int'(tile_addr)] = tile_wdata;
      end else if (tile_en && tile_model.exists(int'(tile_addr))) begin
        tile_check_q <= 1'b1;
        tile_expected_q <= tile_model[int'(tile_addr)];
      end
    end
  end

  localparam int unsigned ROB_ADDR_W = $clog2(ROB_BEATS);
  localparam int unsigned MERGE_ADDR_W = 9;

  logic rob_we;
  logic [ROB_ADDR_W-1:0] rob_waddr;
  logic [AXI_DATA_W-1:0] rob_wdata;
  logic rob_re;
  logic [ROB_ADDR_W-1:0] rob_raddr;
  logic [AXI_DATA_W-1:0] rob_rdata;
  logic [AXI_DATA_W-1:0] rob_model[int unsigned];
  logic rob_check_q = 1'b0;
  logic [AXI_DATA_W-1:0] rob_expected_q;
  int unsigned rob_reads = 0;
  int unsigned rob_collisions = 0;

  fb_ram_rob u_rob (
      .clk_i  (clk),
      .we_i   (rob_we),
      .waddr_i(rob_waddr),
      .wdata_i(rob_wdata),
      .re_i   (rob_re),
      .raddr_i(rob_raddr),
      .rdata_o(rob_rdata)
  );

  always @(negedge clk) begin
    if (!running) begin
      rob_we <= 1'b0;
      rob_re <= 1'b0;
      rob_waddr <= '0;
      rob_raddr <= '0;
      rob_wdata <= '0;
    end else begin
      automatic logic [ROB_ADDR_W-1:0] write_address = ROB_ADDR_W'($urandom);
      rob_we <= chance(60);
      rob_re <= chance(60);
      rob_waddr <= write_address;
      rob_raddr <= chance(10) ? write_address : ROB_ADDR_W'($urandom);
      for (int w = 0; w < AXI_DATA_W / 32; w++) begin
        rob_wdata[w*32+:32] <= $urandom;
      end
    end
  end

  always @(posedge clk) begin
    if (running) begin
      if (rob_check_q) begin
        if (rob_rdata !== rob_expected_q) begin
          fail($sformatf("rob read %h, expected %h", rob_rdata, rob_expected_q));
        end
        rob_reads++;
      end
      rob_check_q <= 1'b0;
      if (rob_re && rob_model.exists(int'(rob_raddr))) begin
        rob_check_q <= 1'b1;
        rob_expected_q <= rob_model[int'(rob_raddr)];
        if (rob_we && rob_waddr == rob_raddr) begin
          rob_collisions++;
        end
      end
      if (rob_we) begin
        rob_model[int'(rob_waddr)] = rob_wdata;
      end
    end
  end

  logic merge_we;
  logic [MERGE_ADDR_W-1:0] merge_waddr;
  logic [WORD_W-1:0] merge_wdata;
  logic merge_re;
  logic [MERGE_ADDR_W-1:0] merge_raddr;
  logic [WORD_W-1:0] merge_rdata;
  logic [WORD_W-1:0] merge_model[int unsigned];
  logic merge_check_q = 1'b0;
  logic [WORD_W-1:0] merge_expected_q;
  int unsigned merge_reads = 0;

  fb_ram_merge u_merge (
      .clk_i  (clk),
      .we_i   (merge_we),
      .waddr_i(merge_waddr),
      .wdata_i(merge_wdata),
      .re_i   (merge_re),
      .raddr_i(merge_raddr),
      .rdata_o(merge_rdata)
  );

  always @(negedge clk) begin
    if (!running) begin
      merge_we <= 1'b0;
      merge_re <= 1'b0;
      merge_waddr <= '0;
      merge_raddr <= '0;
      merge_wdata <= '0;
    end else begin
      automatic logic [MERGE_ADDR_W-1:0] write_address = MERGE_ADDR_W'($urandom);
      merge_we <= chance(60);
      merge_re <= chance(60);
      merge_waddr <= write_address;
      merge_raddr <= chance(10) ? write_address : MERGE_ADDR_W'($urandom);
      merge_wdata <= {$urandom, $urandom};
    end
  end

  always @(posedge clk) begin
    if (running) begin
      if (merge_check_q) begin
        if (merge_rdata !== merge_expected_q) begin
          fail($sformatf("merge read %h, expected %h", merge_rdata, merge_expected_q));
        end
        merge_reads++;
      end
      merge_check_q <= 1'b0;
      if (merge_re && merge_model.exists(int'(merge_raddr))) begin
        merge_check_q <= 1'b1;
        merge_expected_q <= merge_model[int'(merge_raddr)];
      end
      if (merge_we) begin
        merge_model[int'(merge_waddr)] = merge_wdata;
      end
    end
  end

  // phases
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned RATES[3] = '{10, 50, 90};

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5ns;
    rst_n = 1'b1;
    check_rst_sync(20);
    @(negedge clk);
    running = 1'b1;
    for (int phase = 0; phase < RANDOM_CYCLES / PHASE_CYCLES; phase++) begin
      in_rate = RATES[phase%3];
      out_rate = RATES[(phase/3)%3];
      flush_rate = (phase % 4 == 3) ? 5 : 0;
      arb_take_always = (phase % 2 == 1);
      if (arb_take_always) begin
        out_rate = 100;
      end
      repeat (PHASE_CYCLES) @(negedge clk);
    end
    running = 1'b0;
    repeat (4) @(posedge clk);

    for (int d = 1; d <= MAX_DEPTH; d++) begin
      $display("fifo depth %0d: %0d pops, full %0d cycles, empty %0d cycles", d, fifo_pops[d],
               fifo_full_seen[d], fifo_empty_seen[d]);
      if (fifo_full_seen[d] == 0 || fifo_empty_seen[d] == 0 || fifo_pops[d] < 1000) begin
        fail($sformatf("fifo%0d not exercised", d));
      end
    end
    $display("skid: %0d pops, full %0d cycles", skid_pops, skid_full_seen);
    $display("arbiter grants %p, longest wait %0d cycles", arb_grants, arb_max_wait);
    $display("rams: tile %0d, rob %0d (%0d same-address), merge %0d reads checked", tile_reads,
             rob_reads, rob_collisions, merge_reads);
    if (skid_full_seen == 0 || skid_pops < 1000) begin
      fail("skid not exercised");
    end
    for (int i = 0; i < ARB_N; i++) begin
      if (arb_grants[i] < 500) begin
        fail($sformatf("arbiter requester %0d granted only %0d times", i, arb_grants[i]));
      end
    end
    if (tile_reads < 1000 || rob_reads < 1000 || rob_collisions < 10 || merge_reads < 1000) begin
      fail("rams not exercised");
    end
    if (errors == 0) begin
      $display("PASS tb_common");
    end else begin
      $display("FAIL tb_common: %0d errors", errors);
    end
    $finish;
  end

endmodule

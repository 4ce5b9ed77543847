module tb_xbar;
  import fb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned STALL_CYCLES = 3000;
  localparam int unsigned RANDOM_PHASES = 12;
  localparam int unsigned RATE_TOKENS = 256;
  localparam int unsigned MAX_BRANCHES = 4;

  logic                                      clk;
  logic                                      rst_n;
  logic                                      flush;
  logic      [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] sel;
  logic      [XBAR_SRCS-1:0]                 src_valid;
  fb_token_t [XBAR_SRCS-1:0]                 src_token;
  logic      [XBAR_SRCS-1:0]                 src_ready;
  logic      [XBAR_DSTS-1:0]                 dst_valid;
  fb_token_t [XBAR_DSTS-1:0]                 dst_token;
  logic      [XBAR_DSTS-1:0]                 dst_ready;
  logic                                      active;

  fb_xbar dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (flush),
    .sel_i      (sel),
    .src_valid_i(src_valid),
    .src_token_i(src_token),
    .src_ready_o(src_ready),
    .dst_valid_o(dst_valid),
    .dst_token_o(dst_token),
    .dst_ready_i(dst_ready),
    .active_o   (active)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // control, written at the falling edge only
  int unsigned                 phase;
  logic                        restart;
  int unsigned                 limit          [XBAR_SRCS];
  int unsigned                 valid_pct      [XBAR_SRCS];
  int unsigned                 ready_pct      [XBAR_DSTS];
  logic        [XBAR_DSTS-1:0] hold_low;

  // traffic state, written at the rising edge only
  int unsigned                 cycle;
  int unsigned                 sent           [XBAR_SRCS];
  int unsigned                 received       [XBAR_DSTS];
  int unsigned                 first_take     [XBAR_DSTS];
  int unsigned                 last_take      [XBAR_DSTS];
  int unsigned                 first_src_valid[XBAR_SRCS];
  int unsigned                 first_dst_valid[XBAR_DSTS];
  int unsigned                 errors;

  function automatic fb_token_t expected(int unsigned ph, int unsigned s, int unsigned k);
    fb_token_t token;
    token.ctl  = fb_ctl_e'(3'(k ^ (s >> 1)));
    token.data = {ph[3:0], s[5:0], k[21:0]};
    return token;
  endfunction

  function automatic logic is_routed(int unsigned s);
    for (int d = 0; d < XBAR_DSTS; d++) begin
      if (sel[d] == XBAR_SEL_W'(s)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic dst_routed(int unsigned d);
    return sel[d] < XBAR_SEL_W'(XBAR_SRCS);
  endfunction

  // sources and destinations
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      src_valid <= '0;
      src_token <= '0;
      dst_ready <= '0;
      errors <= 0;
      for (int s = 0; s < XBAR_SRCS; s++) begin
        sent[s] <= 0;
        first_src_valid[s] <= 0;
      end
      for (int d = 0; d < XBAR_DSTS; d++) begin
        received[d] <= 0;
        first_take[d] <= 0;
        last_take[d] <= 0;
        first_dst_valid[d] <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_xbar: watchdog at cycle %0d", cycle);

      for (int s = 0; s < XBAR_SRCS; s++) begin
        automatic logic        fire = src_valid[s] && src_ready[s];
        automatic int unsigned next = sent[s] + (fire ? 1 : 0);
        if (src_ready[s] && !is_routed(s) && !flush) begin
          $error("tb_xbar: unrouted source %0d ready", s);
          errors <= errors + 1;
        end
        if (restart) begin
          sent[s] <= 0;
          first_src_valid[s] <= 0;
        end else begin
          sent[s] <= next;
          if (src_valid[s] && first_src_valid[s] == 0) first_src_valid[s] <= cycle;
        end
        if (flush || restart) begin
          src_valid[s] <= 1'b0;
        end else if (!src_valid[s] || fire) begin
          if (next < limit[s] && $urandom_range(99) < valid_pct[s]) begin
            src_valid[s] <= 1'b1;
            src_token[s] <= expected(phase, s, next);
          end else begin
            src_valid[s] <= 1'b0;
          end
        end
      end

      for (int d = 0; d < XBAR_DSTS; d++) begin
        if (restart) begin
          received[d] <= 0;
          first_take[d] <= 0;
          last_take[d] <= 0;
          first_dst_valid[d] <= 0;
        end else if (!flush) begin
          if (dst_valid[d] && first_dst_valid[d] == 0) first_dst_valid[d] <= cycle;
          if (dst_valid[d] && dst_ready[d]) begin
            if (!dst_routed(d)) begin
              $error("tb_xbar: unrouted destination %0d delivered a token", d);
              errors <= errors + 1;
            end else if (dst_token[d] !== expected(phase, int'(sel[d]), received[d])) begin
              $error("tb_xbar: destination %0d token %0d from source %0d: got %h expected %h", d,
                     received[d], sel[d], dst_token[d], expected(phase, int'(sel[d]), received[d]));
              errors <= errors + 1;
            end
            received[d] <= received[d] + 1;
            if (received[d] == 0) first_take[d] <= cycle;
            last_take[d] <= cycle;
          end
        end
        dst_ready[d] <= !hold_low[d] && ($urandom_range(99) < ready_pct[d]);
      end
    end
  end

  logic [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] routes;

  // phase helpers
  task automatic clear_routes();
    for (int d = 0; d < XBAR_DSTS; d++) routes[d] = XBAR_NONE;
    for (int s = 0; s < XBAR_SRCS; s++) begin
      limit[s] = 0;
      valid_pct[s] = 0;
    end
    for (int d = 0; d < XBAR_DSTS; d++) ready_pct[d] = 100;
    hold_low = '0;
  endtask

  // flush, then load the routes set up since the last call
  task automatic begin_phase(logic [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] routes);
    @(negedge clk);
    flush = 1'b1;
    restart = 1'b1;
    sel = routes;
    phase = phase + 1;
    @(negedge clk);
    flush   = 1'b0;
    restart = 1'b0;
  endtask

  function automatic logic drained();
    for (int s = 0; s < XBAR_SRCS; s++) begin
      if (is_routed(s) && sent[s] != limit[s]) return 1'b0;
      if (!is_routed(s) && sent[s] != 0) return 1'b0;
    end
    for (int d = 0; d < XBAR_DSTS; d++) begin
      if (dst_routed(d) && received[d] != limit[int'(sel[d])]) return 1'b0;
      if (dst_valid[d]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_drained(string name, int unsigned max_cycles);
    int unsigned waited = 0;
    while (!drained()) begin
      @(negedge clk);
      waited++;
      if (waited > max_cycles) begin
        $fatal(1, "tb_xbar: %s did not drain in %0d cycles", name, max_cycles);
      end
    end
  endtask

  // random forks of one to four branches, some sources and destinations left out
  task automatic random_routes(output logic [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] routes,
                               input int unsigned tokens, input logic full_rate);
    int unsigned free_dst[$];
    int unsigned source_order[$];
    for (int d = 0; d < XBAR_DSTS; d++) begin
      routes[d] = XBAR_NONE;
      free_dst.push_back(d);
    end
    for (int s = 0; s < XBAR_SRCS; s++) source_order.push_back(s);
    free_dst.shuffle();
    source_order.shuffle();
    for (int i = 0; i < XBAR_SRCS; i++) begin
      automatic int unsigned s = source_order[i];
      automatic int unsigned branches = $urandom_range(MAX_BRANCHES, 1);
      limit[s] = $urandom_range(tokens, tokens / 4);
      valid_pct[s] = full_rate ? 100 : $urandom_range(100, 20);
      // a fifth of the sources stay unrouted but still offer tokens
      if ($urandom_range(4) == 0 || free_dst.size() == 0) continue;
      for (int b = 0; b < branches && free_dst.size() > 0; b++) begin
        routes[free_dst.pop_front()] = XBAR_SEL_W'(s);
      end
    end
    for (int d = 0; d < XBAR_DSTS; d++) ready_pct[d] = full_rate ? 100 : $urandom_range(100, 10);
  endtask

  initial begin
    int unsigned hop_cycles;
    int unsigned rate_milli;
    int unsigned stall_src;
    int unsigned stall_dst;
    int unsigned sent_at_stall;
    logic        found;

    rst_n = 1'b0;
    flush = 1'b0;
    sel = '1;
    restart = 1'b0;
    phase = 0;
    clear_routes();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // hop latency: one token, one route, stage empty and ready high
    clear_routes();
    routes[12] = XBAR_SEL_W'(5);
    limit[5] = 1;
    valid_pct[5] = 100;
    begin_phase(routes);
    wait_drained("hop", 100);
    hop_cycles = first_dst_valid[12] - first_src_valid[5];
    $display("MEASURE xbar_hop_cycles=%0d", hop_cycles);
    if (hop_cycles != 1) $fatal(1, "tb_xbar: hop took %0d cycles, target 1", hop_cycles);

    // full rate through a four-branch fork and a plain route
    clear_routes();
    routes[0] = XBAR_SEL_W'(7);
    routes[13] = XBAR_SEL_W'(7);
    routes[26] = XBAR_SEL_W'(7);
    routes[39] = XBAR_SEL_W'(7);
    routes[20] = XBAR_SEL_W'(31);
    limit[7] = RATE_TOKENS;
    valid_pct[7] = 100;
    limit[31] = RATE_TOKENS;
    valid_pct[31] = 100;
    begin_phase(routes);
    wait_drained("rate", 4 * RATE_TOKENS);
    rate_milli = 1000;
    foreach (routes[d]) begin
      if (routes[d] != XBAR_NONE) begin
        automatic int unsigned span = last_take[d] - first_take[d] + 1;
        automatic int unsigned milli = (1000 * RATE_TOKENS) / span;
        if (milli < rate_milli) rate_milli = milli;
      end
    end
    $display("MEASURE xbar_tokens_per_cycle=%0d.%03d", rate_milli / 1000, rate_milli % 1000);
    if (rate_milli < 1000)
      $fatal(1, "tb_xbar: full-rate throughput %0d/1000 per cycle", rate_milli);

    // random traffic, drained
    for (int p = 0; p < RANDOM_PHASES; p++) begin
      clear_routes();
      random_routes(routes, 400, p % 4 == 0);
      begin_phase(routes);
      wait_drained("random phase", 20000);
    end

    // one branch of a fork stalls while the others drain
    clear_routes();
    random_routes(routes, 300, 1'b1);
    found = 1'b0;
    for (int s = 0; s < XBAR_SRCS && !found; s++) begin
      automatic int unsigned count = 0;
      automatic int unsigned last = 0;
      for (int d = 0; d < XBAR_DSTS; d++) begin
        if (routes[d] == XBAR_SEL_W'(s)) begin
          count++;
          last = d;
        end
      end
      if (count >= 2) begin
        found = 1'b1;
        stall_src = s;
        stall_dst = last;
      end
    end
    if (!found) begin
      routes[0] = XBAR_SEL_W'(3);
      routes[1] = XBAR_SEL_W'(3);
      stall_src = 3;
      stall_dst = 1;
      limit[3] = 300;
      valid_pct[3] = 100;
    end
    hold_low[stall_dst] = 1'b1;
    begin_phase(routes);
    repeat (20) @(negedge clk);
    sent_at_stall = sent[stall_src];
    repeat (STALL_CYCLES) @(negedge clk);
    if (sent[stall_src] > 2) begin
      $error("tb_xbar: source %0d retired %0d tokens past a full branch", stall_src,
             sent[stall_src]);
      errors++;
    end
    if (sent[stall_src] != sent_at_stall) begin
      $error("tb_xbar: source %0d moved during the stall", stall_src);
      errors++;
    end
    for (int d = 0; d < XBAR_DSTS; d++) begin
      if (routes[d] == XBAR_SEL_W'(stall_src) && d != stall_dst
          && received[d] != sent[stall_src] + (src_valid[stall_src] ? 1 : 0)
          && received[d] != sent[stall_src]) begin
        $error("tb_xbar: branch %0d of the stalled fork holds %0d of %0d", d, received[d],
               sent[stall_src]);
        errors++;
      end
    end
    hold_low[stall_dst] = 1'b0;
    wait_drained("stall phase", 20000);

    // flush in mid-traffic
    for (int p = 0; p < 4; p++) begin
      clear_routes();
      random_routes(routes, 2000, p[0]);
      begin_phase(routes);
      repeat ($urandom_range(600, 50)) @(negedge clk);
      flush   = 1'b1;
      restart = 1'b1;
      @(negedge clk);
      flush   = 1'b0;
      restart = 1'b0;
      if (dst_valid != '0) begin
        $error("tb_xbar: destination valid after flush: %h", dst_valid);
        errors++;
      end
      // the routes stay, so traffic restarts from token 0 of the same phase
      wait_drained("after flush", 40000);
    end

    repeat (4) @(negedge clk);
    if (errors != 0) $fatal(1, "tb_xbar: %0d errors", errors);
    $display("PASS tb_xbar");
    $finish;
  end

endmodule

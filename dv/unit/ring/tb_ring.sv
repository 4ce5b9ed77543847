module tb_ring;
  import fb_pkg::*;

  localparam int unsigned HOP_CYCLES = 3;
  localparam int unsigned HOP_ENTRIES = 6;
  localparam int unsigned RATE_TOKENS = 4000;
  localparam int unsigned STALL_CYCLES = 5000;
  localparam int unsigned RANDOM_TOKENS = 3000;
  localparam int unsigned TIMEOUT = 200000;
  localparam int NOWHERE = -1;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // stops and links
  logic          [NUM_CLUSTERS-1:0]                 flush;
  // the stops sit in the clusters, which see the flush through their control tree
  logic          [NUM_CLUSTERS-1:0]                 flush_in;
  logic          [NUM_CLUSTERS-1:0]                 flush_unit;
  fb_lane_mode_e [NUM_CLUSTERS-1:0][RING_LANES-1:0] mode;
  logic          [NUM_CLUSTERS-1:0][RING_LANES-1:0] inject_valid;
  fb_token_t     [NUM_CLUSTERS-1:0][RING_LANES-1:0] inject_token;
  logic          [NUM_CLUSTERS-1:0][RING_LANES-1:0] inject_ready;
  logic          [NUM_CLUSTERS-1:0][RING_LANES-1:0] eject_valid;
  fb_token_t     [NUM_CLUSTERS-1:0][RING_LANES-1:0] eject_token;
  logic          [NUM_CLUSTERS-1:0][RING_LANES-1:0] eject_ready;
  logic          [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_valid;
  fb_token_t     [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_token;
  logic          [NUM_CLUSTERS-1:0][RING_LANES-1:0] arrive_ready;
  logic          [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_valid;
  fb_token_t     [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_token;
  logic          [NUM_CLUSTERS-1:0][RING_LANES-1:0] depart_ready;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : gen_stop
    fb_ring_stop u_stop (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush_unit[c]),
      .mode_i        (mode[c]),
      .arrive_valid_i(arrive_valid[c]),
      .arrive_token_i(arrive_token[c]),
      .arrive_ready_o(arrive_ready[c]),
      .depart_valid_o(depart_valid[c]),
      .depart_token_o(depart_token[c]),
      .depart_ready_i(depart_ready[c]),
      .inject_valid_i(inject_valid[c]),
      .inject_token_i(inject_token[c]),
      .inject_ready_o(inject_ready[c]),
      .eject_valid_o (eject_valid[c]),
      .eject_token_o (eject_token[c]),
      .eject_ready_i (eject_ready[c])
    );
  end

  fb_ring u_ring (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .flush_i       (flush),
    .depart_valid_i(depart_valid),
    .depart_token_i(depart_token),
    .depart_ready_o(depart_ready),
    .arrive_valid_o(arrive_valid),
    .arrive_token_o(arrive_token),
    .arrive_ready_i(arrive_ready)
  );

  // one stream per lane, from its inject stop to its eject stop
  int                                             inject_at     [RING_LANES];
  int                                             eject_at      [RING_LANES];
  int unsigned                                    hops          [RING_LANES];
  fb_token_t                                      to_send       [RING_LANES] [$];
  fb_token_t                                      expected      [RING_LANES] [$];
  int unsigned                                    sent_cycle    [RING_LANES] [$];
  logic        [  RING_LANES-1:0]                 held;
  int unsigned                                    injected      [RING_LANES];
  int unsigned                                    delivered     [RING_LANES];
  int unsigned                                    first_delivery[RING_LANES];
  int unsigned                                    last_delivery [RING_LANES];
  int unsigned                                    latency_max   [RING_LANES];
  int unsigned                                    latency_min   [RING_LANES];

  // stimulus knobs
  int unsigned                                    offer_percent;
  int unsigned                                    ready_percent;
  logic        [NUM_CLUSTERS-1:0][RING_LANES-1:0] stall;
  logic        [NUM_CLUSTERS-1:0]                 flush_next;

  function automatic int next_stop(int c, int l);
    return (l < NUM_RING_LANES) ? (c + 1) % NUM_CLUSTERS : (c + NUM_CLUSTERS - 1) % NUM_CLUSTERS;
  endfunction

  // lane l from stop first to stop last in the lane's direction
  task automatic lane_route(int l, int first, int last);
    int c = first;
    int unsigned count = 0;
    mode[c][l] = LANE_INJECT;
    c = next_stop(c, l);
    count++;
    while (c != last) begin
      mode[c][l] = LANE_PASS;
      c = next_stop(c, l);
      count++;
    end
    mode[c][l] = LANE_EJECT;
    inject_at[l] = first;
    eject_at[l] = last;
    hops[l] = count;
  endtask

  task automatic lane_off(int l);
    for (int c = 0; c < NUM_CLUSTERS; c++) mode[c][l] = LANE_OFF;
    inject_at[l] = NOWHERE;
    eject_at[l] = NOWHERE;
    hops[l] = 0;
  endtask

  task automatic clear_counts();
    for (int l = 0; l < RING_LANES; l++) begin
      injected[l] = 0;
      delivered[l] = 0;
      first_delivery[l] = 0;
      last_delivery[l] = 0;
      latency_max[l] = 0;
      latency_min[l] = '1;
    end
  endtask

  function automatic fb_token_t make_token(int l, int unsigned number);
    fb_token_t token;
    token.ctl  = fb_ctl_e'($urandom_range(7));
    token.data = {8'(l), 8'($urandom()), 16'(number)};
    return token;
  endfunction

  task automatic queue_tokens(int l, int unsigned count);
    int unsigned base = injected[l] + 32'(to_send[l].size());
    for (int unsigned i = 0; i < count; i++) to_send[l].push_back(make_token(l, base + i));
  endtask

  // handshakes, seen with the values from before the edge
  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int l = 0; l < RING_LANES; l++) begin
        held[l] <= 1'b0;
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (inject_valid[c][l] && inject_ready[c][l]) begin
            if (c != inject_at[l]) begin
              $error("tb_ring: lane %0d took a token at stop %0d", l, c);
              errors++;
            end
            expected[l].push_back(inject_token[c][l]);
            sent_cycle[l].push_back(cycle);
            void'(to_send[l].pop_front());
            injected[l]++;
          end else if (inject_valid[c][l]) begin
            held[l] <= 1'b1;
          end

          if (eject_valid[c][l] && eject_ready[c][l]) begin
            if (c != eject_at[l]) begin
              $error("tb_ring: lane %0d left the ring at stop %0d", l, c);
              errors++;
            end else if (expected[l].size() == 0) begin
              $error("tb_ring: lane %0d delivered %h with nothing in flight", l, eject_token[c][l]);
              errors++;
            end else begin
              automatic fb_token_t   want = expected[l].pop_front();
              automatic int unsigned latency = cycle - sent_cycle[l].pop_front();
              if (eject_token[c][l] != want) begin
                $error("tb_ring: lane %0d delivered %h, expected %h", l, eject_token[c][l], want);
                errors++;
              end
              if (delivered[l] == 0) first_delivery[l] = cycle;
              last_delivery[l] = cycle;
              delivered[l]++;
              if (latency > latency_max[l]) latency_max[l] = latency;
              if (latency < latency_min[l]) latency_min[l] = latency;
            end
          end
        end
      end

      // a flushed stop drops its lanes, and the tokens in flight on them are gone
      for (int l = 0; l < RING_LANES; l++) begin
        if (inject_at[l] != NOWHERE && (flush_unit[inject_at[l]] || flush_unit[eject_at[l]])) begin
          expected[l].delete();
          sent_cycle[l].delete();
          to_send[l].delete();
          held[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_in <= '0;
      flush_unit <= '0;
    end else begin
      flush_in <= flush;
      flush_unit <= flush_in;
    end
  end

  // drive at the falling edge; an offered token stays until taken, as at a crossbar stage
  always @(negedge clk) begin
    flush <= rst_n ? flush_next : '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int l = 0; l < RING_LANES; l++) begin
        // a crossbar stage keeps its token up to the flush edge, so only reset gates the drive
        automatic logic flushing = !rst_n;
        eject_ready[c][l] <= !flushing && !stall[c][l] && ($urandom_range(99) < ready_percent);
        if (c == inject_at[l] && !flushing && to_send[l].size() != 0 && (held[l] || $urandom_range(
                99
            ) < offer_percent)) begin
          inject_valid[c][l] <= 1'b1;
          inject_token[c][l] <= to_send[l][0];
        end else begin
          inject_valid[c][l] <= 1'b0;
          inject_token[c][l] <= '0;
        end
      end
    end
  end

  task automatic wait_idle(string name);
    int unsigned start = cycle;
    forever begin
      automatic logic busy = 1'b0;
      for (int l = 0; l < RING_LANES; l++) begin
        if (to_send[l].size() != 0 || expected[l].size() != 0) busy = 1'b1;
      end
      if (!busy) break;
      if (cycle - start > TIMEOUT) begin
        $error("tb_ring: %s: lanes not drained after %0d cycles", name, TIMEOUT);
        errors++;
        break;
      end
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic check_counts(string name, int unsigned lanes_mask);
    for (int l = 0; l < RING_LANES; l++) begin
      if (lanes_mask[l] && delivered[l] != injected[l]) begin
        $error("tb_ring: %s: lane %0d took %0d tokens and delivered %0d", name, l, injected[l],
               delivered[l]);
        errors++;
      end
    end
  endtask

  // every lane on a route of one, two or three hops, both directions and both closing links
  task automatic routes_all_lanes();
    lane_route(0, 0, 3);
    lane_route(1, 0, 1);
    lane_route(2, 0, 2);
    lane_route(3, 3, 0);
    lane_route(4, 3, 0);
    lane_route(5, 0, 3);
    lane_route(6, 2, 0);
    lane_route(7, 1, 3);
  endtask

  function automatic string milli(int unsigned value_milli);
    return $sformatf("%0d.%03d", value_milli / 1000, value_milli % 1000);
  endfunction

  initial begin
    int unsigned hop_worst[4];
    int unsigned rate_worst;
    int unsigned during_stall;

    errors = 0;
    rst_n = 1'b0;
    flush_next = '0;
    stall = '0;
    offer_percent = 100;
    ready_percent = 100;
    for (int l = 0; l < RING_LANES; l++) lane_off(l);
    clear_counts();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // hop latency, one token at a time on an idle ring
    routes_all_lanes();
    clear_counts();
    for (int h = 0; h < 4; h++) hop_worst[h] = 0;
    for (int i = 0; i < 20; i++) begin
      for (int l = 0; l < RING_LANES; l++) queue_tokens(l, 1);
      wait_idle("hop latency");
    end
    for (int l = 0; l < RING_LANES; l++) begin
      if (latency_min[l] != HOP_CYCLES * hops[l] || latency_max[l] != HOP_CYCLES * hops[l]) begin
        $error("tb_ring: lane %0d over %0d hops took %0d to %0d cycles, expected %0d", l, hops[l],
               latency_min[l], latency_max[l], HOP_CYCLES * hops[l]);
        errors++;
      end
      if (latency_max[l] * 1000 / hops[l] > hop_worst[hops[l]]) begin
        hop_worst[hops[l]] = latency_max[l] * 1000 / hops[l];
      end
    end
    check_counts("hop latency", 8'hFF);
    for (int h = 1; h < 4; h++) begin
      $display("MEASURE ring_hop_cycles_%0d=%s", h, milli(hop_worst[h]));
    end

    // rate, a long stream on every lane at once with every eject ready
    clear_counts();
    for (int l = 0; l < RING_LANES; l++) queue_tokens(l, RATE_TOKENS);
    wait_idle("rate");
    check_counts("rate", 8'hFF);
    rate_worst = 1000;
    for (int l = 0; l < RING_LANES; l++) begin
      automatic int unsigned span = last_delivery[l] - first_delivery[l] + 1;
      automatic int unsigned rate = delivered[l] * 1000 / span;
      if (rate < rate_worst) rate_worst = rate;
      if (span != RATE_TOKENS) begin
        $error("tb_ring: lane %0d delivered %0d tokens in %0d cycles", l, delivered[l], span);
        errors++;
      end
    end
    $display("MEASURE ring_lane_rate=%s", milli(rate_worst));

    // random offer and backpressure
    clear_counts();
    offer_percent = 60;
    ready_percent = 55;
    for (int l = 0; l < RING_LANES; l++) queue_tokens(l, RANDOM_TOKENS);
    wait_idle("random backpressure");
    check_counts("random backpressure", 8'hFF);

    // lane 2 stalls at its eject while the other lanes stream on
    clear_counts();
    offer_percent = 100;
    ready_percent = 100;
    for (int l = 0; l < RING_LANES; l++) queue_tokens(l, STALL_CYCLES + 100);
    stall[eject_at[2]][2] = 1'b1;
    repeat (STALL_CYCLES) @(negedge clk);
    if (delivered[2] != 0) begin
      $error("tb_ring: stalled lane 2 delivered %0d tokens", delivered[2]);
      errors++;
    end
    if (injected[2] != HOP_ENTRIES * hops[2]) begin
      $error("tb_ring: stalled lane 2 holds %0d tokens, expected %0d", injected[2],
             HOP_ENTRIES * hops[2]);
      errors++;
    end
    during_stall = STALL_CYCLES;
    for (int l = 0; l < RING_LANES; l++) begin
      if (l != 2 && delivered[l] < during_stall - HOP_CYCLES * hops[l] - 2) begin
        $error("tb_ring: lane %0d delivered only %0d tokens while lane 2 stalled", l, delivered[l]);
        errors++;
      end
    end
    stall = '0;
    wait_idle("stalled eject");
    check_counts("stalled eject", 8'hFF);

    // two jobs: clusters 0 and 1 on lanes 0 and 4, clusters 2 and 3 on lanes 1 and 6
    for (int l = 0; l < RING_LANES; l++) lane_off(l);
    @(negedge clk);
    lane_route(0, 0, 1);
    lane_route(4, 1, 0);
    lane_route(1, 2, 3);
    lane_route(6, 3, 2);
    clear_counts();
    offer_percent = 80;
    ready_percent = 40;
    for (int l = 0; l < RING_LANES; l++) begin
      if (inject_at[l] != NOWHERE) queue_tokens(l, RANDOM_TOKENS);
    end
    repeat (500) @(negedge clk);

    // end the first job in mid-stream; its modes go idle after the flush, as at a job end
    @(posedge clk);
    flush_next = 4'b0011;
    @(posedge clk);
    flush_next = '0;
    repeat (CTL_LATENCY) @(posedge clk);
    @(negedge clk);
    lane_off(0);
    lane_off(4);
    if (delivered[1] == 0 || delivered[6] == 0) begin
      $error("tb_ring: the second job moved nothing before the flush");
      errors++;
    end
    for (int c = 0; c < 2; c++) begin
      for (int l = 0; l < RING_LANES; l++) begin
        if (u_stop_count(c, l) != 0) begin
          $error("tb_ring: stop %0d lane %0d not empty after the flush", c, l);
          errors++;
        end
      end
    end
    wait_idle("second job after the first one's flush");
    check_counts("second job after the first one's flush", 8'b0100_0010);
    if (delivered[1] != RANDOM_TOKENS || delivered[6] != RANDOM_TOKENS) begin
      $error("tb_ring: the second job delivered %0d and %0d of %0d tokens", delivered[1],
             delivered[6], RANDOM_TOKENS);
      errors++;
    end

    // a new job on clusters 0 and 1 sees nothing of the old one
    lane_route(0, 0, 1);
    lane_route(4, 1, 0);
    clear_counts();
    queue_tokens(0, 200);
    queue_tokens(4, 200);
    wait_idle("new job on the flushed clusters");
    check_counts("new job on the flushed clusters", 8'b0001_0001);

    if (errors == 0) begin
      $display("PASS tb_ring");
    end else begin
      $display("FAIL tb_ring: %0d errors", errors);
    end
    $finish;
  end

  // arrival registers of a stop
  function automatic int unsigned u_stop_count(int c, int l);
    case (c)
      0: return int'(gen_stop[0].u_stop.arrival_count[l]);
      1: return int'(gen_stop[1].u_stop.arrival_count[l]);
      2: return int'(gen_stop[2].u_stop.arrival_count[l]);
      default: return int'(gen_stop[3].u_stop.arrival_count[l]);
    endcase
  endfunction

endmodule

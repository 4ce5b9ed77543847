`timescale 1ns / 1ps

// where the cycles of a job go at each crossbar port, printed with +port_stats at every flush:
// for each routed destination the cycles a token moved, waited on the unit (held) and found
// none (starved), counted from the first token the cluster moved
module fb_port_mon
  import fb_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      flush_i,
    input logic      [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] sel_i,
    input logic      [XBAR_DSTS-1:0]                 dst_valid_o,
    input logic      [XBAR_DSTS-1:0]                 dst_ready_i
);

  bit              enabled = $test$plusargs("port_stats");
  bit              active;
  longint unsigned cycles;
  longint unsigned moved[XBAR_DSTS];
  longint unsigned held[XBAR_DSTS];
  longint unsigned starved[XBAR_DSTS];

  function automatic void clear();
    active = 0;
    cycles = 0;
    foreach (moved[d]) begin
      moved[d] = 0;
      held[d] = 0;
      starved[d] = 0;
    end
  endfunction

  function automatic void report();
    $display("%m: port stats over %0d cycles (destination, source, moved, held, starved)", cycles);
    for (int d = 0; d < XBAR_DSTS; d++) begin
      if (sel_i[d] >= XBAR_SRCS || moved[d] == 0) continue;
      $display("%m:   dst %2d src %2d  moved %8d  held %8d  starved %8d", d, sel_i[d], moved[d], held[d],
               starved[d]);
    end
  endfunction

  initial clear();

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
    end else if (enabled) begin
      if (flush_i) begin
        if (active) report();
        clear();
      end else begin
        if (|(dst_valid_o & dst_ready_i)) active = 1;
        if (active) begin
          cycles++;
          for (int d = 0; d < XBAR_DSTS; d++) begin
            if (sel_i[d] >= XBAR_SRCS) continue;
            if (dst_valid_o[d] && dst_ready_i[d]) moved[d]++;
            else if (dst_valid_o[d]) held[d]++;
            else starved[d]++;
          end
        end
      end
    end
  end

endmodule

`timescale 1ns / 1ps

// clients of a level-buffer tile's round-robin arbiter: each one granted while another requests,
// and the cycles a client waits from its request to its grant
module fb_tile_arb_cov
  import fb_pkg::*;
#(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic [N-1:0] gnt_o,
    input logic         take_i
);

  covergroup cg_tile_grant with function sample (int client);
    option.per_instance = 1;
    client_cp: coverpoint client {bins client[TILE_CLIENTS] = {[0 : TILE_CLIENTS - 1]};}
  endgroup

  covergroup cg_tile_wait with function sample (int cycles);
    option.per_instance = 1;
    wait_cp: coverpoint cycles {
      bins one = {1};
      bins two_to_four = {[2 : 4]};
      bins five_to_seven = {[5 : 7]};
      bins longest = {[TILE_CLIENTS - 1 : TILE_CLIENTS - 1]};
    }
  endgroup

  if (N == TILE_CLIENTS) begin : g_tile
    cg_tile_grant grant_cg = new();
    cg_tile_wait  wait_cg = new();
    int unsigned  waited           [N];
    bit           seen             [N];
    bit           wait_seen        [N];
    int unsigned  most_requests;
    int unsigned  requested        [N];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        foreach (waited[i]) waited[i] = 0;
      end else if (req_i != '0) begin
        if ($countones(req_i) > most_requests) most_requests = $countones(req_i);
        for (int i = 0; i < N; i++) if (req_i[i]) requested[i]++;
        for (int i = 0; i < N; i++) begin
          if (gnt_o[i] && take_i) begin
            if (!seen[i] && (req_i & ~(N'(1) << i)) != '0) begin
              seen[i] = 1;
              grant_cg.sample(i);
            end
            if (waited[i] > 0 && waited[i] < N && !wait_seen[waited[i]]) begin
              wait_seen[waited[i]] = 1;
              if (waited[i] >= 5) $display("%m: client %0d granted after %0d cycles", i, waited[i]);
              wait_cg.sample(int'(waited[i]));
            end
            waited[i] = 0;
          end else if (req_i[i]) begin
            waited[i]++;
          end else begin
            waited[i] = 0;
          end
        end
      end
    end

    // shown for tiles that saw six or more clients requesting at once
    final begin
      if (most_requests >= 6) begin
        $display("%m: at most %0d clients requested at once, cycles requested by client %p", most_requests,
                 requested);
      end
    end
  end

endmodule

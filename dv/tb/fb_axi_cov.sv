`timescale 1ns / 1ps

module fb_axi_cov
  import fb_pkg::*;
  import fb_tb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [AXI_ADDR_W-1:0] awaddr_i,
    input logic [           7:0] awlen_i,
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    input logic [           1:0] bresp_i,
    input logic                  bvalid_i,
    input logic                  bready_i,
    input logic [  AXI_ID_W-1:0] arid_i,
    input logic [           3:0] arqos_i,
    input logic                  arvalid_i,
    input logic                  arready_i,
    input logic [  AXI_ID_W-1:0] rid_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  rvalid_i,
    input logic                  rready_i
);

  localparam logic [47:0] CQ_SPAN = 48'h0000_0010_0000;

  covergroup cg_axi_error with function sample (bit is_write, logic [1:0] resp);
    option.per_instance = 1;
    channel_cp: coverpoint is_write {bins r = {0}; bins b = {1};}
    resp_cp: coverpoint resp {bins slverr = {AXI_SLVERR}; bins decerr = {AXI_DECERR};}
    channel_x_resp: cross channel_cp, resp_cp;
  endgroup

  // AR handshake to the first R beat of the same tag
  covergroup cg_read_latency with function sample (int cycles, bit urgent);
    option.per_instance = 1;
    latency_cp: coverpoint cycles {
      bins at_100 = {[100 : 103]};
      bins low = {[104 : 199]};
      bins middle = {[200 : 399]};
      bins at_400 = {[400 : 403]};
      bins beyond_400 = {[404 : $]};
    }
    class_cp: coverpoint urgent {bins normal = {0}; bins urgent = {1};}
  endgroup

  covergroup cg_reads_in_flight with function sample (int count);
    option.per_instance = 1;
    count_cp: coverpoint count {
      bins up_to_16 = {[1 : 16]}; bins up_to_48 = {[17 : 48]}; bins up_to_63 = {[49 : 63]}; bins all_64 = {64};
    }
  endgroup

  // completion records as they are written to the ring
  covergroup cg_record with function sample (int status, bit urgent);
    option.per_instance = 1;
    status_cp: coverpoint status {
      bins ok = {STATUS_OK};
      bins descriptor = {STATUS_DESCRIPTOR};
      bins fetch = {STATUS_FETCH};
      bins read = {STATUS_READ};
      bins write = {STATUS_WRITE};
      bins stream = {STATUS_STREAM};
      bins overflow = {STATUS_OVERFLOW};
      bins timeout = {STATUS_TIMEOUT};
    }
    class_cp: coverpoint urgent {bins normal = {0}; bins urgent = {1};}
    status_x_class: cross status_cp, class_cp;
  endgroup

  cg_axi_error              axi_error_cg = new();
  cg_read_latency           read_latency_cg = new();
  cg_reads_in_flight        reads_in_flight_cg = new();
  cg_record                 record_cg = new();

  longint unsigned          cycle;
  longint unsigned          ar_cycle                   [NUM_TAGS];
  bit                       ar_urgent                  [NUM_TAGS];
  bit                       first_beat                 [NUM_TAGS];
  int unsigned              in_flight;
  logic              [47:0] aw_addr_q                  [       $];
  int unsigned              aw_beats_q                 [       $];
  logic              [31:0] w_word_q                   [       $];
  int unsigned              w_beat;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight = 0;
      aw_addr_q.delete();
      aw_beats_q.delete();
      w_word_q.delete();
      w_beat = 0;
      foreach (first_beat[t]) first_beat[t] = 1;
    end else begin
      cycle++;

      // reads
      if (arvalid_i && arready_i) begin
        ar_cycle[arid_i]   = cycle;
        ar_urgent[arid_i]  = arqos_i[0];
        first_beat[arid_i] = 1;
        in_flight++;
        reads_in_flight_cg.sample(in_flight);
      end
      if (rvalid_i && rready_i) begin
        if (first_beat[rid_i]) read_latency_cg.sample(int'(cycle - ar_cycle[rid_i]), ar_urgent[rid_i]);
        first_beat[rid_i] = rlast_i;
        if (rresp_i[1]) axi_error_cg.sample(0, rresp_i);
        if (rlast_i && in_flight > 0) in_flight--;
      end

      // writes; a W beat may come before its address, so beats are matched once both are known
      if (awvalid_i && awready_i) begin
        aw_addr_q.push_back(awaddr_i);
        aw_beats_q.push_back(int'(awlen_i) + 1);
      end
      if (wvalid_i && wready_i) w_word_q.push_back(wdata_i[63:32]);
      while (aw_addr_q.size() > 0 && w_word_q.size() > 0) begin
        automatic logic [31:0] word = w_word_q.pop_front();
        automatic logic [47:0] a = aw_addr_q[0] + 48'(32 * w_beat);
        if (a >= CQ_BASE && a < CQ_BASE + CQ_SPAN) record_cg.sample(int'(word[3:0]), word[8]);
        w_beat++;
        if (w_beat == aw_beats_q[0]) begin
          void'(aw_addr_q.pop_front());
          void'(aw_beats_q.pop_front());
          w_beat = 0;
        end
      end
      if (bvalid_i && bready_i && bresp_i[1]) axi_error_cg.sample(1, bresp_i);
    end
  end

endmodule

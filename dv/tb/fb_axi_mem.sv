`timescale 1ns / 1ps

`include "fb_assert.svh"

module fb_axi_mem
  import fb_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [AXI_ID_W-1:0]   awid_i,
  input  logic [AXI_ADDR_W-1:0] awaddr_i,
  input  logic [7:0]            awlen_i,
  input  logic [2:0]            awsize_i,
  input  logic [1:0]            awburst_i,
  input  logic                  awlock_i,
  input  logic [3:0]            awcache_i,
  input  logic [2:0]            awprot_i,
  input  logic [3:0]            awqos_i,
  input  logic                  awvalid_i,
  output logic                  awready_o,
  input  logic [AXI_DATA_W-1:0] wdata_i,
  input  logic [AXI_STRB_W-1:0] wstrb_i,
  input  logic                  wlast_i,
  input  logic                  wvalid_i,
  output logic                  wready_o,
  output logic [AXI_ID_W-1:0]   bid_o,
  output logic [1:0]            bresp_o,
  output logic                  bvalid_o,
  input  logic                  bready_i,
  input  logic [AXI_ID_W-1:0]   arid_i,
  input  logic [AXI_ADDR_W-1:0] araddr_i,
  input  logic [7:0]            arlen_i,
  input  logic [2:0]            arsize_i,
  input  logic [1:0]            arburst_i,
  input  logic                  arlock_i,
  input  logic [3:0]            arcache_i,
  input  logic [2:0]            arprot_i,
  input  logic [3:0]            arqos_i,
  input  logic                  arvalid_i,
  output logic                  arready_o,
  output logic [AXI_ID_W-1:0]   rid_o,
  output logic [AXI_DATA_W-1:0] rdata_o,
  output logic [1:0]            rresp_o,
  output logic                  rlast_o,
  output logic                  rvalid_o,
  input  logic                  rready_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    longint unsigned       due;
    logic [1:0]            resp;
    logic [3:0]            qos;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  typedef struct {
    logic [47:0] lo;
    logic [47:0] hi;
    logic [1:0]  resp;
    bit          on_read;
    bit          on_write;
    bit          one_beat;
  } err_range_t;

  typedef struct {
    logic [47:0] lo;
    logic [47:0] hi;
    int unsigned extra;
  } slow_range_t;

  typedef struct {
    longint unsigned       cycle;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [3:0]            qos;
  } ar_event_t;

  // settings
  int unsigned lat_min = 100;
  int unsigned lat_max = 400;
  // write latency of its own, from +mem_wr_lat; otherwise writes take the read latency
  bit          wr_lat_own;
  int unsigned wr_lat_min;
  int unsigned wr_lat_max;
  // write latency of one AWID, from set_write_latency_id
  bit          wr_lat_id_own[2];
  int unsigned wr_lat_id[2];
  int unsigned bp_percent = 20;
  int unsigned gap_percent = 15;
  bit          backpressure = 1;
  err_range_t  err_ranges[$];
  slow_range_t slow_ranges[$];
  longint unsigned write_stall_until;
  longint unsigned read_stall_until;
  // bursts held by their address until released: reads before R, writes before B
  bit              read_holds[logic [47:0]];
  bit              write_holds[logic [47:0]];
  bit              write_id_holds[2];

  // counters
  longint unsigned cycle;
  int unsigned     rd_outstanding;
  int unsigned     rd_outstanding_max;
  int unsigned     wr_outstanding_max;
  longint unsigned ar_count;
  longint unsigned aw_count;
  longint unsigned r_beats;
  longint unsigned w_beats;
  longint unsigned b_count;
  int unsigned     protocol_errors;
  ar_event_t       ar_log[$];

  // channel state
  burst_t          rd_pending[$];
  bit              rd_active;
  burst_t          rd_cur;
  int unsigned     rd_beat;
  burst_t          aw_q[$];
  wbeat_t          w_q[$];
  int unsigned     w_count;
  burst_t          b_pending[$];

  initial begin
    int unsigned v;
    if ($value$plusargs("mem_lat=%d", v)) begin
      lat_min = v;
      lat_max = v;
    end
    if ($value$plusargs("mem_lat_min=%d", v)) lat_min = v;
    if ($value$plusargs("mem_lat_max=%d", v)) lat_max = v;
    if ($value$plusargs("mem_wr_lat=%d", v)) begin
      wr_lat_own = 1;
      wr_lat_min = v;
      wr_lat_max = v;
    end
    if ($value$plusargs("mem_bp=%d", v)) bp_percent = v;
    if ($test$plusargs("mem_no_bp")) backpressure = 0;
  end

  // settings and backdoor

  function automatic void set_latency(int unsigned lo, int unsigned hi);
    lat_min = lo;
    lat_max = hi;
  endfunction

  function automatic void add_err_range(logic [47:0] lo, logic [47:0] hi, logic [1:0] resp,
                                        bit on_read, bit on_write);
    err_range_t e;
    e.lo = lo;
    e.hi = hi;
    e.resp = resp;
    e.on_read = on_read;
    e.on_write = on_write;
    e.one_beat = 0;
    err_ranges.push_back(e);
  endfunction

  // only the read beats inside the range get the response, the rest of their burst is OKAY
  function automatic void add_beat_err_range(logic [47:0] lo, logic [47:0] hi, logic [1:0] resp);
    err_range_t e;
    e.lo = lo;
    e.hi = hi;
    e.resp = resp;
    e.on_read = 1;
    e.on_write = 0;
    e.one_beat = 1;
    err_ranges.push_back(e);
  endfunction

  function automatic void set_write_latency_id(int id, int unsigned cycles);
    wr_lat_id_own[id] = 1;
    wr_lat_id[id] = cycles;
  endfunction

  function automatic void hold_read(logic [47:0] addr);
    read_holds[addr] = 1;
  endfunction

  function automatic void release_read(logic [47:0] addr);
    read_holds.delete(addr);
  endfunction

  function automatic void hold_write(logic [47:0] addr);
    write_holds[addr] = 1;
  endfunction

  function automatic void release_write(logic [47:0] addr);
    write_holds.delete(addr);
  endfunction

  function automatic void hold_writes_id(int id);
    write_id_holds[id] = 1;
  endfunction

  function automatic void release_writes_id(int id);
    write_id_holds[id] = 0;
  endfunction

  function automatic void add_slow_range(logic [47:0] lo, logic [47:0] hi, int unsigned extra);
    slow_range_t s;
    s.lo = lo;
    s.hi = hi;
    s.extra = extra;
    slow_ranges.push_back(s);
  endfunction

  function automatic void clear_ranges();
    err_ranges.delete();
    slow_ranges.delete();
    read_holds.delete();
    write_holds.delete();
    wr_lat_id_own = '{0, 0};
    write_id_holds = '{0, 0};
  endfunction

  function automatic void stall_writes(int unsigned cycles);
    write_stall_until = cycle + cycles;
  endfunction

  function automatic void stall_reads(int unsigned cycles);
    read_stall_until = cycle + cycles;
  endfunction

  function automatic void backdoor_write8(logic [47:0] addr, logic [7:0] value);
    fb_mem_pkg::store.wr8(addr, value);
  endfunction

  function automatic logic [7:0] backdoor_read8(logic [47:0] addr);
    return fb_mem_pkg::store.rd8(addr);
  endfunction

  function automatic void backdoor_write32(logic [47:0] addr, logic [31:0] value);
    fb_mem_pkg::store.wr32(addr, value);
  endfunction

  function automatic logic [31:0] backdoor_read32(logic [47:0] addr);
    return fb_mem_pkg::store.rd32(addr);
  endfunction

  // helpers

  function automatic int unsigned draw_latency(logic [47:0] addr, int unsigned bytes, bit is_write = 0);
    int unsigned lo = (is_write && wr_lat_own) ? wr_lat_min : lat_min;
    int unsigned hi = (is_write && wr_lat_own) ? wr_lat_max : lat_max;
    int unsigned lat = (hi > lo) ? $urandom_range(hi, lo) : lo;
    foreach (slow_ranges[i]) begin
      if (addr <= slow_ranges[i].hi && addr + bytes - 1 >= slow_ranges[i].lo) begin
        lat += slow_ranges[i].extra;
      end
    end
    return lat;
  endfunction

  function automatic logic [1:0] range_resp(logic [47:0] addr, int unsigned bytes, bit is_write);
    foreach (err_ranges[i]) begin
      if ((is_write ? err_ranges[i].on_write : err_ranges[i].on_read) && !err_ranges[i].one_beat &&
          addr <= err_ranges[i].hi && addr + bytes - 1 >= err_ranges[i].lo) begin
        return err_ranges[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic logic [1:0] beat_resp(logic [47:0] addr);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].one_beat && addr <= err_ranges[i].hi && addr + 31 >= err_ranges[i].lo) begin
        return err_ranges[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic bit draw_ready(bit stalled);
    if (stalled) return 0;
    if (!backpressure) return 1;
    return $urandom_range(99) >= bp_percent;
  endfunction

  function automatic bit draw_gap();
    if (!backpressure) return 0;
    return $urandom_range(99) < gap_percent;
  endfunction

  // the oldest burst of every ID is eligible once due; one is drawn among them
  function automatic int pick(ref burst_t q[$], input bit is_write);
    int cand[$];
    bit seen[logic [AXI_ID_W-1:0]];
    foreach (q[i]) begin
      if (seen.exists(q[i].id)) continue;
      seen[q[i].id] = 1;
      if (is_write ? write_holds.exists(q[i].addr) || write_id_holds[q[i].id[0]] :
          read_holds.exists(q[i].addr)) begin
        continue;
      end
      if (q[i].due <= cycle) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size() - 1)];
  endfunction

  function automatic void check_burst(string ch, logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic lock,
                                      logic [3:0] cache, logic [2:0] prot);
    bit bad = 0;
    if (size != 3'd5 || burst != 2'b01 || len > 8'd7) bad = 1;
    if (addr[4:0] != 5'd0) bad = 1;
    if ((addr[7:0] >> 5) + len > 7) bad = 1;
    if (lock != 1'b0 || cache != 4'd0 || prot != 3'd0) bad = 1;
    if (bad) begin
      protocol_errors++;
      $error("fb_axi_mem: bad %s burst addr=%h len=%0d size=%0d burst=%0d lock=%0d cache=%0d prot=%0d",
             ch, addr, len, size, burst, lock, cache, prot);
    end
  endfunction

  // read channels

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      rd_pending.delete();
      rd_active = 0;
      rd_beat = 0;
      rd_outstanding = 0;
    end else begin
      if (arvalid_i && arready_o) begin
        burst_t b;
        ar_event_t e;
        check_burst("read", araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i);
        b.id = arid_i;
        b.addr = araddr_i;
        b.beats = int'(arlen_i) + 1;
        b.resp = range_resp(araddr_i, b.beats * 32, 0);
        b.due = cycle + draw_latency(araddr_i, b.beats * 32);
        b.qos = arqos_i;
        rd_pending.push_back(b);
        ar_count++;
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
        e.cycle = cycle;
        e.id = arid_i;
        e.addr = araddr_i;
        e.qos = arqos_i;
        ar_log.push_back(e);
        if (ar_log.size() > 4096) void'(ar_log.pop_front());
      end
      arready_o <= draw_ready(cycle < read_stall_until);

      if (rvalid_o && rready_i) begin
        r_beats++;
        rd_beat++;
        if (rd_beat == rd_cur.beats) begin
          rd_active = 0;
          rd_outstanding--;
        end
      end
      if (!rvalid_o || rready_i) begin
        if (!rd_active) begin
          automatic int k = pick(rd_pending, 0);
          if (k >= 0) begin
            rd_cur = rd_pending[k];
            rd_pending.delete(k);
            rd_active = 1;
            rd_beat = 0;
          end
        end
        if (rd_active && !draw_gap()) begin
          automatic logic [47:0] a = rd_cur.addr + rd_beat * 32;
          automatic logic [1:0] resp = (rd_cur.resp == RESP_OKAY) ? beat_resp(a) : rd_cur.resp;
          rvalid_o <= 1'b1;
          rid_o <= rd_cur.id;
          rresp_o <= resp;
          rdata_o <= (resp == RESP_OKAY) ? fb_mem_pkg::store.rd_beat(a) : '0;
          rlast_o <= (rd_beat + 1 == rd_cur.beats);
        end else begin
          rvalid_o <= 1'b0;
          rlast_o <= 1'b0;
        end
      end
    end
  end

  // write channels

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      aw_q.delete();
      w_q.delete();
      b_pending.delete();
      w_count = 0;
    end else begin
      cycle++;
      if (awvalid_i && awready_o) begin
        burst_t b;
        check_burst("write", awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i);
        if (awid_i > 1 || awqos_i != {3'b000, awid_i[0]}) begin
          protocol_errors++;
          $error("fb_axi_mem: write class id=%0d qos=%0d", awid_i, awqos_i);
        end
        b.id = awid_i;
        b.addr = awaddr_i;
        b.beats = int'(awlen_i) + 1;
        b.resp = range_resp(awaddr_i, b.beats * 32, 1);
        b.qos = awqos_i;
        aw_q.push_back(b);
        aw_count++;
      end
      if (wvalid_i && wready_o) begin
        wbeat_t w;
        w.data = wdata_i;
        w.strb = wstrb_i;
        w.last = wlast_i;
        w_q.push_back(w);
        w_beats++;
      end
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        automatic wbeat_t w = w_q.pop_front();
        automatic logic [47:0] a = aw_q[0].addr + w_count * 32;
        if (aw_q[0].resp == RESP_OKAY) begin
          for (int b = 0; b < AXI_STRB_W; b++) begin
            if (w.strb[b]) fb_mem_pkg::store.wr8(a + b, w.data[b*8+:8]);
          end
        end
        w_count++;
        if (w.last != (w_count == aw_q[0].beats)) begin
          protocol_errors++;
          $error("fb_axi_mem: wlast=%0d on beat %0d of %0d at %h", w.last, w_count, aw_q[0].beats,
                 aw_q[0].addr);
        end
        if (w_count == aw_q[0].beats) begin
          automatic burst_t b = aw_q.pop_front();
          if (wr_lat_id_own[b.id[0]]) b.due = cycle + wr_lat_id[b.id[0]];
          else b.due = cycle + draw_latency(b.addr, b.beats * 32, 1);
          b_pending.push_back(b);
          w_count = 0;
        end
      end
      awready_o <= draw_ready(cycle < write_stall_until);
      wready_o <= draw_ready(cycle < write_stall_until);

      if (bvalid_o && bready_i) b_count++;
      if (aw_count - b_count > wr_outstanding_max) wr_outstanding_max = int'(aw_count - b_count);
      if (!bvalid_o || bready_i) begin
        automatic int k = pick(b_pending, 1);
        if (k >= 0 && !draw_gap()) begin
          bvalid_o <= 1'b1;
          bid_o <= b_pending[k].id;
          bresp_o <= b_pending[k].resp;
          b_pending.delete(k);
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

  // master side handshakes
  `FB_ASSERT(mem_ar_stable, arvalid_i && !arready_o |=> arvalid_i && $stable({arid_i, araddr_i, arlen_i, arqos_i}))
  `FB_ASSERT(mem_aw_stable, awvalid_i && !awready_o |=> awvalid_i && $stable({awid_i, awaddr_i, awlen_i, awqos_i}))
  `FB_ASSERT(mem_w_stable, wvalid_i && !wready_o |=> wvalid_i && $stable({wdata_i, wstrb_i, wlast_i}))
  `FB_ASSERT(mem_ar_known, !$isunknown(arvalid_i) && !(arvalid_i && $isunknown({araddr_i, arid_i, arlen_i})))
  `FB_ASSERT(mem_aw_known, !$isunknown(awvalid_i) && !(awvalid_i && $isunknown({awaddr_i, awid_i, awlen_i})))
  `FB_ASSERT(mem_w_known, !$isunknown(wvalid_i) && !(wvalid_i && $isunknown({wstrb_i, wlast_i})))
  `FB_ASSERT(mem_rb_ready_known, !$isunknown({rready_i, bready_i}))

endmodule

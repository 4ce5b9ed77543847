  // register and interrupt tests

  import "DPI-C" function int fb_regs_header_check(
    input string name,
    input int unsigned expected
  );
  import "DPI-C" function int fb_regs_header_unchecked();

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_SIZE,
    ACCESS_INDEX,
    ACCESS_COUNT
  } regs_access_e;

  typedef struct {
    string                name;
    logic [15:0]          offset;
    regs_access_e access;
    logic [31:0]          reset;
    logic [31:0]          mask;
  } regs_spec_t;

  localparam logic [15:0] SPEC_ID = 16'h000;
  localparam logic [15:0] SPEC_CAPABILITY = 16'h004;
  localparam logic [15:0] SPEC_CONTROL = 16'h008;
  localparam logic [15:0] SPEC_STATUS = 16'h00C;
  localparam logic [15:0] SPEC_INT_STATUS = 16'h010;
  localparam logic [15:0] SPEC_INT_ENABLE = 16'h014;
  localparam logic [15:0] SPEC_URGENT_CLUSTERS = 16'h018;
  localparam logic [15:0] SPEC_WDOG_LIMIT = 16'h01C;
  localparam logic [15:0] SPEC_FATAL_ADDR_LO = 16'h020;
  localparam logic [15:0] SPEC_FATAL_ADDR_HI = 16'h024;
  localparam logic [15:0] SPEC_CYCLES = 16'h028;
  localparam logic [15:0] SPEC_NQ = 16'h040;
  localparam logic [15:0] SPEC_UQ = 16'h060;
  localparam logic [15:0] SPEC_CQ = 16'h080;
  localparam logic [15:0] SPEC_RING_BASE_LO = 16'h000;
  localparam logic [15:0] SPEC_RING_BASE_HI = 16'h004;
  localparam logic [15:0] SPEC_RING_SIZE = 16'h008;
  localparam logic [15:0] SPEC_RING_HEAD = 16'h00C;
  localparam logic [15:0] SPEC_RING_TAIL = 16'h010;
  localparam logic [15:0] SPEC_CLUSTER_STATUS = 16'h0C0;
  localparam logic [31:0] SPEC_ID_VALUE = 32'hFB5A_0101;
  localparam logic [31:0] SPEC_CAPABILITY_VALUE = 32'h0000_4044;
  localparam logic [31:0] SPEC_WDOG_RESET = 32'h000F_4240;
  localparam logic [31:0] SPEC_URGENT_RESET = 32'h0000_0008;
  localparam int unsigned SPEC_SIZE_MAX = 16;
  localparam logic [3:0] SPEC_INT_NORMAL = 4'h1;
  localparam logic [3:0] SPEC_INT_URGENT = 4'h2;
  localparam logic [3:0] SPEC_INT_ERROR = 4'h4;
  localparam logic [3:0] SPEC_INT_FATAL = 4'h8;
  localparam logic [1:0] SPEC_OKAY = 2'd0;
  localparam logic [1:0] SPEC_SLVERR = 2'd2;

  regs_spec_t             regs_map               [$];
  logic            [31:0] regs_model             [logic              [15:0]];
  int unsigned            regs_errors;
  longint unsigned        regs_edge;
  bit                     regs_sync_check;
  logic            [ 1:0] regs_last_resp;
  bit                     regs_check_read_timing;
  bit                     regs_check_size_field;
  longint unsigned        regs_read_latency;

  // last handshakes of the slave, by clock edge
  longint unsigned        regs_aw_edge;
  longint unsigned        regs_w_edge;
  longint unsigned        regs_ar_edge;

  // master traffic seen since the last clear
  int unsigned            regs_master_ar;
  int unsigned            regs_master_aw;
  longint unsigned        regs_master_b_edge;
  logic            [47:0] regs_master_ar_addr    [$];

  // the interrupt line, edge by edge
  logic                   regs_irq_trace         [longint unsigned];

  always @(posedge clk) begin
    regs_edge <= regs_edge + 1;
    if (regs_sync_check) regs_irq_trace[regs_edge] = axil.irq;
    if (regs_sync_check && rst_n && arvalid && arready) begin
      regs_master_ar++;
      regs_master_ar_addr.push_back(araddr);
    end
    if (rst_n && awvalid && awready) regs_master_aw++;
  end

  function automatic void regs_fail(string msg);
    regs_errors++;
    if (regs_errors <= 60) $error("tb_top: regs: %s", msg);
  endfunction

  // ready and valid outputs stay low until the synchronized release, and every ready rises one
  // edge after it

  longint unsigned regs_release_edge;
  bit              regs_released;

  always @(negedge clk) begin
    #(CLK_PERIOD / 8);
    if (regs_sync_check && rst_n && regs_released && regs_edge <= regs_release_edge + 3) begin
      if (regs_edge == regs_release_edge + 3) begin
        if (axil.awready !== 1'b1 || axil.wready !== 1'b1 || axil.arready !== 1'b1) begin
          regs_fail($sformatf(
                    "in the cycle after the third edge: awready %b wready %b arready %b",
                    axil.awready,
                    axil.wready,
                    axil.arready
                    ));
        end
      end else if (regs_edge == regs_release_edge + 2 &&
                   (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.arready !== 1'b0)) begin
        regs_fail("in the cycle after the synchronized release: a slave ready is high");
      end
      if (regs_edge < regs_release_edge + 2) begin
        if (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.arready !== 1'b0 || axil.bvalid !== 1'b0 ||
            axil.rvalid !== 1'b0 || arvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 ||
            rready !== 1'b0 || bready !== 1'b0 || axil.irq !== 1'b0) begin
          regs_fail($sformatf(
                    "%0d cycles after rst_ni rose, before the release: a ready or valid is high",
                    regs_edge - regs_release_edge
                    ));
        end
      end else if (regs_edge == regs_release_edge + 2) begin
        if (rready !== 1'b0 || bready !== 1'b0) begin
          regs_fail($sformatf(
                    "in the cycle after the synchronized release: m_axi_rready_o %b m_axi_bready_o %b",
                    rready,
                    bready
                    ));
        end
      end else if (rready !== 1'b1 || bready !== 1'b1) begin
        regs_fail($sformatf(
                  "two cycles after the synchronized release: m_axi_rready_o %b m_axi_bready_o %b",
                  rready,
                  bready
                  ));
      end
    end
  end

  // jobs without entries

  typedef struct {
    logic [31:0] tag;
    fb_class_e   cls;
    bit          bad;
    logic [47:0] summary;
  } regs_job_t;

  regs_job_t regs_jobs[$];
  int unsigned regs_job_count;

  // register helpers as methods, so that Verilator compiles them once rather than inline at
  // every call
  virtual class regs_test_base extends top_test;

    function void regs_add(string name, logic [15:0] offset, regs_access_e access,
                                     logic [31:0] reset, logic [31:0] mask);
      regs_spec_t r;
      r.name   = name;
      r.offset = offset;
      r.access = access;
      r.reset  = reset;
      r.mask   = mask;
      regs_map.push_back(r);
    endfunction

    // register table of the interface
    function void regs_build_map();
      string ring_names[3] = '{"NQ", "UQ", "CQ"};
      logic [15:0] ring_base[3] = '{SPEC_NQ, SPEC_UQ, SPEC_CQ};
      regs_map.delete();
      regs_add("ID", SPEC_ID, ACCESS_RO, SPEC_ID_VALUE, 32'hFFFF_FFFF);
      regs_add("CAPABILITY", SPEC_CAPABILITY, ACCESS_RO, SPEC_CAPABILITY_VALUE, 32'h0000_FFFF);
      regs_add("CONTROL", SPEC_CONTROL, ACCESS_RW, 0, 32'h1);
      regs_add("STATUS", SPEC_STATUS, ACCESS_RO, 0, 32'h7);
      regs_add("INT_STATUS", SPEC_INT_STATUS, ACCESS_W1C, 0, 32'hF);
      regs_add("INT_ENABLE", SPEC_INT_ENABLE, ACCESS_RW, 0, 32'hF);
      regs_add("URGENT_CLUSTERS", SPEC_URGENT_CLUSTERS, ACCESS_RW, SPEC_URGENT_RESET, 32'hF);
      regs_add("WDOG_LIMIT", SPEC_WDOG_LIMIT, ACCESS_RW, SPEC_WDOG_RESET, 32'hFFFF_FFFF);
      regs_add("FATAL_ADDR_LO", SPEC_FATAL_ADDR_LO, ACCESS_RO, 0, 32'hFFFF_FFFF);
      regs_add("FATAL_ADDR_HI", SPEC_FATAL_ADDR_HI, ACCESS_RO, 0, 32'h0000_FFFF);
      regs_add("CYCLES", SPEC_CYCLES, ACCESS_COUNT, 0, 32'hFFFF_FFFF);
      foreach (ring_names[q]) begin
        logic [15:0] b = ring_base[q];
        bit cq = (q == 2);
        regs_add({ring_names[q], "_BASE_LO"}, b + SPEC_RING_BASE_LO, ACCESS_RW, 0, 32'hFFFF_FFE0);
        regs_add({ring_names[q], "_BASE_HI"}, b + SPEC_RING_BASE_HI, ACCESS_RW, 0, 32'h0000_FFFF);
        regs_add({ring_names[q], "_SIZE"}, b + SPEC_RING_SIZE, ACCESS_SIZE, 0, 32'h1F);
        regs_add({ring_names[q], "_HEAD"}, b + SPEC_RING_HEAD, cq ? ACCESS_INDEX : ACCESS_RO, 0,
                 32'hFFFF);
        regs_add({ring_names[q], "_TAIL"}, b + SPEC_RING_TAIL, cq ? ACCESS_RO : ACCESS_INDEX, 0,
                 32'hFFFF);
      end
      for (int c = 0; c < 4; c++) begin
        regs_add($sformatf("CLUSTER_STATUS%0d", c), SPEC_CLUSTER_STATUS + 16'(4 * c), ACCESS_RO, 0,
                 32'hF3);
      end
      regs_model_reset();
    endfunction

    function void regs_model_reset();
      foreach (regs_map[i]) regs_model[regs_map[i].offset] = regs_map[i].reset;
    endfunction

    function int regs_find(logic [15:0] offset);
      foreach (regs_map[i]) if (regs_map[i].offset == {offset[15:2], 2'b00}) return i;
      return -1;
    endfunction

    function string regs_name(logic [15:0] offset);
      int i = regs_find(offset);
      return (i < 0) ? $sformatf("unmapped %h", offset) : regs_map[i].name;
    endfunction

    function logic [15:0] regs_ring_of(logic [15:0] offset);
      if (offset >= SPEC_CQ) return SPEC_CQ;
      if (offset >= SPEC_UQ) return SPEC_UQ;
      return SPEC_NQ;
    endfunction

    function logic [31:0] regs_index_mask(logic [15:0] ring);
      int unsigned size = regs_model[ring+SPEC_RING_SIZE];
      return (size >= SPEC_SIZE_MAX) ? 32'hFFFF : (32'd1 << size) - 1;
    endfunction

    // the specified effect of a register write on the model
    function void regs_model_write(logic [15:0] addr, logic [31:0] data);
      int i = regs_find(addr);
      logic [15:0] offset = {addr[15:2], 2'b00};
      logic [15:0] ring = regs_ring_of(offset);
      bit enabled = regs_model[SPEC_CONTROL][0];
      if (i < 0) return;
      case (regs_map[i].access)
        ACCESS_RW: begin
          if (offset >= SPEC_NQ && enabled) return;
          regs_model[offset] = data & regs_map[i].mask;
        end
        ACCESS_W1C: regs_model[offset] &= ~(data & regs_map[i].mask);
        ACCESS_SIZE: begin
          int unsigned size = data[4:0];
          if (enabled) return;
          regs_model[offset] = (size > SPEC_SIZE_MAX) ? SPEC_SIZE_MAX : size;
          regs_model[ring+SPEC_RING_HEAD] = 0;
          regs_model[ring+SPEC_RING_TAIL] = 0;
        end
        ACCESS_INDEX: regs_model[offset] = data & regs_index_mask(ring);
        default: ;
      endcase
      regs_model[SPEC_STATUS][1] = regs_model[SPEC_NQ+SPEC_RING_HEAD] != regs_model[SPEC_NQ+SPEC_RING_TAIL];
      regs_model[SPEC_STATUS][2] = regs_model[SPEC_UQ+SPEC_RING_HEAD] != regs_model[SPEC_UQ+SPEC_RING_TAIL];
    endfunction

    // slave transfers checked edge by edge, inputs driven at the falling edge

    task regs_write(input logic [15:0] addr, input logic [31:0] data,
                              output logic [1:0] resp, input int aw_delay = 0, input int w_delay = 0,
                              input int b_delay = 0, input logic [3:0] strb = 4'hF,
                              input bit aligned = 0);
      bit aw_pending = 1;
      bit w_pending = 1;
      bit b_seen = 0;
      logic [1:0] first_resp;
      int n = 0;
      int wait_b = 0;
      if (!aligned) @(negedge clk);
      forever begin
        axil.awaddr  = addr;
        axil.awprot  = 3'h7;
        axil.awvalid = aw_pending && n >= aw_delay;
        axil.wdata   = data;
        axil.wstrb   = strb;
        axil.wvalid  = w_pending && n >= w_delay;
        axil.bready  = b_seen && wait_b >= b_delay;
        #(CLK_PERIOD / 4);
        if (axil.bvalid && (aw_pending || w_pending)) begin
          regs_fail($sformatf(
                    "write %s: bvalid before the address and data were accepted", regs_name(addr)));
        end
        if (axil.bvalid && !b_seen) begin
          b_seen = 1;
          first_resp = axil.bresp;
          if (regs_edge != ((regs_aw_edge > regs_w_edge) ? regs_aw_edge : regs_w_edge)) begin
            regs_fail($sformatf(
                      "write %s: bvalid from edge %0d, the later handshake was at edge %0d",
                      regs_name(
                          addr
                      ),
                      regs_edge,
                      (regs_aw_edge > regs_w_edge) ? regs_aw_edge : regs_w_edge
                      ));
          end
          axil.bready = b_delay == 0;
        end else if (b_seen) begin
          wait_b++;
          if (axil.bvalid !== 1'b1)
            regs_fail($sformatf("write %s: bvalid fell before bready", regs_name(addr)));
          if (axil.bresp !== first_resp)
            regs_fail($sformatf("write %s: bresp changed while held", regs_name(addr)));
        end
        if (axil.awvalid && axil.awready) begin
          aw_pending   = 0;
          regs_aw_edge = regs_edge + 1;
        end
        if (axil.wvalid && axil.wready) begin
          w_pending   = 0;
          regs_w_edge = regs_edge + 1;
        end
        if (b_seen && axil.bvalid && axil.bready) begin
          resp = axil.bresp;
          @(negedge clk);
          axil.awvalid = 0;
          axil.wvalid  = 0;
          axil.bready  = 0;
          break;
        end
        @(negedge clk);
        if (++n > 2000) begin
          regs_fail($sformatf("write %s: no handshake in 2000 cycles", regs_name(addr)));
          axil.awvalid = 0;
          axil.wvalid = 0;
          resp = 2'bxx;
          break;
        end
      end
      regs_model_write(addr, data);
    endtask

    task regs_read(input logic [15:0] addr, output logic [31:0] data,
                             output logic [1:0] resp, input int r_delay = 0, input bit aligned = 0);
      bit ar_pending = 1;
      bit r_seen = 0;
      int n = 0;
      int wait_r = 0;
      if (!aligned) @(negedge clk);
      forever begin
        axil.araddr  = addr;
        axil.arprot  = 3'h7;
        axil.arvalid = ar_pending;
        axil.rready  = r_seen && wait_r >= r_delay;
        #(CLK_PERIOD / 4);
        if (axil.rvalid && ar_pending)
          regs_fail($sformatf("read %s: rvalid before the address was accepted", regs_name(addr)));
        if (axil.rvalid && !r_seen) begin
          r_seen = 1;
          data   = axil.rdata;
          resp   = axil.rresp;
          if (regs_check_read_timing && regs_edge != regs_ar_edge + 1) begin
            regs_fail($sformatf(
                      "read %s: rvalid from edge %0d, address accepted at edge %0d (expected %0d)",
                      regs_name(
                          addr
                      ),
                      regs_edge,
                      regs_ar_edge,
                      regs_ar_edge + 1
                      ));
          end
          if (regs_read_latency == 0) regs_read_latency = regs_edge - regs_ar_edge;
          if (regs_edge - regs_ar_edge != regs_read_latency || regs_read_latency == 0) begin
            regs_fail($sformatf(
                      "read %s: rvalid %0d edges after the address, earlier reads took %0d",
                      regs_name(
                          addr
                      ),
                      regs_edge - regs_ar_edge,
                      regs_read_latency
                      ));
          end
          axil.rready = r_delay == 0;
        end else if (r_seen) begin
          wait_r++;
          if (axil.rvalid !== 1'b1)
            regs_fail($sformatf("read %s: rvalid fell before rready", regs_name(addr)));
          if (axil.rdata !== data || axil.rresp !== resp) begin
            regs_fail($sformatf("read %s: data or response changed while held", regs_name(addr)));
          end
        end
        if (axil.arvalid && axil.arready) begin
          ar_pending   = 0;
          regs_ar_edge = regs_edge + 1;
        end
        if (r_seen && axil.rvalid && axil.rready) begin
          @(negedge clk);
          axil.arvalid = 0;
          axil.rready  = 0;
          break;
        end
        @(negedge clk);
        if (++n > 2000) begin
          regs_fail($sformatf("read %s: no handshake in 2000 cycles", regs_name(addr)));
          axil.arvalid = 0;
          data = 'x;
          resp = 2'bxx;
          break;
        end
      end
    endtask

    task regs_expect_read(logic [15:0] addr, logic [31:0] expected, string when);
      logic [31:0] v;
      logic [ 1:0] resp;
      regs_read(addr, v, resp);
      if (resp !== SPEC_OKAY)
        regs_fail($sformatf("%s: read %s: resp %0d", when, regs_name(addr), resp));
      if (v !== expected)
        regs_fail($sformatf("%s: %s reads %h, expected %h", when, regs_name(addr), v, expected));
    endtask

    task regs_expect_write(logic [15:0] addr, logic [31:0] data,
                                     logic [1:0] expected = SPEC_OKAY);
      logic [1:0] resp;
      regs_write(addr, data, resp);
      if (resp !== expected) begin
        regs_fail($sformatf(
                  "write %s = %h: resp %0d, expected %0d", regs_name(addr), data, resp, expected));
      end
    endtask

    // every register against the model; the cycle counter is checked on its own
    task regs_check_all(string when);
      foreach (regs_map[i]) begin
        if (regs_map[i].access == ACCESS_COUNT) continue;
        regs_expect_read(regs_map[i].offset, regs_model[regs_map[i].offset], when);
      end
    endtask

    // the interrupt line in the cycle after the given edge, once that cycle is over
    task regs_irq_after(longint unsigned at, output logic level);
      while (regs_edge <= at + 1) @(negedge clk);
      level = regs_irq_trace.exists(at) ? regs_irq_trace[at] : 1'bx;
    endtask

    task regs_expect_irq_change(longint unsigned at, logic old_level, logic new_level,
                                          string what);
      logic l0;
      logic l1;
      regs_irq_after(at, l0);
      regs_irq_after(at + 1, l1);
      if (l0 !== old_level || l1 !== new_level) begin
        regs_fail($sformatf(
                  "%s at edge %0d: irq_o %b then %b, expected %b then %b",
                  what,
                  at,
                  l0,
                  l1,
                  old_level,
                  new_level
                  ));
      end
    endtask

    // asynchronous assertion away from the clock edge, release at a falling edge
    task regs_apply_reset(int unsigned hold);
      @(posedge clk);
      #(CLK_PERIOD / 4);
      drv.idle();
      rst_n = 1'b0;
      regs_released = 0;
      repeat (hold) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      regs_release_edge = regs_edge;
      regs_released = 1;
      regs_master_ar = 0;
      regs_master_aw = 0;
      regs_master_ar_addr.delete();
      regs_model_reset();
    endtask

    // A read and a write offered from the release, both taken at the fourth edge after it, the
    // second after the synchronized release. The ready checks above fail a take at an earlier edge.
    task regs_first_cycle(logic [15:0] read_addr, logic [31:0] read_expected,
                                    logic [15:0] write_addr, logic [31:0] write_data,
                                    logic [3:0] strb, string what);
      logic [31:0] v;
      logic [ 1:0] rresp;
      logic [ 1:0] wresp;
      fork
        regs_read(read_addr, v, rresp, 0, 1);
        regs_write(write_addr, write_data, wresp, 0, 0, 0, strb, 1);
      join
      if (regs_ar_edge != regs_release_edge + 4 || regs_aw_edge != regs_release_edge + 4 ||
          regs_w_edge != regs_release_edge + 4) begin
        regs_fail($sformatf(
                  "%s: AR, AW and W taken %0d, %0d and %0d edges after rst_ni rose, expected 4",
                  what,
                  regs_ar_edge - regs_release_edge,
                  regs_aw_edge - regs_release_edge,
                  regs_w_edge - regs_release_edge
                  ));
      end
      $display("MEASURE %s_release_to_accept=%0d", what, regs_ar_edge - regs_release_edge);
      if (v !== read_expected || rresp !== SPEC_OKAY) begin
        regs_fail($sformatf(
                  "%s: first read of %s gave %h resp %0d, expected %h",
                  what,
                  regs_name(
                      read_addr
                  ),
                  v,
                  rresp,
                  read_expected
                  ));
      end
      if (wresp !== SPEC_OKAY)
        regs_fail($sformatf("%s: first write of %s resp %0d", what, regs_name(write_addr), wresp));
    endtask

    // software header

    function void regs_header(string name, logic [31:0] spec);
      int r = fb_regs_header_check(name, spec);
      if (r != 1)
        regs_fail($sformatf(
                  "fb_regs.h: %s %s", name, (r == 0) ? "differs from the specification" : "is missing"
                  ));
    endfunction

    function void regs_header_check();
      foreach (regs_map[i]) begin
        string name = regs_map[i].name;
        if (name.substr(0, 13) == "CLUSTER_STATUS") begin
          name = $sformatf("FB_REG_CLUSTER_STATUS(%s)", name.substr(14, 14));
        end else begin
          name = {"FB_REG_", name};
        end
        regs_header(name, 32'(regs_map[i].offset));
      end
      regs_header("FB_ID_VALUE", SPEC_ID_VALUE);
      regs_header("FB_URGENT_CLUSTERS_RESET", SPEC_URGENT_RESET);
      regs_header("FB_WDOG_LIMIT_RESET", SPEC_WDOG_RESET);
      regs_header("FB_ID_MINOR_MASK", 32'h0000_00FF);
      regs_header("FB_ID_MINOR_SHIFT", 0);
      regs_header("FB_ID_MAJOR_MASK", 32'h0000_FF00);
      regs_header("FB_ID_MAJOR_SHIFT", 8);
      regs_header("FB_ID_BLOCK_MASK", 32'hFFFF_0000);
      regs_header("FB_ID_BLOCK_SHIFT", 16);
      regs_header("FB_CAP_CLUSTERS_MASK", 32'h0000_000F);
      regs_header("FB_CAP_CLUSTERS_SHIFT", 0);
      regs_header("FB_CAP_TILES_MASK", 32'h0000_00F0);
      regs_header("FB_CAP_TILES_SHIFT", 4);
      regs_header("FB_CAP_TAGS_MASK", 32'h0000_FF00);
      regs_header("FB_CAP_TAGS_SHIFT", 8);
      regs_header("FB_NUM_CLUSTERS", 4);
      regs_header("FB_NUM_TILES", 4);
      regs_header("FB_CONTROL_ENABLE", 32'h1);
      regs_header("FB_STATUS_REG_FATAL", 32'h1);
      regs_header("FB_STATUS_REG_NORMAL_BUSY", 32'h2);
      regs_header("FB_STATUS_REG_URGENT_BUSY", 32'h4);
      regs_header("FB_INT_NORMAL_DONE", 32'(SPEC_INT_NORMAL));
      regs_header("FB_INT_URGENT_DONE", 32'(SPEC_INT_URGENT));
      regs_header("FB_INT_JOB_ERROR", 32'(SPEC_INT_ERROR));
      regs_header("FB_INT_FATAL", 32'(SPEC_INT_FATAL));
      regs_header("FB_INT_ALL", 32'hF);
      regs_header("FB_RING_SIZE_MASK", 32'h1F);
      regs_header("FB_RING_SIZE_MAX_LOG2", SPEC_SIZE_MAX);
      regs_header("FB_RING_INDEX_MASK", 32'hFFFF);
      regs_header("FB_RING_BASE_LO_MASK", 32'hFFFF_FFE0);
      regs_header("FB_ADDR_HI_MASK", 32'h0000_FFFF);
      regs_header("FB_CLUSTER_BUSY", 32'h1);
      regs_header("FB_CLUSTER_URGENT", 32'h2);
      regs_header("FB_CLUSTER_JOB_MASK", 32'hF0);
      regs_header("FB_CLUSTER_JOB_SHIFT", 4);

      // memory layouts software builds and reads
      regs_header("sizeof(fb_ring_entry_t)", 32);
      regs_header("offsetof(fb_ring_entry_t, desc_addr_lo)", 0);
      regs_header("offsetof(fb_ring_entry_t, desc_addr_hi)", 4);
      regs_header("offsetof(fb_ring_entry_t, desc_len)", 8);
      regs_header("offsetof(fb_ring_entry_t, tag)", 12);
      regs_header("offsetof(fb_ring_entry_t, user)", 16);
      regs_header("sizeof(fb_desc_header_t)", 32);
      regs_header("offsetof(fb_desc_header_t, entries)", 4);
      regs_header("offsetof(fb_desc_header_t, summary_addr_lo)", 8);
      regs_header("offsetof(fb_desc_header_t, summary_addr_hi)", 12);
      regs_header("FB_DESC_MAGIC", 32'hFB5A);
      regs_header("FB_DESC_CLUSTERS_MASK", 32'h0000_0007);
      regs_header("FB_DESC_VTYPE_MASK", 32'h0000_0C00);
      regs_header("FB_DESC_MAGIC_MASK", 32'hFFFF_0000);
      regs_header("FB_DESC_WORD0(3, 2)", 32'hFB5A_0803);
      regs_header("FB_DESC_LEN(5)", 32 + 8 * 5);
      regs_header("sizeof(fb_desc_entry_t)", 8);
      regs_header("FB_ENTRY_WORD0(2, 0x1234)", 32'h8000_1234);
      regs_header("sizeof(fb_record_t)", 32);
      regs_header("offsetof(fb_record_t, word1)", 4);
      regs_header("offsetof(fb_record_t, err_addr_lo)", 8);
      regs_header("offsetof(fb_record_t, err_addr_hi)", 12);
      regs_header("offsetof(fb_record_t, err_info)", 16);
      regs_header("offsetof(fb_record_t, cycles)", 20);
      regs_header("FB_RECORD_STATUS_MASK", 32'h0000_000F);
      regs_header("FB_RECORD_CLASS_MASK", 32'h0000_0100);
      regs_header("FB_RECORD_JOB_MASK", 32'h0000_F000);
      regs_header("FB_RECORD_ERR_UNIT_MASK", 32'hFFFF_0000);
      for (int s = 0; s < 8; s++) begin
        string names[8] = '{
            "OK",
            "DESCRIPTOR",
            "FETCH",
            "READ",
            "WRITE",
            "STREAM",
            "OVERFLOW",
            "TIMEOUT"
        };
        regs_header({"FB_STATUS_", names[s]}, s);
      end
      regs_header("FB_CLASS_NORMAL", 0);
      regs_header("FB_CLASS_URGENT", 1);
      if (fb_regs_header_unchecked() != 0) begin
        regs_fail($sformatf("%0d header values were not compared", fb_regs_header_unchecked()));
      end
    endfunction

    // address decoding

    task regs_unmapped();
      logic [15:0] probes[$];
      logic [15:0] far[] = '{
          16'h0100,
          16'h0104,
          16'h01C0,
          16'h0400,
          16'h1000,
          16'h1008,
          16'h1050,
          16'h40C0,
          16'h8000,
          16'h8014,
          16'hFFFC,
          16'hFFFF
      };
      for (int a = 0; a < 16'h100; a += 4) if (regs_find(16'(a)) < 0) probes.push_back(16'(a));
      foreach (far[i]) probes.push_back(far[i]);
      foreach (probes[i]) begin
        logic [31:0] v;
        logic [ 1:0] resp;
        regs_read(probes[i], v, resp);
        if (resp !== SPEC_SLVERR || v !== 0) begin
          regs_fail($sformatf(
                    "read of unmapped %h: %h resp %0d, expected 0 with SLVERR", probes[i], v, resp));
        end
        regs_write(probes[i], 32'hFFFF_FFFF, resp);
        if (resp !== SPEC_SLVERR)
          regs_fail($sformatf("write of unmapped %h: resp %0d, expected SLVERR", probes[i], resp));
      end
      regs_check_all("after writes to unmapped addresses");
    endtask

    // patterns through every register, enabling only with every ring empty
    task regs_patterns();
      logic [31:0] patterns[5] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_0000, 32'h0};
      patterns[4] = $urandom() & ~32'h1;
      foreach (patterns[p]) begin
        foreach (regs_map[i]) begin
          logic [31:0] data = patterns[p];
          if (regs_map[i].access == ACCESS_SIZE && !regs_check_size_field) data &= regs_map[i].mask;
          regs_expect_write(regs_map[i].offset, data);
        end
        regs_check_all($sformatf("after writing %h everywhere", patterns[p]));
        if (axil.irq !== 1'b0) regs_fail("irq_o high with INT_STATUS clear");
      end

      // address bits [1:0] and the strobes are ignored
      regs_expect_write(SPEC_INT_ENABLE | 16'h3, 32'h0000_0006);
      regs_write(SPEC_URGENT_CLUSTERS | 16'h1, 32'h0000_0003, regs_last_resp, 0, 0, 0, 4'h0);
      regs_write(SPEC_WDOG_LIMIT | 16'h2, 32'h1234_5678, regs_last_resp, 0, 0, 0, 4'h1);
      regs_expect_read(SPEC_URGENT_CLUSTERS | 16'h2, 32'h3, "unaligned read");
      regs_check_all("after unaligned writes with partial strobes");

      // back to reset values
      regs_expect_write(SPEC_CONTROL, 0);
      foreach (regs_map[i]) begin
        if (regs_map[i].access inside {ACCESS_RW, ACCESS_SIZE, ACCESS_INDEX}) begin
          regs_expect_write(regs_map[i].offset, regs_map[i].reset);
        end
      end
      regs_check_all("after writing reset values");
    endtask

    // ring sizes, indices modulo the size, busy flags, writes ignored while enabled
    task regs_rings();
      logic [15:0] rings[3] = '{SPEC_NQ, SPEC_UQ, SPEC_CQ};
      int unsigned sizes[8] = '{0, 1, 4, 15, 16, 17, 31, 32'hFFFF_FFE5};
      int unsigned ar_before;
      if (!regs_check_size_field) sizes[7] = 5;
      foreach (rings[q]) begin
        logic [15:0] r = rings[q];
        logic [15:0] index = (r == SPEC_CQ) ? r + SPEC_RING_HEAD : r + SPEC_RING_TAIL;
        foreach (sizes[s]) begin
          regs_expect_write(r + SPEC_RING_SIZE, sizes[s]);
          regs_check_all($sformatf("%s written %h", regs_name(r + SPEC_RING_SIZE), sizes[s]));
          foreach (sizes[t]) begin
            logic [31:0] v = {sizes[t][15:0], 16'h0} ^ 32'h0001_FFFF ^ (32'h1357 * t);
            regs_expect_write(index, v);
            regs_expect_read(index, regs_model[index], $sformatf(
                             "size %0d", regs_model[r+SPEC_RING_SIZE]));
          end
        end
        regs_expect_write(r + SPEC_RING_SIZE, 4);
        regs_expect_write(index, 9);
        regs_check_all("index 9 in a ring of 16");
        regs_expect_write(r + SPEC_RING_SIZE, 4);
        regs_check_all("size written again");
        regs_expect_write(r + SPEC_RING_BASE_LO, 32'h1234_567F);
        regs_expect_write(r + SPEC_RING_BASE_HI, 32'hABCD_1234);
        regs_check_all("ring base");
      end

      // base and size writes ignored while enabled
      foreach (rings[q]) regs_expect_write(rings[q] + SPEC_RING_SIZE, 3);
      ar_before = regs_master_ar;
      regs_expect_write(SPEC_CONTROL, 1);
      foreach (rings[q]) begin
        regs_expect_write(rings[q] + SPEC_RING_BASE_LO, 32'h0BAD_0000);
        regs_expect_write(rings[q] + SPEC_RING_BASE_HI, 32'h0000_0BAD);
        regs_expect_write(rings[q] + SPEC_RING_SIZE, 7);
      end
      regs_expect_write(SPEC_CQ + SPEC_RING_HEAD, 5);
      regs_check_all("ring writes while enabled");
      regs_expect_write(SPEC_CONTROL, 0);
      if (regs_master_ar != ar_before) regs_fail("the block read memory with every ring empty");
      foreach (rings[q]) begin
        regs_expect_write(rings[q] + SPEC_RING_SIZE, 0);
        regs_expect_write(rings[q] + SPEC_RING_BASE_LO, 0);
        regs_expect_write(rings[q] + SPEC_RING_BASE_HI, 0);
      end
      regs_check_all("rings back to reset values");
    endtask

    // handshake order, held responses, one transfer of each direction at a time
    task regs_slave_timing();
      logic [31:0] v;
      logic [1:0] resp;
      longint unsigned first_b;
      longint unsigned first_r;
      regs_write(SPEC_WDOG_LIMIT, 32'h0000_1111, resp, 0, 3);
      regs_write(SPEC_WDOG_LIMIT, 32'h0000_2222, resp, 4, 0);
      regs_write(SPEC_WDOG_LIMIT, 32'h0000_3333, resp, 2, 2, 5);
      regs_read(SPEC_WDOG_LIMIT, v, resp, 6);
      if (v !== 32'h0000_3333)
        regs_fail($sformatf("WDOG_LIMIT %h after writes with delayed handshakes", v));

      // a second write waits for the first response
      @(negedge clk);
      axil.awaddr  = SPEC_INT_ENABLE;
      axil.wdata   = 32'h1;
      axil.wstrb   = 4'hF;
      axil.awvalid = 1;
      axil.wvalid  = 1;
      axil.bready  = 0;
      for (int n = 0; n < 20 && (axil.awvalid || axil.wvalid); n++) begin
        bit aw_taken;
        bit w_taken;
        #(CLK_PERIOD / 4);
        aw_taken = axil.awvalid && axil.awready;
        w_taken  = axil.wvalid && axil.wready;
        @(negedge clk);
        if (aw_taken) axil.awvalid = 0;
        if (w_taken) axil.wvalid = 0;
      end
      axil.awaddr  = SPEC_URGENT_CLUSTERS;
      axil.wdata   = 32'h6;
      axil.awvalid = 1;
      axil.wvalid  = 1;
      for (int n = 0; n < 8; n++) begin
        #(CLK_PERIOD / 4);
        if (axil.awready || axil.wready)
          regs_fail("a second write was offered ready before the first response was taken");
        @(negedge clk);
      end
      axil.bready = 1;
      #(CLK_PERIOD / 4);
      if (!axil.bvalid) regs_fail("first write response not held");
      first_b = regs_edge + 1;
      @(negedge clk);
      axil.bready = 0;
      regs_write(SPEC_URGENT_CLUSTERS, 32'h6, resp, 0, 0, 0, 4'hF, 1);
      if (regs_aw_edge <= first_b || regs_w_edge <= first_b)
        regs_fail("second write taken before the first response");
      regs_model_write(SPEC_INT_ENABLE, 32'h1);

      // a second read waits for the first data
      @(negedge clk);
      axil.araddr  = SPEC_INT_ENABLE;
      axil.arvalid = 1;
      axil.rready  = 0;
      for (int n = 0; n < 20 && axil.arvalid; n++) begin
        bit ar_taken;
        #(CLK_PERIOD / 4);
        ar_taken = axil.arready;
        @(negedge clk);
        if (ar_taken) axil.arvalid = 0;
      end
      axil.araddr  = SPEC_URGENT_CLUSTERS;
      axil.arvalid = 1;
      for (int n = 0; n < 8; n++) begin
        #(CLK_PERIOD / 4);
        if (axil.arready)
          regs_fail("a second read was offered ready before the first data was taken");
        @(negedge clk);
      end
      axil.rready = 1;
      #(CLK_PERIOD / 4);
      if (!axil.rvalid || axil.rdata !== 32'h1)
        regs_fail($sformatf("first read held as %b %h", axil.rvalid, axil.rdata));
      first_r = regs_edge + 1;
      @(negedge clk);
      axil.rready = 0;
      regs_read(SPEC_URGENT_CLUSTERS, v, resp, 0, 1);
      if (regs_ar_edge <= first_r) regs_fail("second read taken before the first data");
      if (v !== 32'h6) regs_fail($sformatf("URGENT_CLUSTERS %h, expected 6", v));

      // a read and a write of one register together
      @(negedge clk);
      fork
        regs_read(SPEC_INT_ENABLE, v, resp, 0, 1);
        regs_write(SPEC_INT_ENABLE, 32'hA, regs_last_resp, 0, 0, 0, 4'hF, 1);
      join
      if (v !== 32'h1 && v !== 32'hA)
        regs_fail($sformatf("INT_ENABLE read during its write: %h, expected 1 or A", v));
      regs_check_all("after the timing checks");
      regs_expect_write(SPEC_INT_ENABLE, 0);
      regs_expect_write(SPEC_URGENT_CLUSTERS, SPEC_URGENT_RESET);
      regs_expect_write(SPEC_WDOG_LIMIT, SPEC_WDOG_RESET);
    endtask

    // the cycle counter advances by the edges between two reads, also across a write to it
    task regs_cycles();
      logic [31:0] a;
      logic [31:0] b;
      logic [1:0] resp;
      longint unsigned at;
      regs_read(SPEC_CYCLES, a, resp);
      at = regs_ar_edge;
      repeat (37) @(posedge clk);
      regs_expect_write(SPEC_CYCLES, 32'h0);
      regs_read(SPEC_CYCLES, b, resp);
      if (b - a != 32'(regs_ar_edge - at)) begin
        regs_fail($sformatf("CYCLES moved by %0d over %0d edges", b - a, regs_ar_edge - at));
      end
    endtask

    task regs_submit_empty(fb_class_e cls, bit bad);
      regs_job_t j;
      logic [47:0] desc = JOB_AREA + JOB_SLOT * (40 + regs_job_count);
      logic [47:0] at = (cls == CLASS_URGENT) ? UQ_BASE + 32 * uq_tail : NQ_BASE + 32 * nq_tail;
      j.tag = 32'h5E00_0000 | regs_job_count;
      j.cls = cls;
      j.bad = bad;
      j.summary = desc + 48'h8000;
      regs_job_count++;
      store.wr32(desc, {bad ? 16'hFB5B : 16'hFB5A, 13'd0, 3'd1});
      for (int k = 1; k < 8; k++) store.wr32(desc + 4 * k, 0);
      store.wr32(desc + 8, j.summary[31:0]);
      store.wr32(desc + 12, 32'(j.summary[47:32]));
      store.fill(j.summary, 32 * NUM_CLUSTERS, GUARD);
      store.wr32(at + 0, desc[31:0]);
      store.wr32(at + 4, 32'(desc[47:32]));
      store.wr32(at + 8, 32);
      store.wr32(at + 12, j.tag);
      for (int k = 4; k < 8; k++) store.wr32(at + 4 * k, 0);
      regs_jobs.push_back(j);
      if (cls == CLASS_URGENT) begin
        uq_tail = (uq_tail + 1) % (1 << uq_log2);
        regs_expect_write(SPEC_UQ + SPEC_RING_TAIL, uq_tail);
      end else begin
        nq_tail = (nq_tail + 1) % (1 << nq_log2);
        regs_expect_write(SPEC_NQ + SPEC_RING_TAIL, nq_tail);
      end
    endtask

    // waits for the records, checks them and releases their slots
    task regs_take_records(int unsigned count, string when);
      logic [31:0] tail;
      logic [1:0] resp;
      int unsigned n = 0;
      for (int k = 0; k < 400; k++) begin
        regs_read(SPEC_CQ + SPEC_RING_TAIL, tail, resp);
        if ((tail - cq_head) % (1 << cq_log2) >= count) break;
        repeat (50) @(posedge clk);
      end
      while (cq_head != tail && n < count) begin
        fb_record rec = new();
        int hit = -1;
        rec.load(store, CQ_BASE + 32 * cq_head);
        foreach (regs_jobs[i]) if (regs_jobs[i].tag == rec.tag) hit = i;
        if (hit < 0) begin
          regs_fail($sformatf("%s: record with unknown tag: %s", when, rec.str()));
        end else begin
          regs_job_t  j = regs_jobs[hit];
          fb_status_e st = j.bad ? STATUS_DESCRIPTOR : STATUS_OK;
          regs_jobs.delete(hit);
          if (rec.status != st || rec.cls != j.cls || rec.reserved_bits != 0 || rec.tail_words[0] != 0 ||
              rec.tail_words[1] != 0) begin
            regs_fail($sformatf(
                      "%s: record %s, expected %s class %0d", when, rec.str(), st.name(), j.cls));
          end
          if (j.bad && (rec.job != 0 || rec.cycles != 0)) begin
            regs_fail($sformatf(
                      "%s: job number or cycles set for a job that never started: %s", when, rec.str()
                      ));
          end
          if (!j.bad && (rec.err_unit != 0 || rec.err_addr != 0 || rec.err_info != 0 || rec.cycles == 0)) begin
            regs_fail($sformatf("%s: fields of a finished job: %s", when, rec.str()));
          end
          for (int b = 0; b < 32 * NUM_CLUSTERS; b++) begin
            logic [7:0] seen = store.rd8(j.summary + b);
            logic [7:0] exp = (!j.bad && b < 32) ? 8'h00 : GUARD;
            if (seen !== exp) begin
              regs_fail($sformatf(
                        "%s: summary byte %0d of tag %h: %h, expected %h", when, b, j.tag, seen, exp
                        ));
              break;
            end
          end
        end
        n++;
        cq_head = (cq_head + 1) % (1 << cq_log2);
      end
      if (n != count) regs_fail($sformatf("%s: %0d records, expected %0d", when, n, count));
      regs_expect_write(SPEC_CQ + SPEC_RING_HEAD, cq_head);
    endtask

    // irq_o against every INT_ENABLE value, one cycle after each write
    task regs_enable_sweep(logic [3:0] status, string when);
      logic [ 3:0] previous;
      logic [31:0] v;
      logic [ 1:0] resp;
      regs_read(SPEC_INT_ENABLE, v, resp);
      previous = v[3:0];
      for (int e = 0; e < 16; e++) begin
        logic [3:0] enable = 4'(e ^ (e >> 1));
        regs_expect_write(SPEC_INT_ENABLE, 32'(enable));
        regs_expect_irq_change(regs_aw_edge > regs_w_edge ? regs_aw_edge : regs_w_edge,
                               |(status & previous), |(status & enable), $sformatf(
                               "%s, INT_ENABLE %h to %h", when, previous, enable));
        previous = enable;
      end
      regs_expect_read(SPEC_INT_STATUS, 32'(status), when);
    endtask

    // clears bits and checks that irq_o falls or stays as INT_STATUS and INT_ENABLE allow
    task regs_clear(logic [3:0] bits, logic [3:0] status, logic [3:0] enable,
                              logic [3:0] sticky, string when);
      logic [3:0] remaining = (status & ~bits) | sticky;
      regs_expect_write(SPEC_INT_STATUS, 32'(bits));
      regs_expect_irq_change(regs_aw_edge > regs_w_edge ? regs_aw_edge : regs_w_edge,
                             |(status & enable), |(remaining & enable), $sformatf(
                             "%s, W1C %h", when, bits));
      regs_expect_read(SPEC_INT_STATUS, 32'(remaining), when);
    endtask

    // a completion sets INT_STATUS no earlier than its record's write response
    task regs_expect_set(logic [3:0] status, string when);
      longint unsigned rise = 0;
      for (longint unsigned e = regs_master_b_edge; e + 1 < regs_edge; e++) begin
        if (regs_irq_trace.exists(e) && regs_irq_trace[e] === 1'b1) begin
          rise = e;
          break;
        end
      end
      if (rise == 0)
        regs_fail($sformatf("%s: irq_o did not rise after the record's write response", when));
      regs_expect_read(SPEC_INT_STATUS, 32'(status), when);
    endtask

    // a write of ones to INT_STATUS lands k edges after the record's write response
    task regs_clear_against_set(int k, ref bit met, ref longint unsigned delay);
      longint unsigned bh;
      longint unsigned w;
      longint unsigned s = 0;
      logic [31:0] v;
      logic [1:0] resp;
      logic [3:0] bits = SPEC_INT_NORMAL | SPEC_INT_ERROR;
      regs_submit_empty(CLASS_NORMAL, 1);
      for (int n = 0; n < 20000; n++) begin
        @(negedge clk);
        #(CLK_PERIOD / 20);
        if (bvalid && bready) break;
      end
      bh = regs_edge + 1;
      repeat (k) @(negedge clk);
      if (k > 0) #(CLK_PERIOD / 20);
      regs_write(SPEC_INT_STATUS, 32'(bits), resp, 0, 0, 0, 4'hF, 1);
      w = regs_aw_edge > regs_w_edge ? regs_aw_edge : regs_w_edge;
      repeat (20) @(posedge clk);
      for (longint unsigned e = bh - 1; e < bh + 20; e++) begin
        if (regs_irq_trace[e] === 1'b1) begin
          s = e - 1;
          break;
        end
      end
      if (s == 0) begin
        regs_fail($sformatf("W1C %0d edges after the record response: irq_o never rose", k));
      end else begin
        logic [3:0] expected = (w <= s) ? bits : 4'h0;
        if (s < bh)
          regs_fail($sformatf(
                    "INT_STATUS set at edge %0d, before the record's write response at %0d", s, bh));
        delay = s - bh;
        if (w == s) met = 1;
        $display("tb_top: regs: W1C at edge %0d, record response at %0d, INT_STATUS set at %0d", w,
                 bh, s);
        regs_read(SPEC_INT_STATUS, v, resp);
        if (v !== 32'(expected)) begin
          regs_fail($sformatf(
                    "W1C at edge %0d and hardware set at edge %0d: INT_STATUS %h, expected %h",
                    w,
                    s,
                    v,
                    expected
                    ));
        end
        for (longint unsigned e = s + 1; e < s + 18; e++) begin
          logic exp_irq = (w <= s) || e <= w;
          if (regs_irq_trace[e] !== exp_irq) begin
            regs_fail($sformatf(
                      "W1C at edge %0d, set at %0d: irq_o %b after edge %0d, expected %b",
                      w,
                      s,
                      regs_irq_trace[e],
                      e,
                      exp_irq
                      ));
            break;
          end
        end
      end
      regs_expect_write(SPEC_INT_STATUS, 32'hF);
      regs_take_records(1, $sformatf("W1C %0d edges after the response", k));
    endtask
  endclass

  class reg_map_test extends regs_test_base;
    function new();
      uses_case  = 0;
      uses_setup = 0;
    endfunction

    virtual task run();
      regs_sync_check = 1;
      regs_build_map();
      regs_header_check();
      regs_apply_reset(12);
      repeat (4) @(posedge clk);
      regs_check_all("after reset");
      regs_unmapped();
      regs_patterns();
      regs_rings();
      regs_check_all("at the end");
      if (axil.irq !== 1'b0) regs_fail("irq_o high with nothing pending");
      sb.errors += regs_errors;
    endtask
  endclass

  // SIZE takes its value from bits [4:0] alone
  class reg_size_field_test extends regs_test_base;
    function new();
      uses_case  = 0;
      uses_setup = 0;
    endfunction

    virtual task run();
      logic [31:0] values[4] = '{32'hFFFF_FFE5, 32'hDF66_2F24, 32'h0000_0020, 32'h8000_0003};
      regs_sync_check = 1;
      regs_check_size_field = 1;
      regs_build_map();
      foreach (values[v]) begin
        regs_expect_write(SPEC_NQ + SPEC_RING_SIZE, values[v]);
        regs_expect_write(SPEC_UQ + SPEC_RING_SIZE, values[v]);
        regs_expect_write(SPEC_CQ + SPEC_RING_SIZE, values[v]);
        regs_expect_write(SPEC_NQ + SPEC_RING_TAIL, 32'hFFFF);
        regs_expect_write(SPEC_UQ + SPEC_RING_TAIL, 32'hFFFF);
        regs_expect_write(SPEC_CQ + SPEC_RING_HEAD, 32'hFFFF);
        regs_check_all($sformatf("SIZE written %h", values[v]));
      end
      sb.errors += regs_errors;
    endtask
  endclass

  // read data from the first edge after the address handshake
  class reg_read_latency_test extends regs_test_base;
    function new();
      uses_case  = 0;
      uses_setup = 0;
    endfunction

    virtual task run();
      regs_sync_check = 1;
      regs_check_read_timing = 1;
      regs_build_map();
      regs_check_all("read latency");
      $display("MEASURE reg_read_latency_ar_to_rvalid=%0d", regs_read_latency);
      sb.errors += regs_errors;
    endtask
  endclass

  class reg_timing_test extends regs_test_base;
    function new();
      uses_case  = 0;
      uses_setup = 0;
    endfunction

    virtual task run();
      logic [31:0] v;
      logic [ 1:0] resp;
      regs_sync_check = 1;
      regs_build_map();

      // first-cycle read and write, the write without strobes
      regs_apply_reset(12);
      regs_first_cycle(SPEC_ID, SPEC_ID_VALUE, SPEC_INT_ENABLE | 16'h2, 32'h5, 4'h0, "reg_timing");
      regs_read(SPEC_CYCLES, v, resp);
      if (v > regs_ar_edge - regs_release_edge) begin
        regs_fail($sformatf(
                  "CYCLES %0d only %0d edges after reset", v, regs_ar_edge - regs_release_edge));
      end
      regs_check_all("after reset");
      regs_expect_write(SPEC_INT_ENABLE, 0);
      regs_slave_timing();
      regs_cycles();
      regs_check_all("at the end");
      sb.errors += regs_errors;
    endtask
  endclass

  class reg_irq_test extends regs_test_base;
    virtual task run();
      logic [31:0] v;
      logic [1:0] resp;
      logic [47:0] slot;
      logic [31:0] tail;
      bit met = 0;
      longint unsigned delay = 0;
      int unsigned aw_before;
      regs_sync_check = 1;
      regs_build_map();
      regs_expect_write(SPEC_INT_ENABLE, 0);
      regs_expect_write(SPEC_INT_STATUS, 32'hF);

      // each source alone, masked first
      regs_submit_empty(CLASS_NORMAL, 0);
      regs_take_records(1, "normal done");
      regs_enable_sweep(SPEC_INT_NORMAL, "normal done");
      regs_expect_write(SPEC_INT_ENABLE, 32'(SPEC_INT_NORMAL));
      regs_clear(SPEC_INT_NORMAL, SPEC_INT_NORMAL, SPEC_INT_NORMAL, 4'h0, "normal done");
      regs_expect_write(SPEC_INT_ENABLE, 32'(SPEC_INT_URGENT));
      regs_submit_empty(CLASS_URGENT, 0);
      regs_take_records(1, "urgent done");
      regs_expect_set(SPEC_INT_URGENT, "urgent done");
      regs_enable_sweep(SPEC_INT_URGENT, "urgent done");
      regs_expect_write(SPEC_INT_ENABLE, 32'(SPEC_INT_URGENT));
      regs_clear(SPEC_INT_URGENT, SPEC_INT_URGENT, SPEC_INT_URGENT, 4'h0, "urgent done");
      regs_expect_write(SPEC_INT_ENABLE, 32'(SPEC_INT_ERROR));
      regs_submit_empty(CLASS_NORMAL, 1);
      regs_take_records(1, "normal error");
      regs_expect_set(SPEC_INT_NORMAL | SPEC_INT_ERROR, "normal error");
      regs_enable_sweep(SPEC_INT_NORMAL | SPEC_INT_ERROR, "normal error");
      regs_expect_write(SPEC_INT_ENABLE, 32'hF);
      regs_clear(SPEC_INT_ERROR, SPEC_INT_NORMAL | SPEC_INT_ERROR, 4'hF, 4'h0, "normal error");
      regs_clear(SPEC_INT_NORMAL, SPEC_INT_NORMAL, 4'hF, 4'h0, "normal error");
      regs_expect_write(SPEC_INT_ENABLE, 32'(SPEC_INT_ERROR));
      regs_submit_empty(CLASS_URGENT, 1);
      regs_take_records(1, "urgent error");
      regs_expect_set(SPEC_INT_URGENT | SPEC_INT_ERROR, "urgent error");
      regs_enable_sweep(SPEC_INT_URGENT | SPEC_INT_ERROR, "urgent error");
      regs_expect_write(SPEC_INT_ENABLE, 32'(SPEC_INT_ERROR));
      regs_clear(SPEC_INT_URGENT | SPEC_INT_ERROR, SPEC_INT_URGENT | SPEC_INT_ERROR, SPEC_INT_ERROR,
                 4'h0, "urgent error");

      // together
      regs_expect_write(SPEC_INT_ENABLE, 0);
      regs_submit_empty(CLASS_NORMAL, 0);
      regs_submit_empty(CLASS_URGENT, 1);
      regs_take_records(2, "both classes");
      regs_enable_sweep(SPEC_INT_NORMAL | SPEC_INT_URGENT | SPEC_INT_ERROR, "both classes");
      regs_expect_write(SPEC_INT_ENABLE, 32'hF);
      regs_clear(SPEC_INT_URGENT, 4'h7, 4'hF, 4'h0, "both classes");
      regs_clear(4'h5, 4'h5, 4'hF, 4'h0, "both classes");

      // a clear in the same cycle as a set, and either side of it
      for (int k = 0; k <= 6; k++) regs_clear_against_set(k, met, delay);
      $display("MEASURE reg_irq_response_to_int_status=%0d", delay);
      if (!met) regs_fail("no W1C landed in the cycle of the hardware set");

      // a failed record write is fatal until reset and publishes nothing
      regs_submit_empty(CLASS_NORMAL, 0);
      regs_take_records(1, "before the fatal error");
      regs_clear(4'hF, SPEC_INT_NORMAL, 4'hF, 4'h0, "before the fatal error");
      regs_read(SPEC_CQ + SPEC_RING_TAIL, tail, resp);
      slot = CQ_BASE + 32 * tail;
      u_mem.add_err_range(slot, slot + 31, AXI_SLVERR, 0, 1);
      regs_submit_empty(CLASS_NORMAL, 0);
      for (int n = 0; n < 400; n++) begin
        regs_read(SPEC_STATUS, v, resp);
        if (v[0]) break;
        repeat (50) @(posedge clk);
      end
      if (!v[0]) regs_fail("STATUS.fatal not set after an error response to a record write");
      regs_expect_set(SPEC_INT_FATAL, "fatal");
      regs_expect_read(SPEC_FATAL_ADDR_LO, slot[31:0], "fatal");
      regs_expect_read(SPEC_FATAL_ADDR_HI, 32'(slot[47:32]), "fatal");
      regs_expect_read(SPEC_CQ + SPEC_RING_TAIL, tail, "fatal");
      regs_clear(4'hF, SPEC_INT_FATAL, 4'hF, SPEC_INT_FATAL, "fatal");
      regs_expect_write(SPEC_INT_ENABLE, 32'h7);
      regs_expect_irq_change(regs_aw_edge > regs_w_edge ? regs_aw_edge : regs_w_edge, 1'b1, 1'b0,
                             "fatal masked");
      regs_clear(SPEC_INT_FATAL, SPEC_INT_FATAL, 4'h7, SPEC_INT_FATAL, "fatal masked");
      regs_enable_sweep(SPEC_INT_FATAL, "fatal");
      regs_expect_write(SPEC_INT_ENABLE, 32'hF);

      // nothing read or written from the rings until reset
      aw_before = regs_master_aw;
      regs_master_ar_addr.delete();
      begin
        logic [47:0] entry_n = NQ_BASE + 32 * nq_tail;
        logic [47:0] entry_u = UQ_BASE + 32 * uq_tail;
        logic [31:0] head_n;
        logic [31:0] head_u;
        regs_read(SPEC_NQ + SPEC_RING_HEAD, head_n, resp);
        regs_read(SPEC_UQ + SPEC_RING_HEAD, head_u, resp);
        regs_submit_empty(CLASS_NORMAL, 0);
        regs_submit_empty(CLASS_URGENT, 0);
        repeat (3000) @(posedge clk);
        foreach (regs_master_ar_addr[i]) begin
          if (regs_master_ar_addr[i] == entry_n || regs_master_ar_addr[i] == entry_u) begin
            regs_fail($sformatf("ring entry %h read after the fatal error", regs_master_ar_addr[i]));
          end
        end
        if (regs_master_aw != aw_before)
          regs_fail($sformatf("%0d writes after the fatal error", regs_master_aw - aw_before));
        regs_expect_read(SPEC_NQ + SPEC_RING_HEAD, head_n, "after the fatal error");
        regs_expect_read(SPEC_UQ + SPEC_RING_HEAD, head_u, "after the fatal error");
        regs_read(SPEC_STATUS, v, resp);
        if (v[2:0] !== 3'b111)
          regs_fail($sformatf("STATUS %h with entries waiting in both rings after the fatal error", v
                    ));
        if (axil.irq !== 1'b1) regs_fail("irq_o low with INT_STATUS.fatal enabled");
      end

      // reset clears it, and jobs run again
      regs_apply_reset(8);
      regs_first_cycle(SPEC_STATUS, 32'h0, SPEC_INT_ENABLE, 32'hF, 4'hF, "reg_irq");
      regs_check_all("after reset from the fatal error");
      u_mem.clear_ranges();
      regs_jobs.delete();
      pending.delete();
      setup();
      for (int i = 0; i < num_case_jobs(); i++) begin
        fb_job j = new_job($sformatf("reg_irq%0d", i), i, case_job(i));
        if (i % 2 == 1) j.cls = CLASS_URGENT;
        j.build();
        submit(j);
      end
      collect();
      sb.errors += regs_errors;
    endtask
  endclass

  // reset in mid-traffic of both classes, then a read and a doorbell in the first cycle
  class reg_reset_test extends regs_test_base;
    virtual task run();
      logic [31:0] v;
      logic [1:0] resp;
      bit normal_busy = 0;
      bit urgent_busy = 0;
      int n = num_case_jobs();
      int after[3] = '{0, n - 3, n - 2};
      regs_sync_check = 1;
      regs_build_map();
      for (int i = 0; i < n - 2; i++) begin
        fb_job j = new_job($sformatf("abandoned%0d", i), i, case_job(i));
        if (i == n - 3) j.cls = CLASS_URGENT;
        j.build();
        submit(j);
      end
      for (int k = 0; k < 1000 && !(normal_busy && urgent_busy); k++) begin
        normal_busy = 0;
        urgent_busy = 0;
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          regs_read(SPEC_CLUSTER_STATUS + 16'(4 * c), v, resp);
          if (v[0] && v[1]) urgent_busy = 1;
          if (v[0] && !v[1]) normal_busy = 1;

          // cluster 3 alone is urgent, and an idle cluster reads 0
          if ((v & ~32'hF3) != 0 || (!v[0] && v != 0) || (v[0] && v[1] != (c == 3))) begin
            regs_fail($sformatf("CLUSTER_STATUS%0d %h with URGENT_CLUSTERS 8", c, v));
          end
        end
        repeat (10) @(posedge clk);
      end
      if (!(normal_busy && urgent_busy)) regs_fail("jobs of both classes were never running at once");
      regs_read(SPEC_STATUS, v, resp);
      if (v != 32'h6) regs_fail($sformatf("STATUS %h with jobs of both classes running", v));
      repeat ($urandom_range(200)) @(posedge clk);
      $display("MEASURE reg_reset_reads_in_flight=%0d", u_mem.rd_outstanding);
      if (u_mem.rd_outstanding == 0) regs_fail("no read in flight when reset was applied");
      regs_apply_reset(10);
      regs_first_cycle(SPEC_STATUS, 32'h0, SPEC_NQ + SPEC_RING_TAIL, 32'h1, 4'hF, "reg_reset");
      regs_check_all("after a reset in mid-traffic");
      repeat (500) @(posedge clk);
      if (regs_master_ar != 0 || regs_master_aw != 0) begin
        regs_fail($sformatf(
                  "%0d reads and %0d writes on the master after reset with the rings disabled",
                  regs_master_ar,
                  regs_master_aw
                  ));
      end

      // two of the abandoned jobs again, and a new one
      pending.delete();
      setup();
      foreach (after[k]) begin
        fb_job j = new_job($sformatf("after_reset%0d", after[k]), n + k, case_job(after[k]));
        if (after[k] == n - 3) j.cls = CLASS_URGENT;
        j.build();
        submit(j);
      end
      collect();
      sb.errors += regs_errors;
    endtask
  endclass

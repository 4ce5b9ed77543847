`include "fb_assert.svh"

module fb_cmd_regs
  import fb_pkg::*;
  import fb_cmd_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // register slave
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [          31:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    output logic [           1:0] s_axil_bresp_o,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    output logic [          31:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,

    // settings
    output logic                                                enable_o,
    output logic             [NUM_CLUSTERS-1:0]                 urgent_clusters_o,
    output logic             [            31:0]                 wdog_limit_o,
    output logic             [            31:0]                 cycles_o,
    output fb_cmd_ring_cfg_t [             1:0]                 ring_cfg_o,
    output logic             [             1:0][RING_IDX_W-1:0] ring_tail_o,
    output logic             [             1:0]                 ring_clear_o,
    output fb_cmd_ring_cfg_t                                    cq_cfg_o,
    output logic             [  RING_IDX_W-1:0]                 cq_head_o,
    output logic                                                cq_clear_o,

    // state
    input logic                   [             1:0][RING_IDX_W-1:0] ring_head_i,
    input logic                   [  RING_IDX_W-1:0]                 cq_tail_i,
    input logic                                                      fatal_i,
    input logic                   [  AXI_ADDR_W-1:0]                 fatal_addr_i,
    input logic                   [             1:0]                 class_busy_i,
    input logic                   [    INT_BITS-1:0]                 int_set_i,
    input fb_cmd_cluster_status_t [NUM_CLUSTERS-1:0]                 cluster_status_i,

    output logic irq_o
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned CLUSTER_STATUS_BYTES = 4 * NUM_CLUSTERS;

  // register state
  logic enable_q;
  logic [INT_BITS-1:0] int_status_q;
  logic [INT_BITS-1:0] int_status_d;
  logic [INT_BITS-1:0] int_enable_q;
  logic [NUM_CLUSTERS-1:0] urgent_clusters_q;
  logic [31:0] wdog_limit_q;
  logic [31:0] cycles_q;
  logic [1:0][31:5] ring_base_lo_q;
  logic [1:0][15:0] ring_base_hi_q;
  logic [1:0][RING_LOG2_W-1:0] ring_size_q;
  logic [1:0][RING_IDX_W-1:0] ring_tail_q;
  logic [31:5] cq_base_lo_q;
  logic [15:0] cq_base_hi_q;
  logic [RING_LOG2_W-1:0] cq_size_q;
  logic [RING_IDX_W-1:0] cq_head_q;
  logic irq_q;

  // write channel
  logic awready_q;
  logic wready_q;
  logic aw_held_q;
  logic aw_held_d;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic w_held_q;
  logic w_held_d;
  logic [31:0] w_data_q;
  logic bvalid_q;
  logic bvalid_d;
  logic [1:0] bresp_q;
  logic aw_take;
  logic w_take;
  logic write_fire;
  logic [REG_ADDR_W-1:0] write_addr;
  logic [31:0] write_data;
  logic write_hit;

  // read channel
  logic arready_q;
  logic ar_held_q;
  logic ar_held_d;
  logic [REG_ADDR_W-1:0] ar_addr_q;
  logic rvalid_q;
  logic rvalid_d;
  logic [31:0] rdata_q;
  logic [1:0] rresp_q;
  logic [31:0] read_data;
  logic read_hit;

  // One write and one read at a time. The readies are registers that the reset clears, so they
  // first rise at the first edge after the synchronized release.
  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o = wready_q;
  assign s_axil_arready_o = arready_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign write_fire = (aw_held_q || aw_take) && (w_held_q || w_take);
  assign write_addr = {
    aw_held_q ? aw_addr_q[REG_ADDR_W-1:2] : s_axil_awaddr_i[REG_ADDR_W-1:2], 2'b00
  };
  assign write_data = w_held_q ? w_data_q : s_axil_wdata_i;

  function automatic logic [RING_IDX_W-1:0] index_mask(logic [RING_LOG2_W-1:0] size_log2);
    return RING_IDX_W'((32'd1 << size_log2) - 1);
  endfunction

  function automatic logic [RING_LOG2_W-1:0] clamp_size(logic [RING_LOG2_W-1:0] value);
    return (value > RING_LOG2_W'(RING_SIZE_MAX_LOG2)) ? RING_LOG2_W'(RING_SIZE_MAX_LOG2) : value;
  endfunction

  // address decode of writable and read-only registers
  function automatic logic mapped(logic [REG_ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    unique case (addr)
      REG_ID, REG_CAPABILITY, REG_CONTROL, REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE,
      REG_URGENT_CLUSTERS, REG_WDOG_LIMIT, REG_FATAL_ADDR_LO, REG_FATAL_ADDR_HI, REG_CYCLES,
      REG_NQ_BASE_LO, REG_NQ_BASE_HI, REG_NQ_SIZE, REG_NQ_HEAD, REG_NQ_TAIL,
      REG_UQ_BASE_LO, REG_UQ_BASE_HI, REG_UQ_SIZE, REG_UQ_HEAD, REG_UQ_TAIL,
      REG_CQ_BASE_LO, REG_CQ_BASE_HI, REG_CQ_SIZE, REG_CQ_HEAD, REG_CQ_TAIL:
      hit = 1'b1;
      default: begin
        hit = addr >= REG_CLUSTER_STATUS &&
            addr < REG_CLUSTER_STATUS + REG_ADDR_W'(CLUSTER_STATUS_BYTES);
      end
    endcase
    return hit;
  endfunction

  assign write_hit = mapped(write_addr);
  assign read_hit  = mapped(ar_addr_q);

  // write channel handshake
  always_comb begin
    aw_held_d = aw_held_q;
    w_held_d  = w_held_q;
    bvalid_d  = bvalid_q;
    if (write_fire) begin
      aw_held_d = 1'b0;
      w_held_d  = 1'b0;
      bvalid_d  = 1'b1;
    end else begin
      if (aw_take) begin
        aw_held_d = 1'b1;
      end
      if (w_take) begin
        w_held_d = 1'b1;
      end
    end
    if (bvalid_q && s_axil_bready_i) begin
      bvalid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      awready_q <= !aw_held_d && !bvalid_d;
      wready_q  <= !w_held_d && !bvalid_d;
      aw_held_q <= aw_held_d;
      w_held_q  <= w_held_d;
      bvalid_q  <= bvalid_d;
      if (write_fire) begin
        bresp_q <= write_hit ? RESP_OKAY : RESP_SLVERR;
      end else begin
        if (aw_take) begin
          aw_addr_q <= s_axil_awaddr_i;
        end
        if (w_take) begin
          w_data_q <= s_axil_wdata_i;
        end
      end
    end
  end

  // interrupt status: a hardware set wins over a clear in the same cycle
  always_comb begin
    int_status_d = int_status_q;
    if (write_fire && write_addr == REG_INT_STATUS) begin
      int_status_d = int_status_q & ~write_data[INT_BITS-1:0];
    end
    int_status_d = int_status_d | int_set_i;
    if (fatal_i) begin
      int_status_d[INT_FATAL] = 1'b1;
    end
  end

  // writable registers; ring placement is frozen while fetching is enabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      int_status_q <= '0;
      int_enable_q <= '0;
      urgent_clusters_q <= URGENT_CLUSTERS_RESET;
      wdog_limit_q <= WDOG_LIMIT_RESET;
      cycles_q <= '0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= '0;
      ring_tail_q <= '0;
      ring_clear_o <= '0;
      cq_base_lo_q <= '0;
      cq_base_hi_q <= '0;
      cq_size_q <= '0;
      cq_head_q <= '0;
      cq_clear_o <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      cycles_q <= cycles_q + 32'd1;
      int_status_q <= int_status_d;
      irq_q <= |(int_status_q & int_enable_q);
      ring_clear_o <= '0;
      cq_clear_o <= 1'b0;
      if (write_fire) begin
        unique case (write_addr)
          REG_CONTROL: enable_q <= write_data[0];
          REG_INT_ENABLE: int_enable_q <= write_data[INT_BITS-1:0];
          REG_URGENT_CLUSTERS: urgent_clusters_q <= write_data[NUM_CLUSTERS-1:0];
          REG_WDOG_LIMIT: wdog_limit_q <= write_data;
          REG_NQ_TAIL: begin
            ring_tail_q[CLASS_NORMAL] <= write_data[RING_IDX_W-1:0] &
                index_mask(ring_size_q[CLASS_NORMAL]);
          end
          REG_UQ_TAIL: begin
            ring_tail_q[CLASS_URGENT] <= write_data[RING_IDX_W-1:0] &
                index_mask(ring_size_q[CLASS_URGENT]);
          end
          REG_CQ_HEAD: cq_head_q <= write_data[RING_IDX_W-1:0] & index_mask(cq_size_q);
          default: ;
        endcase
        if (!enable_q) begin
          unique case (write_addr)
            REG_NQ_BASE_LO: ring_base_lo_q[CLASS_NORMAL] <= write_data[31:5];
            REG_NQ_BASE_HI: ring_base_hi_q[CLASS_NORMAL] <= write_data[15:0];
            REG_NQ_SIZE: begin
              ring_size_q[CLASS_NORMAL]  <= clamp_size(write_data[RING_LOG2_W-1:0]);
              ring_tail_q[CLASS_NORMAL]  <= '0;
              ring_clear_o[CLASS_NORMAL] <= 1'b1;
            end
            REG_UQ_BASE_LO: ring_base_lo_q[CLASS_URGENT] <= write_data[31:5];
            REG_UQ_BASE_HI: ring_base_hi_q[CLASS_URGENT] <= write_data[15:0];
            REG_UQ_SIZE: begin
              ring_size_q[CLASS_URGENT]  <= clamp_size(write_data[RING_LOG2_W-1:0]);
              ring_tail_q[CLASS_URGENT]  <= '0;
              ring_clear_o[CLASS_URGENT] <= 1'b1;
            end
            REG_CQ_BASE_LO: cq_base_lo_q <= write_data[31:5];
            REG_CQ_BASE_HI: cq_base_hi_q <= write_data[15:0];
            REG_CQ_SIZE: begin
              cq_size_q  <= clamp_size(write_data[RING_LOG2_W-1:0]);
              cq_head_q  <= '0;
              cq_clear_o <= 1'b1;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // read mux
  always_comb begin
    read_data = '0;
    unique case (ar_addr_q)
      REG_ID: read_data = ID_VALUE;
      REG_CAPABILITY: begin
        read_data = {16'd0, 8'(NUM_TAGS), 4'(NUM_TILES), 4'(NUM_CLUSTERS)};
      end
      REG_CONTROL: read_data = {31'd0, enable_q};
      REG_STATUS:
      read_data = {29'd0, class_busy_i[CLASS_URGENT], class_busy_i[CLASS_NORMAL], fatal_i};
      REG_INT_STATUS: read_data = 32'(int_status_q);
      REG_INT_ENABLE: read_data = 32'(int_enable_q);
      REG_URGENT_CLUSTERS: read_data = 32'(urgent_clusters_q);
      REG_WDOG_LIMIT: read_data = wdog_limit_q;
      REG_FATAL_ADDR_LO: read_data = fatal_addr_i[31:0];
      REG_FATAL_ADDR_HI: read_data = 32'(fatal_addr_i[AXI_ADDR_W-1:32]);
      REG_CYCLES: read_data = cycles_q;
      REG_NQ_BASE_LO: read_data = {ring_base_lo_q[CLASS_NORMAL], 5'd0};
      REG_NQ_BASE_HI: read_data = 32'(ring_base_hi_q[CLASS_NORMAL]);
      REG_NQ_SIZE: read_data = 32'(ring_size_q[CLASS_NORMAL]);
      REG_NQ_HEAD: read_data = 32'(ring_head_i[CLASS_NORMAL]);
      REG_NQ_TAIL: read_data = 32'(ring_tail_q[CLASS_NORMAL]);
      REG_UQ_BASE_LO: read_data = {ring_base_lo_q[CLASS_URGENT], 5'd0};
      REG_UQ_BASE_HI: read_data = 32'(ring_base_hi_q[CLASS_URGENT]);
      REG_UQ_SIZE: read_data = 32'(ring_size_q[CLASS_URGENT]);
      REG_UQ_HEAD: read_data = 32'(ring_head_i[CLASS_URGENT]);
      REG_UQ_TAIL: read_data = 32'(ring_tail_q[CLASS_URGENT]);
      REG_CQ_BASE_LO: read_data = {cq_base_lo_q, 5'd0};
      REG_CQ_BASE_HI: read_data = 32'(cq_base_hi_q);
      REG_CQ_SIZE: read_data = 32'(cq_size_q);
      REG_CQ_HEAD: read_data = 32'(cq_head_q);
      REG_CQ_TAIL: read_data = 32'(cq_tail_i);
      default: begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (ar_addr_q == REG_CLUSTER_STATUS + REG_ADDR_W'(4 * c)) begin
            read_data = {
              24'd0,
              cluster_status_i[c].job,
              2'd0,
              cluster_status_i[c].urgent,
              cluster_status_i[c].busy
            };
          end
        end
      end
    endcase
  end

  // read channel: address held one cycle, then data from a flop
  always_comb begin
    ar_held_d = ar_held_q;
    rvalid_d  = rvalid_q;
    if (s_axil_arvalid_i && s_axil_arready_o) begin
      ar_held_d = 1'b1;
    end
    if (ar_held_q) begin
      ar_held_d = 1'b0;
      rvalid_d  = 1'b1;
    end
    if (rvalid_q && s_axil_rready_i) begin
      rvalid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RESP_OKAY;
    end else begin
      arready_q <= !ar_held_d && !rvalid_d;
      ar_held_q <= ar_held_d;
      rvalid_q  <= rvalid_d;
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_addr_q <= {s_axil_araddr_i[REG_ADDR_W-1:2], 2'b00};
      end
      if (ar_held_q) begin
        rdata_q <= read_hit ? read_data : 32'd0;
        rresp_q <= read_hit ? RESP_OKAY : RESP_SLVERR;
      end
    end
  end

  // settings out
  assign enable_o = enable_q;
  assign urgent_clusters_o = urgent_clusters_q;
  assign wdog_limit_o = wdog_limit_q;
  assign cycles_o = cycles_q;
  assign ring_tail_o = ring_tail_q;
  assign cq_head_o = cq_head_q;
  assign irq_o = irq_q;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      ring_cfg_o[r].base = {ring_base_hi_q[r], ring_base_lo_q[r], 5'd0};
      ring_cfg_o[r].size_log2 = ring_size_q[r];
    end
    cq_cfg_o.base = {cq_base_hi_q, cq_base_lo_q[31:5], 5'd0};
    cq_cfg_o.size_log2 = cq_size_q;
  end

  // protection, strobes and the byte offset carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_wstrb_i, aw_addr_q[1:0],
                          s_axil_araddr_i[1:0]};

  `FB_ASSERT_STABLE(b_stable, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `FB_ASSERT_STABLE(r_stable, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `FB_ASSERT(one_write, bvalid_q |-> !aw_held_q && !w_held_q)
  `FB_ASSERT(one_read, !(rvalid_q && ar_held_q))
  `FB_ASSERT(awready_free, s_axil_awready_o |-> !aw_held_q && !bvalid_q)
  `FB_ASSERT(wready_free, s_axil_wready_o |-> !w_held_q && !bvalid_q)
  `FB_ASSERT(arready_free, s_axil_arready_o |-> !ar_held_q && !rvalid_q)
  `FB_ASSERT_KNOWN(valid_known, {s_axil_awvalid_i, s_axil_wvalid_i, s_axil_arvalid_i})

endmodule

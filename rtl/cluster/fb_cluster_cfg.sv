`include "fb_assert.svh"

module fb_cluster_cfg
  import fb_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  fb_cfg_wr_t                                            cfg_wr_i,
    input  logic                                                  clear_i,
    input  logic                                                  start_i,
    input  logic                                                  flush_i,
    input  logic                                                  link_up_i,
    input  fb_ring_shadow_t                                       ring_below_i,
    input  fb_ring_shadow_t                                       ring_above_i,
    output fb_ring_shadow_t                                       ring_shadow_o,
    output fb_cluster_err_t                                       shadow_err_o,
    output fb_scanner_cfg_t   [NUM_SCANNERS-1:0]                  scanner_cfg_o,
    output fb_writer_cfg_t    [ NUM_WRITERS-1:0]                  writer_cfg_o,
    output fb_isect_cfg_t     [  NUM_ISECTS-1:0]                  isect_cfg_o,
    output fb_repeat_cfg_t    [ NUM_REPEATS-1:0]                  repeat_cfg_o,
    output fb_drop_cfg_t                                          drop_cfg_o,
    output fb_value_cfg_t     [  NUM_VALUES-1:0]                  value_cfg_o,
    output fb_reducer_cfg_t   [NUM_REDUCERS-1:0]                  reducer_cfg_o,
    output fb_merge_cfg_t                                         merge_cfg_o,
    output logic              [   XBAR_DSTS-1:0][ XBAR_SEL_W-1:0] xbar_sel_o,
    output fb_region_cfg_t    [   NUM_TILES-1:0][NUM_REGIONS-1:0] region_o,
    output fb_rd_stream_cfg_t [  RD_STREAMS-1:0]                  rd_stream_o,
    output fb_wr_stream_cfg_t [  WR_STREAMS-1:0]                  wr_stream_o,
    output fb_cluster_cfg_t                                       cluster_cfg_o,
    output fb_lane_mode_e     [  RING_LANES-1:0]                  ring_mode_o
);

  localparam int unsigned SCAN_REGS = 5;
  localparam int unsigned WRITER_REGS = 8;
  localparam int unsigned MERGE_REGS = 2;
  localparam int unsigned TILE_REGS = NUM_REGIONS * TILE_REG_PER_REGION;
  localparam int unsigned RD_FIELD_W = $clog2(RDSTREAM_REG_PER_STREAM);
  localparam int unsigned WR_FIELD_W = $clog2(WRSTREAM_REG_PER_STREAM);
  localparam int unsigned RD_INDEX_W = $clog2(RD_STREAMS);
  localparam int unsigned WR_INDEX_W = $clog2(WR_STREAMS);
  localparam int unsigned ADDR_LO_W = 32;
  localparam logic [7:0] CHECK_ADDRESS = 8'd1;

  typedef struct packed {
    fb_scanner_cfg_t [NUM_SCANNERS-1:0]              scanner;
    fb_writer_cfg_t [NUM_WRITERS-1:0]                writer;
    fb_isect_cfg_t [NUM_ISECTS-1:0]                  isect;
    fb_repeat_cfg_t [NUM_REPEATS-1:0]                repeater;
    fb_drop_cfg_t                                    drop;
    fb_value_cfg_t [NUM_VALUES-1:0]                  value;
    fb_reducer_cfg_t [NUM_REDUCERS-1:0]              reducer;
    fb_merge_cfg_t                                   merge;
    logic [XBAR_DSTS-1:0][XBAR_SEL_W-1:0]            sel;
    fb_region_cfg_t [NUM_TILES-1:0][NUM_REGIONS-1:0] region;
    fb_rd_stream_cfg_t [RD_STREAMS-1:0]              rd_stream;
    fb_wr_stream_cfg_t [WR_STREAMS-1:0]              wr_stream;
    fb_cluster_cfg_t                                 cluster;
    fb_lane_mode_e [RING_LANES-1:0]                  ring;
  } image_t;

  function automatic image_t idle_image();
    image_t image;
    image = '0;
    for (int d = 0; d < XBAR_DSTS; d++) image.sel[d] = XBAR_NONE;
    return image;
  endfunction

  function automatic fb_array_loc_t location(logic [4:0] data);
    fb_array_loc_t loc;
    loc.tile   = data[1:0];
    loc.region = data[4:2];
    return loc;
  endfunction

  image_t shadow_d, shadow_q;
  image_t active_q;
  fb_cluster_err_t address_err_d, address_err_q;

  // write decode
  logic [CFG_UNIT_W-1:0] unit;
  logic [ CFG_REG_W-1:0] register;
  logic [          31:0] data;
  logic                  known;

  always_comb begin
    unit = cfg_wr_i.addr[CFG_ADDR_W-1:CFG_REG_W];
    register = cfg_wr_i.addr[CFG_REG_W-1:0];
    data = cfg_wr_i.data;
    shadow_d = shadow_q;
    known = 1'b0;

    if (cfg_wr_i.valid) begin
      for (int u = 0; u < NUM_SCANNERS; u++) begin
        if (unit == UNIT_SCANNER + CFG_UNIT_W'(u) && register < CFG_REG_W'(SCAN_REGS)) begin
          known = 1'b1;
          case (register)
            CFG_REG_W'(SCAN_REG_CTRL): begin
              shadow_d.scanner[u].enable = data[0];
              shadow_d.scanner[u].mode = fb_scan_mode_e'(data[3:1]);
              shadow_d.scanner[u].root = fb_root_mode_e'(data[5:4]);
              shadow_d.scanner[u].out0_en = data[6];
              shadow_d.scanner[u].out1_en = data[7];
              shadow_d.scanner[u].val_wide = data[8];
            end
            CFG_REG_W'(SCAN_REG_SEG): shadow_d.scanner[u].seg = location(data[4:0]);
            CFG_REG_W'(SCAN_REG_CRD): shadow_d.scanner[u].crd = location(data[4:0]);
            CFG_REG_W'(SCAN_REG_VAL): shadow_d.scanner[u].val = location(data[4:0]);
            default: shadow_d.scanner[u].dim = data;
          endcase
        end
      end

      for (int u = 0; u < NUM_WRITERS; u++) begin
        if (unit == UNIT_WRITER + CFG_UNIT_W'(u) && register < CFG_REG_W'(WRITER_REGS)) begin
          known = 1'b1;
          case (register)
            CFG_REG_W'(WRITER_REG_CTRL): begin
              shadow_d.writer[u].enable = data[0];
              shadow_d.writer[u].mode = fb_write_mode_e'(data[2:1]);
              shadow_d.writer[u].val_wide = data[3];
              shadow_d.writer[u].mask = data[4];
            end
            CFG_REG_W'(WRITER_REG_SEG): shadow_d.writer[u].seg = location(data[4:0]);
            CFG_REG_W'(WRITER_REG_CRD): shadow_d.writer[u].crd = location(data[4:0]);
            CFG_REG_W'(WRITER_REG_VAL): shadow_d.writer[u].val = location(data[4:0]);
            CFG_REG_W'(WRITER_REG_SEG_CAP): shadow_d.writer[u].seg_cap = data;
            CFG_REG_W'(WRITER_REG_CRD_CAP): shadow_d.writer[u].crd_cap = data;
            CFG_REG_W'(WRITER_REG_VAL_CAP): shadow_d.writer[u].val_cap = data;
            default: shadow_d.writer[u].dim = data;
          endcase
        end
      end

      for (int u = 0; u < NUM_ISECTS; u++) begin
        if (unit == UNIT_ISECT + CFG_UNIT_W'(u) && register == '0) begin
          known = 1'b1;
          shadow_d.isect[u].enable = data[0];
          shadow_d.isect[u].union_mode = data[1];
          shadow_d.isect[u].crd_en = data[2];
          shadow_d.isect[u].ref0_en = data[3];
          shadow_d.isect[u].ref1_en = data[4];
        end
      end

      for (int u = 0; u < NUM_REPEATS; u++) begin
        if (unit == UNIT_REPEAT + CFG_UNIT_W'(u) && register == '0) begin
          known = 1'b1;
          shadow_d.repeater[u].enable = data[0];
        end
      end

      if (unit == UNIT_DROP && register == '0) begin
        known = 1'b1;
        shadow_d.drop.enable = data[0];
        shadow_d.drop.outer_en = data[1];
        shadow_d.drop.inner_en = data[2];
      end

      for (int u = 0; u < NUM_VALUES; u++) begin
        if (unit == UNIT_VALUE + CFG_UNIT_W'(u) && register == '0) begin
          known = 1'b1;
          shadow_d.value[u].enable = data[0];
          shadow_d.value[u].op = fb_alu_op_e'(data[2:1]);
          shadow_d.value[u].a_type = fb_vtype_e'(data[4:3]);
          shadow_d.value[u].b_type = fb_vtype_e'(data[6:5]);
        end
      end

      for (int u = 0; u < NUM_REDUCERS; u++) begin
        if (unit == UNIT_REDUCER + CFG_UNIT_W'(u) && register == '0) begin
          known = 1'b1;
          shadow_d.reducer[u].enable = data[0];
          shadow_d.reducer[u].op = fb_alu_op_e'(data[2:1]);
          shadow_d.reducer[u].int_mode = data[3];
          shadow_d.reducer[u].empty_zero = data[4];
        end
      end

      if (unit == UNIT_MERGE && register < CFG_REG_W'(MERGE_REGS)) begin
        known = 1'b1;
        if (register == '0) begin
          shadow_d.merge.enable = data[0];
          shadow_d.merge.mode = fb_merge_mode_e'(data[1]);
          shadow_d.merge.int_mode = data[2];
          shadow_d.merge.columns = data[13:3];
          shadow_d.merge.crd_en = data[14];
          shadow_d.merge.val_en = data[15];
        end else begin
          shadow_d.merge.spill = location(data[4:0]);
        end
      end

      if (unit == UNIT_XBAR && register < CFG_REG_W'(XBAR_DSTS)) begin
        known = 1'b1;
        shadow_d.sel[register[$clog2(XBAR_DSTS)-1:0]] = data[XBAR_SEL_W-1:0];
      end

      for (int t = 0; t < NUM_TILES; t++) begin
        if (unit == UNIT_TILE + CFG_UNIT_W'(t) && register < CFG_REG_W'(TILE_REGS)) begin
          known = 1'b1;
          if (register[0] == 1'b0) begin
            shadow_d.region[t][register[REGION_W:1]].base = data[LINE_ADDR_W-1:0];
          end else begin
            shadow_d.region[t][register[REGION_W:1]].kind = fb_region_kind_e'(data[18:16]);
            shadow_d.region[t][register[REGION_W:1]].size = data[LINE_SIZE_W-1:0];
          end
        end
      end

      // register 7 of a read stream and 3 of a write stream are holes in the map
      if (unit == UNIT_RDSTREAM && register < CFG_REG_W'(RD_STREAMS * RDSTREAM_REG_PER_STREAM)
          && register[RD_FIELD_W-1:0] != RD_FIELD_W'(RDSTREAM_REG_PER_STREAM - 1)) begin
        automatic logic [RD_INDEX_W-1:0] s = register[RD_FIELD_W+:RD_INDEX_W];
        known = 1'b1;
        case (register[RD_FIELD_W-1:0])
          RD_FIELD_W'(0): shadow_d.rd_stream[s].addr[ADDR_LO_W-1:0] = data;
          RD_FIELD_W'(1):
          shadow_d.rd_stream[s].addr[AXI_ADDR_W-1:ADDR_LO_W] = data[AXI_ADDR_W-ADDR_LO_W-1:0];
          RD_FIELD_W'(2): shadow_d.rd_stream[s].len = data;
          RD_FIELD_W'(3): begin
            shadow_d.rd_stream[s].kind = fb_rd_kind_e'(data[1:0]);
            shadow_d.rd_stream[s].dst.tile = data[3:2];
            shadow_d.rd_stream[s].dst.region = data[6:4];
          end
          RD_FIELD_W'(4): shadow_d.rd_stream[s].gather_src = data[7:0];
          RD_FIELD_W'(5): shadow_d.rd_stream[s].row_bytes = data[15:0];
          default: shadow_d.rd_stream[s].stride = data;
        endcase
      end

      if (unit == UNIT_WRSTREAM && register < CFG_REG_W'(WR_STREAMS * WRSTREAM_REG_PER_STREAM)
          && register[WR_FIELD_W-1:0] != WR_FIELD_W'(WRSTREAM_REG_PER_STREAM - 1)) begin
        automatic logic [WR_INDEX_W-1:0] s = register[WR_FIELD_W+:WR_INDEX_W];
        known = 1'b1;
        case (register[WR_FIELD_W-1:0])
          WR_FIELD_W'(0): shadow_d.wr_stream[s].addr[ADDR_LO_W-1:0] = data;
          WR_FIELD_W'(1):
          shadow_d.wr_stream[s].addr[AXI_ADDR_W-1:ADDR_LO_W] = data[AXI_ADDR_W-ADDR_LO_W-1:0];
          default: begin
            shadow_d.wr_stream[s].enable = data[0];
            shadow_d.wr_stream[s].writer = {1'b0, data[1]};
            shadow_d.wr_stream[s].array = fb_array_e'(data[3:2]);
            shadow_d.wr_stream[s].src.tile = data[5:4];
            shadow_d.wr_stream[s].src.region = data[8:6];
          end
        endcase
      end

      if (unit == UNIT_RING && register < CFG_REG_W'(RING_LANES)) begin
        known = 1'b1;
        shadow_d.ring[register[$clog2(RING_LANES)-1:0]] = fb_lane_mode_e'(data[1:0]);
      end

      if (unit == UNIT_CLUSTER && register == '0) begin
        known = 1'b1;
        shadow_d.cluster.writer_sink = data[NUM_WRITERS-1:0];
        shadow_d.cluster.gather_sink = data[NUM_WRITERS];
      end
    end

    // the clear wins over a write in the same cycle
    if (clear_i) begin
      shadow_d = idle_image();
    end
  end

  // address errors, first one kept
  always_comb begin
    address_err_d = address_err_q;
    if (clear_i) begin
      address_err_d = '0;
    end else if (cfg_wr_i.valid && !known && !address_err_q.valid) begin
      address_err_d.valid  = 1'b1;
      address_err_d.status = STATUS_DESCRIPTOR;
      address_err_d.unit   = unit;
      address_err_d.info   = {CHECK_ADDRESS, 8'd0, cfg_wr_i.addr};
    end
  end

  // shadow and active copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= idle_image();
      address_err_q <= '0;
    end else begin
      shadow_q <= shadow_d;
      address_err_q <= address_err_d;
    end
  end

  // the job's run is known only at the clear
  logic link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
    end else if (clear_i) begin
      link_up_q <= link_up_i;
    end
  end

  assign ring_shadow_o.link_up = link_up_q;
  assign ring_shadow_o.lane = shadow_q.ring;

  // a start in the flush cycle wins, since it carries the next job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= idle_image();
    end else if (start_i) begin
      active_q <= shadow_q;
    end else if (flush_i) begin
      active_q <= idle_image();
    end
  end

  // shadow checks, walked again after every write and clear
  logic check_restart;
  logic check_done;
  logic [RING_LANES-1:0] eject_routed;
  fb_cluster_err_t check_err;
  fb_cluster_err_t late_err;

  assign check_restart = cfg_wr_i.valid || clear_i;

  fb_cluster_cfg_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (check_restart),
      .scanner_i     (shadow_q.scanner),
      .writer_i      (shadow_q.writer),
      .isect_i       (shadow_q.isect),
      .repeat_i      (shadow_q.repeater),
      .drop_i        (shadow_q.drop),
      .value_i       (shadow_q.value),
      .reducer_i     (shadow_q.reducer),
      .merge_i       (shadow_q.merge),
      .sel_i         (shadow_q.sel),
      .region_i      (shadow_q.region),
      .rd_stream_i   (shadow_q.rd_stream),
      .wr_stream_i   (shadow_q.wr_stream),
      .ring_i        (shadow_q.ring),
      .done_o        (check_done),
      .eject_routed_o(eject_routed),
      .err_o         (check_err),
      .late_err_o    (late_err)
  );

  // ring checks come after the codes below 14 and ahead of the later ones
  fb_cluster_err_t ring_err;

  fb_ring_check u_ring_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .own_i         (ring_shadow_o),
      .below_i       (ring_below_i),
      .above_i       (ring_above_i),
      .inject_sel_i  (shadow_q.sel[DST_RING+:RING_LANES]),
      .eject_routed_i(eject_routed),
      .err_o         (ring_err)
  );

  // nothing is reported while a walk runs, not even an address error
  always_comb begin
    if (!check_done) begin
      shadow_err_o = '0;
    end else if (address_err_q.valid) begin
      shadow_err_o = address_err_q;
    end else if (check_err.valid) begin
      shadow_err_o = check_err;
    end else if (ring_err.valid) begin
      shadow_err_o = ring_err;
    end else begin
      shadow_err_o = late_err;
    end
  end

  // active outputs
  assign scanner_cfg_o = active_q.scanner;
  assign writer_cfg_o = active_q.writer;
  assign isect_cfg_o = active_q.isect;
  assign repeat_cfg_o = active_q.repeater;
  assign drop_cfg_o = active_q.drop;
  assign value_cfg_o = active_q.value;
  assign reducer_cfg_o = active_q.reducer;
  assign merge_cfg_o = active_q.merge;
  assign xbar_sel_o = active_q.sel;
  assign region_o = active_q.region;
  assign rd_stream_o = active_q.rd_stream;
  assign wr_stream_o = active_q.wr_stream;
  assign cluster_cfg_o = active_q.cluster;
  assign ring_mode_o = active_q.ring;

  // assertions
`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  `FB_ASSERT(clear_idles_shadow, clear_i |=> shadow_q == idle_image() && !address_err_q.valid)
  `FB_ASSERT(start_copies_shadow, start_i |=> active_q == $past(shadow_q))
  `FB_ASSERT(flush_idles_active, flush_i && !start_i |=> active_q == idle_image())
  `FB_ASSERT(flush_keeps_shadow, flush_i && !clear_i && !cfg_wr_i.valid |=> $stable(shadow_q))
  `FB_ASSERT(address_err_sticky, address_err_q.valid && !clear_i |=> $stable(address_err_q))
  `FB_ASSERT_KNOWN(shadow_err_known, shadow_err_o.valid)
  `FB_ASSERT(quiet_while_walking, !check_done |-> !shadow_err_o.valid)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

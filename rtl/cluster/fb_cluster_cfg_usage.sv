module fb_cluster_cfg_usage
  import fb_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // only enables, modes and output enables are read
    input  fb_scanner_cfg_t [NUM_SCANNERS-1:0]                 scanner_i,
    input  fb_writer_cfg_t  [ NUM_WRITERS-1:0]                 writer_i,
    input  fb_isect_cfg_t   [  NUM_ISECTS-1:0]                 isect_i,
    input  fb_repeat_cfg_t  [ NUM_REPEATS-1:0]                 repeat_i,
    input  fb_drop_cfg_t                                       drop_i,
    input  fb_value_cfg_t   [  NUM_VALUES-1:0]                 value_i,
    input  fb_reducer_cfg_t [NUM_REDUCERS-1:0]                 reducer_i,
    input  fb_merge_cfg_t                                      merge_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fb_lane_mode_e   [  RING_LANES-1:0]                 ring_i,
    output logic            [   XBAR_DSTS-1:0]                 input_used_o,
    output logic            [   XBAR_DSTS-1:0][CFG_UNIT_W-1:0] input_unit_o,
    output logic            [   XBAR_DSTS-1:0][           1:0] input_port_o,
    output logic            [   XBAR_SRCS-1:0]                 output_used_o,
    output logic            [   XBAR_SRCS-1:0][CFG_UNIT_W-1:0] output_unit_o,
    output logic            [   XBAR_SRCS-1:0][           1:0] output_port_o
);

  always_comb begin
    input_used_o  = '0;
    input_unit_o  = '0;
    input_port_o  = '0;
    output_used_o = '0;
    output_unit_o = '0;
    output_port_o = '0;

    for (int u = 0; u < NUM_SCANNERS; u++) begin
      input_used_o[DST_SCANNER+u] = scanner_i[u].enable && scanner_i[u].root != ROOT_ONCE;
      input_unit_o[DST_SCANNER+u] = UNIT_SCANNER + CFG_UNIT_W'(u);
      output_used_o[SRC_SCANNER+2*u] = scanner_i[u].enable && scanner_i[u].out0_en;
      output_used_o[SRC_SCANNER+2*u+1] = scanner_i[u].enable && scanner_i[u].out1_en;
      for (int k = 0; k < 2; k++) begin
        output_unit_o[SRC_SCANNER+2*u+k] = UNIT_SCANNER + CFG_UNIT_W'(u);
        output_port_o[SRC_SCANNER+2*u+k] = 2'(k);
      end
    end

    for (int u = 0; u < NUM_WRITERS; u++) begin
      input_used_o[DST_WRITER+2*u]   = writer_i[u].enable && writer_i[u].mode != WRITE_DENSE;
      input_used_o[DST_WRITER+2*u+1] = writer_i[u].enable && writer_i[u].mode != WRITE_CRD;
      for (int k = 0; k < 2; k++) begin
        input_unit_o[DST_WRITER+2*u+k] = UNIT_WRITER + CFG_UNIT_W'(u);
        input_port_o[DST_WRITER+2*u+k] = 2'(k);
      end
    end

    for (int u = 0; u < NUM_ISECTS; u++) begin
      for (int k = 0; k < 4; k++) begin
        input_used_o[DST_ISECT+4*u+k] = isect_i[u].enable;
        input_unit_o[DST_ISECT+4*u+k] = UNIT_ISECT + CFG_UNIT_W'(u);
        input_port_o[DST_ISECT+4*u+k] = 2'(k);
      end
      output_used_o[SRC_ISECT+3*u]   = isect_i[u].enable && isect_i[u].crd_en;
      output_used_o[SRC_ISECT+3*u+1] = isect_i[u].enable && isect_i[u].ref0_en;
      output_used_o[SRC_ISECT+3*u+2] = isect_i[u].enable && isect_i[u].ref1_en;
      for (int k = 0; k < 3; k++) begin
        output_unit_o[SRC_ISECT+3*u+k] = UNIT_ISECT + CFG_UNIT_W'(u);
        output_port_o[SRC_ISECT+3*u+k] = 2'(k);
      end
    end

    for (int u = 0; u < NUM_REPEATS; u++) begin
      for (int k = 0; k < 2; k++) begin
        input_used_o[DST_REPEAT+2*u+k] = repeat_i[u].enable;
        input_unit_o[DST_REPEAT+2*u+k] = UNIT_REPEAT + CFG_UNIT_W'(u);
        input_port_o[DST_REPEAT+2*u+k] = 2'(k);
      end
      output_used_o[SRC_REPEAT+u] = repeat_i[u].enable;
      output_unit_o[SRC_REPEAT+u] = UNIT_REPEAT + CFG_UNIT_W'(u);
    end

    for (int k = 0; k < 2; k++) begin
      input_used_o[DST_DROP+k]  = drop_i.enable;
      input_unit_o[DST_DROP+k]  = UNIT_DROP;
      input_port_o[DST_DROP+k]  = 2'(k);
      output_unit_o[SRC_DROP+k] = UNIT_DROP;
      output_port_o[SRC_DROP+k] = 2'(k);
    end
    output_used_o[SRC_DROP]   = drop_i.enable && drop_i.outer_en;
    output_used_o[SRC_DROP+1] = drop_i.enable && drop_i.inner_en;

    for (int u = 0; u < NUM_VALUES; u++) begin
      for (int k = 0; k < 2; k++) begin
        input_used_o[DST_VALUE+2*u+k] = value_i[u].enable;
        input_unit_o[DST_VALUE+2*u+k] = UNIT_VALUE + CFG_UNIT_W'(u);
        input_port_o[DST_VALUE+2*u+k] = 2'(k);
      end
      output_used_o[SRC_VALUE+u] = value_i[u].enable;
      output_unit_o[SRC_VALUE+u] = UNIT_VALUE + CFG_UNIT_W'(u);
    end

    for (int u = 0; u < NUM_REDUCERS; u++) begin
      input_used_o[DST_REDUCER+u]  = reducer_i[u].enable;
      input_unit_o[DST_REDUCER+u]  = UNIT_REDUCER + CFG_UNIT_W'(u);
      output_used_o[SRC_REDUCER+u] = reducer_i[u].enable;
      output_unit_o[SRC_REDUCER+u] = UNIT_REDUCER + CFG_UNIT_W'(u);
    end

    for (int l = 0; l < RING_LANES; l++) begin
      input_used_o[DST_RING+l]  = ring_i[l] == LANE_INJECT;
      input_unit_o[DST_RING+l]  = UNIT_RING;
      output_used_o[SRC_RING+l] = ring_i[l] == LANE_EJECT;
      output_unit_o[SRC_RING+l] = UNIT_RING;
    end

    for (int k = 0; k < 2; k++) begin
      input_used_o[DST_MERGE+k]  = merge_i.enable;
      input_unit_o[DST_MERGE+k]  = UNIT_MERGE;
      input_port_o[DST_MERGE+k]  = 2'(k);
      output_unit_o[SRC_MERGE+k] = UNIT_MERGE;
      output_port_o[SRC_MERGE+k] = 2'(k);
    end
    output_used_o[SRC_MERGE]   = merge_i.enable && merge_i.crd_en;
    output_used_o[SRC_MERGE+1] = merge_i.enable && merge_i.val_en;
  end

endmodule

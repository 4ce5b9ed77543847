`include "fb_assert.svh"

module fb_cluster_cfg_report
  import fb_pkg::*;
  import fb_cluster_cfg_check_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            load_i,
    input  record_t         [   GROUPS-1:0]                 record_i,
    input  logic            [XBAR_DSTS-1:0][CFG_UNIT_W-1:0] input_unit_i,
    input  logic            [XBAR_DSTS-1:0][           1:0] input_port_i,
    input  logic            [XBAR_SRCS-1:0][CFG_UNIT_W-1:0] output_unit_i,
    input  logic            [XBAR_SRCS-1:0][           1:0] output_port_i,
    input  logic            [XBAR_DSTS-1:0][XBAR_SEL_W-1:0] sel_i,
    input  fb_array_loc_t                                   spill_i,
    output fb_cluster_err_t                                 err_o,
    output fb_cluster_err_t                                 late_err_o
);

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned SRC_W = $clog2(XBAR_SRCS);

  function automatic logic [XBAR_SEL_W-1:0] clamp_dst(logic [STEP_W-1:0] item);
    return item < STEP_W'(XBAR_DSTS) ? XBAR_SEL_W'(item) : '0;
  endfunction

  // unit and indices of a group's record
  function automatic fb_cluster_err_t finding(
      group_e group, record_t record, logic [CFG_UNIT_W-1:0] unit_of_input,
      logic [1:0] port_of_input, logic [CFG_UNIT_W-1:0] unit_of_output, logic [1:0] port_of_output,
      logic [XBAR_SEL_W-1:0] selected, fb_array_loc_t spill);
    fb_cluster_err_t result;
    logic [CFG_UNIT_W-1:0] unit;
    logic [7:0] second;
    logic [INDEX_W-1:0] first;
    logic [STEP_W-1:0] step;
    logic [2*REGION_W-1:0] pair;
    step   = record.item;
    pair   = pair_of(step);
    second = '0;
    first  = '0;
    unique case (group)
      G_PAST_TILE, G_ENC_REGION, G_OUT_REGION: begin
        unit  = UNIT_TILE + CFG_UNIT_W'(step[REGION_W+:TILE_SEL_W]);
        first = INDEX_W'(step[REGION_W-1:0]);
      end
      G_OVERLAP: begin
        unit   = UNIT_TILE + CFG_UNIT_W'(record.detail[TILE_SEL_W-1:0]);
        second = 8'(pair[REGION_W-1:0]);
        first  = INDEX_W'(pair[REGION_W+:REGION_W]);
      end
      G_INPUT: begin
        unit   = unit_of_input;
        second = 8'(step);
        first  = INDEX_W'(port_of_input);
      end
      G_OUTPUT: begin
        unit   = unit_of_output;
        second = 8'(step);
        first  = INDEX_W'(port_of_output);
      end
      G_ROUTE, G_GATHER_INPUT: begin
        unit   = UNIT_XBAR;
        second = 8'(selected);
        first  = INDEX_W'(step);
      end
      G_FILL_LENGTH, G_FILL_REGION, G_ENC_RD: begin
        unit  = UNIT_RDSTREAM;
        first = INDEX_W'(step);
      end
      G_ENC_SOURCE: begin
        unit   = UNIT_RDSTREAM;
        second = 8'd1;
        first  = INDEX_W'(step);
      end
      G_GATHER_STREAM: begin
        unit   = UNIT_RDSTREAM;
        second = 8'(record.detail);
        first  = INDEX_W'(step);
      end
      G_WRITE_REGION, G_ENC_WR, G_WRITE_SOURCE: begin
        unit  = UNIT_WRSTREAM;
        first = INDEX_W'(step);
      end
      G_WRITE_SHARED: begin
        unit   = UNIT_WRSTREAM;
        second = 8'(record.detail);
        first  = INDEX_W'(step);
      end
      G_ARRAY_SHARED: begin
        unit  = UNIT_TILE + CFG_UNIT_W'(step[REGION_W+:TILE_SEL_W]);
        first = INDEX_W'(step[REGION_W-1:0]);
      end
      G_GATHER_REGION: begin
        unit   = UNIT_TILE + CFG_UNIT_W'(step[REGION_W+:TILE_SEL_W]);
        second = 8'(record.detail);
        first  = INDEX_W'(step[REGION_W-1:0]);
      end
      G_GATHER_SCANNER, G_SCANNER_ARRAY: begin
        unit   = UNIT_SCANNER + CFG_UNIT_W'(step[1:0]);
        second = 8'(record.detail);
      end
      G_ENC_SCANNER: unit = UNIT_SCANNER + CFG_UNIT_W'(step[1:0]);
      G_ENC_WRITER:  unit = UNIT_WRITER + CFG_UNIT_W'(step[0]);
      G_ENC_REDUCER: unit = UNIT_REDUCER + CFG_UNIT_W'(step[0]);
      G_OUT_WRITER, G_WRITE_DRAIN: begin
        unit   = UNIT_WRITER + CFG_UNIT_W'(step[2]);
        second = 8'(step[1:0]);
      end
      G_BITVECTOR: begin
        unit = scanner_item(step) ? UNIT_SCANNER + CFG_UNIT_W'(step[1:0]) :
            UNIT_WRITER + CFG_UNIT_W'(step[0]);
        second = 8'(record.detail);
      end
      default: begin
        unit  = UNIT_MERGE;
        first = INDEX_W'(spill);
      end
    endcase
    result.valid  = record.valid;
    result.status = STATUS_DESCRIPTOR;
    result.unit   = unit;
    result.info   = {group_code(group), second, first};
    return result;
  endfunction

  // lowest group with a record, registered once the walk is over
  fb_cluster_err_t err_d;
  fb_cluster_err_t err_q;
  fb_cluster_err_t late_err_d;
  fb_cluster_err_t late_err_q;

  always_comb begin
    automatic logic [XBAR_SEL_W-1:0] input_at = clamp_dst(record_i[G_INPUT].item);
    automatic logic [SRC_W-1:0] output_at = record_i[G_OUTPUT].item[SRC_W-1:0];
    automatic logic [XBAR_SEL_W-1:0] route_at = clamp_dst(record_i[G_ROUTE].item);
    automatic logic [XBAR_SEL_W-1:0] gather_at = clamp_dst(record_i[G_GATHER_INPUT].item);
    err_d = '0;
    for (int g = int'(G_MERGE); g >= 0; g--) begin
      if (record_i[g].valid) begin
        err_d = finding(
          group_e'(g),
          record_i[g],
          input_unit_i[input_at],
          input_port_i[input_at],
          output_unit_i[output_at],
          output_port_i[output_at],
          g == int'(G_ROUTE) ? sel_i[route_at] : sel_i[gather_at],
          spill_i
        );
      end
    end
    late_err_d = '0;
    for (int g = GROUPS - 1; g >= int'(G_SCANNER_ARRAY); g--) begin
      if (record_i[g].valid) begin
        late_err_d = finding(group_e'(g), record_i[g], '0, '0, '0, '0, '0, spill_i);
      end
    end
  end

  // the cluster hides these until the walk is done, so a restart need not clear them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      late_err_q <= '0;
    end else if (load_i) begin
      err_q <= err_d;
      late_err_q <= late_err_d;
    end
  end

  assign err_o = err_q;
  assign late_err_o = late_err_q;

`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  `FB_ASSERT(findings_held, !load_i |=> $stable(err_q) && $stable(late_err_q))
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

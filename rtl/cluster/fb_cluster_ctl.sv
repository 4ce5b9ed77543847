`include "fb_assert.svh"

module fb_cluster_ctl
  import fb_pkg::*;
#(
    parameter int unsigned FLUSH_COPIES = 1,
    parameter int unsigned START_COPIES = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  fb_cfg_wr_t                     cfg_wr_i,
    input  logic                           clear_i,
    input  logic                           start_i,
    input  logic                           flush_i,
    input  logic       [        JOB_W-1:0] job_i,
    input  logic                           link_up_i,
    output fb_cfg_wr_t                     cfg_wr_o,
    output logic                           clear_o,
    output logic       [START_COPIES-1:0] start_o,
    output logic       [FLUSH_COPIES-1:0] flush_o,
    output logic       [        JOB_W-1:0] job_o,
    output logic                           link_up_o
);

  // boundary register
  fb_cfg_wr_t cfg_wr_q;
  logic clear_q;
  logic start_q;
  logic flush_q;
  logic [JOB_W-1:0] job_q;
  logic link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_wr_q <= '0;
      clear_q <= 1'b0;
      start_q <= 1'b0;
      flush_q <= 1'b0;
      job_q <= '0;
      link_up_q <= 1'b0;
    end else begin
      cfg_wr_q <= cfg_wr_i;
      clear_q <= clear_i;
      start_q <= start_i;
      flush_q <= flush_i;
      job_q <= job_i;
      link_up_q <= link_up_i;
    end
  end

  // one copy per unit
  fb_cfg_wr_t cfg_wr_unit_q;
  logic clear_unit_q;
  logic [START_COPIES-1:0] start_unit_q;
  logic [FLUSH_COPIES-1:0] flush_unit_q;
  logic [JOB_W-1:0] job_unit_q;
  logic link_up_unit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_wr_unit_q <= '0;
      clear_unit_q <= 1'b0;
      job_unit_q <= '0;
      link_up_unit_q <= 1'b0;
    end else begin
      cfg_wr_unit_q <= cfg_wr_q;
      clear_unit_q <= clear_q;
      job_unit_q <= job_q;
      link_up_unit_q <= link_up_q;
    end
  end

  // synthesis joins equal registers, which would undo the copies, so each copy is its own kept
  // register in its own kept block
  for (genvar copy = 0; copy < START_COPIES; copy++) begin : g_start_copy
    (* keep *) logic start_copy_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_copy_q <= 1'b0;
      end else begin
        start_copy_q <= start_q;
      end
    end

    assign start_unit_q[copy] = start_copy_q;
  end

  for (genvar copy = 0; copy < FLUSH_COPIES; copy++) begin : g_flush_copy
    (* keep *) logic flush_copy_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flush_copy_q <= 1'b0;
      end else begin
        flush_copy_q <= flush_q;
      end
    end

    assign flush_unit_q[copy] = flush_copy_q;
  end

  assign cfg_wr_o = cfg_wr_unit_q;
  assign clear_o = clear_unit_q;
  assign start_o = start_unit_q;
  assign flush_o = flush_unit_q;
  assign job_o = job_unit_q;
  assign link_up_o = link_up_unit_q;

`ifdef FB_ASSERTIONS_ON
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  `FB_ASSERT(flush_latency, flush_i |-> ##CTL_LATENCY (&flush_o))
  `FB_ASSERT(no_flush_latency, !flush_i |-> ##CTL_LATENCY (flush_o == '0))
  `FB_ASSERT(flush_from_port, |flush_o |-> $past(flush_i, CTL_LATENCY))
  `FB_ASSERT(start_latency, start_i |-> ##CTL_LATENCY (&start_o))
  `FB_ASSERT(start_from_port, |start_o |-> $past(start_i, CTL_LATENCY))
  `FB_ASSERT(no_start_latency, !start_i |-> ##CTL_LATENCY (start_o == '0))
  `FB_ASSERT(write_latency, cfg_wr_i.valid |-> ##CTL_LATENCY cfg_wr_o == $past(cfg_wr_i, CTL_LATENCY))
  `FB_ASSERT(clear_latency, clear_i |-> ##CTL_LATENCY clear_o)
  `FB_ASSERT(job_latency, ##CTL_LATENCY job_o == $past(job_i, CTL_LATENCY))
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

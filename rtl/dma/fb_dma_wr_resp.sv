`include "fb_assert.svh"

module fb_dma_wr_resp
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              issue_i,
    input  fb_dma_w_entry_t                   issue_entry_i,
    input  logic            [BEAT_ADDR_W-1:0] aw_beat_i,
    output logic            [            1:0] queue_ready_o,
    input  logic            [   AXI_ID_W-1:0] b_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // SLVERR and DECERR both set bit 1
    input  logic            [            1:0] b_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              b_valid_i,
    output logic                              b_ready_o,
    output fb_dma_err_t                       wr_err_o,
    input  logic                              wr_err_taken_i,
    output fb_cmd_wr_rsp_t                    cmd_wr_rsp_o,
    output logic            [   NUM_JOBS-1:0] job_waiting_o
);

  logic aw_issue;
  logic issue_command;
  fb_class_e issue_cls;
  /* verilator lint_off UNUSEDSIGNAL */  // the buffer and beats order W, not the responses
  fb_dma_w_entry_t w_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  fb_dma_b_entry_t b_entry;

  assign aw_issue = issue_i;
  assign w_entry = issue_entry_i;
  assign issue_command = w_entry.command;
  assign issue_cls = w_entry.cls;
  assign b_entry.command = issue_command;
  assign b_entry.job = w_entry.job;

  // responses, in address order per ID
  logic [1:0] b_queue_valid;
  fb_dma_b_entry_t [1:0] b_head;
  logic [1:0] b_pop;
  logic b_ready_q;
  logic b_open;
  logic b_fire;
  fb_class_e b_cls;
  fb_dma_b_entry_t b_done;
  fb_cmd_wr_rsp_t cmd_rsp_q;
  logic wr_err_valid_q;
  logic [JOB_W-1:0] wr_err_job_q;

  // A response waits while an earlier write error has not left yet. Ready is gated by a register
  // that the reset clears, so that the reset reaches reset pins alone, and it rises a cycle after
  // the reset ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign b_open = !wr_err_valid_q || wr_err_taken_i;
  assign b_ready_o = b_ready_q && b_open;
  assign b_fire = b_valid_i && b_ready_o;
  assign b_cls = fb_class_e'(b_id_i[0]);
  assign b_done = b_head[b_cls];

  for (genvar c = 0; c < 2; c++) begin : gen_b_queue
    assign b_pop[c] = b_fire && (b_cls == fb_class_e'(c));

    fb_fifo #(
        .WIDTH($bits(fb_dma_b_entry_t)),
        .DEPTH(B_QUEUE_DEPTH)
    ) u_b_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (aw_issue && (issue_cls == fb_class_e'(c))),
        .in_data_i  (b_entry),
        .in_ready_o (queue_ready_o[c]),
        .out_valid_o(b_queue_valid[c]),
        .out_data_o (b_head[c]),
        .out_ready_i(b_pop[c]),
        /* verilator lint_off PINCONNECTEMPTY */  // in_ready alone holds the address channel
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // burst addresses, at class x 64 + entry, written a cycle after the issue
  logic [1:0][B_PTR_W-1:0] b_write_ptr_q;
  logic [1:0][B_PTR_W-1:0] b_read_ptr_q;
  logic b_write_q;
  logic [B_ADDR_RAM_W-1:0] b_waddr_q;
  logic b_addr_read;
  logic [B_ADDR_RAM_W-1:0] b_raddr;
  logic [BEAT_ADDR_W-1:0] b_addr_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_write_ptr_q <= '0;
      b_read_ptr_q <= '0;
      b_write_q <= 1'b0;
      b_waddr_q <= '0;
    end else begin
      b_write_q <= aw_issue;
      if (aw_issue) begin
        b_waddr_q <= {issue_cls, b_write_ptr_q[issue_cls]};
        b_write_ptr_q[issue_cls] <= b_write_ptr_q[issue_cls] + 1'b1;
      end
      if (b_fire) begin
        b_read_ptr_q[b_cls] <= b_read_ptr_q[b_cls] + 1'b1;
      end
    end
  end

  assign b_addr_read = b_fire && !b_done.command && b_resp_i[1];
  assign b_raddr = {b_cls, b_read_ptr_q[b_cls]};

  fb_ram_baddr u_b_addr (
      .clk_i  (clk_i),
      .we_i   (b_write_q),
      .waddr_i(b_waddr_q),
      .wdata_i(aw_beat_i),
      .re_i   (b_addr_read),
      .raddr_i(b_raddr),
      .rdata_o(b_addr_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_rsp_q <= '0;
      wr_err_valid_q <= 1'b0;
      wr_err_job_q <= '0;
    end else begin
      cmd_rsp_q.valid <= b_fire && b_done.command;
      cmd_rsp_q.cls   <= b_cls;
      cmd_rsp_q.err   <= b_resp_i[1];
      if (b_addr_read) begin
        wr_err_valid_q <= 1'b1;
        wr_err_job_q   <= b_done.job;
      end else if (wr_err_taken_i) begin
        wr_err_valid_q <= 1'b0;
      end
    end
  end

  // the address is the RAM's read data, which holds while the error waits
  always_comb begin
    wr_err_o = '0;
    wr_err_o.valid = wr_err_valid_q;
    wr_err_o.job = wr_err_job_q;
    wr_err_o.kind = DMA_ERR_WRITE;
    if (wr_err_valid_q) begin
      wr_err_o.addr = {b_addr_rdata, BEAT_OFFSET_W'(0)};
    end
  end

  assign cmd_wr_rsp_o = cmd_rsp_q;

  // data write responses outstanding per job
  logic [NUM_JOBS-1:0][B_COUNT_W-1:0] b_count_q;
  logic [NUM_JOBS-1:0][B_COUNT_W-1:0] b_count_d;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      b_count_d[j] = b_count_q[j];
      if (aw_issue && !issue_command && (w_entry.job == JOB_W'(j))) begin
        b_count_d[j] = b_count_d[j] + 1'b1;
      end
      if (b_fire && !b_done.command && (b_done.job == JOB_W'(j))) begin
        b_count_d[j] = b_count_d[j] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_count_q <= '0;
    end else begin
      b_count_q <= b_count_d;
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      job_waiting_o[j] = b_count_q[j] != '0;
    end
  end

  `FB_ASSERT_INIT(b_queue_whole, B_QUEUE_DEPTH == (1 << B_PTR_W))
  `FB_ASSERT(b_id_class, b_valid_i |-> (32'(b_id_i) < 2))
  `FB_ASSERT(b_expected, b_fire |-> b_queue_valid[b_cls])
  `FB_ASSERT(b_addr_written, b_addr_read |-> !(b_write_q && (b_waddr_q == b_raddr)))
  `FB_ASSERT(b_fire_ready, b_fire |-> b_ready_o)
  `FB_ASSERT(b_command_issue, aw_issue && issue_command |-> w_entry.job == '0)

`ifdef FB_ASSERTIONS_ON
  for (genvar j = 0; j < NUM_JOBS; j++) begin : gen_job_check
    `FB_ASSERT(b_count_no_wrap,
               !(b_fire && !b_done.command && (b_done.job == JOB_W'(j)) && (b_count_q[j] == '0)))
  end
`endif

endmodule

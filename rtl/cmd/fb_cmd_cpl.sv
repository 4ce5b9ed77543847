`include "fb_assert.svh"

module fb_cmd_cpl
  import fb_pkg::*;
  import fb_cmd_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ended jobs
    input  logic              end_valid_i,
    input  fb_cmd_end_t       end_i,
    output logic        [1:0] end_ready_o,

    // completion ring
    input  fb_cmd_ring_cfg_t                  cq_cfg_i,
    input  logic             [RING_IDX_W-1:0] cq_head_i,
    input  logic                              cq_clear_i,
    output logic             [RING_IDX_W-1:0] cq_tail_o,

    // writes through the DMA
    output fb_cmd_wr_req_t                wr_req_o,
    input  logic                          wr_ready_i,
    input  fb_cmd_wr_rsp_t                wr_rsp_i,
    input  logic           [NUM_JOBS-1:0] job_idle_i,

    output logic                  job_free_o,
    output logic [     JOB_W-1:0] job_free_num_o,
    output logic [  INT_BITS-1:0] int_set_o,
    output logic                  fatal_o,
    output logic [AXI_ADDR_W-1:0] fatal_addr_o,
    output logic [           1:0] class_busy_o
);

  localparam int unsigned END_W = $bits(fb_cmd_end_t);
  localparam int unsigned PENDING_DEPTH = 2;
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);

  typedef enum logic [2:0] {
    CPL_IDLE,
    CPL_SUMMARY,
    CPL_RECORD,
    CPL_RECORD_WAIT,
    CPL_FATAL
  } fb_cpl_state_e;

  fb_cpl_state_e state_q;
  fb_class_e class_q;
  logic [CLUSTER_COUNT_W-1:0] sent_q;
  logic [CLUSTER_COUNT_W-1:0] acked_q;
  logic summary_err_q;
  logic [AXI_ADDR_W-1:0] summary_err_addr_q;
  logic [RING_IDX_W-1:0] tail_q;
  logic stale_q;
  fb_cmd_wr_req_t req_q;
  logic fatal_q;
  logic [AXI_ADDR_W-1:0] fatal_addr_q;
  logic [INT_BITS-1:0] int_set_q;
  logic job_free_q;
  logic [JOB_W-1:0] job_free_num_q;

  // pending buffers, one per class
  logic [1:0] pending_push;
  logic [1:0] pending_in_ready;
  logic [1:0] pending_valid;
  logic [1:0][END_W-1:0] pending_data;
  logic [1:0] pending_pop;
  logic [1:0][PENDING_COUNT_W-1:0] pending_count;

  fb_cmd_end_t [1:0] head;
  fb_cmd_end_t current;
  logic [1:0] eligible;
  logic [RING_IDX_W-1:0] index_mask;
  logic cq_full;
  logic [AXI_ADDR_W-1:0] record_addr;
  fb_record_t record;
  logic req_take;
  logic rsp_in;

  for (genvar k = 0; k < 2; k++) begin : g_pending
    fb_fifo #(
        .WIDTH(END_W),
        .DEPTH(PENDING_DEPTH)
    ) u_pending (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (pending_push[k]),
        .in_data_i  (end_i),
        .in_ready_o (pending_in_ready[k]),
        .out_valid_o(pending_valid[k]),
        .out_data_o (pending_data[k]),
        .out_ready_i(pending_pop[k]),
        .count_o    (pending_count[k])
    );

    assign pending_push[k] = end_valid_i && end_i.job.cls == fb_class_e'(k);
    assign head[k] = fb_cmd_end_t'(pending_data[k]);
    assign eligible[k] = pending_valid[k] && (!head[k].started || job_idle_i[head[k].job.job]);
    // the job module decides a cycle ahead of the push, so the push in flight counts as taken
    assign end_ready_o[k] = 32'(pending_count[k]) + 32'(pending_push[k]) < PENDING_DEPTH;
    assign class_busy_o[k] = pending_valid[k];
  end

  assign current = head[class_q];
  assign index_mask = RING_IDX_W'((32'd1 << cq_cfg_i.size_log2) - 1);
  assign cq_full = ((tail_q + 1'b1) & index_mask) == cq_head_i;
  assign record_addr = cq_cfg_i.base + AXI_ADDR_W'({tail_q, 5'd0});
  assign req_take = req_q.valid && wr_ready_i;
  assign rsp_in = wr_rsp_i.valid;

  // record image
  always_comb begin
    record = '0;
    record.tag = current.job.tag;
    record.status = current.err.status;
    record.cls = current.job.cls;
    record.job = current.started ? current.job.job : '0;
    record.err_unit = current.err.unit;
    record.err_addr_lo = current.err.addr[31:0];
    record.err_addr_hi = 32'(current.err.addr[AXI_ADDR_W-1:32]);
    record.err_info = current.err.info;
    record.cycles = current.cycles;
    if (summary_err_q && current.err.status == STATUS_OK) begin
      record.status = STATUS_WRITE;
      record.err_unit = '0;
      record.err_addr_lo = summary_err_addr_q[31:0];
      record.err_addr_hi = 32'(summary_err_addr_q[AXI_ADDR_W-1:32]);
      record.err_info = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CPL_IDLE;
      class_q <= CLASS_NORMAL;
      sent_q <= '0;
      acked_q <= '0;
      summary_err_q <= 1'b0;
      summary_err_addr_q <= '0;
      tail_q <= '0;
      stale_q <= 1'b0;
      req_q <= '0;
      fatal_q <= 1'b0;
      fatal_addr_q <= '0;
      int_set_q <= '0;
      job_free_q <= 1'b0;
      job_free_num_q <= '0;
    end else begin
      int_set_q  <= '0;
      job_free_q <= 1'b0;
      if (req_take) begin
        req_q.valid <= 1'b0;
      end

      unique case (state_q)
        // urgent records first
        CPL_IDLE: begin
          sent_q <= '0;
          acked_q <= '0;
          summary_err_q <= 1'b0;
          if (eligible[CLASS_URGENT]) begin
            class_q <= CLASS_URGENT;
            state_q <= CPL_SUMMARY;
          end else if (eligible[CLASS_NORMAL]) begin
            class_q <= CLASS_NORMAL;
            state_q <= CPL_SUMMARY;
          end
        end

        // one beat per logical cluster, then every B before the record
        CPL_SUMMARY: begin
          if (rsp_in) begin
            acked_q <= acked_q + 1'b1;
            summary_err_q <= summary_err_q || wr_rsp_i.err;
            // write responses of one class return in order, so the count names the beat
            if (wr_rsp_i.err && !summary_err_q) begin
              summary_err_addr_q <= current.job.summary_addr + AXI_ADDR_W'({acked_q, 5'd0});
            end
          end
          if (current.started && sent_q != current.job.count && (!req_q.valid || req_take)) begin
            req_q.valid <= 1'b1;
            req_q.cls <= current.job.cls;
            req_q.addr <= current.job.summary_addr + AXI_ADDR_W'({sent_q, 5'd0});
            req_q.data <= {64'd0, current.counts[sent_q[CLUSTER_W-1:0]]};
            req_q.strb <= '1;
            sent_q <= sent_q + 1'b1;
          end
          if (!current.started ||
              (sent_q == current.job.count && acked_q + CLUSTER_COUNT_W'(rsp_in) == sent_q)) begin
            state_q <= CPL_RECORD;
          end
        end

        // a full completion ring holds the record here
        CPL_RECORD: begin
          if (!cq_full && (!req_q.valid || req_take)) begin
            req_q.valid <= 1'b1;
            req_q.cls <= current.job.cls;
            req_q.addr <= record_addr;
            req_q.data <= record;
            req_q.strb <= '1;
            stale_q <= 1'b0;
            state_q <= CPL_RECORD_WAIT;
          end
        end

        CPL_RECORD_WAIT: begin
          if (rsp_in) begin
            if (wr_rsp_i.err) begin
              fatal_q <= 1'b1;
              fatal_addr_q <= req_q.addr;
              state_q <= CPL_FATAL;
            end else begin
              if (!stale_q) begin
                tail_q <= (tail_q + 1'b1) & index_mask;
              end
              int_set_q[INT_NORMAL_DONE] <= class_q == CLASS_NORMAL;
              int_set_q[INT_URGENT_DONE] <= class_q == CLASS_URGENT;
              int_set_q[INT_JOB_ERROR] <= record.status != STATUS_OK;
              job_free_q <= 1'b1;
              job_free_num_q <= current.job.job;
              state_q <= CPL_IDLE;
            end
          end
        end

        // until reset, ended jobs leave without a summary or record so their clusters free
        CPL_FATAL: begin
          if (eligible != '0) begin
            job_free_q <= 1'b1;
            job_free_num_q <= eligible[CLASS_URGENT] ? head[CLASS_URGENT].job.job :
                head[CLASS_NORMAL].job.job;
          end
        end

        default: state_q <= CPL_IDLE;
      endcase

      // a clear wins over a publication, and the record in flight then belongs to the old ring
      if (cq_clear_i) begin
        tail_q  <= '0;
        stale_q <= 1'b1;
      end
    end
  end

  // the entry leaves its buffer in the cycle the tail moves
  always_comb begin
    pending_pop = '0;
    if (state_q == CPL_RECORD_WAIT && rsp_in && !wr_rsp_i.err) begin
      pending_pop[class_q] = 1'b1;
    end
    if (state_q == CPL_FATAL) begin
      pending_pop[CLASS_URGENT] = eligible[CLASS_URGENT];
      pending_pop[CLASS_NORMAL] = eligible[CLASS_NORMAL] && !eligible[CLASS_URGENT];
    end
  end

  assign cq_tail_o = tail_q;
  assign wr_req_o = req_q;
  assign job_free_o = job_free_q;
  assign job_free_num_o = job_free_num_q;
  assign int_set_o = int_set_q;
  assign fatal_o = fatal_q;
  assign fatal_addr_o = fatal_addr_q;

  `FB_ASSERT_STABLE(wr_req_stable, req_q.valid, wr_ready_i, req_q)
  `FB_ASSERT(pending_room_u, pending_push[CLASS_URGENT] |-> pending_in_ready[CLASS_URGENT])
  `FB_ASSERT(pending_room_n, pending_push[CLASS_NORMAL] |-> pending_in_ready[CLASS_NORMAL])
  `FB_ASSERT(rsp_expected, rsp_in |-> state_q == CPL_SUMMARY || state_q == CPL_RECORD_WAIT)
  `FB_ASSERT(rsp_class, rsp_in |-> wr_rsp_i.cls == class_q)
  `FB_ASSERT(record_not_full, req_q.valid && state_q == CPL_RECORD_WAIT && !stale_q |-> !cq_full)

endmodule

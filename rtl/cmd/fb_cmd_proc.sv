`include "fb_assert.svh"

module fb_cmd_proc
  import fb_pkg::*;
  import fb_cmd_pkg::*;
(
    input logic clk_i,
    // synchronized reset, which also clears the register slave's ready registers
    input logic rst_ni,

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

    // fiber DMA
    output fb_cmd_rd_req_t  [             1:0] cmd_entry_req_o,
    input  logic            [             1:0] cmd_entry_ready_i,
    output fb_cmd_rd_req_t  [             1:0] cmd_desc_req_o,
    input  logic            [             1:0] cmd_desc_ready_i,
    input  fb_cmd_rd_beat_t [             1:0] cmd_rd_beat_i,
    output fb_cmd_wr_req_t                     cmd_wr_req_o,
    input  logic                               cmd_wr_ready_i,
    input  fb_cmd_wr_rsp_t                     cmd_wr_rsp_i,
    output fb_job_start_t                      job_start_o,
    output logic                               job_discard_o,
    output logic            [       JOB_W-1:0] job_discard_job_o,
    input  logic            [    NUM_JOBS-1:0] job_idle_i,
    input  logic            [    NUM_JOBS-1:0] job_writes_done_i,
    input  logic            [    NUM_JOBS-1:0] job_active_i,
    input  fb_dma_err_t                        dma_err_i,
    output logic            [NUM_CLUSTERS-1:0] urgent_clusters_o,

    // clusters
    output fb_cfg_wr_t      [NUM_CLUSTERS-1:0]                       cfg_wr_o,
    output logic            [NUM_CLUSTERS-1:0]                       cfg_clear_o,
    output logic            [NUM_CLUSTERS-1:0]                       cfg_link_up_o,
    output logic            [NUM_CLUSTERS-1:0]                       cfg_start_o,
    output logic            [NUM_CLUSTERS-1:0]                       flush_o,
    output logic            [NUM_CLUSTERS-1:0][      JOB_W-1:0]      cluster_job_o,
    input  fb_cluster_err_t [NUM_CLUSTERS-1:0]                       shadow_err_i,
    input  logic            [NUM_CLUSTERS-1:0]                       sinks_done_i,
    input  fb_cluster_err_t [NUM_CLUSTERS-1:0]                       cluster_err_i,
    input  logic            [NUM_CLUSTERS-1:0]                       cluster_active_i,
    input  fb_array_count_t [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_i,

    output logic irq_o
);

  // settings
  logic enable;
  logic [NUM_CLUSTERS-1:0] urgent_clusters;
  logic [31:0] wdog_limit;
  fb_cmd_ring_cfg_t [1:0] ring_cfg;
  logic [1:0][RING_IDX_W-1:0] ring_tail;
  logic [1:0][RING_IDX_W-1:0] ring_head;
  logic [1:0] ring_clear;
  fb_cmd_ring_cfg_t cq_cfg;
  logic [RING_IDX_W-1:0] cq_head;
  logic [RING_IDX_W-1:0] cq_tail;
  logic cq_clear;

  // state
  logic fatal;
  logic [AXI_ADDR_W-1:0] fatal_addr;
  logic [INT_BITS-1:0] int_set;
  fb_cmd_cluster_status_t [NUM_CLUSTERS-1:0] cluster_status;
  logic [1:0] class_busy;
  logic [1:0] front_busy;
  logic [1:0] jobs_busy;
  logic [1:0] pending_busy;

  // job numbers
  logic [1:0] id_req;
  logic [1:0] id_gnt;
  logic [JOB_W-1:0] id_job;
  logic job_free;
  logic [JOB_W-1:0] job_free_num;

  // front ends
  logic [1:0][CLUSTER_COUNT_W-1:0] max_run;
  logic [1:0] alloc_req;
  logic [1:0][CLUSTER_COUNT_W-1:0] alloc_count;
  logic [1:0] alloc_gnt;
  logic [1:0][CLUSTER_W-1:0] alloc_base;
  logic [1:0][NUM_CLUSTERS-1:0] alloc_mask;
  logic [1:0][NUM_CLUSTERS-1:0] front_clear;
  fb_cfg_wr_t [1:0][NUM_CLUSTERS-1:0] front_wr;
  logic [1:0] load_valid;
  fb_cmd_job_t [1:0] load_job;
  logic [1:0][NUM_CLUSTERS-1:0] release_mask;
  logic [1:0] fail_valid;
  fb_cmd_job_t [1:0] fail_job;
  fb_cmd_err_t [1:0] fail_err;
  logic [1:0] fail_ready;

  // ended jobs
  logic end_valid;
  fb_cmd_end_t end_job;
  logic [1:0] end_ready;

  // status from the clusters and the DMA, registered at the boundary
  fb_cluster_err_t [NUM_CLUSTERS-1:0] shadow_err_q;
  logic [NUM_CLUSTERS-1:0] sinks_done_q;
  fb_cluster_err_t [NUM_CLUSTERS-1:0] cluster_err_q;
  logic [NUM_CLUSTERS-1:0] cluster_active_q;
  fb_array_count_t [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_q;
  logic [NUM_JOBS-1:0] job_idle_q;
  logic [NUM_JOBS-1:0] job_writes_done_q;
  logic [NUM_JOBS-1:0] job_active_q;
  fb_dma_err_t dma_err_q;
  fb_cmd_rd_beat_t [1:0] cmd_rd_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_err_q <= '0;
      sinks_done_q <= '1;
      cluster_err_q <= '0;
      cluster_active_q <= '0;
      array_count_q <= '0;
      job_idle_q <= '1;
      job_writes_done_q <= '1;
      job_active_q <= '0;
      dma_err_q <= '0;
      cmd_rd_beat_q <= '0;
    end else begin
      shadow_err_q <= shadow_err_i;
      sinks_done_q <= sinks_done_i;
      cluster_err_q <= cluster_err_i;
      cluster_active_q <= cluster_active_i;
      array_count_q <= array_count_i;
      job_idle_q <= job_idle_i;
      job_writes_done_q <= job_writes_done_i;
      job_active_q <= job_active_i;
      dma_err_q <= dma_err_i;
      // the front end checks a ring entry's length on arrival, so its beats are registered first
      cmd_rd_beat_q <= cmd_rd_beat_i;
    end
  end

  fb_cmd_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .enable_o         (enable),
      .urgent_clusters_o(urgent_clusters),
      .wdog_limit_o     (wdog_limit),
      /* verilator lint_off PINCONNECTEMPTY */  // read through REG_CYCLES only
      .cycles_o         (),
      /* verilator lint_on PINCONNECTEMPTY */
      .ring_cfg_o       (ring_cfg),
      .ring_tail_o      (ring_tail),
      .ring_clear_o     (ring_clear),
      .cq_cfg_o         (cq_cfg),
      .cq_head_o        (cq_head),
      .cq_clear_o       (cq_clear),
      .ring_head_i      (ring_head),
      .cq_tail_i        (cq_tail),
      .fatal_i          (fatal),
      .fatal_addr_i     (fatal_addr),
      .class_busy_i     (class_busy),
      .int_set_i        (int_set),
      .cluster_status_i (cluster_status),
      .irq_o            (irq_o)
  );

  fb_cmd_ids u_ids (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (id_req),
      .gnt_o     (id_gnt),
      .job_o     (id_job),
      .free_i    (job_free),
      .free_job_i(job_free_num)
  );

  // one front end per class, each with its own command read queue
  for (genvar k = 0; k < 2; k++) begin : g_front
    fb_cmd_front #(
        .CLASS(fb_class_e'(k))
    ) u_front (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .enable_i     (enable && !fatal),
        .ring_cfg_i   (ring_cfg[k]),
        .ring_tail_i  (ring_tail[k]),
        .ring_clear_i (ring_clear[k]),
        .ring_head_o  (ring_head[k]),
        .busy_o       (front_busy[k]),
        .job_req_o    (id_req[k]),
        .job_gnt_i    (id_gnt[k]),
        .job_i        (id_job),
        .entry_req_o  (cmd_entry_req_o[k]),
        .entry_ready_i(cmd_entry_ready_i[k]),
        .desc_req_o   (cmd_desc_req_o[k]),
        .desc_ready_i (cmd_desc_ready_i[k]),
        .rd_beat_i    (cmd_rd_beat_q[k]),
        .max_run_i    (max_run[k]),
        .alloc_req_o  (alloc_req[k]),
        .alloc_count_o(alloc_count[k]),
        .alloc_gnt_i  (alloc_gnt[k]),
        .alloc_base_i (alloc_base[k]),
        .alloc_mask_i (alloc_mask[k]),
        .cfg_clear_o  (front_clear[k]),
        .cfg_wr_o     (front_wr[k]),
        .shadow_err_i (shadow_err_q),
        .load_valid_o (load_valid[k]),
        .load_job_o   (load_job[k]),
        .release_o    (release_mask[k]),
        .fail_valid_o (fail_valid[k]),
        .fail_job_o   (fail_job[k]),
        .fail_err_o   (fail_err[k]),
        .fail_ready_i (fail_ready[k])
    );
  end

  // the two classes own disjoint clusters, so at most one front end drives a cluster
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cfg_clear_o[c]   = front_clear[CLASS_NORMAL][c] || front_clear[CLASS_URGENT][c];
      // the link from c to the next cluster up lies in the run that one front end clears
      cfg_link_up_o[c] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        cfg_link_up_o[c] |= front_clear[k][c] && front_clear[k][(c+1)%NUM_CLUSTERS];
      end
      cfg_wr_o[c] = front_wr[CLASS_URGENT][c].valid ? front_wr[CLASS_URGENT][c] :
          front_wr[CLASS_NORMAL][c];
    end
  end

  fb_cmd_jobs u_jobs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .urgent_clusters_i(urgent_clusters),
      .wdog_limit_i     (wdog_limit),
      .alloc_req_i      (alloc_req),
      .alloc_count_i    (alloc_count),
      .alloc_gnt_o      (alloc_gnt),
      .alloc_base_o     (alloc_base),
      .alloc_mask_o     (alloc_mask),
      .max_run_o        (max_run),
      .load_valid_i     (load_valid),
      .load_job_i       (load_job),
      .release_i        (release_mask),
      .fail_valid_i     (fail_valid),
      .fail_job_i       (fail_job),
      .fail_err_i       (fail_err),
      .fail_ready_o     (fail_ready),
      .sinks_done_i     (sinks_done_q),
      .cluster_err_i    (cluster_err_q),
      .cluster_active_i (cluster_active_q),
      .array_count_i    (array_count_q),
      .cfg_start_o      (cfg_start_o),
      .flush_o          (flush_o),
      .cluster_job_o    (cluster_job_o),
      .job_start_o      (job_start_o),
      .job_discard_o    (job_discard_o),
      .job_discard_job_o(job_discard_job_o),
      .job_writes_done_i(job_writes_done_q),
      .job_active_i     (job_active_q),
      .dma_err_i        (dma_err_q),
      .end_ready_i      (end_ready),
      .end_valid_o      (end_valid),
      .end_o            (end_job),
      .cluster_status_o (cluster_status),
      .class_busy_o     (jobs_busy)
  );

  fb_cmd_cpl u_cpl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .end_valid_i   (end_valid),
      .end_i         (end_job),
      .end_ready_o   (end_ready),
      .cq_cfg_i      (cq_cfg),
      .cq_head_i     (cq_head),
      .cq_clear_i    (cq_clear),
      .cq_tail_o     (cq_tail),
      .wr_req_o      (cmd_wr_req_o),
      .wr_ready_i    (cmd_wr_ready_i),
      .wr_rsp_i      (cmd_wr_rsp_i),
      .job_idle_i    (job_idle_q),
      .job_free_o    (job_free),
      .job_free_num_o(job_free_num),
      .int_set_o     (int_set),
      .fatal_o       (fatal),
      .fatal_addr_o  (fatal_addr),
      .class_busy_o  (pending_busy)
  );

  // the load and end registers hold a job for the cycle between two units
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      class_busy[k] = front_busy[k] || load_valid[k] || jobs_busy[k] ||
          (end_valid && end_job.job.cls == fb_class_e'(k)) || pending_busy[k] ||
          ring_head[k] != ring_tail[k];
    end
  end

  assign urgent_clusters_o = urgent_clusters;

  `FB_ASSERT(front_clusters_disjoint, (front_clear[0] & front_clear[1]) == '0)
  `FB_ASSERT_KNOWN(irq_known, irq_o)

endmodule

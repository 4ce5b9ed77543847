`include "fb_assert.svh"

module fb_cmd_jobs_props
  import fb_pkg::*;
  import fb_cmd_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic       [NUM_CLUSTERS-1:0]             urgent_clusters_i,
    // front ends, per class: take a job, give up while waiting for clusters,
    // and end a load either loaded or failed
    input logic       [             1:0]             take_i,
    input logic       [             1:0][JOB_W-1:0]  take_job_i,
    input logic       [             1:0][CLUSTER_COUNT_W-1:0] take_count_i,
    input logic       [             1:0]             give_up_i,
    input logic       [             1:0]             load_done_i,
    input logic       [             1:0]             load_fail_i,
    // clusters, the DMA and the completion engine
    input logic       [NUM_CLUSTERS-1:0]             sinks_done_i,
    input logic       [NUM_CLUSTERS-1:0]             cluster_err_i,
    input logic       [NUM_CLUSTERS-1:0]             cluster_active_i,
    input logic       [    NUM_JOBS-1:0]             job_writes_done_i,
    input logic       [    NUM_JOBS-1:0]             job_active_i,
    input logic                                      dma_err_i,
    input logic       [       JOB_W-1:0]             dma_err_job_i,
    input logic       [             1:0]             end_ready_i,
    input logic       [            31:0]             wdog_limit_i
);

  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_ALLOC,
    FRONT_LOAD,
    FRONT_REPORT
  } front_e;

  // front ends, reduced to their allocation, load and release
  front_e                                       front_q          [2];
  logic        [1:0][          JOB_W-1:0]       front_job_q;
  logic        [1:0][CLUSTER_COUNT_W-1:0]       front_count_q;
  logic        [1:0][      CLUSTER_W-1:0]       front_base_q;
  logic        [1:0][   NUM_CLUSTERS-1:0]       front_mask_q;
  logic        [1:0]                            load_valid_q;
  logic        [1:0][   NUM_CLUSTERS-1:0]       release_q;
  logic        [1:0]                            front_live;
  logic        [1:0]                            alloc_req;
  logic        [1:0]                            alloc_gnt;
  logic        [1:0][      CLUSTER_W-1:0]       alloc_base;
  logic        [1:0][   NUM_CLUSTERS-1:0]       alloc_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [1:0][CLUSTER_COUNT_W-1:0]       max_run;
  /* verilator lint_on UNUSEDSIGNAL */
  fb_cmd_job_t [1:0]                            load_job;
  logic        [1:0]                            fail_valid;
  fb_cmd_job_t [1:0]                            fail_job;
  logic        [1:0]                            fail_ready;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      front_live[k]        = front_q[k] != FRONT_IDLE;
      alloc_req[k]         = front_q[k] == FRONT_ALLOC;
      load_job[k]          = '0;
      load_job[k].cls      = fb_class_e'(k);
      load_job[k].job      = front_job_q[k];
      load_job[k].base     = front_base_q[k];
      load_job[k].count    = front_count_q[k];
      load_job[k].mask     = front_mask_q[k];
      fail_valid[k]        = front_q[k] == FRONT_REPORT;
      fail_job[k]          = load_job[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < 2; k++) begin
        front_q[k] <= FRONT_IDLE;
      end
      front_job_q   <= '0;
      front_count_q <= '0;
      front_base_q  <= '0;
      front_mask_q  <= '0;
      load_valid_q  <= '0;
      release_q     <= '0;
    end else begin
      load_valid_q <= '0;
      release_q    <= '0;
      for (int k = 0; k < 2; k++) begin
        unique case (front_q[k])
          FRONT_IDLE: begin
            if (take_i[k]) begin
              front_q[k]       <= FRONT_ALLOC;
              front_job_q[k]   <= take_job_i[k];
              front_count_q[k] <= take_count_i[k];
              front_mask_q[k]  <= '0;
            end
          end
          // a grant is taken even when the load gives up in the same cycle
          FRONT_ALLOC: begin
            if (alloc_gnt[k]) begin
              front_q[k]      <= FRONT_LOAD;
              front_base_q[k] <= alloc_base[k];
              front_mask_q[k] <= alloc_mask[k];
            end else if (give_up_i[k]) begin
              front_q[k] <= FRONT_REPORT;
            end
          end
          FRONT_LOAD: begin
            if (load_done_i[k]) begin
              front_q[k]      <= FRONT_IDLE;
              load_valid_q[k] <= 1'b1;
            end else if (load_fail_i[k]) begin
              front_q[k]      <= FRONT_REPORT;
              release_q[k]    <= front_mask_q[k];
              front_mask_q[k] <= '0;
            end
          end
          default: begin
            if (fail_ready[k]) begin
              front_q[k] <= FRONT_IDLE;
            end
          end
        endcase
      end
    end
  end

  // cluster status, narrowed to a valid bit
  fb_cluster_err_t [NUM_CLUSTERS-1:0] cluster_err;
  fb_dma_err_t                        dma_err;
  fb_job_start_t                      job_start;
  logic                               job_discard;
  logic            [       JOB_W-1:0] job_discard_job;
  logic            [NUM_CLUSTERS-1:0] flush;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cluster_err[c]        = '0;
      cluster_err[c].valid  = cluster_err_i[c];
      cluster_err[c].status = cluster_err_i[c] ? STATUS_STREAM : STATUS_OK;
    end
    dma_err       = '0;
    dma_err.valid = dma_err_i;
    dma_err.job   = dma_err_job_i;
  end

  fb_cmd_jobs u_jobs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .urgent_clusters_i(urgent_clusters_i),
      .wdog_limit_i     (wdog_limit_i),
      .alloc_req_i      (alloc_req),
      .alloc_count_i    (front_count_q),
      .alloc_gnt_o      (alloc_gnt),
      .alloc_base_o     (alloc_base),
      .alloc_mask_o     (alloc_mask),
      .max_run_o        (max_run),
      .load_valid_i     (load_valid_q),
      .load_job_i       (load_job),
      .release_i        (release_q),
      .fail_valid_i     (fail_valid),
      .fail_job_i       (fail_job),
      .fail_err_i       ('0),
      .fail_ready_o     (fail_ready),
      .sinks_done_i     (sinks_done_i),
      .cluster_err_i    (cluster_err),
      .cluster_active_i (cluster_active_i),
      .array_count_i    ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .cfg_start_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .flush_o          (flush),
      /* verilator lint_off PINCONNECTEMPTY */
      .cluster_job_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .job_start_o      (job_start),
      .job_discard_o    (job_discard),
      .job_discard_job_o(job_discard_job),
      .job_writes_done_i(job_writes_done_i),
      .job_active_i     (job_active_i),
      .dma_err_i        (dma_err),
      .end_ready_i      (end_ready_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .end_valid_o      (),
      .end_o            (),
      .cluster_status_o (),
      .class_busy_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ownership model
  // each cluster's shadow copy is free, taken by a front end, or loaded with a
  // job, and each cluster runs at most one job. Starts and ends are read at
  // the controller's outputs, one cycle after its decision.
  typedef enum logic [1:0] {
    SHADOW_FREE,
    SHADOW_TAKEN,
    SHADOW_LOADED
  } shadow_e;

  shadow_e                              shadow_q     [NUM_CLUSTERS];
  fb_class_e [NUM_CLUSTERS-1:0]              shadow_cls_q;
  logic      [NUM_CLUSTERS-1:0][JOB_W-1:0]   shadow_job_q;
  logic      [NUM_CLUSTERS-1:0]              running_q;
  fb_class_e [NUM_CLUSTERS-1:0]              running_cls_q;
  logic      [NUM_CLUSTERS-1:0][JOB_W-1:0]   running_job_q;
  logic      [NUM_CLUSTERS-1:0]              shadow_free;
  logic      [NUM_CLUSTERS-1:0]              shadow_loaded;
  logic      [NUM_CLUSTERS-1:0]              started;

  always_comb begin
    started = job_start.valid ? job_start.clusters : '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      shadow_free[c]   = shadow_q[c] == SHADOW_FREE;
      shadow_loaded[c] = shadow_q[c] == SHADOW_LOADED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        shadow_q[c] <= SHADOW_FREE;
      end
      shadow_cls_q  <= '0;
      shadow_job_q  <= '0;
      running_q     <= '0;
      running_cls_q <= '0;
      running_job_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        // a start frees the shadow copy in the cycle it is seen
        if (started[c]) begin
          shadow_q[c]      <= SHADOW_FREE;
          running_q[c]     <= 1'b1;
          running_cls_q[c] <= job_start.cls;
          running_job_q[c] <= job_start.job;
        end
        if (flush[c]) begin
          running_q[c] <= 1'b0;
        end
        for (int k = 0; k < 2; k++) begin
          if (alloc_gnt[k] && alloc_mask[k][c]) begin
            shadow_q[c]     <= SHADOW_TAKEN;
            shadow_cls_q[c] <= fb_class_e'(k);
            shadow_job_q[c] <= front_job_q[k];
          end
          if (release_q[k][c]) begin
            shadow_q[c] <= SHADOW_FREE;
          end
          if (load_valid_q[k] && load_job[k].mask[c]) begin
            shadow_q[c] <= SHADOW_LOADED;
          end
        end
      end
    end
  end

  // environment rules
  // a front end takes a job number that no live job holds, asks for one to
  // four clusters, and releases or loads exactly the clusters it was granted
  logic take_legal;

  always_comb begin
    take_legal = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (front_q[k] == FRONT_IDLE && take_i[k]) begin
        if (take_count_i[k] == '0 || 32'(take_count_i[k]) > NUM_CLUSTERS ||
            (front_q[1-k] != FRONT_IDLE && front_job_q[1-k] == take_job_i[k]) ||
            (k == 1 && front_q[0] == FRONT_IDLE && take_i[0] && take_job_i[0] == take_job_i[1])) begin
          take_legal = 1'b0;
        end
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if ((!shadow_free[c] && shadow_job_q[c] == take_job_i[k]) ||
              (running_q[c] && running_job_q[c] == take_job_i[k])) begin
            take_legal = 1'b0;
          end
        end
      end
    end
  end

  // proof obligations
  logic [1:0] alloc_free;
  logic [1:0] alloc_class;
  logic [1:0] alloc_run;
  logic       start_whole;
  logic       end_whole;
  logic       release_taken;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      // only free shadow copies of the class, as one run of the job's count
      alloc_free[k] = !alloc_gnt[k] || (alloc_mask[k] & ~shadow_free & ~started) == '0;
      alloc_class[k] = !alloc_gnt[k] ||
          (alloc_mask[k] & (k == CLASS_URGENT ? ~urgent_clusters_i : urgent_clusters_i)) == '0;
      alloc_run[k] = !alloc_gnt[k] ||
          (32'(alloc_base[k]) + 32'(front_count_q[k]) <= NUM_CLUSTERS &&
           alloc_mask[k] == NUM_CLUSTERS'(((1 << front_count_q[k]) - 1) << alloc_base[k]));
    end

    // a start takes exactly the loaded clusters of one job, none of them running
    start_whole = !job_start.valid ||
        (job_start.clusters != '0 && (job_start.clusters & running_q) == '0);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (job_start.valid &&
          (job_start.clusters[c] != (shadow_loaded[c] && shadow_job_q[c] == job_start.job)) ||
          (job_start.clusters[c] && shadow_cls_q[c] != job_start.cls)) begin
        start_whole = 1'b0;
      end
    end

    // an end flushes exactly the running clusters of the ended job, once
    end_whole = job_discard == (flush != '0);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (job_discard && flush[c] != (running_q[c] && running_job_q[c] == job_discard_job)) begin
        end_whole = 1'b0;
      end
    end

    release_taken = 1'b1;
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (release_q[k][c] && !(shadow_q[c] == SHADOW_TAKEN && shadow_cls_q[c] == fb_class_e'(k))) begin
          release_taken = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  take_rules :
  assume property (@(posedge clk_i) !rst_ni || take_legal);

  // proof obligations
  alloc_free_shadow :
  assert property (@(posedge clk_i) !rst_ni || alloc_free == 2'b11);
  alloc_own_class :
  assert property (@(posedge clk_i) !rst_ni || alloc_class == 2'b11);
  alloc_one_run :
  assert property (@(posedge clk_i) !rst_ni || alloc_run == 2'b11);
  start_loaded_idle :
  assert property (@(posedge clk_i) !rst_ni || start_whole);
  end_running_once :
  assert property (@(posedge clk_i) !rst_ni || end_whole);
  release_own :
  assert property (@(posedge clk_i) !rst_ni || release_taken);

  // reachability
  two_cluster_start :
  cover property (@(posedge clk_i) rst_ni && job_start.valid && job_start.clusters == 4'b0110);
  both_classes_granted :
  cover property (@(posedge clk_i) rst_ni && alloc_gnt == 2'b11);
`endif

  // the same obligations in simulation
  `FB_ASSERT(take_rules_sva, take_legal)
  `FB_ASSERT(alloc_free_shadow_sva, alloc_free == 2'b11)
  `FB_ASSERT(alloc_own_class_sva, alloc_class == 2'b11)
  `FB_ASSERT(alloc_one_run_sva, alloc_run == 2'b11)
  `FB_ASSERT(start_loaded_idle_sva, start_whole)
  `FB_ASSERT(end_running_once_sva, end_whole)
  `FB_ASSERT(release_own_sva, release_taken)

endmodule

`include "fb_assert.svh"

module fb_cmd_jobs
  import fb_pkg::*;
  import fb_cmd_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NUM_CLUSTERS-1:0] urgent_clusters_i,
    input logic [            31:0] wdog_limit_i,

    // allocation, per class
    input  logic [1:0]                      alloc_req_i,
    input  logic [1:0][CLUSTER_COUNT_W-1:0] alloc_count_i,
    output logic [1:0]                      alloc_gnt_o,
    output logic [1:0][      CLUSTER_W-1:0] alloc_base_o,
    output logic [1:0][   NUM_CLUSTERS-1:0] alloc_mask_o,
    output logic [1:0][CLUSTER_COUNT_W-1:0] max_run_o,

    // front-end outcomes, per class
    input  logic        [1:0]                   load_valid_i,
    input  fb_cmd_job_t [1:0]                   load_job_i,
    input  logic        [1:0][NUM_CLUSTERS-1:0] release_i,
    input  logic        [1:0]                   fail_valid_i,
    input  fb_cmd_job_t [1:0]                   fail_job_i,
    input  fb_cmd_err_t [1:0]                   fail_err_i,
    output logic        [1:0]                   fail_ready_o,

    // clusters
    input  logic            [NUM_CLUSTERS-1:0]                       sinks_done_i,
    input  fb_cluster_err_t [NUM_CLUSTERS-1:0]                       cluster_err_i,
    input  logic            [NUM_CLUSTERS-1:0]                       cluster_active_i,
    input  fb_array_count_t [NUM_CLUSTERS-1:0][NUM_WRITERS-1:0][2:0] array_count_i,
    output logic            [NUM_CLUSTERS-1:0]                       cfg_start_o,
    output logic            [NUM_CLUSTERS-1:0]                       flush_o,
    output logic            [NUM_CLUSTERS-1:0][      JOB_W-1:0]      cluster_job_o,

    // fiber DMA
    output fb_job_start_t                job_start_o,
    output logic                         job_discard_o,
    output logic          [   JOB_W-1:0] job_discard_job_o,
    input  logic          [NUM_JOBS-1:0] job_writes_done_i,
    input  logic          [NUM_JOBS-1:0] job_active_i,
    input  fb_dma_err_t                  dma_err_i,

    // ended jobs toward the completion engine
    input  logic        [1:0] end_ready_i,
    output logic              end_valid_o,
    output fb_cmd_end_t       end_o,

    output fb_cmd_cluster_status_t [NUM_CLUSTERS-1:0] cluster_status_o,
    output logic                   [             1:0] class_busy_o
);

  // Ends and stream errors are not looked at until the start has reached the
  // clusters and the DMA and their status has come back, since until then the
  // inputs can still show the flushed job or the idle configuration.
  localparam int unsigned GUARD_CYCLES = CTL_LATENCY + 1 + STATUS_LATENCY;
  localparam int unsigned GUARD_W = 3;

  logic [NUM_CLUSTERS-1:0] owned_q;
  logic [NUM_CLUSTERS-1:0] active_q;
  logic [NUM_CLUSTERS-1:0] loaded_q;
  fb_cmd_job_t [NUM_CLUSTERS-1:0] load_job_q;
  logic [NUM_CLUSTERS-1:0] run_q;
  fb_cmd_job_t [NUM_CLUSTERS-1:0] run_job_q;
  fb_cmd_err_t [NUM_CLUSTERS-1:0] run_err_q;
  logic [NUM_CLUSTERS-1:0][31:0] run_cycles_q;
  logic [NUM_CLUSTERS-1:0][GUARD_W-1:0] guard_q;
  logic [NUM_CLUSTERS-1:0] start_q;
  logic [NUM_CLUSTERS-1:0] flush_q;
  logic [NUM_CLUSTERS-1:0][JOB_W-1:0] cluster_job_q;
  fb_job_start_t job_start_q;
  logic discard_q;
  logic [JOB_W-1:0] discard_job_q;
  logic end_valid_q;
  fb_cmd_end_t end_q;

  logic [1:0][NUM_CLUSTERS-1:0] class_mask;
  logic [NUM_CLUSTERS-1:0] start_pick;
  logic [NUM_CLUSTERS-1:0] end_pick;
  logic [NUM_CLUSTERS-1:0] start_mask;
  logic [NUM_CLUSTERS-1:0] end_mask;
  logic [1:0] fail_pick;
  logic [NUM_CLUSTERS-1:0] finished;
  logic [NUM_CLUSTERS-1:0] may_end;
  logic [NUM_CLUSTERS-1:0] timeout;
  fb_cmd_err_t [NUM_CLUSTERS-1:0] new_err;

  function automatic logic [CLUSTER_COUNT_W-1:0] longest_run(logic [NUM_CLUSTERS-1:0] mask);
    logic [CLUSTER_COUNT_W-1:0] best;
    logic [CLUSTER_COUNT_W-1:0] run;
    best = '0;
    run  = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      run  = mask[c] ? run + 1'b1 : '0;
      best = (run > best) ? run : best;
    end
    return best;
  endfunction

  function automatic logic [NUM_CLUSTERS-1:0] run_mask(logic [CLUSTER_W-1:0] base,
                                                       logic [CLUSTER_COUNT_W-1:0] count);
    logic [NUM_CLUSTERS-1:0] mask;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      mask[c] = c >= int'(base) && c < int'(base) + int'(count);
    end
    return mask;
  endfunction

  // lowest base whose clusters all lie in the mask, and the job ends inside the block
  function automatic logic [CLUSTER_W:0] first_fit(logic [NUM_CLUSTERS-1:0] mask,
                                                   logic [CLUSTER_COUNT_W-1:0] count);
    logic [CLUSTER_W:0] fit;
    fit = '0;
    for (int b = NUM_CLUSTERS - 1; b >= 0; b--) begin
      if (b + int'(count) <= NUM_CLUSTERS && count != '0 && (run_mask(
              CLUSTER_W'(b), count
          ) & ~mask) == '0) begin
        fit = {1'b1, CLUSTER_W'(b)};
      end
    end
    return fit;
  endfunction

  // allocation: lowest run of free shadows owned by the class
  always_comb begin
    logic [CLUSTER_W:0] fit;
    class_mask[CLASS_NORMAL] = ~urgent_clusters_i;
    class_mask[CLASS_URGENT] = urgent_clusters_i;
    for (int k = 0; k < 2; k++) begin
      fit = first_fit(class_mask[k] & ~owned_q, alloc_count_i[k]);
      max_run_o[k] = longest_run(class_mask[k]);
      alloc_gnt_o[k] = alloc_req_i[k] && fit[CLUSTER_W];
      alloc_base_o[k] = fit[CLUSTER_W-1:0];
      alloc_mask_o[k] = run_mask(alloc_base_o[k], alloc_count_i[k]);
    end
  end

  // start: one a cycle (single start port of the DMA), urgent first
  always_comb begin
    logic ready;
    start_pick = '0;
    for (int k = 1; k >= 0; k--) begin
      for (int b = 0; b < NUM_CLUSTERS; b++) begin
        ready = loaded_q[b] && load_job_q[b].cls == fb_class_e'(k) &&
            (load_job_q[b].mask & active_q) == '0;
        if (ready && start_pick == '0) begin
          start_pick[b] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    start_mask = '0;
    end_mask   = '0;
    for (int b = 0; b < NUM_CLUSTERS; b++) begin
      start_mask |= start_pick[b] ? load_job_q[b].mask : '0;
      end_mask |= end_pick[b] ? run_job_q[b].mask : '0;
    end
  end

  // end conditions and first error of every running job
  always_comb begin
    logic found;
    for (int b = 0; b < NUM_CLUSTERS; b++) begin
      finished[b] = &(sinks_done_i | ~run_job_q[b].mask) && job_writes_done_i[run_job_q[b].job];
      may_end[b] = run_q[b] && guard_q[b] == '0 &&
          (finished[b] || run_err_q[b].status != STATUS_OK) && end_ready_i[run_job_q[b].cls];
      new_err[b] = '0;
      new_err[b].status = STATUS_OK;
      found = 1'b0;
      for (int l = 0; l < NUM_CLUSTERS; l++) begin
        if (!found && guard_q[b] == '0 && CLUSTER_COUNT_W'(l) < run_job_q[b].count &&
            cluster_err_i[run_job_q[b].base + CLUSTER_W'(l)].valid) begin
          found = 1'b1;
          new_err[b].status = cluster_err_i[run_job_q[b].base+CLUSTER_W'(l)].status;
          new_err[b].unit =
              unit_id(CLUSTER_W'(l), cluster_err_i[run_job_q[b].base+CLUSTER_W'(l)].unit);
          new_err[b].info = cluster_err_i[run_job_q[b].base+CLUSTER_W'(l)].info;
        end
      end
      if (!found && dma_err_i.valid && dma_err_i.job == run_job_q[b].job) begin
        found = 1'b1;
        unique case (dma_err_i.kind)
          DMA_ERR_READ: new_err[b].status = STATUS_READ;
          DMA_ERR_WRITE: new_err[b].status = STATUS_WRITE;
          default: new_err[b].status = STATUS_OVERFLOW;
        endcase
        new_err[b].addr = dma_err_i.addr;
      end
      if (!found && timeout[b]) begin
        new_err[b].status = STATUS_TIMEOUT;
      end
    end
  end

  // end: one a cycle (single discard port), urgent first
  always_comb begin
    logic taken;
    end_pick = '0;
    fail_pick = '0;
    taken = 1'b0;
    for (int k = 1; k >= 0; k--) begin
      for (int b = 0; b < NUM_CLUSTERS; b++) begin
        if (!taken && may_end[b] && run_job_q[b].cls == fb_class_e'(k)) begin
          end_pick[b] = 1'b1;
          taken = 1'b1;
        end
      end
      if (!taken && fail_valid_i[k] && end_ready_i[k]) begin
        fail_pick[k] = 1'b1;
        taken = 1'b1;
      end
    end
  end

  assign fail_ready_o = fail_pick;

  for (genvar b = 0; b < NUM_CLUSTERS; b++) begin : g_wdog
    fb_cmd_wdog u_wdog (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .run_i     (run_q[b] && !finished[b]),
        .progress_i(|(cluster_active_i & run_job_q[b].mask) || job_active_i[run_job_q[b].job]),
        .limit_i   (wdog_limit_i),
        .timeout_o (timeout[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      active_q <= '0;
      loaded_q <= '0;
      load_job_q <= '0;
      run_q <= '0;
      run_job_q <= '0;
      run_err_q <= '0;
      run_cycles_q <= '0;
      guard_q <= '0;
      start_q <= '0;
      flush_q <= '0;
      cluster_job_q <= '0;
      job_start_q <= '0;
      discard_q <= 1'b0;
      discard_job_q <= '0;
      end_valid_q <= 1'b0;
      end_q <= '0;
    end else begin
      start_q <= '0;
      flush_q <= '0;
      job_start_q <= '0;
      discard_q <= 1'b0;
      end_valid_q <= 1'b0;

      // shadow ownership
      owned_q <= (owned_q | (alloc_gnt_o[CLASS_NORMAL] ? alloc_mask_o[CLASS_NORMAL] : '0) |
                  (alloc_gnt_o[CLASS_URGENT] ? alloc_mask_o[CLASS_URGENT] : '0)) &
          ~release_i[CLASS_NORMAL] & ~release_i[CLASS_URGENT] & ~start_mask;
      active_q <= (active_q & ~end_mask) | start_mask;

      for (int k = 0; k < 2; k++) begin
        if (load_valid_i[k]) begin
          loaded_q[load_job_i[k].base]   <= 1'b1;
          load_job_q[load_job_i[k].base] <= load_job_i[k];
        end
      end

      for (int b = 0; b < NUM_CLUSTERS; b++) begin
        if (guard_q[b] != '0) begin
          guard_q[b] <= guard_q[b] - 1'b1;
        end
        if (run_q[b]) begin
          run_cycles_q[b] <= run_cycles_q[b] + 1'b1;
        end
        if (run_q[b] && run_err_q[b].status == STATUS_OK) begin
          run_err_q[b] <= new_err[b];
        end

        // start (swap)
        if (start_pick[b]) begin
          loaded_q[b] <= 1'b0;
          run_q[b] <= 1'b1;
          run_job_q[b] <= load_job_q[b];
          run_err_q[b] <= '0;
          run_cycles_q[b] <= 32'd1;
          guard_q[b] <= GUARD_W'(GUARD_CYCLES);
          start_q <= load_job_q[b].mask;
          job_start_q.valid <= 1'b1;
          job_start_q.job <= load_job_q[b].job;
          job_start_q.cls <= load_job_q[b].cls;
          job_start_q.clusters <= load_job_q[b].mask;
          for (int c = 0; c < NUM_CLUSTERS; c++) begin
            if (load_job_q[b].mask[c]) begin
              cluster_job_q[c] <= load_job_q[b].job;
            end
          end
        end

        // end: flush and discard in the same cycle, clusters free from the next
        if (end_pick[b]) begin
          run_q[b] <= 1'b0;
          flush_q <= run_job_q[b].mask;
          discard_q <= 1'b1;
          discard_job_q <= run_job_q[b].job;
          end_valid_q <= 1'b1;
          end_q.job <= run_job_q[b];
          end_q.err <= run_err_q[b];
          end_q.started <= 1'b1;
          end_q.cycles <= run_cycles_q[b];
          for (int l = 0; l < NUM_CLUSTERS; l++) begin
            for (int w = 0; w < NUM_WRITERS; w++) begin
              for (int a = 0; a < 3; a++) begin
                end_q.counts[l][3*w+a] <= (CLUSTER_COUNT_W'(l) < run_job_q[b].count) ?
                    array_count_i[run_job_q[b].base + CLUSTER_W'(l)][w][a].elements : '0;
              end
            end
          end
        end
      end

      for (int k = 0; k < 2; k++) begin
        if (fail_pick[k]) begin
          end_valid_q <= 1'b1;
          end_q.job <= fail_job_i[k];
          end_q.err <= fail_err_i[k];
          end_q.started <= 1'b0;
          end_q.cycles <= '0;
          end_q.counts <= '0;
        end
      end
    end
  end

  assign cfg_start_o = start_q;
  assign flush_o = flush_q;
  assign cluster_job_o = cluster_job_q;
  assign job_start_o = job_start_q;
  assign job_discard_o = discard_q;
  assign job_discard_job_o = discard_job_q;
  assign end_valid_o = end_valid_q;
  assign end_o = end_q;

  always_comb begin
    class_busy_o = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cluster_status_o[c] = '0;
      for (int b = 0; b < NUM_CLUSTERS; b++) begin
        if (run_q[b] && run_job_q[b].mask[c]) begin
          cluster_status_o[c].busy = 1'b1;
          cluster_status_o[c].urgent = run_job_q[b].cls == CLASS_URGENT;
          cluster_status_o[c].job = run_job_q[b].job;
        end
      end
      if (loaded_q[c]) begin
        class_busy_o[load_job_q[c].cls] = 1'b1;
      end
      if (run_q[c]) begin
        class_busy_o[run_job_q[c].cls] = 1'b1;
      end
    end
  end

  `FB_ASSERT_ONEHOT0(one_start, start_pick)
  `FB_ASSERT_ONEHOT0(one_end, {end_pick, fail_pick})
  `FB_ASSERT(alloc_disjoint,
             (alloc_gnt_o[0] && alloc_gnt_o[1]) |-> (alloc_mask_o[0] & alloc_mask_o[1]) == '0)
  `FB_ASSERT(alloc_free, alloc_gnt_o[0] |-> (alloc_mask_o[0] & owned_q) == '0)
  `FB_ASSERT(alloc_free_urgent, alloc_gnt_o[1] |-> (alloc_mask_o[1] & owned_q) == '0)
  `FB_ASSERT(start_on_idle, |start_q |-> (start_q & flush_q) == '0)
  `FB_ASSERT_INIT(guard_fits, GUARD_CYCLES < (1 << GUARD_W))
  for (genvar b = 0; b < NUM_CLUSTERS; b++) begin : g_guard_assert
    `FB_ASSERT(no_end_in_guard, end_pick[b] |-> guard_q[b] == '0)
    `FB_ASSERT(no_cluster_err_in_guard,
               run_q[b] && guard_q[b] != '0 && run_err_q[b].status == STATUS_OK |=>
               run_err_q[b].status == STATUS_OK || $past(dma_err_i.valid) || $past(timeout[b]))
  end
  `FB_ASSERT(release_owned, ((release_i[0] | release_i[1]) & ~owned_q) == '0)

endmodule

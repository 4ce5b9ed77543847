// constrained-random regression, included in tb_top so that it shares the environment's tasks

import fb_rand_pkg::*;

int unsigned rand_jobs_run;
int unsigned rand_resets;

// coordinates out of order in memory are drawn only in their own test, kept apart from the regression
bit rand_order_only = $test$plusargs("rand_order");

function automatic logic [1:0] rand_resp(fb_rand_inject inject);
  return inject.decerr ? AXI_DECERR : AXI_SLVERR;
endfunction

// a fiber of two or more coordinates in B's inner level gets its first two swapped
function automatic bit rand_break_order(fb_job_data d);
  for (int f = 0; f + 1 < d.arr[A_B_K_SEG].size(); f++) begin
    int unsigned lo = d.arr[A_B_K_SEG][f];
    if (d.arr[A_B_K_SEG][f+1] >= lo + 2) begin
      logic [31:0] tmp = d.arr[A_B_K_CRD][lo];
      d.arr[A_B_K_CRD][lo]   = d.arr[A_B_K_CRD][lo+1];
      d.arr[A_B_K_CRD][lo+1] = tmp;
      return 1;
    end
  end
  return 0;
endfunction

function automatic fb_rand_entry rand_make_job(int unsigned slot, fb_rand_epoch epoch, int index);
  fb_rand_entry  e = new();
  fb_rand_tensor tensor = new();
  fb_rand_inject inject = new();
  fb_rand_job    rj = new();
  fb_job         j;
  bit            chain = epoch.abort_chain && index < 2;

  e.tensor = tensor;
  e.inject = inject;
  if (!tensor.randomize()) $fatal(1, "tb_top: tensor randomize failed");
  rj.urgent_percent = chain ? 0 : epoch.urgent_percent;
  rj.normal_run = class_run(epoch.urgent_clusters, 0);
  rj.urgent_run = class_run(epoch.urgent_clusters, 1);
  if (!rj.randomize()) $fatal(1, "tb_top: job randomize failed");
  // the inline draws below replace the weighted kind
  if (chain || rand_order_only) inject.c_kind.constraint_mode(0);
  if (chain && index == 0) begin
    if (!inject.randomize() with {kind inside {INJECT_HANG, INJECT_FILL, INJECT_WRITEBACK};}) begin
      $fatal(1, "tb_top: inject randomize failed");
    end
  end else if (chain) begin
    if (!inject.randomize() with {kind == INJECT_NONE;}) $fatal(1, "tb_top: inject randomize failed");
  end else if (rand_order_only) begin
    if (!inject.randomize() with {kind == INJECT_ORDER;}) $fatal(1, "tb_top: inject randomize failed");
  end else begin
    if (!inject.randomize()) $fatal(1, "tb_top: inject randomize failed");
  end
  if (e.inject.kind == INJECT_ORDER && !rand_break_order(e.tensor.data)) e.inject.kind = INJECT_NONE;

  if (e.inject.kind == INJECT_HANG) begin
    j = hang_job($sformatf("rand%0d", slot), slot, e.tensor.data);
  end else begin
    j = new_job($sformatf("rand%0d", slot), slot, e.tensor.data);
    j.place.exact = rj.exact || e.tensor.edge_fit;
    j.place.shuffle = rj.shuffle;
    j.place.out_lines = rj.out_lines;
    foreach (j.place.region_start[t]) j.place.region_start[t] = rj.region_start[t];
    j.build();
  end
  j.cls = rj.urgent ? CLASS_URGENT : CLASS_NORMAL;
  j.desc.clusters = rj.clusters;
  e.clusters = rj.clusters;

  // a writer capacity one element short of the model's count
  if (e.inject.kind == INJECT_OVERFLOW) begin
    fb_sparse_mem scratch = new();
    int unsigned  n;
    j.store(scratch);
    j.predict(scratch);
    n = (j.model != null) ? j.model.count(1, ARRAY_CRD) : 0;
    if (n > 0) j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CRD_CAP, n - 1);
    else e.inject.kind = INJECT_NONE;
  end

  if (e.inject.kind == INJECT_DESC_CHECK) begin
    case (e.inject.check)
      CHECK_MAGIC: j.desc.magic = 16'hFB5B;
      CHECK_LENGTH: j.desc.len_override = j.desc.bytes() + 8;
      CHECK_ENTRIES: j.desc.entries_override = j.desc.entries() + 1;
      CHECK_CLUSTERS_ZERO: j.desc.clusters = 0;
      CHECK_CLUSTERS_LONG: j.desc.clusters = rj.urgent ? rj.urgent_run + 1 : rj.normal_run + 1;
      CHECK_LOGICAL: j.desc.add(j.desc.clusters, UNIT_REPEAT, 0, 1);
      CHECK_UNROUTED: j.desc.add(0, UNIT_REDUCER + 1, 0, 32'h1 | (32'(OP_ADD) << 1));
      // lane 0 passing through logical cluster 0, which has no stop below it in the run
      default: j.desc.add(0, UNIT_RING, 0, 32'(LANE_PASS));
    endcase
  end
  e.job = j;
  return e;
endfunction

// ring entry of one job, with the faults that belong to its fetch, and no doorbell
task automatic rand_post(fb_rand_entry e);
  fb_job        j = e.job;
  logic  [47:0] at = next_entry_addr(j.cls);
  logic  [ 1:0] resp = rand_resp(e.inject);

  j.store(store);
  j.predict(store);
  case (e.inject.kind)
    INJECT_ENTRY: u_mem.add_err_range(at, at + 31, resp, 1, 0);
    INJECT_DESC_READ: u_mem.add_err_range(j.desc_addr + 32, j.desc_addr + 63, resp, 1, 0);
    INJECT_FILL: u_mem.add_err_range(j.addr[A_B_I_SEG], j.addr[A_B_I_SEG] + 31, resp, 1, 0);
    INJECT_WRITEBACK: u_mem.add_err_range(j.addr[A_X_I_SEG], j.addr[A_X_I_SEG] + 31, resp, 0, 1);
    INJECT_SUMMARY: u_mem.add_err_range(j.summary_addr, j.summary_addr + 31, resp, 0, 1);
    default: ;
  endcase
  case (e.inject.kind)
    INJECT_ENTRY: begin
      j.exp_status = STATUS_FETCH;
      j.exp_any_error = 1;
    end
    INJECT_DESC_READ: j.exp_status = STATUS_FETCH;
    INJECT_FILL: j.exp_status = STATUS_READ;
    INJECT_WRITEBACK, INJECT_SUMMARY: j.exp_status = STATUS_WRITE;
    INJECT_DESC_CHECK: j.exp_status = STATUS_DESCRIPTOR;
    default: ;
  endcase
  if (e.inject.kind inside {INJECT_ENTRY, INJECT_DESC_READ, INJECT_FILL, INJECT_WRITEBACK, INJECT_SUMMARY,
                            INJECT_DESC_CHECK}) begin
    j.check_outputs = 0;
  end

  store.wr32(at + 0, j.desc_addr[31:0]);
  store.wr32(at + 4, 32'(j.desc_addr[47:32]));
  store.wr32(at + 8, j.desc.ring_len());
  store.wr32(at + 12, j.tag);
  store.wr32(at + 16, 32'hC0DE_0000 | j.slot);
  for (int k = 5; k < 8; k++) store.wr32(at + 4 * k, 0);
  j.submit_cycle = cycle;
  pending.push_back(j);
  if (j.cls == CLASS_URGENT) uq_tail = (uq_tail + 1) % (1 << uq_log2);
  else nq_tail = (nq_tail + 1) % (1 << nq_log2);
endtask

// checks the scoreboard leaves out, then coverage
function automatic void rand_close(fb_rand_entry e);
  fb_job j = e.job;
  if (j.record == null) return;
  if (j.record.status == STATUS_OK) begin
    for (int c = 1; c < e.clusters; c++) begin
      for (int w = 0; w < 8; w++) begin
        logic [31:0] v = store.rd32(j.summary_addr + 32 * c + 4 * w);
        if (v !== 0) sb.fail(j, $sformatf("summary of logical cluster %0d word %0d: %h, expected 0", c, w, v));
      end
    end
  end

  u_cov.job_cg.sample(e.tensor.kernel, j.cls == CLASS_URGENT, e.tensor.vtype, e.clusters, j.record.status);
  u_cov.tensor_cg.sample(e.tensor.density_ppm, e.tensor.skew, e.tensor.keep, e.tensor.zero_operand, e.tensor.top_coords,
                         e.tensor.subnormal);
  if (e.inject.kind inside {INJECT_ENTRY, INJECT_DESC_READ, INJECT_FILL, INJECT_WRITEBACK, INJECT_SUMMARY}) begin
    u_cov.inject_cg.sample(e.inject.kind, e.inject.decerr);
  end else if (e.inject.kind != INJECT_NONE) begin
    u_cov.fault_cg.sample(e.inject.kind, e.inject.check);
  end
  if (e.inject.kind != INJECT_HANG) begin
    for (int a = 0; a < NUM_IN_ARRAYS; a++) begin
      int unsigned bytes = j.data.arr[a].size() * j.data.elem_bytes(a);
      u_cov.region_edge_cg.sample(a, j.place.exact && bytes > 0 && bytes == 32 * j.place.size[a]);
    end
  end
  if (j.record.status == STATUS_OK && j.data.vtype == VT_BF16 && j.model != null) begin
    fb_model_writer w = j.model.writer[1];
    for (int i = 0; i < w.arr[ARRAY_VAL].size(); i++) u_cov.fp32_result_cg.sample(w.arr[ARRAY_VAL][i]);
  end
endfunction

// reset in mid-traffic at a random point of the clock period; the jobs in the block are abandoned
task automatic rand_reset(fb_rand_epoch epoch);
  wait_cycles(epoch.reset_delay);
  @(posedge clk);
  #(epoch.reset_phase_ps * 1ps);
  drv.idle();
  rst_n = 1'b0;
  wait_cycles(epoch.reset_cycles);
  @(negedge clk);
  rst_n = 1'b1;
  pending.delete();
  u_mem.clear_ranges();
  u_cov.reset_cg.sample(epoch.reset_delay, epoch.reset_cycles);
  rand_resets++;
  $display("tb_top: %0d reset for %0d cycles, %0d cycles after the last doorbell", cycle, epoch.reset_cycles,
           epoch.reset_delay);
endtask

task automatic rand_epoch_run(int index, ref int unsigned slot);
  fb_rand_epoch       epoch = new();
  fb_rand_mem_profile profile = new();
  fb_rand_entry       entries         [$];
  int                 next = 0;

  // every run of five epochs or more holds an abort chain and a reset
  if (!epoch.randomize() with {
        abort_chain == (index % 5 == 2);
        mid_reset == (index % 5 == 4);
      }) begin
    $fatal(1, "tb_top: epoch randomize failed");
  end
  if (!profile.randomize()) $fatal(1, "tb_top: profile randomize failed");
  u_mem.set_latency(profile.lat_min, profile.lat_max);
  u_mem.bp_percent   = profile.bp_percent;
  u_mem.gap_percent  = profile.gap_percent;
  u_mem.backpressure = profile.backpressure;
  u_cov.profile_cg.sample(profile.lat_min, profile.lat_max, profile.backpressure);
  setup(.nq(4), .uq(3), .cq(epoch.cq_log2), .wdog(epoch.wdog_limit), .urgent(epoch.urgent_clusters));
  $display(
      "tb_top: %0d epoch %0d: %0d jobs, URGENT_CLUSTERS %b, watchdog %0d, latency %0d to %0d, backpressure %0d%%/%0d%%%s%s",
      cycle, index, epoch.jobs, epoch.urgent_clusters, epoch.wdog_limit, profile.lat_min, profile.lat_max,
      profile.backpressure ? profile.bp_percent : 0, profile.backpressure ? profile.gap_percent : 0,
      epoch.abort_chain ? ", abort chain" : "", epoch.mid_reset ? ", reset" : "");

  for (int k = 0; k < epoch.jobs + (epoch.abort_chain ? 1 : 0); k++) begin
    fb_rand_entry e = rand_make_job(slot++, epoch, k);
    $display("tb_top: job %s: kernel %s %s %s, %0dx%0dx%0d, %0d ppm, %0d cluster(s), inject %s%s", e.job.name,
             e.tensor.kernel.name(), e.tensor.vtype.name(), e.job.cls.name(), e.tensor.rows, e.tensor.inner,
             e.tensor.cols, e.tensor.density_ppm, e.clusters, e.inject.kind.name(),
             (e.inject.kind == INJECT_DESC_CHECK) ? $sformatf(" (%s)", e.inject.check.name()) : "");
    entries.push_back(e);
  end

  // batches of ring entries, one doorbell per class and batch
  while (next < entries.size()) begin
    fb_rand_submit sub = new();
    bit rang[2] = '{0, 0};
    if (!sub.randomize()) $fatal(1, "tb_top: submit randomize failed");
    if (epoch.abort_chain && next == 0 && sub.batch < 2) sub.batch = 2;
    u_cov.submit_cg.sample(sub.batch, sub.gap);
    for (int b = 0; b < sub.batch && next < entries.size(); b++) begin
      rand_post(entries[next]);
      rang[entries[next].job.cls] = 1;
      next++;
    end
    if (rang[CLASS_URGENT]) drv.wr(REG_UQ_TAIL, uq_tail);
    if (rang[CLASS_NORMAL]) drv.wr(REG_NQ_TAIL, nq_tail);
    wait_cycles(sub.gap);
  end

  if (epoch.mid_reset) begin
    rand_reset(epoch);
    wait_cycles(5);
  end else begin
    collect();
    foreach (entries[k]) rand_close(entries[k]);
    if (epoch.abort_chain && entries[0].job.record != null && entries[1].job.record != null) begin
      u_cov.abort_cg.sample(entries[0].inject.kind, entries[1].job.record.status);
    end
    rand_jobs_run += entries.size();
  end
  u_mem.clear_ranges();
endtask

class rand_test extends top_test;
  function new();
    uses_case = 0;
  endfunction

  virtual task run();
    int unsigned epochs = 12;
    int unsigned slot = 0;
    void'($value$plusargs("rand_epochs=%d", epochs));
    for (int e = 0; e < epochs; e++) rand_epoch_run(e, slot);
    $display("MEASURE rand_jobs_completed=%0d", rand_jobs_run);
    $display("MEASURE rand_mid_traffic_resets=%0d", rand_resets);
  endtask
endclass

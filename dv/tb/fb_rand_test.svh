// constrained-random regression, included in tb_top so that it shares the environment's tasks

import fb_rand_pkg::*;

int unsigned rand_jobs_run;
int unsigned rand_resets;
int unsigned rand_kernel_jobs[int];
int unsigned rand_large_jobs;
int unsigned rand_wide_slots;
int unsigned rand_kernels_at_once;
int unsigned rand_mix_epochs;
int unsigned rand_bv_jobs;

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

// address of the first burst of B's root segment, which every kernel reads first
function automatic logic [47:0] rand_first_fill(fb_job j);
  fb_mttkrp_job m;
  if ($cast(m, j)) return m.in_addr[M_B_I_SEG];
  return j.addr[A_B_I_SEG];
endfunction

// end of the job's input arrays in memory, where its outputs begin
function automatic logic [47:0] rand_inputs_end(fb_job j);
  return j.addr[A_X_I_SEG];
endfunction

// the job of a drawn tensor: MTTKRP jobs carry their own arrays, gathered SpMM jobs whose rows
// span more than a slot of the gather area take a slot of their own
function automatic fb_job rand_new_job(string name, int unsigned slot, fb_rand_tensor tensor);
  fb_mttkrp_job m;
  int unsigned  at = slot;
  if (tensor.kernel == KERNEL_MTTKRP) begin
    m = new(name, slot, tensor.data);
    m.dim_i = tensor.rows;
    m.dim_k = tensor.inner;
    m.dim_l = tensor.depth;
    m.dim_j = tensor.cols;
    foreach (m.arr[a]) m.arr[a] = tensor.mt_arr[a];
    return m;
  end
  if (tensor.kernel == KERNEL_GSPMM &&
      longint'(tensor.inner) * longint'(2 * tensor.cols) > longint'(GATHER_OPERAND)) begin
    at = WIDE_SLOT + 64 * rand_wide_slots++;
  end
  return new_job(name, at, tensor.data);
endfunction

// a job whose arrays do not fit the tiles is drawn again
function automatic fb_rand_entry rand_make_job(int unsigned slot, fb_rand_epoch epoch, int index,
                                               ref fb_rand_entry drawn[$]);
  fb_rand_entry e;
  do begin
    e = rand_draw_job(slot, epoch, index, drawn);
    if (e == null) $display("tb_top: job rand%0d does not fit the tiles, drawn again", slot);
  end while (e == null);
  return e;
endfunction

function automatic fb_rand_entry rand_draw_job(int unsigned slot, fb_rand_epoch epoch, int index,
                                               ref fb_rand_entry drawn[$]);
  fb_rand_entry  e = new();
  fb_rand_tensor tensor = new();
  fb_rand_inject inject = new();
  fb_rand_job    rj = new();
  fb_job         j;
  int unsigned   chain_jobs = epoch.wide_chain ? 3 : 2;
  bit            chain = epoch.abort_chain && index < chain_jobs;
  bit            victim = chain && index == 0;
  bit            neighbour = chain && epoch.wide_chain && index == 2;
  bit            quiet = chain && !victim || epoch.mix;
  // The gathered job of a wide chain is urgent, because the aborted job's held fills can keep every
  // tag the normal class may take until its watchdog end. The urgent class keeps tags of its own.
  int unsigned   urgent_percent = neighbour ? 100 : (chain || epoch.mix) ? 0 : epoch.urgent_percent;
  int unsigned   normal_run = class_run(epoch.urgent_clusters, 0);
  int unsigned   urgent_run = class_run(epoch.urgent_clusters, 1);
  int unsigned   runs;

  // the kernel first, so that a two-cluster kernel is drawn only where its class has the clusters
  e.tensor = tensor;
  e.inject = inject;
  tensor.multi_ok = !epoch.mix && ((normal_run >= 2) || (urgent_percent > 0 && urgent_run >= 2));
  tensor.simple_only = rand_order_only;
  if (epoch.mix && index > 0) tensor.avoid = '{int'(KERNEL_INNER), int'(drawn[index-1].tensor.kernel)};
  tensor.gathered_only = neighbour;
  if (!tensor.randomize()) $fatal(1, "tb_top: tensor randomize failed");

  // a mix starts with a long inner-product job on cluster 0; the next job waits in its shadow
  // configuration, so the one after it is allocated to cluster 1 and runs beside it
  if (epoch.mix && index == 0) begin
    tensor.kernel = KERNEL_INNER;
    tensor.largest = 0;
    tensor.rows = $urandom_range(20, 12);
    tensor.inner = $urandom_range(96, 48);
    tensor.cols = $urandom_range(20, 12);
    tensor.density_ppm = $urandom_range(200000, 100000);
    tensor.zero_operand = OPERAND_NONE;
    tensor.build();
  end

  rj.urgent_percent = urgent_percent;
  rj.normal_run = normal_run;
  rj.urgent_run = urgent_run;
  rj.multi_only = tensor.kernel == KERNEL_MTTKRP;
  if (chain && epoch.wide_chain && index < 2) begin
    // several is fixed rather than constrained, because Verilator draws a dist variable ahead of
    // the inline constraints and may leave clusters == 2 unsatisfiable
    rj.several.rand_mode(0);
    rj.several = 1;
    if (!rj.randomize() with {clusters == 2;}) $fatal(1, "tb_top: job randomize failed");
  end else if (neighbour || epoch.mix) begin
    if (!rj.randomize() with {clusters == 1;}) $fatal(1, "tb_top: job randomize failed");
  end else if (!rj.randomize()) begin
    $fatal(1, "tb_top: job randomize failed");
  end
  runs = rj.urgent ? urgent_run : normal_run;

  // the inline draws below replace the weighted kind
  if (chain || quiet || rand_order_only) inject.c_kind.constraint_mode(0);
  if (victim && epoch.wide_chain) begin
    if (!inject.randomize() with {kind inside {INJECT_HANG, INJECT_STALL};}) $fatal(1, "tb_top: inject randomize failed");
  end else if (victim) begin
    if (!inject.randomize() with {kind inside {INJECT_HANG, INJECT_STALL, INJECT_FILL, INJECT_WRITEBACK};}) begin
      $fatal(1, "tb_top: inject randomize failed");
    end
  end else if (chain || quiet) begin
    if (!inject.randomize() with {kind == INJECT_NONE;}) $fatal(1, "tb_top: inject randomize failed");
  end else if (rand_order_only) begin
    if (!inject.randomize() with {kind == INJECT_ORDER;}) $fatal(1, "tb_top: inject randomize failed");
  end else begin
    if (!inject.randomize()) $fatal(1, "tb_top: inject randomize failed");
  end
  if (e.inject.kind == INJECT_ORDER && !rand_break_order(e.tensor.data)) e.inject.kind = INJECT_NONE;
  if (e.inject.kind == INJECT_HANG && !simple_kernel(tensor.kernel)) e.inject.kind = INJECT_STALL;
  if (e.inject.kind == INJECT_GATHER_ROW && !(tensor.kernel inside {KERNEL_GSPMM, KERNEL_GSDDMM})) begin
    e.inject.kind = INJECT_FILL;
  end
  // B's inner level as a mask on the first job of a run that can take one, on every job of the
  // largest shapes that can (K up to 65,536), and on one in three others; mapped coordinates are
  // drawn again as their own references
  if (tensor.kernel inside {KERNEL_INNER, KERNEL_ADD, KERNEL_MUL} && tensor.top_coords &&
      !(e.inject.kind inside {INJECT_ORDER, INJECT_HANG}) && (rand_bv_jobs == 0 || $urandom_range(2) == 0)) begin
    tensor.top_coords = 0;
    tensor.build();
  end
  if (rand_bv_ok(tensor) && !(e.inject.kind inside {INJECT_ORDER, INJECT_HANG}) &&
      (rand_bv_jobs == 0 || tensor.largest || $urandom_range(2) == 0)) begin
    e.bv_dim = tensor.inner;
    rand_bv_mask(tensor.data, e.bv_dim);
  end

  // A victim's stalled reads keep their tags after its watchdog end. In an abort chain the next job
  // runs on the same cluster and class with a short limit, so there the stall ends half a limit
  // after the watchdog's, before that job has waited a whole limit for tags.
  e.stall_cycles = epoch.wdog_limit + ((epoch.abort_chain && !epoch.wide_chain) ? epoch.wdog_limit / 2 : 4000);

  if (e.inject.kind == INJECT_HANG) begin
    j = hang_job($sformatf("rand%0d", slot), slot, e.tensor.data);
  end else begin
    j = rand_new_job($sformatf("rand%0d", slot), slot, tensor);
    j.place.exact = rj.exact || e.tensor.edge_fit;
    j.place.shuffle = rj.shuffle;
    j.place.out_lines = rj.out_lines;
    foreach (j.place.region_start[t]) j.place.region_start[t] = rj.region_start[t];

    // a dense operand that fills its region exactly gets a tile of its own
    if (tensor.largest && tensor.kernel inside {KERNEL_SPMM, KERNEL_MTTKRP}) j.place.exact = 1;
    if (tensor.largest && tensor.kernel == KERNEL_SPMM) j.place.alone = A_C_VAL;
    if (simple_kernel(tensor.kernel) && rj.clusters >= 2 && rj.detour) j.ring_detour = 1;
    if (tensor.kernel == KERNEL_MTTKRP) begin
      fb_mttkrp_job m;
      void'($cast(m, j));
      m.class_run = runs;
    end
    if (e.bv_dim != 0 && tensor.data.arr[A_B_K_CRD].size() > 2 * BV_SHARED_WORDS) j.place.alone = A_B_K_CRD;
    j.place.must_fit = 0;
    j.build();
    if (!j.place.fits) return null;
    if (e.bv_dim != 0) begin
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (32'(SCAN_MODE_BV_VALUE) << 1) | (1 << 6) | (1 << 7));
      j.desc.add(0, UNIT_SCANNER + 2, SCAN_REG_DIM, e.bv_dim);
      rand_bv_jobs++;
    end
  end
  j.cls = rj.urgent ? CLASS_URGENT : CLASS_NORMAL;
  j.desc.clusters = rj.clusters;
  e.clusters = rj.clusters;
  if (tensor.largest) rand_large_jobs++;

  // a writer capacity one element short of the model's count; writers of dense rows count values
  if (e.inject.kind == INJECT_OVERFLOW) begin
    fb_sparse_mem scratch = new();
    bit           dense = dense_kernel(tensor.kernel);
    int unsigned  n;
    j.store(scratch);
    j.predict(scratch);
    n = (j.model != null) ? j.model.count(1, dense ? ARRAY_VAL : ARRAY_CRD) : 0;
    if (n > 0) j.desc.add(j.out_cluster, UNIT_WRITER + 1, dense ? WRITER_REG_VAL_CAP : WRITER_REG_CRD_CAP, n - 1);
    else e.inject.kind = INJECT_NONE;
  end

  if (e.inject.kind == INJECT_DESC_CHECK) begin
    case (e.inject.check)
      CHECK_MAGIC: j.desc.magic = 16'hFB5B;
      CHECK_LENGTH: j.desc.len_override = j.desc.bytes() + 8;
      CHECK_ENTRIES: j.desc.entries_override = j.desc.entries() + 1;
      CHECK_CLUSTERS_ZERO: j.desc.clusters = 0;
      CHECK_CLUSTERS_LONG: j.desc.clusters = runs + 1;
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
  logic  [47:0] first = rand_first_fill(j);

  j.store(store);
  j.predict(store);
  if (fb_gather::is_gather(j)) begin
    fb_gather_data d = j.data.gather;
    watch_gather(j);

    // the row watch covers the rows' whole span
    foreach (gather_watches[k]) begin
      if (gather_watches[k].job == j) begin
        int g = gather_watches[k].operand;
        gather_watches[k].hi = d.addr[g] + 48'(d.total_rows[g]) * 48'(d.stride[g]);
      end
    end
    if (e.inject.kind == INJECT_GATHER_ROW) begin
      logic [47:0] rows[$];
      fb_gather::expected_rows(j, (d.operands == 2) ? $urandom_range(1) : 0, rows);
      if (rows.size() == 0 || j.exp_status != STATUS_OK) e.inject.kind = INJECT_NONE;
      else e.bad_row = rows[rows.size()/2];
    end
  end
  case (e.inject.kind)
    INJECT_ENTRY: u_mem.add_err_range(at, at + 31, resp, 1, 0);
    INJECT_DESC_READ: u_mem.add_err_range(j.desc_addr + 32, j.desc_addr + 63, resp, 1, 0);
    INJECT_FILL: u_mem.add_err_range(first, first + 31, resp, 1, 0);
    INJECT_WRITEBACK: u_mem.add_err_range(j.addr[A_X_I_SEG], j.addr[A_X_I_SEG] + 31, resp, 0, 1);
    INJECT_SUMMARY: u_mem.add_err_range(j.summary_addr, j.summary_addr + 31, resp, 0, 1);
    // every fill of the job is held, not only its first: while one fill waits the others still
    // move beats and tokens, and each of them restarts the watchdog
    INJECT_STALL: u_mem.add_slow_range(first, rand_inputs_end(j) - 1, e.stall_cycles);
    INJECT_GATHER_ROW: u_mem.add_err_range(e.bad_row, e.bad_row + 31, resp, 1, 0);
    default: ;
  endcase
  case (e.inject.kind)
    INJECT_ENTRY: begin
      j.exp_status = STATUS_FETCH;
      j.exp_any_error = 1;
    end
    INJECT_DESC_READ: j.exp_status = STATUS_FETCH;
    INJECT_FILL, INJECT_GATHER_ROW: j.exp_status = STATUS_READ;
    INJECT_WRITEBACK, INJECT_SUMMARY: j.exp_status = STATUS_WRITE;
    INJECT_DESC_CHECK: j.exp_status = STATUS_DESCRIPTOR;
    INJECT_STALL: j.exp_status = STATUS_TIMEOUT;
    default: ;
  endcase
  if (e.inject.kind inside {INJECT_ENTRY, INJECT_DESC_READ, INJECT_FILL, INJECT_WRITEBACK, INJECT_SUMMARY,
                            INJECT_DESC_CHECK, INJECT_STALL, INJECT_GATHER_ROW}) begin
    j.check_outputs = 0;
    j.check_scipy = 0;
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
    for (int c = 0; c < e.clusters; c++) begin
      if (c == j.out_cluster) continue;
      for (int w = 0; w < 8; w++) begin
        logic [31:0] v = store.rd32(j.summary_addr + 32 * c + 4 * w);
        if (v !== 0) sb.fail(j, $sformatf("summary of logical cluster %0d word %0d: %h, expected 0", c, w, v));
      end
    end
  end
  if (e.inject.kind == INJECT_GATHER_ROW) check_err_addr(j, e.bad_row);
  if (j.record.status == STATUS_OK) rand_kernel_jobs[int'(e.tensor.kernel)]++;
  if (j.record.status == STATUS_OK && e.bv_dim != 0) begin
    for (int i = 0; i + 1 < j.data.arr[A_B_K_CRD].size(); i += 2) begin
      u_cov.bv_word_cg.sample($countones({j.data.arr[A_B_K_CRD][i+1], j.data.arr[A_B_K_CRD][i]}), 0);
    end
    u_cov.bv_dim_cg.sample(e.bv_dim, BV_UNIT_BV_VALUE);
  end

  u_cov.job_cg.sample(e.tensor.kernel, j.cls == CLASS_URGENT, e.tensor.vtype, e.clusters, j.record.status);
  u_cov.tensor_cg.sample(e.tensor.density_ppm, e.tensor.skew, e.tensor.keep, e.tensor.zero_operand, e.tensor.top_coords,
                         e.tensor.subnormal);
  if (e.inject.kind inside {INJECT_ENTRY, INJECT_DESC_READ, INJECT_FILL, INJECT_WRITEBACK, INJECT_SUMMARY,
                            INJECT_GATHER_ROW}) begin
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

// job numbers running at once, from the cluster status registers, until the jobs' records are out
task automatic rand_watch_clusters(int unsigned jobs, ref logic [3:0] seen[$][$]);
  for (int k = 0; k < 2000; k++) begin
    logic [ 3:0] running[$];
    logic [31:0] tail;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      logic [31:0] v;
      drv.rd(REG_CLUSTER_STATUS + 16'(4 * c), v);
      if (v[0]) running.push_back(v[7:4]);
    end
    seen.push_back(running);
    drv.rd(REG_CQ_TAIL, tail);
    if ((tail - cq_head) % (1 << cq_log2) == jobs) break;
    wait_cycles(20);
  end
endtask

// kernels of the jobs seen running at once; the first job of a mix runs until the others have
// started, so no two of them share a job number
function automatic int unsigned rand_kernels_seen(fb_rand_entry entries[$], logic [3:0] seen[$][$]);
  fb_kernel_e  kernel_of[int unsigned];
  int unsigned most = 0;
  foreach (entries[k]) begin
    if (entries[k].job.record != null) kernel_of[entries[k].job.record.job] = entries[k].tensor.kernel;
  end
  foreach (seen[s]) begin
    bit kinds[int];
    foreach (seen[s][c]) if (kernel_of.exists(seen[s][c])) kinds[int'(kernel_of[seen[s][c]])] = 1;
    if (kinds.num() > most) most = kinds.num();
  end
  return most;
endfunction

// read addresses on AR that fall in the given spans, with the cycles they were taken
class rand_ar_watch;
  logic [47:0]     lo[$];
  logic [47:0]     hi[$];
  longint unsigned seen[$];

  function void add(logic [47:0] from, logic [47:0] to);
    lo.push_back(from);
    hi.push_back(to);
  endfunction

  function bit covers(logic [47:0] addr, int unsigned bytes);
    foreach (lo[k]) if (addr < hi[k] && addr + bytes > lo[k]) return 1;
    return 0;
  endfunction
endclass

rand_ar_watch rand_ar_watches[$];

always @(posedge clk) begin
  if (rst_n && arvalid && arready) begin
    foreach (rand_ar_watches[w]) begin
      if (rand_ar_watches[w].covers(araddr, 32 * (int'(arlen) + 1))) rand_ar_watches[w].seen.push_back(cycle);
    end
  end
end

// the spans that only the job's own DMA streams read: its input arrays and gathered rows
function automatic rand_ar_watch rand_watch_streams(fb_job j);
  rand_ar_watch w = new();
  w.add(rand_first_fill(j), rand_inputs_end(j));
  if (fb_gather::is_gather(j)) begin
    fb_gather_data d = j.data.gather;
    for (int g = 0; g < d.operands; g++) w.add(d.addr[g], d.addr[g] + 48'(d.total_rows[g]) * 48'(d.stride[g]));
  end
  rand_ar_watches.push_back(w);
  return w;
endfunction

function automatic rand_ar_watch rand_watch_descriptor(fb_job j);
  rand_ar_watch w = new();
  w.add(j.desc_addr, j.desc_addr + 48'(j.desc.bytes()));
  rand_ar_watches.push_back(w);
  return w;
endfunction

// the aborted two-cluster job of a wide chain and the gathered job ran at once: the gathered job
// read its own arrays between the aborted job's start and end. The start lies between the last
// read of the aborted job's descriptor and its first fill, and its end follows the start by the
// record's cycle count.
function automatic void rand_check_beside(fb_rand_entry victim, fb_rand_entry neighbour, rand_ar_watch victim_desc,
                                          rand_ar_watch victim_fills, rand_ar_watch neighbour_reads);
  longint unsigned first_fill;
  longint unsigned desc_last = 0;
  longint unsigned ends_after;
  int              during = 0;
  if (victim.job.record == null || neighbour.job.record == null) return;
  if (victim.job.record.status != STATUS_TIMEOUT) return;
  if (victim_fills.seen.size() == 0 || victim_desc.seen.size() == 0) begin
    sb.fail(victim.job, "no read of the aborted job's descriptor or fills was seen");
    return;
  end
  first_fill = victim_fills.seen[0];
  foreach (victim_desc.seen[k]) if (victim_desc.seen[k] < first_fill) desc_last = victim_desc.seen[k];
  ends_after = desc_last + longint'(victim.job.record.cycles);
  foreach (neighbour_reads.seen[k]) begin
    if (neighbour_reads.seen[k] >= first_fill && neighbour_reads.seen[k] < ends_after) during++;
  end
  $display("tb_top: job %s read %0d bursts between cycles %0d and %0d, while the aborted job %s ran", neighbour.job.name,
           during, first_fill, ends_after, victim.job.name);
  if (during == 0) sb.fail(neighbour.job, "the gathered job never ran beside the aborted two-cluster job");
endfunction

task automatic rand_epoch_run(int index, ref int unsigned slot);
  fb_rand_epoch       epoch = new();
  fb_rand_mem_profile profile = new();
  fb_rand_entry       entries         [$];
  logic         [3:0] seen            [$][$];
  int                 next = 0;
  rand_ar_watch       chain_reads     [3];

  // every run of five epochs holds a mix of kernels at once, both abort chains and a reset
  if (!epoch.randomize() with {
        abort_chain == (index % 5 inside {2, 3});
        wide_chain == (index % 5 == 3);
        mix == (index % 5 == 1);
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
      "tb_top: %0d epoch %0d: %0d jobs, URGENT_CLUSTERS %b, watchdog %0d, latency %0d to %0d, backpressure %0d%%/%0d%%%s%s%s",
      cycle, index, epoch.jobs, epoch.urgent_clusters, epoch.wdog_limit, profile.lat_min, profile.lat_max,
      profile.backpressure ? profile.bp_percent : 0, profile.backpressure ? profile.gap_percent : 0,
      epoch.abort_chain ? (epoch.wide_chain ? ", wide abort chain" : ", abort chain") : "",
      epoch.mix ? ", kernels at once" : "", epoch.mid_reset ? ", reset" : "");

  for (int k = 0; k < epoch.jobs + (epoch.abort_chain ? 1 : 0); k++) begin
    fb_rand_entry e = rand_make_job(slot++, epoch, k, entries);
    $display("tb_top: job %s: kernel %s %s %s, %0dx%0dx%0d%s, %0d ppm, %0d cluster(s)%s, inject %s%s", e.job.name,
             e.tensor.kernel.name(), e.tensor.vtype.name(), e.job.cls.name(), e.tensor.rows, e.tensor.inner,
             e.tensor.cols, (e.tensor.kernel == KERNEL_MTTKRP) ? $sformatf("x%0d", e.tensor.depth) : "",
             e.tensor.density_ppm, e.clusters, e.tensor.largest ? ", large" : "", e.inject.kind.name(),
             (e.inject.kind == INJECT_DESC_CHECK) ? $sformatf(" (%s)", e.inject.check.name()) : "");
    if (e.bv_dim != 0) $display("tb_top: job %s: B's inner level in bitvector, DIM %0d", e.job.name, e.bv_dim);
    entries.push_back(e);
  end
  if (epoch.wide_chain) begin
    chain_reads[0] = rand_watch_descriptor(entries[0].job);
    chain_reads[1] = rand_watch_streams(entries[0].job);
    chain_reads[2] = rand_watch_streams(entries[2].job);
  end

  // batches of ring entries, one doorbell per class and batch; an abort chain starts in one batch,
  // and a wide chain or a mix is one batch
  while (next < entries.size()) begin
    fb_rand_submit sub = new();
    bit rang[2] = '{0, 0};
    if (!sub.randomize()) $fatal(1, "tb_top: submit randomize failed");
    if (epoch.abort_chain && next == 0 && sub.batch < 2) sub.batch = 2;
    if (epoch.wide_chain || epoch.mix) sub.batch = entries.size();
    u_cov.submit_cg.sample(sub.batch, sub.gap);
    for (int b = 0; b < sub.batch && next < entries.size(); b++) begin
      rand_post(entries[next]);
      rang[entries[next].job.cls] = 1;
      next++;
    end
    if (epoch.wide_chain) begin
      // the urgent doorbell waits for the aborted job's first fill, so that a short gathered job
      // cannot finish before the abort starts
      if (rang[CLASS_NORMAL]) drv.wr(REG_NQ_TAIL, nq_tail);
      for (int k = 0; k < epoch.wdog_limit && chain_reads[1].seen.size() == 0; k++) @(posedge clk);
      if (rang[CLASS_URGENT]) drv.wr(REG_UQ_TAIL, uq_tail);
    end else begin
      if (rang[CLASS_URGENT]) drv.wr(REG_UQ_TAIL, uq_tail);
      if (rang[CLASS_NORMAL]) drv.wr(REG_NQ_TAIL, nq_tail);
    end
    if (!epoch.mix && !epoch.wide_chain) wait_cycles(sub.gap);
  end

  if (epoch.mid_reset) begin
    rand_reset(epoch);
    wait_cycles(5);
  end else begin
    if (epoch.mix) rand_watch_clusters(entries.size(), seen);
    collect();
    check_gather_rows();
    foreach (entries[k]) rand_close(entries[k]);
    if (epoch.abort_chain && entries[0].job.record != null && entries[1].job.record != null) begin
      u_cov.abort_cg.sample(entries[0].inject.kind, entries[1].job.record.status);
    end
    if (epoch.wide_chain) rand_check_beside(entries[0], entries[2], chain_reads[0], chain_reads[1], chain_reads[2]);
    if (epoch.mix) begin
      int unsigned at_once = rand_kernels_seen(entries, seen);
      $display("tb_top: epoch %0d: at most %0d kernels running at once", index, at_once);
      if (at_once > rand_kernels_at_once) rand_kernels_at_once = at_once;
      rand_mix_epochs++;
    end
    rand_jobs_run += entries.size();
  end
  u_mem.clear_ranges();
  rand_ar_watches.delete();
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
    $display("MEASURE rand_large_jobs=%0d", rand_large_jobs);
    $display("MEASURE rand_bitvector_jobs=%0d", rand_bv_jobs);
    if (rand_bv_jobs == 0 && !rand_order_only) $error("rand: no job drew a bitvector level");
    $display("MEASURE rand_kernels_at_once=%0d", rand_kernels_at_once);
    foreach (rand_kernel_jobs[k]) begin
      fb_kernel_e kernel = fb_kernel_e'(k);
      $display("MEASURE rand_ok_jobs_%s=%0d", kernel.name(), rand_kernel_jobs[k]);
    end

    // the epochs that submit different kernels together must see two of them running at once
    if (rand_mix_epochs > 0 && rand_kernels_at_once < 2) begin
      $error("rand: jobs of different kernels never ran at once in %0d epochs", rand_mix_epochs);
    end
  endtask
endclass

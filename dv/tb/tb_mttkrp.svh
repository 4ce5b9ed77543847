// fused MTTKRP and multi-cluster tests, included in tb_top

// the case's job at index, built as an MTTKRP job or as the kernel its data names
function automatic fb_job case_any_job(string name, int slot, int index);
  if (fb_mttkrp_job::is_mttkrp(index, meta)) return fb_mttkrp_job::from_case(name, slot, case_dir, index, meta);
  return new_job(name, slot, case_job(index));
endfunction

function automatic void build_any(fb_job j, int class_run);
  fb_mttkrp_job m;
  if ($cast(m, j)) m.class_run = class_run;
  j.build();
endfunction

// with no job aborted, every token that entered a lane has left it
function automatic void check_lanes();
  for (int l = 0; l < RING_LANES; l++) begin
    if (fb_tb_pkg::ring_injected[l] != 0) $display("tb_top: lane %0d carried %0d tokens", l, fb_tb_pkg::ring_injected[l]);
    if (fb_tb_pkg::ring_injected[l] != fb_tb_pkg::ring_ejected[l]) begin
      $error("lane %0d: %0d tokens injected, %0d ejected", l, fb_tb_pkg::ring_injected[l],
             fb_tb_pkg::ring_ejected[l]);
    end
  end
endfunction

function automatic int unsigned b_nonzeros(fb_job j);
  fb_mttkrp_job m;
  if (!$cast(m, j)) return 0;
  return m.arr[M_B_VAL].size();
endfunction

function automatic string shape(fb_job j);
  fb_mttkrp_job m;
  if (!$cast(m, j)) return $sformatf("%0d x %0d x %0d", j.data.rows, j.data.inner, j.data.cols);
  return $sformatf("%0d x %0d x %0d x %0d, %0d nonzeros of B", m.dim_i, m.dim_k, m.dim_l, m.dim_j,
                   m.arr[M_B_VAL].size());
endfunction

// multiplies of both value units 0 per cycle, against the dense-mode time of merge 0: each
// (i, k) group takes its pairs, then its row of J values and 12 cycles
function automatic void show_mttkrp_rate(fb_job j, int index);
  fb_mttkrp_job m;
  longint unsigned groups;
  longint unsigned nonzeros;
  longint unsigned mults;
  longint unsigned estimate;
  if (!$cast(m, j) || j.record.cycles == 0) return;
  groups = m.arr[M_B_K_CRD].size();
  nonzeros = m.arr[M_B_VAL].size();
  mults = (nonzeros + groups) * m.dim_j;
  estimate = nonzeros * (m.dim_j + 1) + groups * (m.dim_j + 13);
  $display("MEASURE %s_job%0d_mults_per_cycle=%0.3f", test_name, index, real'(mults) / real'(j.record.cycles));
  $display("MEASURE %s_job%0d_dense_estimate_cycles=%0d", test_name, index, estimate);
endfunction

// normal jobs on clusters 0 and 1, urgent ones on 2 and 3, so two jobs use lanes 0 to 2 at once
class mttkrp_test extends top_test;
  function new();
    uses_monitors = 1;
  endfunction

  virtual task run();
    fb_job jobs[$];
    drv.wr(REG_URGENT_CLUSTERS, 32'hC);
    for (int i = 0; i < num_case_jobs(); i++) begin
      fb_job j = case_any_job($sformatf("%s%0d", test_name, i), i, i);
      if (i % 2 == 1) j.cls = CLASS_URGENT;
      build_any(j, 2);
      jobs.push_back(j);
      submit(j);
      if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model status %s: %s", j.exp_status.name(),
                                                          j.model == null ? "" : j.model.res.why));
    end
    collect();
    foreach (jobs[i]) begin
      fb_job j = jobs[i];
      if (j.record == null) continue;
      $display("MEASURE %s_job%0d_cycles=%0d (%s)", test_name, i, j.record.cycles, shape(j));
      show_mttkrp_rate(j, i);
      u_ring_cov.mttkrp_cg.sample(j.data.vtype, j.cls == CLASS_URGENT, b_nonzeros(j), j.record.status);
    end
    $display("tb_top: %s: %0d tokens left the ring", test_name, fb_tb_pkg::ring_tokens);
    if (fb_tb_pkg::ring_tokens == 0) $error("no token crossed the ring");
    check_lanes();
  endtask
endclass

// the model alone against NumPy
class mttkrp_model_test extends top_test;
  virtual task run();
    for (int i = 0; i < num_case_jobs(); i++) begin
      fb_mttkrp_job j = fb_mttkrp_job::from_case($sformatf("model%0d", i), i, case_dir, i, meta);
      fb_sparse_mem m = new();
      j.build();
      j.store(m);
      j.predict(m);
      if (j.exp_status != STATUS_OK) sb.fail(j, $sformatf("model status %s: %s", j.exp_status.name(),
                                                          j.multi == null ? "" : j.multi.res.why));
      sb.check_scipy(j);
      $display("tb_top: model job %0d: %0d x %0d x %0d x %0d, %0d nonzeros of B, %0d values of A", i,
               j.dim_i, j.dim_k, j.dim_l, j.dim_j, j.arr[M_B_VAL].size(), j.data.ref_count);
    end
  endtask
endclass

// cluster 0's job number over time, until it changes once
task automatic watch_restart(output int first_job, output int next_job, output int gap,
                             output int max_busy, output bit neighbour_beside);
  logic [31:0] v;
  longint unsigned last_first = 0;
  longint unsigned start = cycle;
  first_job = -1;
  next_job = -1;
  gap = -1;
  max_busy = 0;
  neighbour_beside = 0;
  for (int k = 0; cycle - start < 80000 && next_job < 0; k++) begin
    drv.rd(REG_CLUSTER_STATUS, v);
    if (v[0] && first_job < 0) first_job = v[7:4];
    if (v[0] && int'(v[7:4]) == first_job) last_first = cycle;
    if (v[0] && first_job >= 0 && int'(v[7:4]) != first_job) begin
      next_job = v[7:4];
      gap = int'(cycle - last_first);
    end
    if (k % 8 == 0) begin
      int busy = v[0];
      logic [31:0] w;
      for (int c = 1; c < 3; c++) begin
        drv.rd(REG_CLUSTER_STATUS + 16'(4 * c), w);
        busy += w[0];
        if (c == 2 && w[0] && v[0] && int'(v[7:4]) == first_job) neighbour_beside = 1;
      end
      if (busy > max_busy) max_busy = busy;
    end
  end
endtask

// a two-cluster job beside a one-cluster job, aborted in mid-run, and the next two-cluster job
// started on the same clusters at once
class ring_abort_test extends top_test;
  virtual task run();
    fb_status_e kinds[3] = '{STATUS_WRITE, STATUS_READ, STATUS_TIMEOUT};
    foreach (kinds[r]) begin
      fb_mttkrp_job victim;
      fb_mttkrp_job next;
      fb_job neighbour;
      int first = 3 * (r % 2);
      int first_job;
      int next_job;
      int gap;
      int max_busy;
      bit beside;
      setup(.wdog((kinds[r] == STATUS_TIMEOUT) ? 4000 : 20000));
      victim = fb_mttkrp_job::from_case($sformatf("abort%0d_victim", r), 3 * r, case_dir, first, meta);
      next = fb_mttkrp_job::from_case($sformatf("abort%0d_next", r), 3 * r + 1, case_dir, first + 1, meta);
      neighbour = new_job($sformatf("abort%0d_neighbour", r), 3 * r + 2, case_job(first + 2));
      victim.build();
      next.build();
      neighbour.build();

      // the victim's end: an error on a burst of A's values, an error on C's fill that
      // arrives late, or C's fill held past the watchdog limit while cluster 0 fills the lanes
      case (kinds[r])
        STATUS_WRITE: begin
          // the burst halfway through A's values, so that the neighbour has started by then
          logic [47:0] half = 48'((victim.cap[A_X_VAL] * 4 / 2) & ~32'd31);
          u_mem.add_err_range(victim.addr[A_X_VAL] + half, victim.addr[A_X_VAL] + half + 31, AXI_SLVERR, 0, 1);
        end
        STATUS_READ: begin
          u_mem.add_err_range(victim.in_addr[M_C_VAL], victim.in_addr[M_C_VAL] + 31, AXI_DECERR, 1, 0);
          u_mem.add_slow_range(victim.in_addr[M_C_VAL], victim.in_addr[M_C_VAL] + 31, 2500);
        end
        default: u_mem.add_slow_range(victim.in_addr[M_C_VAL], victim.in_addr[M_C_VAL] + 31, 15000);
      endcase
      submit(victim);
      victim.exp_status = kinds[r];
      victim.check_outputs = 0;
      submit(next);
      submit(neighbour);
      watch_restart(first_job, next_job, gap, max_busy, beside);
      collect();
      u_mem.clear_ranges();

      $display("MEASURE ring_abort%0d_restart_cycles=%0d", r, gap);
      $display("MEASURE ring_abort%0d_busy_clusters=%0d", r, max_busy);
      if (victim.record == null || next.record == null || neighbour.record == null) continue;
      if (int'(victim.record.job) != first_job || int'(next.record.job) != next_job) begin
        $error("ring_abort: cluster 0 ran jobs %0d then %0d, records give %0d then %0d", first_job, next_job,
               victim.record.job, next.record.job);
      end else if (gap > 32) begin
        $error("ring_abort: the next job started %0d cycles after the aborted job was last seen", gap);
      end
      if (!beside) $error("ring_abort: the one-cluster job never ran on cluster 2 beside the two-cluster job");
      if (int'(victim.record.job) == first_job && int'(next.record.job) == next_job && beside) begin
        u_ring_cov.ring_abort_cg.sample(victim.record.status, victim.desc.clusters, next.record.status);
      end
    end
  endtask
endclass

// lane 2 carries B's i coordinates to writer 0 in the other cluster, while scanner 0's other
// output feeds the rest of the graph in its own cluster; writes are held, so writer 0's region
// of eight lines fills and the lane stalls
class ring_fork_stall_test extends top_test;
  function new();
    uses_monitors = 1;
  endfunction

  virtual task run();
    fb_mttkrp_job j;
    setup(.wdog(60000));
    j = fb_mttkrp_job::from_case("ring_stall", 0, case_dir, 0, meta);
    j.crd_lines = MIN_OUT_LINES;
    j.val_lines = 256;
    j.build();
    fb_tb_pkg::ring_wait_max = 0;
    fb_tb_pkg::ring_wait_moved = 0;
    submit(j);
    u_mem.stall_writes(16000);
    collect();
    $display("MEASURE ring_fork_stall_job_cycles=%0d", j.done_cycle - j.submit_cycle);
    $display("MEASURE ring_fork_stall_wait_cycles=%0d", fb_tb_pkg::ring_wait_max);
    $display("MEASURE ring_fork_stall_other_tokens=%0d", fb_tb_pkg::ring_wait_moved);
    if (fb_tb_pkg::ring_wait_max < 4000) begin
      $error("ring_fork_stall: longest ring branch stall %0d cycles, expected thousands", fb_tb_pkg::ring_wait_max);
    end
    if (fb_tb_pkg::ring_wait_moved == 0) $error("ring_fork_stall: nothing moved in the cluster while the lane stalled");
    check_lanes();
  endtask
endclass

// SpMM multiply rate against the density of B, included in tb_top

  // one job at a time, in the case's order of densities
  task automatic test_spmm_measure();
    string tags[3] = '{"pct0_01", "pct0_1", "pct1"};
    if (num_case_jobs() != 3) $fatal(1, "tb_top: spmm_measure wants three jobs, the case has %0d", num_case_jobs());
    for (int i = 0; i < 3; i++) begin
      fb_job j = gather_job($sformatf("spmm_measure%0d", i), i, i);
      j.build();
      gather_submit(j);
      collect();
      check_gather_rows();
      $display("tb_top: spmm_%s: BF16, N %0d, K %0d, %0d rows of B, %0d nonzeros, read latency %0d to %0d cycles",
               tags[i], j.data.cols, j.data.inner, j.data.rows, j.data.arr[A_B_K_CRD].size(), u_mem.lat_min,
               u_mem.lat_max);
      if (j.record == null || j.record.status != STATUS_OK || j.record.cycles == 0) begin
        $error("spmm_measure: job %0d has no record of a normal end", i);
      end else begin
        $display("MEASURE spmm_%s_mults_per_cycle=%0.3f", tags[i],
                 real'(fb_gather::products(j)) / real'(j.record.cycles));
      end
    end
  endtask

// SpMM multiply rate against the density of B, included in tb_top

  // one job at a time, in the case's order of densities; C in a region or gathered from memory
  class spmm_measure_test extends top_test;
    virtual task run();
      string densities[3] = '{"pct0_01", "pct0_1", "pct1"};
      if (num_case_jobs() != 3) $fatal(1, "tb_top: spmm_measure wants three jobs, the case has %0d", num_case_jobs());
      for (int i = 0; i < 3; i++) begin
        fb_job j = new_job($sformatf("spmm_measure%0d", i), i, case_job(i));
        string tag = {j.data.gather != null ? string'("gather_") : string'(""), "spmm_", densities[i]};
        longint unsigned products = longint'(j.data.arr[A_B_K_CRD].size()) * j.data.cols;
        j.build();
        if (j.data.gather != null) begin
          gather_submit(j);
        end else begin
          submit(j);
        end
        collect();
        check_gather_rows();
        $display("tb_top: %s: BF16, N %0d, K %0d, %0d rows of B, %0d stored, %0d nonzeros, read latency %0d to %0d cycles",
                 tag, j.data.cols, j.data.inner, j.data.rows, j.data.arr[A_B_I_CRD].size(),
                 j.data.arr[A_B_K_CRD].size(), u_mem.lat_min, u_mem.lat_max);
        if (j.record == null || j.record.status != STATUS_OK || j.record.cycles == 0) begin
          $error("spmm_measure: job %0d has no record of a normal end", i);
        end else begin
          $display("MEASURE %s_mults_per_cycle=%0.3f", tag, real'(products) / real'(j.record.cycles));
        end
      end
    endtask
  endclass

// SpMM multiply rate against the density of B, included in tb_top

  // AXI events of the measured job, which split its record's cycles into fill, rows and write-back
  fb_job           spmm_traced;
  bit              spmm_id_c[int];
  longint unsigned spmm_fill_ar;
  longint unsigned spmm_c_ar;
  longint unsigned spmm_c_r_first;
  longint unsigned spmm_c_r_last;
  longint unsigned spmm_fill_r_last;
  longint unsigned spmm_aw_first;
  longint unsigned spmm_w_last;
  longint unsigned spmm_b_last;
  longint unsigned spmm_summary_aw;

  function automatic void spmm_trace_start(fb_job j);
    spmm_traced = j;
    spmm_id_c.delete();
    {spmm_fill_ar, spmm_c_ar, spmm_c_r_first, spmm_c_r_last, spmm_fill_r_last} = '0;
    {spmm_aw_first, spmm_w_last, spmm_b_last, spmm_summary_aw} = '0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && spmm_traced != null && spmm_summary_aw == 0) begin
      logic [47:0] in_lo;
      logic [47:0] out_lo;
      logic [47:0] c_lo;
      bit          fill;
      bit          c;
      in_lo = spmm_traced.addr[A_B_I_SEG];
      out_lo = spmm_traced.addr[A_X_I_SEG];
      c_lo = spmm_traced.addr[A_C_VAL];
      if (arvalid && arready) begin
        fill = araddr >= in_lo && araddr < out_lo;
        c = araddr >= c_lo && araddr < c_lo + 48'(spmm_traced.alloc[A_C_VAL]);
        spmm_id_c[int'(arid)] = c;
        if (fill && spmm_fill_ar == 0) spmm_fill_ar = cycle;
        if (c && spmm_c_ar == 0) spmm_c_ar = cycle;
        if (!fill) spmm_id_c.delete(int'(arid));
      end
      if (rvalid && rready && spmm_id_c.exists(int'(rid))) begin
        spmm_fill_r_last = cycle;
        if (spmm_id_c[int'(rid)]) begin
          if (spmm_c_r_first == 0) spmm_c_r_first = cycle;
          spmm_c_r_last = cycle;
        end
      end
      if (awvalid && awready) begin
        if (awaddr == spmm_traced.summary_addr) spmm_summary_aw = cycle;
        else if (awaddr >= out_lo && spmm_aw_first == 0) spmm_aw_first = cycle;
      end
      if (wvalid && wready) spmm_w_last = cycle;
      if (bvalid && bready) spmm_b_last = cycle;
    end
  end

  // The summary's address follows the job's end by a few cycles, so the start is placed at the
  // summary less the record's cycles, and each event is given from there.
  function automatic void spmm_trace_report(string tag, fb_job j);
    longint start;
    if (j.record == null) return;
    start = longint'(spmm_summary_aw) - longint'(j.record.cycles);
    $display("tb_top: %s: from the summary less %0d cycles: first fill AR %0d, first C AR %0d, first C beat %0d, last C beat %0d, last fill beat %0d, first data AW %0d, last W %0d, last B %0d, summary AW %0d",
             tag, j.record.cycles, longint'(spmm_fill_ar) - start, longint'(spmm_c_ar) - start,
             longint'(spmm_c_r_first) - start, longint'(spmm_c_r_last) - start, longint'(spmm_fill_r_last) - start,
             longint'(spmm_aw_first) - start, longint'(spmm_w_last) - start, longint'(spmm_b_last) - start,
             longint'(spmm_summary_aw) - start);
    spmm_traced = null;
  endfunction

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
        spmm_trace_start(j);
        if (j.data.gather != null) begin
          gather_submit(j);
        end else begin
          submit(j);
        end
        collect();
        check_gather_rows();
        spmm_trace_report(tag, j);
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

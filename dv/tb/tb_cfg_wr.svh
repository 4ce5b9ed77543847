// write stream placements that the configuration check rejects (codes 16 to 19), each in an
// inner-product job followed by a clean job on the same cluster

logic [47:0] cfg_wr_aw[$];
bit          cfg_wr_log;

always @(posedge clk) begin
  if (rst_n && cfg_wr_log && awvalid && awready) cfg_wr_aw.push_back(awaddr);
end

function automatic logic [31:0] cfg_wr_stream(int w, fb_array_e array, fb_array_loc_t at);
  return 32'h1 | (32'(w) << 1) | (32'(array) << 2) | (32'(at.tile) << 4) | (32'(at.region) << 6);
endfunction

class cfg_wr_test extends top_test;
  string kind;
  int    code;
  int    stream;

  // stream is the one that err_info must name, or -1 where only the code is checked
  function new(string k, int c, int s = -1);
    kind = k;
    code = c;
    stream = s;
  endfunction

  virtual task run();
    fb_job j = new_job({"cfg_wr_", kind}, 0, case_job(0));
    fb_job next = new_job("cfg_wr_after", 1, case_job(0));
    int    unit;
    string why;
    logic [47:0] lo;
    logic [47:0] hi;
    j.build();

    // streams are numbered as the output arrays, so stream 3 drains X's j coordinates and stream 4
    // its values, both of writer 1
    case (kind)
      "region": j.desc.add(0, UNIT_WRSTREAM, 4 * 4 + 2, cfg_wr_stream(1, ARRAY_VAL, j.loc(A_X_J_CRD)));
      "two_streams": begin
        j.desc.add(0, UNIT_WRSTREAM, 4 * 5 + 0, j.addr[A_X_VAL][31:0]);
        j.desc.add(0, UNIT_WRSTREAM, 4 * 5 + 1, 32'(j.addr[A_X_VAL][47:32]));
        j.desc.add(0, UNIT_WRSTREAM, 4 * 5 + 2, cfg_wr_stream(1, ARRAY_VAL, j.loc(A_X_VAL)));
      end
      "shared_region": begin
        j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_CRD, 32'(j.loc(A_X_VAL)));
        j.desc.add(0, UNIT_WRSTREAM, 4 * 3 + 2, cfg_wr_stream(1, ARRAY_CRD, j.loc(A_X_VAL)));
      end
      "no_drain": begin
        j.desc.add(0, UNIT_WRITER + 1, WRITER_REG_VAL_CAP, 8 * j.place.size[A_X_VAL] + 1);
        j.desc.add(0, UNIT_WRSTREAM, 4 * 4 + 2, 0);
      end

      // writer 0 off, its streams 0 and 1 left on at its arrays' locations
      "disabled_writer": j.desc.add(0, UNIT_WRITER + 0, WRITER_REG_CTRL, 0);

      // stream 5 on the value array of writer 0, which WRITE_CRD does not write; the array is
      // placed in the region of writer 0's coordinates so that the stream's region is an OUTPUT one
      "writer_mode": begin
        j.desc.add(0, UNIT_WRITER + 0, WRITER_REG_VAL, 32'(j.loc(A_X_I_CRD)));
        j.desc.add(0, UNIT_WRSTREAM, 4 * 5 + 0, j.addr[A_X_VAL][31:0]);
        j.desc.add(0, UNIT_WRSTREAM, 4 * 5 + 1, 32'(j.addr[A_X_VAL][47:32]));
        j.desc.add(0, UNIT_WRSTREAM, 4 * 5 + 2, cfg_wr_stream(0, ARRAY_VAL, j.loc(A_X_I_CRD)));
      end
      default: $fatal(1, "tb_top: no write stream case %s", kind);
    endcase

    cfg_wr_aw.delete();
    cfg_wr_log = 1;
    submit(j);
    if (j.exp_status != STATUS_DESCRIPTOR || !j.model_cfg.check(unit, why) || j.model_cfg.code != code) begin
      sb.fail(j, $sformatf("model predicts %s with check %0d (%s), the case needs check %0d", j.exp_status.name(),
                           j.model_cfg.code, why, code));
    end
    j.exp_status = STATUS_DESCRIPTOR;
    j.check_outputs = 0;
    j.check_scipy = 0;
    next.build();
    submit(next);
    collect();
    cfg_wr_log = 0;
    closure_expect_code(j, code);
    if (stream >= 0 && j.record != null && j.record.status == STATUS_DESCRIPTOR) begin
      if (j.record.err_unit[5:0] != UNIT_WRSTREAM || j.record.err_unit[9:8] != 0) begin
        sb.fail(j, $sformatf("err_unit %h, expected the write streams of logical cluster 0", j.record.err_unit));
      end
      if (j.record.err_info != {8'(code), 8'h0, 16'(stream)}) begin
        sb.fail(j, $sformatf("err_info %h, expected code %0d and stream %0d", j.record.err_info, code, stream));
      end
    end
    closure_sample_job(j);
    closure_sample_job(next);

    // a rejected job writes neither its arrays nor a summary
    lo = j.addr[A_X_I_SEG];
    hi = j.addr[A_X_VAL] + 48'(j.alloc[A_X_VAL]);
    foreach (cfg_wr_aw[k]) begin
      if ((cfg_wr_aw[k] >= lo && cfg_wr_aw[k] < hi) ||
          (cfg_wr_aw[k] >= j.summary_addr && cfg_wr_aw[k] < j.summary_addr + 32 * NUM_CLUSTERS)) begin
        sb.fail(j, $sformatf("write burst at %h, inside the rejected job's outputs or summary", cfg_wr_aw[k]));
      end
    end
  endtask
endclass

  // two output arrays of one writer in one tile, included in tb_top

  // Writer 1's segment and coordinate arrays share tile 3, the segment region at eight lines (one
  // burst) and the coordinate region at 64 lines, with the values at 64 lines in tile 2. The
  // coordinate array takes write stream 2 and the segment array stream 3, so that the class's round
  // robin over its write streams meets the coordinate stream first when both have a burst. Every
  // row of a job holds the same number of elements (4, 5, 6 or 7), so the coordinate words that
  // wait behind a segment word at the writer's port sit at the same place in their burst throughout
  // the job, and each of eight runs of a job moves the coordinate array by 32 more bytes in memory
  // to move that place across the end of a coordinate burst. Jobs are rung four at a time, with
  // writes at 400 cycles of latency and AW, W and AR ready in three cycles of ten, so the staging
  // buffers stay taken, the segment region fills behind its next word, and a coordinate burst can
  // be picked on a count that includes words still behind that word. Every job must end with
  // STATUS_OK and outputs equal to the model's.
  class drain_tile_test extends top_test;
    virtual task run();
      localparam int SKEWS = 8;
      localparam int TILE = 3;
      int unsigned timeouts = 0;
      int unsigned others = 0;
      int          slot = 0;
      fb_job       round[$];

      setup(.wdog(20000), .urgent(4'b0000));
      if (!$test$plusargs("mem_wr_lat")) begin
        u_mem.wr_lat_own = 1;
        u_mem.wr_lat_min = 400;
        u_mem.wr_lat_max = 400;
      end
      if (!$test$plusargs("mem_bp")) u_mem.bp_percent = 70;
      u_mem.backpressure = 1;

      for (int d = 0; d < num_case_jobs(); d++) begin
        for (int k = 0; k < SKEWS; k++) begin
          fb_job j = new_job($sformatf("drain_d%0d_s%0d", d, k), slot++, case_job(d));
          j.place.fixed_tile[A_X_J_SEG] = TILE;
          j.place.fixed_lines[A_X_J_SEG] = MIN_OUT_LINES;
          j.place.fixed_tile[A_X_J_CRD] = TILE;
          j.place.fixed_lines[A_X_J_CRD] = 64;
          j.place.fixed_tile[A_X_VAL] = 2;
          j.place.fixed_lines[A_X_VAL] = 64;
          j.out_skew[3] = 32 * k;
          j.out_stream[2] = 3;
          j.out_stream[3] = 2;
          j.build();
          if (j.place.tile[A_X_J_SEG] != TILE || j.place.tile[A_X_J_CRD] != TILE ||
              j.place.size[A_X_J_SEG] != MIN_OUT_LINES) begin
            $fatal(1, "tb_top: %s: segment and coordinate regions not placed in tile %0d", j.name, TILE);
          end
          round.push_back(j);
          if (round.size() == NUM_CLUSTERS || (d == num_case_jobs() - 1 && k == SKEWS - 1)) begin
            foreach (round[i]) submit(round[i]);
            collect(400000);
            foreach (round[i]) begin
              if (round[i].record == null) continue;
              if (round[i].record.status == STATUS_TIMEOUT) timeouts++;
              else if (round[i].record.status != STATUS_OK) others++;
            end
            round.delete();
          end
        end
      end
      $display("MEASURE drain_tile_jobs=%0d", slot);
      $display("MEASURE drain_tile_timeouts=%0d", timeouts);
      $display("MEASURE drain_tile_other_errors=%0d", others);
    endtask
  endclass

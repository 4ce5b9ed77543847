`timescale 1ns / 1ps

package fb_rand_pkg;
  import fb_pkg::*;
  import fb_model_pkg::*;
  import fb_tb_pkg::*;

  typedef enum int {
    OPERAND_NONE,
    OPERAND_B,
    OPERAND_C
  } fb_operand_e;

  typedef enum int {
    INJECT_NONE,
    INJECT_ENTRY,
    INJECT_DESC_READ,
    INJECT_FILL,
    INJECT_WRITEBACK,
    INJECT_SUMMARY,
    INJECT_DESC_CHECK,
    INJECT_ORDER,
    INJECT_OVERFLOW,
    INJECT_HANG
  } fb_inject_e;

  typedef enum int {
    CHECK_MAGIC,
    CHECK_LENGTH,
    CHECK_ENTRIES,
    CHECK_CLUSTERS_ZERO,
    CHECK_CLUSTERS_LONG,
    CHECK_LOGICAL,
    CHECK_UNROUTED,
    CHECK_RING
  } fb_desc_check_e;

  localparam int unsigned MAX_ROWS = 32;
  localparam int unsigned MAX_INNER = 128;
  localparam int unsigned MAX_COLS = 32;
  localparam int unsigned MAX_EW_COLS = 256;

  function automatic real bf16_real(logic [15:0] bits);
    return fb_dpi_fp32_to_double({bits, 16'h0000});
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // compressed rows of a sparse matrix, columns ascending within a row
  class fb_rand_matrix;
    int unsigned rows;
    int unsigned cols;
    int unsigned ptr[];
    int unsigned idx[$];
    logic [15:0] val[$];

    function int unsigned nnz();
      return idx.size();
    endfunction

    function int find(int unsigned r, int unsigned c);
      for (int unsigned p = ptr[r]; p < ptr[r+1]; p++) if (idx[p] == c) return p;
      return -1;
    endfunction
  endclass

  // one job's tensors: shape, density and value ranges are drawn, then the arrays are built
  class fb_rand_tensor;
    rand fb_kernel_e         kernel;
    rand fb_vtype_e          vtype;
    rand int unsigned        rows;
    rand int unsigned        inner;
    rand int unsigned        cols;
    rand int unsigned        density_ppm;
    rand bit                 skew;
    rand bit                 keep;
    rand fb_operand_e        zero_operand;
    rand bit                 top_coords;
    rand bit                 edge_fit;
    rand bit                 subnormal;
    rand bit                 wide_int;
    rand int                 scale;

    fb_job_data              data;
    fb_rand_matrix           b;
    fb_rand_matrix           c;
    logic             [31:0] map_row      [];
    logic             [31:0] map_col      [];
    logic             [31:0] map_inner    [];

    constraint c_kernel {
      kernel dist {
        KERNEL_INNER := 2,
        KERNEL_ADD   := 1,
        KERNEL_MUL   := 1
      };
    }
    constraint c_vtype {vtype inside {VT_BF16, VT_INT16};}
    constraint c_shape {
      rows inside {[1 : MAX_ROWS]};
      cols inside {[1 : MAX_COLS]};
      (kernel == KERNEL_INNER) -> inner inside {[1 : MAX_INNER]};
      (kernel != KERNEL_INNER) -> inner inside {[1 : MAX_EW_COLS]};
    }
    constraint c_density {
      density_ppm dist {
        [   100 :    999] :/ 1,
        [  1000 :   9999] :/ 1,
        [ 10000 :  99999] :/ 3,
        [100000 : 400000] :/ 2
      };
    }
    constraint c_zero {
      zero_operand dist {
        OPERAND_NONE := 10,
        OPERAND_B    := 1,
        OPERAND_C    := 1
      };
    }
    constraint c_flags {
      top_coords dist {
        0 := 4,
        1 := 1
      };
      edge_fit dist {
        0 := 3,
        1 := 1
      };
      subnormal dist {
        0 := 5,
        1 := 1
      };
      subnormal -> vtype == VT_BF16;
      scale inside {[-6 : 6]};
    }

    function void post_randomize();
      build();
    endfunction

    function void build();
      int unsigned b_rows = rows;
      int unsigned b_cols = inner;
      int unsigned c_rows = (kernel == KERNEL_INNER) ? cols : rows;
      b = draw_matrix(b_rows, b_cols, (zero_operand == OPERAND_B) ? 0 : density_ppm, 0);
      c = draw_matrix(c_rows, b_cols, (zero_operand == OPERAND_C) ? 0 : density_ppm, 1);
      coord_map(map_row, rows);
      coord_map(map_col, cols);
      coord_map(map_inner, inner);
      data = new();
      data.vtype = vtype;
      data.kernel = kernel;
      data.rows = rows;
      data.inner = inner;
      data.cols = (kernel == KERNEL_INNER) ? cols : inner;
      store_levels(b, map_row, 0);
      if (kernel == KERNEL_INNER) store_levels(c, map_col, 5);
      else store_levels(c, map_row, 5);
      data.ref_words.delete();
      if (kernel == KERNEL_INNER) reference_inner();
      else reference_elementwise();
      data.ref_count = data.ref_words.size() / 5;
    endfunction

    // identity, or strictly increasing gaps ending at 0xFFFFFFFF
    function void coord_map(output logic [31:0] m[], input int unsigned n);
      m = new[n];
      if (!top_coords) begin
        foreach (m[x]) m[x] = 32'(x);
        return;
      end
      m[n-1] = 32'hFFFF_FFFF;
      for (int x = int'(n) - 2; x >= 0; x--) m[x] = m[x+1] - 32'($urandom_range((1 << 20) - 1, 1));
    endfunction

    function int unsigned target_count(int unsigned total, int unsigned ppm);
      longint unsigned t = (longint'(total) * ppm + 500000) / 1000000;
      if (ppm == 0) return 0;
      if (t == 0 && longint'(total) * ppm >= 300000) t = 1;
      if (edge_fit && total >= 16) begin
        t = ((t + 15) / 16) * 16;
        if (t > total) t = (total / 16) * 16;
      end
      return int'(t);
    endfunction

    function fb_rand_matrix draw_matrix(int unsigned nr, int unsigned nc, int unsigned ppm, bit second);
      fb_rand_matrix m = new();
      bit            hit                             [int unsigned];
      int unsigned   total = nr * nc;
      int unsigned   need = target_count(total, ppm);
      m.rows = nr;
      m.cols = nc;

      // uniform: selection sampling gives exactly the count; skewed: rows weighted toward the top
      if (!skew) begin
        for (int unsigned p = 0; p < total && need > 0; p++) begin
          if ($urandom_range(total - p - 1) < need) begin
            hit[p] = 1;
            need--;
          end
        end
      end else begin
        while (need > 0) begin
          int unsigned r = 0;
          int unsigned p;
          int tries = 0;
          do begin
            real x = real'($urandom_range(999)) / 1000.0;
            r = int'($floor(x * x * x * real'(nr)));
            if (r >= nr) r = nr - 1;
            p = r * nc + $urandom_range(nc - 1);
            tries++;
          end while (hit.exists(
              p
          ) && tries < 20);
          while (hit.exists(p)) p = (p + 1) % total;
          hit[p] = 1;
          need--;
        end
      end

      m.ptr = new[nr + 1];
      foreach (m.ptr[r]) m.ptr[r] = 0;
      foreach (hit[p]) begin
        m.idx.push_back(p % nc);
        m.val.push_back(draw_value(second));
        m.ptr[p/nc+1]++;
      end
      for (int unsigned r = 0; r < nr; r++) m.ptr[r+1] += m.ptr[r];
      return m;
    endfunction

    // BF16 near 2^scale, or INT16; the subnormal draws keep every product and sum exact in FP32
    function logic [15:0] draw_value(bit second);
      if (vtype == VT_INT16) begin
        int lim = wide_int ? 32767 : 300;
        int v = $urandom_range(2 * lim) - lim;
        if (v == 0) v = 1;
        return 16'(v);
      end
      if (subnormal) begin
        if (kernel == KERNEL_ADD) begin
          if ($urandom_range(3) != 0) return {1'($urandom_range(1)), 8'd0, 7'($urandom_range(127, 1))};
          return {1'($urandom_range(1)), 8'($urandom_range(2, 1)), 7'($urandom_range(127))};
        end else begin
          int unsigned mant = $urandom_range(255, 1);
          int e = -74 + int'($urandom_range(5));
          int p = 0;
          while ((mant >> (p + 1)) != 0) p++;
          return {1'($urandom_range(1)), 8'(127 + e + p), 7'((mant << (7 - p)) & 32'h7F)};
        end
      end
      return {1'($urandom_range(1)), 8'(127 + scale + int'($urandom_range(4)) - 2), 7'($urandom_range(127))};
    endfunction

    // two compressed levels: root segment, outer coordinates, inner segment, inner coordinates, values
    function void store_levels(fb_rand_matrix m, logic [31:0] outer_map[], int first);
      int unsigned kept = 0;
      for (int a = first; a < first + 5; a++) data.arr[a].delete();
      data.arr[first+2].push_back(0);
      for (int unsigned r = 0; r < m.rows; r++) begin
        if (!keep && m.ptr[r+1] == m.ptr[r]) continue;
        kept++;
        data.arr[first+1].push_back(outer_map[r]);
        for (int unsigned p = m.ptr[r]; p < m.ptr[r+1]; p++) begin
          data.arr[first+3].push_back(map_inner[m.idx[p]]);
          data.arr[first+4].push_back(32'(m.val[p]));
        end
        data.arr[first+2].push_back(m.ptr[r+1]);
      end
      data.arr[first].push_back(0);
      data.arr[first].push_back(kept);
    endfunction

    function real to_real(logic [15:0] v);
      if (vtype == VT_INT16) return real'(int'(signed'(v)));
      return bf16_real(v);
    endfunction

    function void push_ref(logic [31:0] i, logic [31:0] j, real v, longint sum_int, real mag, int n);
      data.ref_words.push_back(64'(i));
      data.ref_words.push_back(64'(j));
      data.ref_words.push_back((vtype == VT_INT16) ? 64'(sum_int) : $realtobits(v));
      data.ref_words.push_back($realtobits(mag));
      data.ref_words.push_back(64'(n));
    endfunction

    // float64 and int64 sums of the products, independent of the model
    function void reference_inner();
      for (int unsigned i = 0; i < b.rows; i++) begin
        for (int unsigned j = 0; j < c.rows; j++) begin
          int unsigned p = b.ptr[i];
          int unsigned q = c.ptr[j];
          real sum = 0.0;
          real mag = 0.0;
          longint sum_int = 0;
          int n = 0;
          while (p < b.ptr[i+1] && q < c.ptr[j+1]) begin
            if (b.idx[p] < c.idx[q]) p++;
            else if (b.idx[p] > c.idx[q]) q++;
            else begin
              real prod = to_real(b.val[p]) * to_real(c.val[q]);
              sum += prod;
              mag += abs_real(prod);
              sum_int += longint'(signed'(b.val[p])) * longint'(signed'(c.val[q]));
              n++;
              p++;
              q++;
            end
          end
          if (n > 0) push_ref(map_row[i], map_col[j], sum, sum_int, mag, n);
        end
      end
    endfunction

    function void reference_elementwise();
      bit add = (kernel == KERNEL_ADD);
      for (int unsigned i = 0; i < rows; i++) begin
        for (int unsigned j = 0; j < inner; j++) begin
          int pb = b.find(i, j);
          int pc = c.find(i, j);
          real vb = (pb >= 0) ? to_real(b.val[pb]) : 0.0;
          real vc = (pc >= 0) ? to_real(c.val[pc]) : 0.0;
          longint ib = (pb >= 0) ? longint'(signed'(b.val[pb])) : 0;
          longint ic = (pc >= 0) ? longint'(signed'(c.val[pc])) : 0;
          if (add && (pb >= 0 || pc >= 0)) begin
            push_ref(map_row[i], map_inner[j], vb + vc, ib + ic, abs_real(vb) + abs_real(vc),
                     int'(pb >= 0) + int'(pc >= 0));
          end else if (!add && pb >= 0 && pc >= 0) begin
            push_ref(map_row[i], map_inner[j], vb * vc, ib * ic, abs_real(vb * vc), 1);
          end
        end
      end
    endfunction
  endclass

  // memory latency and backpressure for one stretch of the run
  class fb_rand_mem_profile;
    rand int unsigned lat_min;
    rand int unsigned lat_max;
    rand int unsigned bp_percent;
    rand int unsigned gap_percent;
    rand bit          backpressure;
    rand int unsigned shape;

    constraint c_shape {
      shape dist {
        0 := 2,
        1 := 1,
        2 := 1,
        3 := 1
      };
      shape == 1 -> lat_min == 100 && lat_max == 100;
      shape == 2 -> lat_min == 400 && lat_max == 400;
      shape == 3 -> lat_min == 100 && lat_max == 400;
      lat_min inside {[100 : 400]};
      lat_max inside {[100 : 400]};
      lat_min <= lat_max;
    }
    constraint c_bp {
      backpressure dist {
        1 := 4,
        0 := 1
      };
      bp_percent inside {[0 : 60]};
      gap_percent inside {[0 : 40]};
    }
  endclass

  // a fault planted in one job; hangs and out-of-order coordinates are drawn only by inline constraints
  // with c_kind off, in abort chains and in their own test
  class fb_rand_inject;
    rand fb_inject_e     kind;
    rand fb_desc_check_e check;
    rand bit             decerr;

    constraint c_kind {
      kind dist {
        INJECT_NONE       := 16,
        INJECT_ENTRY      := 2,
        INJECT_DESC_READ  := 2,
        INJECT_FILL       := 2,
        INJECT_WRITEBACK  := 2,
        INJECT_SUMMARY    := 2,
        INJECT_DESC_CHECK := 3,
        INJECT_OVERFLOW   := 2
      };
    }
  endclass

  // submission: jobs per doorbell and the cycles before the next batch
  class fb_rand_submit;
    rand int unsigned batch;
    rand int unsigned gap;

    constraint c_batch {
      batch dist {
        1       := 3,
        [2 : 4] := 2
      };
    }
    constraint c_gap {
      gap dist {
        0            := 2,
        [  1 :   50] := 2,
        [200 : 3000] := 1
      };
    }
  endclass

  // one stretch of the run: registers, jobs, and whether it ends in a reset or an abort chain
  class fb_rand_epoch;
    rand int unsigned       jobs;
    rand logic        [3:0] urgent_clusters;
    rand int unsigned       urgent_percent;
    rand int unsigned       wdog_limit;
    rand bit                usual_classes;
    rand bit                abort_chain;
    rand bit                mid_reset;
    rand int unsigned       reset_delay;
    rand int unsigned       reset_cycles;
    rand int unsigned       reset_phase_ps;
    rand int unsigned       cq_log2;

    constraint c_jobs {jobs inside {[1 : 6]};}
    // a draw of dist is solved as a hard choice of bucket by one of the simulators, so no dist
    // names a variable that another constraint or an inline constraint pins
    constraint c_classes {
      urgent_clusters != 4'h0;
      urgent_clusters != 4'hF;
      usual_classes dist {
        1 := 1,
        0 := 1
      };
      !abort_chain && usual_classes -> urgent_clusters == 4'b1000;
      abort_chain -> urgent_clusters == 4'b1110;
      urgent_percent inside {[0 : 50]};
    }
    constraint c_abort {
      abort_chain -> !mid_reset;
      abort_chain -> wdog_limit inside {[2500 : 6000]};
      !abort_chain -> wdog_limit inside {[30000 : 60000]};
    }
    constraint c_reset {
      reset_delay inside {[0 : 4000]};
      reset_cycles inside {[1 : 40]};
      reset_phase_ps inside {[100 : 1900]};
    }
    constraint c_cq {cq_log2 inside {[2 : 5]};}
  endclass

  // per job: class, cluster count and placement in the tiles
  class fb_rand_job;
    rand bit          urgent;
    rand int unsigned class_draw;
    rand int unsigned clusters;
    rand bit          several;
    rand bit          exact;
    rand bit          shuffle;
    rand int unsigned out_lines;
    rand int unsigned region_start  [NUM_TILES];
    int unsigned      urgent_percent             = 20;
    int unsigned      normal_run                 = 3;
    int unsigned      urgent_run                 = 1;

    constraint c_class {
      class_draw inside {[0 : 99]};
      urgent == (class_draw < urgent_percent);
    }
    constraint c_place {
      exact dist {
        0 := 2,
        1 := 1
      };
      shuffle dist {
        0 := 1,
        1 := 1
      };
      out_lines dist {
        [ 2 :  7] :/ 1,
        [ 8 : 12] :/ 2,
        [13 : 48] :/ 2
      };
      foreach (region_start[t]) region_start[t] inside {[0 : 2]};
    }
    constraint c_clusters {
      several dist {
        0 := 3,
        1 := 1
      };
      !several -> clusters == 1;
      urgent -> clusters inside {[1 : urgent_run]};
      !urgent -> clusters inside {[1 : normal_run]};
    }
  endclass

  // one job of the regression with what was drawn for it
  class fb_rand_entry;
    fb_job         job;
    fb_rand_tensor tensor;
    fb_rand_inject inject;
    int unsigned   clusters;
  endclass

  // longest run of consecutive clusters whose ownership bit matches the class
  function automatic int unsigned class_run(logic [3:0] urgent_clusters, bit urgent);
    int unsigned best = 0;
    int unsigned run = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (urgent_clusters[c] == urgent) run++;
      else run = 0;
      if (run > best) best = run;
    end
    return best;
  endfunction

endpackage

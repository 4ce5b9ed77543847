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
    INJECT_HANG,
    INJECT_STALL,
    INJECT_GATHER_ROW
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

  // 16-bit values in one region, the level buffer's limit on a dense operand
  localparam int unsigned REGION_VALUES = 16384;

  // bytes a read stream can span, from its 32-bit length
  localparam longint unsigned STREAM_SPAN = 64'hFFFF_FFFF;

  // entries of one sparse input array on small and large draws, and steps of a job's busiest unit,
  // which bound the simulation time of a job
  localparam int unsigned SMALL_ARRAY = 2048;
  localparam int unsigned LARGE_ARRAY = 4000;
  localparam real WORK_LIMIT = 60000.0;

  // gathered SpMM draws whose rows span more than one slot of the gather area take slots from here on,
  // 64 apart, so that no other job's rows fall inside their span
  localparam int unsigned WIDE_SLOT = 1024;

  function automatic real bf16_real(logic [15:0] bits);
    return fb_dpi_fp32_to_double({bits, 16'h0000});
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic bit simple_kernel(fb_kernel_e k);
    return k inside {KERNEL_INNER, KERNEL_ADD, KERNEL_MUL};
  endfunction

  function automatic bit dense_kernel(fb_kernel_e k);
    return k inside {KERNEL_SPMM, KERNEL_GSPMM, KERNEL_MTTKRP};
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

    function int unsigned row_nnz(int unsigned r);
      return ptr[r+1] - ptr[r];
    endfunction
  endclass

  // one job's tensors: kernel, shape, density and value ranges are drawn, then the arrays are built
  class fb_rand_tensor;
    rand fb_kernel_e         kernel;
    int unsigned             kernel_pick;
    rand fb_vtype_e          vtype;
    rand bit                 largest;
    rand int unsigned        rows;
    rand int unsigned        inner;
    rand int unsigned        cols;
    rand int unsigned        depth;
    rand int unsigned        dense_cols;
    rand int unsigned        density_ppm;
    rand bit                 skew;
    rand bit                 keep;
    rand bit                 keep_mid;
    rand fb_operand_e        zero_operand;
    rand bit                 top_coords;
    rand bit                 edge_fit;
    rand bit                 subnormal;
    rand bit                 wide_int;
    rand int                 scale;

    // set before randomize: whether a two-cluster kernel can be placed, simple or gathered kernels
    // only, and kernels that other jobs of the epoch use
    bit                      multi_ok = 1;
    bit                      simple_only = 0;
    bit                      gathered_only = 0;
    int                      avoid[2] = '{-1, -1};

    fb_job_data              data;
    fb_rand_matrix           b;
    fb_rand_matrix           c;
    logic             [31:0] map_row      [];
    logic             [31:0] map_col      [];
    logic             [31:0] map_inner    [];
    logic             [15:0] dense        [2][$];
    logic             [31:0] mt_arr       [NUM_MT_ARRAYS][$];

    // weights of the kernels, as ranges of kernel_pick, which pre_randomize() draws; a solver left to
    // pick it gave some kernels no draws at all
    constraint c_kernel {
      (kernel_pick inside {[0 : 2]}) -> kernel == KERNEL_INNER;
      (kernel_pick == 3) -> kernel == KERNEL_ADD;
      (kernel_pick == 4) -> kernel == KERNEL_MUL;
      (kernel_pick inside {[5 : 6]}) -> kernel == KERNEL_ROW;
      (kernel_pick inside {[7 : 8]}) -> kernel == KERNEL_SPMM;
      (kernel_pick inside {[9 : 10]}) -> kernel == KERNEL_GSPMM;
      (kernel_pick inside {[11 : 12]}) -> kernel == KERNEL_GSDDMM;
      (kernel_pick inside {[13 : 16]}) -> kernel == KERNEL_MTTKRP;
    }
    constraint c_vtype {vtype inside {VT_BF16, VT_INT16};}
    constraint c_large {
      largest dist {
        0 := 5,
        1 := 1
      };
    }

    // shapes: rows, inner and cols are I, K and J of the kernel, and depth is MTTKRP's L
    constraint c_shape {
      dense_cols inside {64, 128, 512};
      (kernel inside {KERNEL_SPMM, KERNEL_GSPMM}) -> cols == dense_cols;
      (kernel != KERNEL_MTTKRP) -> depth == 1;
      (!largest && kernel == KERNEL_INNER) -> rows inside {[1 : MAX_ROWS]} && inner inside {[1 : MAX_INNER]} &&
          cols inside {[1 : MAX_COLS]};
      (!largest && kernel inside {KERNEL_ADD, KERNEL_MUL}) -> rows inside {[1 : MAX_ROWS]} &&
          inner inside {[1 : MAX_EW_COLS]} && cols inside {[1 : MAX_COLS]};
      (!largest && kernel == KERNEL_ROW) -> rows inside {[1 : 32]} && inner inside {[1 : 128]} &&
          cols inside {[1 : 64]};
      (!largest && kernel == KERNEL_SPMM) -> rows inside {[1 : 16]} && inner inside {[1 : 32]};
      (!largest && kernel == KERNEL_GSPMM) -> rows inside {[1 : 16]} && inner inside {[1 : 4096]};
      (!largest && kernel == KERNEL_GSDDMM) -> rows inside {[1 : 24]} && cols inside {[1 : 40]} &&
          inner inside {[1 : 512]};
      (!largest && kernel == KERNEL_MTTKRP) -> rows inside {[1 : 12]} && inner inside {[1 : 12]} &&
          depth inside {[1 : 24]} && cols inside {[1 : 64]};

      // the largest shapes: arrays near a region, C of SpMM filling one, rows of a gathered SpMM
      // reaching the stream's 4 GB, and D of MTTKRP filling one region
      (largest && kernel == KERNEL_INNER) -> rows inside {[1 : 4]} && inner inside {[1024 : 65536]} &&
          cols inside {[1 : 4]};
      (largest && kernel inside {KERNEL_ADD, KERNEL_MUL}) -> rows inside {[1 : 64]} &&
          inner inside {[1024 : 16384]} && cols inside {[1 : MAX_COLS]};
      (largest && kernel == KERNEL_ROW) -> rows inside {[8 : 64]} && inner inside {[256 : 1024]} &&
          cols inside {[256 : 1024]};
      (largest && kernel == KERNEL_SPMM) -> rows inside {[1 : 32]} && ((dense_cols == 64) -> inner == 256) &&
          ((dense_cols == 128) -> inner == 128) && ((dense_cols == 512) -> inner == 32);
      (largest && kernel == KERNEL_GSPMM) -> rows inside {[1 : 8]} &&
          ((dense_cols == 64) -> inner inside {[4096 : 33554431]}) &&
          ((dense_cols == 128) -> inner inside {[4096 : 16777215]}) &&
          ((dense_cols == 512) -> inner inside {[4096 : 4194303]});
      (largest && kernel == KERNEL_GSDDMM) -> rows inside {[1 : 64]} && cols inside {[1 : 64]} &&
          inner inside {[513 : 1024]};
      (largest && kernel == KERNEL_MTTKRP) -> rows inside {[1 : 2]} && cols inside {128, 256, 512, 1024} &&
          ((cols == 128) -> inner inside {[1 : 128]} && depth == 128) &&
          ((cols == 256) -> inner inside {[1 : 64]} && depth == 64) &&
          ((cols == 512) -> inner inside {[1 : 32]} && depth == 32) &&
          ((cols == 1024) -> inner inside {[1 : 16]} && depth == 16);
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

    function fb_kernel_e picked(int unsigned pick);
      if (pick <= 2) return KERNEL_INNER;
      if (pick == 3) return KERNEL_ADD;
      if (pick == 4) return KERNEL_MUL;
      if (pick <= 6) return KERNEL_ROW;
      if (pick <= 8) return KERNEL_SPMM;
      if (pick <= 10) return KERNEL_GSPMM;
      if (pick <= 12) return KERNEL_GSDDMM;
      return KERNEL_MTTKRP;
    endfunction

    function bit allowed(fb_kernel_e k);
      if (!multi_ok && k == KERNEL_MTTKRP) return 0;
      if (simple_only && !simple_kernel(k)) return 0;
      if (gathered_only && !(k inside {KERNEL_GSPMM, KERNEL_GSDDMM})) return 0;
      return int'(k) != avoid[0] && int'(k) != avoid[1];
    endfunction

    function void pre_randomize();
      do kernel_pick = $urandom_range(16); while (!allowed(picked(kernel_pick)));
    endfunction

    // coordinates that are references keep their value, and the dense operands are never zero;
    // these are cleared here rather than constrained, so that no dist meets a pinned kernel
    function void post_randomize();
      if (!simple_kernel(kernel)) begin
        top_coords = 0;
        subnormal = 0;
      end
      if (zero_operand == OPERAND_C && !(kernel inside {KERNEL_INNER, KERNEL_ADD, KERNEL_MUL, KERNEL_ROW})) begin
        zero_operand = OPERAND_NONE;
      end
      build();
    endfunction

    // densities scaled down so that arrays fit their regions and the job's work stays bounded; work
    // is given at density one, in steps of the busiest unit
    function void bound_density();
      real cells = real'(rows) * real'(inner);
      real work;
      real array_limit = largest ? LARGE_ARRAY : SMALL_ARRAY;
      real work_limit = WORK_LIMIT;
      real d;
      case (kernel)
        KERNEL_INNER: begin
          cells = real'((rows > cols) ? rows : cols) * real'(inner);
          work = 2.0 * real'(rows) * real'(cols) * real'(inner);
        end
        KERNEL_ADD, KERNEL_MUL: work = 2.0 * cells;
        KERNEL_ROW: work = cells * real'(cols);
        KERNEL_SPMM, KERNEL_GSPMM: work = cells * real'(cols);
        KERNEL_GSDDMM: begin
          cells = real'(rows) * real'(cols);
          work = cells * real'(inner);
        end
        default: begin
          cells = real'(rows) * real'(inner) * real'(depth);
          work = cells * real'(cols);
        end
      endcase
      d = real'(density_ppm) / 1.0e6;
      if (cells * d > array_limit) d = array_limit / cells;
      if (work * d > work_limit) d = work_limit / work;

      // row-wise products grow with both densities, C's at least 5%
      while (kernel == KERNEL_ROW && work * d * ((d > 0.05) ? d : 0.05) > work_limit) d = d * 0.75;
      density_ppm = int'(d * 1.0e6);
      if (density_ppm == 0) density_ppm = 1;
    endfunction

    function void build();
      bound_density();
      data = new();
      data.vtype = vtype;
      data.kernel = kernel;
      data.rows = rows;
      data.inner = inner;
      data.cols = (kernel inside {KERNEL_ADD, KERNEL_MUL}) ? inner : cols;
      data.ref_words.delete();
      foreach (data.arr[a]) data.arr[a].delete();
      case (kernel)
        KERNEL_ROW, KERNEL_SPMM: build_rowwise();
        KERNEL_GSPMM: build_gather_spmm();
        KERNEL_GSDDMM: build_gather_sddmm();
        KERNEL_MTTKRP: build_mttkrp();
        default: build_simple();
      endcase
      data.ref_count = data.ref_words.size() / 5;
    endfunction

    // inner-product SpMSpM and element-wise jobs
    function void build_simple();
      int unsigned b_rows = rows;
      int unsigned b_cols = inner;
      int unsigned c_rows = (kernel == KERNEL_INNER) ? cols : rows;
      b = draw_matrix(b_rows, b_cols, (zero_operand == OPERAND_B) ? 0 : density_ppm, 0);
      c = draw_matrix(c_rows, b_cols, (zero_operand == OPERAND_C) ? 0 : density_ppm, 1);
      coord_map(map_row, rows);
      coord_map(map_col, cols);
      coord_map(map_inner, inner);
      store_levels(b, 0, 1, map_row);
      if (kernel == KERNEL_INNER) store_levels(c, 5, 1, map_col);
      else store_levels(c, 5, 1, map_row);
      if (kernel == KERNEL_INNER) reference_inner();
      else reference_elementwise();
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

    function int unsigned target_count(longint unsigned total, int unsigned ppm);
      longint unsigned t = (total * ppm + 500000) / 1000000;
      if (ppm == 0) return 0;
      if (t == 0 && total * ppm >= 300000) t = 1;
      if (edge_fit && total >= 16) begin
        t = ((t + 15) / 16) * 16;
        if (t > total) t = (total / 16) * 16;
      end
      return int'(t);
    endfunction

    function longint unsigned random_below(longint unsigned n);
      return {$urandom, $urandom} % n;
    endfunction

    function fb_rand_matrix draw_matrix(int unsigned nr, int unsigned nc, int unsigned ppm, bit second);
      fb_rand_matrix   m = new();
      bit              hit                             [longint unsigned];
      longint unsigned total = longint'(nr) * nc;
      int unsigned     need = target_count(total, ppm);
      m.rows = nr;
      m.cols = nc;

      // uniform: selection sampling gives exactly the count, or random positions where the count is a
      // small share of a large matrix; skewed: rows weighted toward the top
      if (!skew && (total <= 65536 || longint'(need) * 4 > total)) begin
        for (longint unsigned p = 0; p < total && need > 0; p++) begin
          if (random_below(total - p) < need) begin
            hit[p] = 1;
            need--;
          end
        end
      end else if (!skew) begin
        while (need > 0) begin
          longint unsigned p = random_below(total);
          if (hit.exists(p)) continue;
          hit[p] = 1;
          need--;
        end
      end else begin
        while (need > 0) begin
          longint unsigned r = 0;
          longint unsigned p;
          int tries = 0;
          do begin
            real x = real'($urandom_range(999)) / 1000.0;
            r = longint'($floor(x * x * x * real'(nr)));
            if (r >= nr) r = nr - 1;
            p = r * nc + random_below(nc);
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
        m.idx.push_back(int'(p % nc));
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

    // two compressed levels: root segment, outer coordinates, inner segment, inner coordinates,
    // values; mapped levels take their coordinates from the maps, the others are references
    function void store_levels(fb_rand_matrix m, int first, bit mapped, logic [31:0] outer_map[]);
      int unsigned kept = 0;
      for (int a = first; a < first + 5; a++) data.arr[a].delete();
      data.arr[first+2].push_back(0);
      for (int unsigned r = 0; r < m.rows; r++) begin
        if (!keep && m.ptr[r+1] == m.ptr[r]) continue;
        kept++;
        data.arr[first+1].push_back(mapped ? outer_map[r] : 32'(r));
        for (int unsigned p = m.ptr[r]; p < m.ptr[r+1]; p++) begin
          data.arr[first+3].push_back(mapped ? map_inner[m.idx[p]] : 32'(m.idx[p]));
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

    function longint to_int(logic [15:0] v);
      return longint'(signed'(v));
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
              sum_int += to_int(b.val[p]) * to_int(c.val[q]);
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
        int unsigned pb = b.ptr[i];
        int unsigned pc = c.ptr[i];
        while (pb < b.ptr[i+1] || pc < c.ptr[i+1]) begin
          int unsigned jb = (pb < b.ptr[i+1]) ? b.idx[pb] : inner;
          int unsigned jc = (pc < c.ptr[i+1]) ? c.idx[pc] : inner;
          int unsigned j = (jb < jc) ? jb : jc;
          bit hb = (jb == j);
          bit hc = (jc == j);
          real vb = hb ? to_real(b.val[pb]) : 0.0;
          real vc = hc ? to_real(c.val[pc]) : 0.0;
          longint ib = hb ? to_int(b.val[pb]) : 0;
          longint ic = hc ? to_int(c.val[pc]) : 0;
          if (add) begin
            push_ref(map_row[i], map_inner[j], vb + vc, ib + ic, abs_real(vb) + abs_real(vc), int'(hb) + int'(hc));
          end else if (hb && hc) begin
            push_ref(map_row[i], map_inner[j], vb * vc, ib * ic, abs_real(vb * vc), 1);
          end
          if (hb) pb++;
          if (hc) pc++;
        end
      end
    endfunction

    // row-wise SpMSpM (C by rows) and SpMM with C dense in the level buffer; C sits in the c_j slots
    function void build_rowwise();
      b = draw_matrix(rows, inner, (zero_operand == OPERAND_B) ? 0 : density_ppm, 0);
      store_levels(b, 0, 0, map_row);
      if (kernel == KERNEL_SPMM) begin
        dense[0].delete();
        repeat (inner * cols) dense[0].push_back(draw_value(1));
        foreach (dense[0][e]) data.arr[A_C_VAL].push_back(32'(dense[0][e]));
      end else begin
        int unsigned c_ppm = (density_ppm < 50000) ? 50000 : density_ppm;
        if (longint'(inner) * cols * c_ppm > longint'(largest ? LARGE_ARRAY : SMALL_ARRAY) * 1000000) begin
          c_ppm = int'(longint'(largest ? LARGE_ARRAY : SMALL_ARRAY) * 1000000 / (longint'(inner) * cols));
          if (c_ppm == 0) c_ppm = 1;
        end
        c = draw_matrix(inner, cols, (zero_operand == OPERAND_C) ? 0 : c_ppm, 1);
        foreach (c.ptr[k]) data.arr[A_C_J_SEG].push_back(c.ptr[k]);
        foreach (c.idx[p]) data.arr[A_C_J_CRD].push_back(c.idx[p]);
        foreach (c.val[p]) data.arr[A_C_VAL].push_back(32'(c.val[p]));
      end
      reference_rowwise();
    endfunction

    // every stored row of B: the columns its products reach, or all N columns of SpMM
    function void reference_rowwise();
      for (int unsigned i = 0; i < rows; i++) begin
        real    sum     [int unsigned];
        real    mag     [int unsigned];
        longint sum_int [int unsigned];
        int     n       [int unsigned];
        if (!keep && b.row_nnz(i) == 0) continue;
        if (kernel == KERNEL_SPMM) begin
          for (int unsigned j = 0; j < cols; j++) begin
            sum[j] = 0.0;
            mag[j] = 0.0;
            sum_int[j] = 0;
            n[j] = b.row_nnz(i);
          end
        end
        for (int unsigned p = b.ptr[i]; p < b.ptr[i+1]; p++) begin
          int unsigned k = b.idx[p];
          if (kernel == KERNEL_SPMM) begin
            for (int unsigned j = 0; j < cols; j++) begin
              logic [15:0] cv = dense[0][k*cols+j];
              real prod = to_real(b.val[p]) * to_real(cv);
              sum[j] += prod;
              mag[j] += abs_real(prod);
              sum_int[j] += to_int(b.val[p]) * to_int(cv);
            end
          end else begin
            for (int unsigned q = c.ptr[k]; q < c.ptr[k+1]; q++) begin
              int unsigned j = c.idx[q];
              real prod = to_real(b.val[p]) * to_real(c.val[q]);
              if (!n.exists(j)) begin
                sum[j] = 0.0;
                mag[j] = 0.0;
                sum_int[j] = 0;
                n[j] = 0;
              end
              sum[j] += prod;
              mag[j] += abs_real(prod);
              sum_int[j] += to_int(b.val[p]) * to_int(c.val[q]);
              n[j]++;
            end
          end
        end
        foreach (n[j]) push_ref(32'(i), 32'(j), sum[j], sum_int[j], mag[j], n[j]);
      end
    endfunction

    // gathered SpMM: B sparse over K rows of C, of which only the referenced rows are drawn
    function void build_gather_spmm();
      fb_gather_data g = new();
      int            at[int unsigned];
      b = draw_matrix(rows, inner, (zero_operand == OPERAND_B) ? 0 : density_ppm, 0);
      store_levels(b, 0, 0, map_row);
      g.operands = 1;
      g.row_vals[0] = cols;
      g.total_rows[0] = inner;
      foreach (b.idx[p]) at[b.idx[p]] = 0;
      foreach (at[k]) begin
        at[k] = g.used[0].size();
        g.used[0].push_back(k);
        repeat (cols) g.vals[0].push_back(draw_value(1));
      end
      data.gather = g;
      for (int unsigned i = 0; i < rows; i++) begin
        if (!keep && b.row_nnz(i) == 0) continue;
        for (int unsigned j = 0; j < cols; j++) begin
          real    sum = 0.0;
          real    mag = 0.0;
          longint sum_int = 0;
          for (int unsigned p = b.ptr[i]; p < b.ptr[i+1]; p++) begin
            logic [15:0] cv = g.vals[0][at[b.idx[p]]*cols+j];
            real prod = to_real(b.val[p]) * to_real(cv);
            sum += prod;
            mag += abs_real(prod);
            sum_int += to_int(b.val[p]) * to_int(cv);
          end
          push_ref(32'(i), 32'(j), sum, sum_int, mag, b.row_nnz(i));
        end
      end
    endfunction

    // gathered SDDMM: the mask in B's slots, rows of A by i and rows of B by j, K values each
    function void build_gather_sddmm();
      fb_gather_data g = new();
      int            at      [2][int unsigned];
      b = draw_matrix(rows, cols, (zero_operand == OPERAND_B) ? 0 : density_ppm, 0);
      store_levels(b, 0, 0, map_row);
      g.operands = 2;
      g.row_vals = '{inner, inner};
      g.total_rows = '{rows, cols};
      for (int unsigned i = 0; i < rows; i++) if (b.row_nnz(i) > 0) at[0][i] = 0;
      foreach (b.idx[p]) at[1][b.idx[p]] = 0;
      for (int o = 0; o < 2; o++) begin
        foreach (at[o][r]) begin
          at[o][r] = g.used[o].size();
          g.used[o].push_back(r);
          repeat (inner) g.vals[o].push_back(draw_value(o == 1));
        end
      end
      data.gather = g;
      for (int unsigned i = 0; i < rows; i++) begin
        for (int unsigned p = b.ptr[i]; p < b.ptr[i+1]; p++) begin
          int unsigned j = b.idx[p];
          real    dot = 0.0;
          real    mag = 0.0;
          longint dot_int = 0;
          for (int unsigned k = 0; k < inner; k++) begin
            logic [15:0] av = g.vals[0][at[0][i]*inner+k];
            logic [15:0] bv = g.vals[1][at[1][j]*inner+k];
            dot += to_real(av) * to_real(bv);
            mag += abs_real(to_real(av) * to_real(bv));
            dot_int += to_int(av) * to_int(bv);
          end
          push_ref(32'(i), 32'(j), to_real(b.val[p]) * dot, to_int(b.val[p]) * dot_int,
                   abs_real(to_real(b.val[p])) * mag, int'(inner) + 1);
        end
      end
    endfunction

    // fused MTTKRP: B as (I x K) rows of L, C (K x J) and D (L x J) dense; keep and keep_mid store
    // empty i and k fibers
    function void build_mttkrp();
      int unsigned fiber_total;
      b = draw_matrix(rows * inner, depth, (zero_operand == OPERAND_B) ? 0 : density_ppm, 0);
      foreach (mt_arr[a]) mt_arr[a].delete();
      dense[0].delete();
      dense[1].delete();
      repeat (inner * cols) dense[0].push_back(draw_value(1));
      repeat (depth * cols) dense[1].push_back(draw_value(1));
      mt_arr[M_B_K_SEG].push_back(0);
      mt_arr[M_B_L_SEG].push_back(0);
      for (int unsigned i = 0; i < rows; i++) begin
        int unsigned row_nnz = b.ptr[(i+1)*inner] - b.ptr[i*inner];
        if (!keep && row_nnz == 0) continue;
        mt_arr[M_B_I_CRD].push_back(i);
        for (int unsigned k = 0; k < inner; k++) begin
          int unsigned r = i * inner + k;
          if (!keep_mid && b.row_nnz(r) == 0) continue;
          mt_arr[M_B_K_CRD].push_back(k);
          for (int unsigned p = b.ptr[r]; p < b.ptr[r+1]; p++) begin
            mt_arr[M_B_L_CRD].push_back(b.idx[p]);
            mt_arr[M_B_VAL].push_back(32'(b.val[p]));
          end
          mt_arr[M_B_L_SEG].push_back(mt_arr[M_B_L_CRD].size());
        end
        mt_arr[M_B_K_SEG].push_back(mt_arr[M_B_K_CRD].size());
      end
      mt_arr[M_B_I_SEG].push_back(0);
      mt_arr[M_B_I_SEG].push_back(mt_arr[M_B_I_CRD].size());
      foreach (dense[0][e]) mt_arr[M_C_VAL].push_back(32'(dense[0][e]));
      foreach (dense[1][e]) mt_arr[M_D_VAL].push_back(32'(dense[1][e]));

      // each non-empty (i, k) row of cluster 0 is rounded once more in its product with C
      foreach (mt_arr[M_B_I_CRD][q]) begin
        int unsigned i = mt_arr[M_B_I_CRD][q];
        int unsigned count = 0;
        real    sum     [] = new[cols];
        real    mag     [] = new[cols];
        longint sum_int [] = new[cols];
        foreach (sum[j]) begin
          sum[j] = 0.0;
          mag[j] = 0.0;
          sum_int[j] = 0;
        end
        for (int unsigned k = 0; k < inner; k++) begin
          int unsigned r = i * inner + k;
          if (b.row_nnz(r) > 0) count += b.row_nnz(r) + 1;
          for (int unsigned p = b.ptr[r]; p < b.ptr[r+1]; p++) begin
            int unsigned l = b.idx[p];
            for (int unsigned j = 0; j < cols; j++) begin
              logic [15:0] cv = dense[0][k*cols+j];
              logic [15:0] dv = dense[1][l*cols+j];
              real prod = to_real(b.val[p]) * to_real(cv) * to_real(dv);
              sum[j] += prod;
              mag[j] += abs_real(prod);
              sum_int[j] += to_int(b.val[p]) * to_int(cv) * to_int(dv);
            end
          end
        end
        for (int unsigned j = 0; j < cols; j++) push_ref(32'(i), 32'(j), sum[j], sum_int[j], mag[j], count);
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

  // a fault planted in one job; hangs, stalls and out-of-order coordinates are drawn only by inline
  // constraints with c_kind off, in abort chains and in their own test, and a row error drawn for a
  // job without gathers becomes a fill error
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
        INJECT_OVERFLOW   := 2,
        INJECT_GATHER_ROW := 2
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

  // one stretch of the run: registers, jobs, and whether it ends in a reset or an abort chain, or
  // runs jobs of different kernels at once; a wide chain aborts a two-cluster job beside a gathered one
  class fb_rand_epoch;
    rand int unsigned       jobs;
    rand logic        [3:0] urgent_clusters;
    rand int unsigned       urgent_percent;
    rand int unsigned       wdog_limit;
    rand bit                usual_classes;
    rand bit                abort_chain;
    rand bit                mid_reset;
    rand bit                wide_chain;
    rand bit                mix;
    rand int unsigned       reset_delay;
    rand int unsigned       reset_cycles;
    rand int unsigned       reset_phase_ps;
    rand int unsigned       cq_log2;

    constraint c_jobs {
      jobs inside {[1 : 6]};
      wide_chain -> jobs >= 2;
      mix -> jobs == 4;
    }
    // a draw of dist is solved as a hard choice of bucket by one of the simulators, so no dist
    // names a variable that another constraint or an inline constraint pins
    constraint c_classes {
      urgent_clusters != 4'h0;
      urgent_clusters != 4'hF;
      usual_classes dist {
        1 := 1,
        0 := 1
      };
      !abort_chain && !mix && usual_classes -> urgent_clusters == 4'b1000;
      abort_chain && !wide_chain -> urgent_clusters == 4'b1110;
      wide_chain || mix -> urgent_clusters == 4'b1000;
      urgent_percent inside {[0 : 50]};
    }
    constraint c_abort {
      abort_chain -> !mid_reset;
      wide_chain -> abort_chain;
      mix -> !abort_chain && !mid_reset;
      abort_chain && !wide_chain -> wdog_limit inside {[2500 : 6000]};
      wide_chain -> wdog_limit inside {[5000 : 8000]};
      !abort_chain -> wdog_limit inside {[30000 : 60000]};
    }
    constraint c_reset {
      reset_delay inside {[0 : 4000]};
      reset_cycles inside {[1 : 40]};
      reset_phase_ps inside {[100 : 1900]};
    }
    constraint c_cq {
      cq_log2 inside {[2 : 5]};
      mix || wide_chain -> cq_log2 >= 3;
    }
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
    rand bit          detour;
    int unsigned      urgent_percent             = 20;
    int unsigned      normal_run                 = 3;
    int unsigned      urgent_run                 = 1;
    // the kernel needs two clusters of its class
    bit               multi_only                 = 0;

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
      !several && !multi_only -> clusters == 1;
      multi_only -> clusters >= 2;
      detour dist {
        0 := 1,
        1 := 1
      };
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
    // B's inner level stored as a mask of this DIM, 0 when compressed
    int unsigned   bv_dim;
    // the row whose read is given an error, and the cycles a stalled fill is held
    logic   [47:0] bad_row;
    int unsigned   stall_cycles;
  endclass

  // kinds of bitvector unit in the cover points
  localparam int BV_UNIT_BITVECTOR = 0;
  localparam int BV_UNIT_BV_VALUE = 1;
  localparam int BV_UNIT_WRITER = 2;

  // mask words of B's inner level, with W words a fiber, that one region can hold beside the
  // other arrays of its tile, and that a tile of its own can hold
  localparam int unsigned BV_SHARED_WORDS = 2048;
  localparam int unsigned BV_ALONE_WORDS = 4096;

  // a tensor whose B can keep its inner level as a mask: a kernel that scans B's inner level with
  // values, coordinates that are their own references, and a mask that fits a tile
  function automatic bit rand_bv_ok(fb_rand_tensor t);
    longint unsigned words = longint'(t.data.arr[A_B_I_CRD].size()) * ((t.inner + 63) / 64);
    return t.kernel inside {KERNEL_INNER, KERNEL_ADD, KERNEL_MUL} && t.inner <= 65536 && !t.top_coords &&
        words > 0 && words <= BV_ALONE_WORDS;
  endfunction

  // B's inner coordinates replaced by its mask, two 32-bit entries a word
  function automatic void rand_bv_mask(fb_job_data d, int unsigned dim);
    int unsigned words = (dim + 63) / 64;
    int unsigned fibers = d.arr[A_B_K_SEG].size() - 1;
    logic [31:0] mask[$];
    for (int unsigned r = 0; r < fibers; r++) begin
      logic [63:0] fiber[] = new[words];
      foreach (fiber[w]) fiber[w] = '0;
      for (int unsigned p = d.arr[A_B_K_SEG][r]; p < d.arr[A_B_K_SEG][r+1]; p++) begin
        fiber[d.arr[A_B_K_CRD][p] / 64][d.arr[A_B_K_CRD][p] % 64] = 1'b1;
      end
      foreach (fiber[w]) begin
        mask.push_back(fiber[w][31:0]);
        mask.push_back(fiber[w][63:32]);
      end
    end
    d.arr[A_B_K_CRD] = mask;
  endfunction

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

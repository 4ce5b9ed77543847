`timescale 1ns / 1ps

package fb_tb_pkg;
  import fb_pkg::*;
  import fb_mem_pkg::*;
  import fb_model_pkg::*;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  localparam logic [47:0] NQ_BASE = 48'h0000_1000_0000;
  localparam logic [47:0] UQ_BASE = 48'h0000_1001_0000;
  localparam logic [47:0] CQ_BASE = 48'h0000_1002_0000;
  localparam logic [47:0] JOB_AREA = 48'h00A5_0000_0000;
  localparam logic [47:0] JOB_SLOT = 48'h0000_0010_0000;
  localparam logic [7:0] GUARD = 8'hA5;
  localparam int unsigned MIN_OUT_LINES = 8;
  localparam int unsigned TILE_LINES = TILE_WORDS / LINE_WORDS;

  typedef enum int {
    KERNEL_INNER,
    KERNEL_ADD,
    KERNEL_MUL,
    KERNEL_ROW,
    KERNEL_SPMM,
    KERNEL_MTTKRP,
    KERNEL_GSPMM,
    KERNEL_GSDDMM
  } fb_kernel_e;

  typedef class fb_rowwise;
  typedef class fb_gather;
  typedef class fb_gather_data;

  // fork waits seen by the crossbar monitors
  longint unsigned fork_wait_max;
  longint unsigned fork_wait_drained;

  // tokens ejected from the ring, counted by the crossbar monitors
  longint unsigned ring_tokens;

  // token moves at any crossbar destination, counted by the crossbar monitors
  longint unsigned xbar_moves;

  // the same per physical cluster, with the cluster's flushes, for crossbars whose instance path
  // names their cluster
  longint unsigned xbar_moves_cluster[NUM_CLUSTERS];
  longint unsigned xbar_flushes_cluster[NUM_CLUSTERS];
  int unsigned     xbar_mons_placed;

  typedef enum int {
    A_B_I_SEG, A_B_I_CRD, A_B_K_SEG, A_B_K_CRD, A_B_VAL,
    A_C_J_SEG, A_C_J_CRD, A_C_K_SEG, A_C_K_CRD, A_C_VAL,
    A_X_I_SEG, A_X_I_CRD, A_X_J_SEG, A_X_J_CRD, A_X_VAL
  } fb_ip_array_e;

  localparam int NUM_IN_ARRAYS = 10;
  localparam int NUM_IP_ARRAYS = 15;

  function automatic string array_name(int a);
    string names[NUM_IP_ARRAYS] = '{"b_i_seg", "b_i_crd", "b_k_seg", "b_k_crd", "b_val", "c_j_seg",
                                    "c_j_crd", "c_k_seg", "c_k_crd", "c_val", "x_i_seg", "x_i_crd",
                                    "x_j_seg", "x_j_crd", "x_val"};
    return names[a];
  endfunction

  function automatic logic [15:0] cfg_addr(int unit, int r);
    return {6'(unit), 10'(r)};
  endfunction

  // AXI4-Lite master

  class fb_axil_driver;
    virtual fb_axil_if vif;
    int unsigned       timeout = 20000;

    function new(virtual fb_axil_if v);
      vif = v;
    endfunction

    function void idle();
      vif.awvalid = 0;
      vif.wvalid = 0;
      vif.bready = 0;
      vif.arvalid = 0;
      vif.rready = 0;
      vif.awaddr = '0;
      vif.awprot = '0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.araddr = '0;
      vif.arprot = '0;
    endfunction

    // inputs change at the falling edge, so a ready seen there holds at the next rising edge
    task write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp);
      bit aw_done = 0;
      bit w_done = 0;
      int unsigned n = 0;
      @(negedge vif.clk);
      vif.awaddr = addr;
      vif.awvalid = 1;
      vif.wdata = data;
      vif.wstrb = 4'hF;
      vif.wvalid = 1;
      vif.bready = 1;
      while (!(aw_done && w_done)) begin
        #1;
        if (vif.awvalid && vif.awready) aw_done = 1;
        if (vif.wvalid && vif.wready) w_done = 1;
        @(negedge vif.clk);
        if (aw_done) vif.awvalid = 0;
        if (w_done) vif.wvalid = 0;
        if (++n > timeout) $fatal(1, "axil write %h: no handshake", addr);
      end
      while (1) begin
        #1;
        if (vif.bvalid) begin
          resp = vif.bresp;
          @(negedge vif.clk);
          vif.bready = 0;
          break;
        end
        @(negedge vif.clk);
        if (++n > timeout) $fatal(1, "axil write %h: no response", addr);
      end
    endtask

    task read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      int unsigned n = 0;
      @(negedge vif.clk);
      vif.araddr = addr;
      vif.arvalid = 1;
      vif.rready = 1;
      while (1) begin
        #1;
        if (vif.arready) begin
          @(negedge vif.clk);
          vif.arvalid = 0;
          break;
        end
        @(negedge vif.clk);
        if (++n > timeout) $fatal(1, "axil read %h: no handshake", addr);
      end
      while (1) begin
        #1;
        if (vif.rvalid) begin
          data = vif.rdata;
          resp = vif.rresp;
          @(negedge vif.clk);
          vif.rready = 0;
          break;
        end
        @(negedge vif.clk);
        if (++n > timeout) $fatal(1, "axil read %h: no response", addr);
      end
    endtask

    task wr(logic [15:0] addr, logic [31:0] data);
      logic [1:0] resp;
      write(addr, data, resp);
      if (resp != AXI_OKAY) $error("register write %h = %h: resp %0d", addr, data, resp);
    endtask

    task rd(logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
      if (resp != AXI_OKAY) $error("register read %h: resp %0d", addr, resp);
    endtask
  endclass

  // interrupt line

  class fb_irq_monitor;
    virtual fb_axil_if vif;
    int unsigned       rises;
    int unsigned       high_cycles;

    function new(virtual fb_axil_if v);
      vif = v;
    endfunction

    task run();
      logic last = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (vif.irq !== 1'b0) $error("irq_o %b during reset", vif.irq);
          last = 0;
          continue;
        end
        if ($isunknown(vif.irq)) $error("irq_o unknown");
        if (vif.irq && !last) rises++;
        if (vif.irq) high_cycles++;
        last = vif.irq;
      end
    endtask
  endclass

  // descriptor: header and a list of configuration writes

  class fb_desc;
    int unsigned  clusters = 1;
    logic [1:0]   vtype;
    logic [3:0]   flags;
    logic [15:0]  magic = DESC_MAGIC;
    logic [47:0]  summary_addr;
    logic [15:0]  addr[$];
    logic [1:0]   lc[$];
    logic [31:0]  data[$];
    int           len_override = -1;
    int           entries_override = -1;

    function void add(int cluster, int unit, int r, logic [31:0] d);
      addr.push_back(cfg_addr(unit, r));
      lc.push_back(2'(cluster));
      data.push_back(d);
    endfunction

    function int unsigned entries();
      return addr.size();
    endfunction

    function int unsigned bytes();
      return DESC_HEADER_BYTES + DESC_ENTRY_BYTES * entries();
    endfunction

    function int unsigned ring_len();
      return (len_override >= 0) ? len_override : bytes();
    endfunction

    function void store(fb_sparse_mem mem, logic [47:0] at);
      logic [31:0] w0 = {magic, flags, vtype, 7'd0, 3'(clusters)};
      mem.wr32(at, w0);
      mem.wr32(at + 4, (entries_override >= 0) ? entries_override : entries());
      mem.wr32(at + 8, summary_addr[31:0]);
      mem.wr32(at + 12, 32'(summary_addr[47:32]));
      for (int i = 4; i < 8; i++) mem.wr32(at + 4 * i, 0);
      foreach (addr[i]) begin
        mem.wr32(at + 32 + 8 * i, {lc[i], 14'd0, addr[i]});
        mem.wr32(at + 36 + 8 * i, data[i]);
      end
    endfunction
  endclass

  // completion record as software reads it

  class fb_record;
    logic [31:0] tag;
    fb_status_e  status;
    fb_class_e   cls;
    logic [3:0]  job;
    logic [15:0] err_unit;
    logic [47:0] err_addr;
    logic [31:0] err_info;
    logic [31:0] cycles;
    logic [31:0] tail_words[2];
    logic [31:0] reserved_bits;

    function void load(fb_sparse_mem mem, logic [47:0] at);
      logic [31:0] w1 = mem.rd32(at + 4);
      tag = mem.rd32(at);
      status = fb_status_e'(w1[3:0]);
      cls = fb_class_e'(w1[8]);
      job = w1[15:12];
      err_unit = w1[31:16];
      reserved_bits = w1 & 32'h0000_0EF0;
      if (mem.rd32(at + 12) & 32'hFFFF_0000) reserved_bits |= 32'h8000_0000;
      err_addr = {mem.rd32(at + 12)[15:0], mem.rd32(at + 8)};
      err_info = mem.rd32(at + 16);
      cycles = mem.rd32(at + 20);
      tail_words[0] = mem.rd32(at + 24);
      tail_words[1] = mem.rd32(at + 28);
    endfunction

    function string str();
      return $sformatf("tag=%h status=%s cls=%0d job=%0d unit=%0d addr=%h info=%h cycles=%0d", tag,
                       status.name(), cls, job, err_unit, err_addr, err_info, cycles);
    endfunction
  endclass

  // one inner-product job's inputs and SciPy's expected result, read from the generator's files

  class fb_job_data;
    fb_vtype_e   vtype;
    fb_kernel_e  kernel;
    logic [31:0] arr[NUM_IN_ARRAYS][$];
    logic [63:0] ref_words[$];
    int unsigned ref_count;
    int unsigned rows;
    int unsigned inner;
    int unsigned cols;
    fb_gather_data gather;

    function bit load(string dir, int index, const ref logic [31:0] meta[$]);
      int base = 16 * (index + 1);
      vtype = fb_vtype_e'(meta[base][1:0]);
      for (int a = 0; a < NUM_IN_ARRAYS; a++) begin
        int unsigned n = meta[base+1+a];
        logic [31:0] tmp[int];
        arr[a].delete();
        if (n == 0) continue;
        $readmemh($sformatf("%s/j%0d_%s.hex", dir, index, array_name(a)), tmp, 0, n - 1);
        for (int i = 0; i < n; i++) arr[a].push_back(tmp.exists(i) ? tmp[i] : 32'hDEAD_BEEF);
      end
      ref_count = meta[base+11];
      rows = meta[base+12];
      inner = meta[base+13];
      cols = meta[base+14];
      kernel = fb_kernel_e'(meta[base+15]);
      ref_words.delete();
      if (ref_count > 0) begin
        logic [63:0] tmp[int];
        $readmemh($sformatf("%s/j%0d_ref.hex", dir, index), tmp, 0, ref_count * 5 - 1);
        for (int i = 0; i < ref_count * 5; i++) ref_words.push_back(tmp.exists(i) ? tmp[i] : '1);
      end
      if (kernel inside {KERNEL_GSPMM, KERNEL_GSDDMM}) begin
        gather = new();
        void'(gather.load(dir, index));
      end
      return 1;
    endfunction

    function int elem_bytes(int a);
      return (a == A_B_VAL || a == A_C_VAL) ? 2 : 4;
    endfunction
  endclass

  // tile and region of every array of the inner-product job

  class fb_placement;
    int          tile[NUM_IP_ARRAYS];
    int          region[NUM_IP_ARRAYS];
    int          base[NUM_IP_ARRAYS];
    int          size[NUM_IP_ARRAYS];
    int          used_lines[NUM_TILES];
    int          used_regions[NUM_TILES];
    int          region_start[NUM_TILES];
    int unsigned need_bytes[NUM_IP_ARRAYS];
    int unsigned out_lines = 16;
    bit          exact = 0;
    bit          shuffle = 0;
    // an array given the last tile to itself, for a dense operand that fills a region or for
    // SpMM's output values
    int          alone = -1;
    // a job that does not fit stops the run, unless the caller draws it again
    bit          must_fit = 1;
    bit          fits = 1;
    // tile and lines of an array fixed by the test, where not negative, and the SPILL region's tile
    int          fixed_tile[NUM_IP_ARRAYS];
    int          fixed_lines[NUM_IP_ARRAYS];
    int          spill_tile = -1;

    function new();
      foreach (region_start[t]) region_start[t] = 0;
      foreach (fixed_tile[a]) begin
        fixed_tile[a]  = -1;
        fixed_lines[a] = -1;
      end
    endfunction

    function fb_array_loc_t loc(int a);
      fb_array_loc_t l;
      l.tile = 2'(tile[a]);
      l.region = 3'(region[a]);
      return l;
    endfunction

    function void place(fb_job_data d);
      fits = place_in_order(d);
      if (!fits) begin
        exact = 1;
        fits = place_largest_first(d);
      end
      if (!fits && must_fit) $fatal(1, "placement: arrays do not fit the tiles");
    endfunction

    function int input_lines(fb_job_data d, int a);
      int lines = (d.arr[a].size() * d.elem_bytes(a) + 31) / 32;
      return (lines == 0) ? 1 : lines;
    endfunction

    // a region under 8 lines must hold the array's whole capacity
    function int output_lines(int a, int lines);
      if (lines < MIN_OUT_LINES && lines * 32 < need_bytes[a]) begin
        lines = (need_bytes[a] < MIN_OUT_LINES * 32) ? (need_bytes[a] + 31) / 32 : MIN_OUT_LINES;
      end
      return lines;
    endfunction

    function void take(int a, int t, int lines);
      tile[a] = t;
      region[a] = used_regions[t]++;
      base[a] = used_lines[t];
      size[a] = lines;
      used_lines[t] += lines;
    endfunction

    function bit room(int a, int t, int lines);
      if (used_lines[t] + lines > TILE_LINES || used_regions[t] >= NUM_REGIONS) return 0;
      return alone < 0 || (a == alone) == (t == NUM_TILES - 1);
    endfunction

    function void clear_tiles();
      foreach (used_lines[t]) begin
        used_lines[t] = 0;
        used_regions[t] = region_start[t];
      end
    endfunction

    function bit place_in_order(fb_job_data d);
      int default_tile[NUM_IP_ARRAYS] = '{0, 0, 1, 1, 2, 0, 0, 3, 3, 2, 1, 1, 2, 3, 2};
      clear_tiles();
      for (int a = 0; a < NUM_IP_ARRAYS; a++) begin
        int lines;
        int t;
        int tries = 0;
        if (a < NUM_IN_ARRAYS) begin
          lines = input_lines(d, a);
          if (!exact) lines += $urandom_range(1, 0);
        end else begin
          lines = output_lines(a, shuffle ? $urandom_range(32, 2) : out_lines);
        end
        t = shuffle ? $urandom_range(NUM_TILES - 1) : default_tile[a];
        if (alone >= 0) t = (a == alone) ? NUM_TILES - 1 : t % (NUM_TILES - 1);
        if (fixed_lines[a] > 0) lines = fixed_lines[a];
        if (fixed_tile[a] >= 0) t = fixed_tile[a];
        while (!room(a, t, lines)) begin
          t = (t + 1) % NUM_TILES;
          if (++tries > NUM_TILES) return 0;
        end
        take(a, t, lines);
      end
      return 1;
    endfunction

    // a dense operand of a whole region leaves no tile room for the spare line and the arrays
    // drawn beside it, so the job is placed again at exact sizes, largest array first, each in
    // the tile with the most free lines
    function bit place_largest_first(fb_job_data d);
      int lines[NUM_IP_ARRAYS];
      int order[$];
      clear_tiles();
      for (int a = 0; a < NUM_IP_ARRAYS; a++) begin
        lines[a] = (a < NUM_IN_ARRAYS) ? input_lines(d, a) : output_lines(a, out_lines);
        order.push_back(a);
      end
      order.sort() with (-lines[item]);
      foreach (order[k]) begin
        int a = order[k];
        int best = -1;
        for (int t = 0; t < NUM_TILES; t++) begin
          if (room(a, t, lines[a]) && (best < 0 || used_lines[t] < used_lines[best])) best = t;
        end
        if (best < 0) return 0;
        take(a, best, lines[a]);
      end
      return 1;
    endfunction
  endclass

  // one job: inputs, memory placement, descriptor, expected outcome

  class fb_job;
    string          name;
    int             slot;
    fb_class_e      cls = CLASS_NORMAL;
    logic [31:0]    tag;
    fb_job_data     data;
    fb_placement    place;
    fb_desc         desc;
    logic [47:0]    base;
    logic [47:0]    desc_addr;
    logic [47:0]    summary_addr;
    logic [47:0]    addr[NUM_IP_ARRAYS];
    int unsigned    alloc[NUM_IP_ARRAYS];
    int unsigned    cap[NUM_IP_ARRAYS];
    int unsigned    cap_slack = 4;
    // bytes left free in memory ahead of each output array, a multiple of 32, and its write stream
    int unsigned    out_skew[5];
    int             out_stream[5] = '{0, 1, 2, 3, 4};
    fb_model_config model_cfg;
    fb_model_cluster model;
    fb_sparse_mem   expect_mem;
    fb_status_e     exp_status = STATUS_OK;
    bit             exp_any_error;
    bit             check_outputs = 1;
    bit             check_scipy = 1;
    bit             ring_detour;
    bit             ring_break;
    // logical cluster whose writers hold the outputs
    int             out_cluster = 0;
    fb_record       record;
    bit             done;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;

    function new(string n, int s, fb_job_data d);
      name = n;
      slot = s;
      data = d;
      tag = 32'h7A60_0000 | 32'(s);
      place = new();
      desc = new();
      base = JOB_AREA + JOB_SLOT * s;
      desc_addr = base;
      summary_addr = base + 48'h8000;
    endfunction

    function fb_array_loc_t loc(int a);
      return place.loc(a);
    endfunction

    // capacities, placement, then the descriptor of the job's kernel
    virtual function void build(int extra_lines = 0);
      logic [47:0] at = base + 48'h9000;
      int out_elems[5];

      // outputs: capacity from the largest possible sizes of the mapping
      out_elems[0] = 2;
      if (data.kernel == KERNEL_INNER) begin
        out_elems[1] = data.arr[A_B_I_CRD].size();
        out_elems[3] = data.arr[A_B_I_CRD].size() * data.arr[A_C_J_CRD].size();
      end else begin
        out_elems[1] = data.arr[A_B_I_CRD].size() + data.arr[A_C_J_CRD].size();
        out_elems[3] = data.arr[A_B_K_CRD].size() + data.arr[A_C_K_CRD].size();
      end
      out_elems[2] = out_elems[1] + 1;
      out_elems[4] = out_elems[3];
      if (fb_rowwise::is_rowwise(this)) fb_rowwise::size_outputs(this, out_elems);
      if (fb_gather::is_gather(this)) fb_gather::size_outputs(this, out_elems);
      for (int o = 0; o < 5; o++) begin
        int a = A_X_I_SEG + o;
        cap[a] = out_elems[o] + cap_slack;
        place.need_bytes[a] = cap[a] * 4;
      end

      // X's values of SpMM in a tile of their own, away from C's reads
      if (data.kernel == KERNEL_SPMM && place.alone < 0 && !place.shuffle) place.alone = A_X_VAL;
      place.place(data);

      // inputs in memory
      for (int a = 0; a < NUM_IN_ARRAYS; a++) begin
        addr[a] = at;
        alloc[a] = data.arr[a].size() * data.elem_bytes(a);
        at += ((alloc[a] + 31) / 32) * 32 + 32 * extra_lines + 32;
      end
      for (int o = 0; o < 5; o++) begin
        int a = A_X_I_SEG + o;
        at += out_skew[o];
        addr[a] = at;
        alloc[a] = ((cap[a] * 4 + 31) / 32) * 32 + 64;
        at += alloc[a];
      end

      desc.vtype = 2'(data.vtype);
      desc.summary_addr = summary_addr;
      if (data.kernel == KERNEL_INNER) build_inner();
      else if (fb_gather::is_gather(this)) fb_gather::build_graph(this);
      else if (fb_rowwise::is_rowwise(this)) fb_rowwise::build_graph(this);
      else build_elementwise(data.kernel == KERNEL_ADD);

      // writers
      desc.add(0, UNIT_WRITER + 0, WRITER_REG_CTRL, 32'h1 | (WRITE_CRD << 1));
      desc.add(0, UNIT_WRITER + 0, WRITER_REG_SEG, 32'(loc(A_X_I_SEG)));
      desc.add(0, UNIT_WRITER + 0, WRITER_REG_CRD, 32'(loc(A_X_I_CRD)));
      desc.add(0, UNIT_WRITER + 0, WRITER_REG_SEG_CAP, cap[A_X_I_SEG]);
      desc.add(0, UNIT_WRITER + 0, WRITER_REG_CRD_CAP, cap[A_X_I_CRD]);
      desc.add(0, UNIT_WRITER + 1, WRITER_REG_CTRL, 32'h1 | (32'(fb_rowwise::dense_c(this) ?
               WRITE_DENSE : WRITE_CRD_VAL) << 1) | (1 << 3));
      desc.add(0, UNIT_WRITER + 1, WRITER_REG_SEG, 32'(loc(A_X_J_SEG)));
      desc.add(0, UNIT_WRITER + 1, WRITER_REG_CRD, 32'(loc(A_X_J_CRD)));
      desc.add(0, UNIT_WRITER + 1, WRITER_REG_VAL, 32'(loc(A_X_VAL)));
      desc.add(0, UNIT_WRITER + 1, WRITER_REG_SEG_CAP, cap[A_X_J_SEG]);
      desc.add(0, UNIT_WRITER + 1, WRITER_REG_CRD_CAP, cap[A_X_J_CRD]);
      desc.add(0, UNIT_WRITER + 1, WRITER_REG_VAL_CAP, cap[A_X_VAL]);

      // regions
      for (int a = 0; a < NUM_IP_ARRAYS; a++) begin
        fb_region_kind_e kind = (a < NUM_IN_ARRAYS) ? REGION_INPUT : REGION_OUTPUT;
        desc.add(0, UNIT_TILE + place.tile[a], 2 * place.region[a], 32'(place.base[a]));
        desc.add(0, UNIT_TILE + place.tile[a], 2 * place.region[a] + 1, (32'(kind) << 16) |
                 32'(place.size[a]));
      end

      // fill streams, one per non-empty input array
      begin
        int s = 0;
        for (int a = 0; a < NUM_IN_ARRAYS; a++) begin
          if (alloc[a] == 0) continue;
          add_fill(s++, addr[a], alloc[a], loc(a));
        end
      end

      // write streams
      for (int o = 0; o < 5; o++) begin
        int a = A_X_I_SEG + o;
        int w = (o < 2) ? 0 : 1;
        fb_array_e arr = (o == 0 || o == 2) ? ARRAY_SEG : (o == 4) ? ARRAY_VAL : ARRAY_CRD;
        int s = out_stream[o];
        if (fb_rowwise::dense_c(this) && (o == 2 || o == 3)) continue;
        desc.add(0, UNIT_WRSTREAM, 4 * s + 0, addr[a][31:0]);
        desc.add(0, UNIT_WRSTREAM, 4 * s + 1, 32'(addr[a][47:32]));
        desc.add(0, UNIT_WRSTREAM, 4 * s + 2, 32'h1 | (32'(w) << 1) | (32'(arr) << 2) |
                 (32'(place.tile[a]) << 4) | (32'(place.region[a]) << 6));
      end

      // sinks
      desc.add(0, UNIT_CLUSTER, 0, fb_gather::is_gather(this) ? 32'h7 : 32'h3);
      if (ring_detour) add_ring_detour();
    endfunction

    // the value stream of writer 1 goes to logical cluster 1 on lane 0 and comes back on lane 4
    function void add_ring_detour();
      int src = (data.kernel == KERNEL_INNER) ? SRC_REDUCER + 0 : SRC_VALUE + 0;
      desc.clusters = 2;
      desc.add(0, UNIT_RING, 0, 32'(LANE_INJECT));
      desc.add(0, UNIT_RING, 4, 32'(LANE_EJECT));
      desc.add(0, UNIT_XBAR, DST_RING + 0, 32'(src));
      desc.add(0, UNIT_XBAR, DST_WRITER + 3, SRC_RING + 4);
      desc.add(1, UNIT_RING, 0, 32'(LANE_EJECT));
      desc.add(1, UNIT_RING, 4, 32'(LANE_INJECT));
      desc.add(1, UNIT_XBAR, DST_RING + 4, SRC_RING + 0);
      if (ring_break) desc.add(1, UNIT_RING, 0, 32'(LANE_OFF));
    endfunction

    // the ring carries a stream unchanged, so the model runs the detoured stream's two ends joined
    function bit ring_entry(int i);
      int unit = int'(desc.addr[i][15:10]);
      int r = int'(desc.addr[i][9:0]);
      if (!ring_detour) return 0;
      if (unit == UNIT_RING) return 1;
      return unit == UNIT_XBAR && ((r >= DST_RING && r < DST_RING + RING_LANES) ||
                                   (desc.data[i] >= SRC_RING && desc.data[i] < XBAR_SRCS));
    endfunction

    // inner-product SpMSpM, one cluster
    function void build_inner();
      bit is_int = (data.vtype == VT_INT16);
      fb_vtype_e vt = data.vtype;

      // scanners
      desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) |
               (1 << 6) | (1 << 7));
      desc.add(0, UNIT_SCANNER + 0, SCAN_REG_SEG, 32'(loc(A_B_I_SEG)));
      desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CRD, 32'(loc(A_B_I_CRD)));
      desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) |
               (ROOT_PER_TOKEN << 4) | (1 << 6) | (1 << 7));
      desc.add(0, UNIT_SCANNER + 1, SCAN_REG_SEG, 32'(loc(A_C_J_SEG)));
      desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CRD, 32'(loc(A_C_J_CRD)));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_SEG, 32'(loc(A_B_K_SEG)));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CRD, 32'(loc(A_B_K_CRD)));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_VAL, 32'(loc(A_B_VAL)));
      desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
      desc.add(0, UNIT_SCANNER + 3, SCAN_REG_SEG, 32'(loc(A_C_K_SEG)));
      desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CRD, 32'(loc(A_C_K_CRD)));
      desc.add(0, UNIT_SCANNER + 3, SCAN_REG_VAL, 32'(loc(A_C_VAL)));

      // repeat, intersect, value, reducer, drop
      desc.add(0, UNIT_REPEAT + 0, 0, 32'h1);
      desc.add(0, UNIT_ISECT + 0, 0, 32'h1 | (1 << 2) | (1 << 3) | (1 << 4));
      desc.add(0, UNIT_VALUE + 0, 0, 32'h1 | (OP_MUL << 1) | (32'(vt) << 3) | (32'(vt) << 5));
      desc.add(0, UNIT_REDUCER + 0, 0, 32'h1 | (OP_ADD << 1) | (32'(is_int) << 3));
      desc.add(0, UNIT_DROP, 0, 32'h1 | (1 << 1));

      // routes
      route(DST_WRITER + 0, SRC_SCANNER + 0);
      route(DST_SCANNER + 1, SRC_SCANNER + 1);
      route(DST_REPEAT + 0, SRC_SCANNER + 1);
      route(DST_REPEAT + 1, SRC_SCANNER + 2);
      route(DST_DROP + 0, SRC_SCANNER + 2);
      route(DST_SCANNER + 3, SRC_SCANNER + 3);
      route(DST_SCANNER + 2, SRC_REPEAT + 0);
      route(DST_ISECT + 0, SRC_SCANNER + 4);
      route(DST_ISECT + 1, SRC_SCANNER + 5);
      route(DST_ISECT + 2, SRC_SCANNER + 6);
      route(DST_ISECT + 3, SRC_SCANNER + 7);
      route(DST_DROP + 1, SRC_ISECT + 0);
      route(DST_VALUE + 0, SRC_ISECT + 1);
      route(DST_VALUE + 1, SRC_ISECT + 2);
      route(DST_REDUCER + 0, SRC_VALUE + 0);
      route(DST_WRITER + 3, SRC_REDUCER + 0);
      route(DST_WRITER + 2, SRC_DROP + 0);
    endfunction

    // element-wise add (union) or multiply (intersection); the C arrays of level i sit in the
    // c_j slots and those of level j in the c_k slots
    function void build_elementwise(bit add);
      fb_vtype_e vt = data.vtype;
      logic [31:0] isect_ctrl = 32'h1 | (32'(add) << 1) | (1 << 2) | (1 << 3) | (1 << 4);

      // scanners
      desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) |
               (1 << 6) | (1 << 7));
      desc.add(0, UNIT_SCANNER + 0, SCAN_REG_SEG, 32'(loc(A_B_I_SEG)));
      desc.add(0, UNIT_SCANNER + 0, SCAN_REG_CRD, 32'(loc(A_B_I_CRD)));
      desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CTRL, 32'h1 | (SCAN_COMPRESSED << 1) | (ROOT_ONCE << 4) |
               (1 << 6) | (1 << 7));
      desc.add(0, UNIT_SCANNER + 1, SCAN_REG_SEG, 32'(loc(A_C_J_SEG)));
      desc.add(0, UNIT_SCANNER + 1, SCAN_REG_CRD, 32'(loc(A_C_J_CRD)));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_SEG, 32'(loc(A_B_K_SEG)));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_CRD, 32'(loc(A_B_K_CRD)));
      desc.add(0, UNIT_SCANNER + 2, SCAN_REG_VAL, 32'(loc(A_B_VAL)));
      desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CTRL, 32'h1 | (SCAN_CMP_VALUE << 1) | (1 << 6) | (1 << 7));
      desc.add(0, UNIT_SCANNER + 3, SCAN_REG_SEG, 32'(loc(A_C_K_SEG)));
      desc.add(0, UNIT_SCANNER + 3, SCAN_REG_CRD, 32'(loc(A_C_K_CRD)));
      desc.add(0, UNIT_SCANNER + 3, SCAN_REG_VAL, 32'(loc(A_C_VAL)));

      // both intersect units and the value unit
      desc.add(0, UNIT_ISECT + 0, 0, isect_ctrl);
      desc.add(0, UNIT_ISECT + 1, 0, isect_ctrl);
      desc.add(0, UNIT_VALUE + 0, 0, 32'h1 | (32'(add ? OP_ADD : OP_MUL) << 1) | (32'(vt) << 3) |
               (32'(vt) << 5));

      // routes
      route(DST_ISECT + 0, SRC_SCANNER + 0);
      route(DST_ISECT + 1, SRC_SCANNER + 1);
      route(DST_ISECT + 2, SRC_SCANNER + 2);
      route(DST_ISECT + 3, SRC_SCANNER + 3);
      route(DST_WRITER + 0, SRC_ISECT + 0);
      route(DST_SCANNER + 2, SRC_ISECT + 1);
      route(DST_SCANNER + 3, SRC_ISECT + 2);
      route(DST_ISECT + 4, SRC_SCANNER + 4);
      route(DST_ISECT + 5, SRC_SCANNER + 5);
      route(DST_ISECT + 6, SRC_SCANNER + 6);
      route(DST_ISECT + 7, SRC_SCANNER + 7);
      route(DST_WRITER + 2, SRC_ISECT + 3);
      route(DST_VALUE + 0, SRC_ISECT + 4);
      route(DST_VALUE + 1, SRC_ISECT + 5);
      route(DST_WRITER + 3, SRC_VALUE + 0);
    endfunction

    function void route(int dst, int src);
      desc.add(0, UNIT_XBAR, dst, 32'(src));
    endfunction

    function void add_fill(int s, logic [47:0] a, int unsigned len, fb_array_loc_t l);
      desc.add(0, UNIT_RDSTREAM, 8 * s + 0, a[31:0]);
      desc.add(0, UNIT_RDSTREAM, 8 * s + 1, 32'(a[47:32]));
      desc.add(0, UNIT_RDSTREAM, 8 * s + 2, len);
      desc.add(0, UNIT_RDSTREAM, 8 * s + 3, 32'(RD_FILL) | (32'(l.tile) << 2) | (32'(l.region) << 4));
    endfunction

    // inputs into memory, guard bytes over the outputs and the summary
    virtual function void store(fb_sparse_mem mem);
      for (int a = 0; a < NUM_IN_ARRAYS; a++) begin
        int eb = data.elem_bytes(a);
        foreach (data.arr[a][i]) begin
          for (int b = 0; b < eb; b++) mem.wr8(addr[a] + i * eb + b, data.arr[a][i][b*8+:8]);
        end
      end
      for (int a = A_X_I_SEG; a < NUM_IP_ARRAYS; a++) mem.fill(addr[a], alloc[a], GUARD);
      mem.fill(summary_addr, 32 * NUM_CLUSTERS, GUARD);
      if (fb_gather::is_gather(this)) fb_gather::store(this, mem);
      desc.store(mem, desc_addr);
    endfunction

    // reference model along the descriptor's configuration writes
    virtual function void predict(fb_sparse_mem mem);
      int unit;
      string why;
      fb_model_config logical[$];
      model_cfg = new();
      foreach (desc.addr[i]) begin
        if (desc.lc[i] == 0 && !ring_entry(i)) model_cfg.write(desc.addr[i], desc.data[i]);
      end
      foreach (desc.lc[i]) begin
        if (desc.lc[i] >= desc.clusters) begin
          exp_status = STATUS_DESCRIPTOR;
          check_outputs = 0;
          return;
        end
      end
      if (desc.magic != DESC_MAGIC || desc.ring_len() != desc.bytes() ||
          desc.clusters == 0 || desc.clusters > 3 || (desc.entries_override >= 0 &&
          desc.entries_override != desc.entries())) begin
        exp_status = STATUS_DESCRIPTOR;
        check_outputs = 0;
        return;
      end

      // every logical cluster, with its neighbours in the run
      for (int c = 0; c < desc.clusters; c++) begin
        fb_model_config cluster_cfg = new();
        logical.push_back(cluster_cfg);
      end
      foreach (desc.addr[i]) logical[desc.lc[i]].write(desc.addr[i], desc.data[i]);
      foreach (logical[c]) begin
        logical[c].below = (c > 0) ? logical[c-1] : null;
        logical[c].above = (c + 1 < desc.clusters) ? logical[c+1] : null;
      end
      foreach (logical[c]) begin
        if (logical[c].check(unit, why)) begin
          exp_status = STATUS_DESCRIPTOR;
          check_outputs = 0;
          return;
        end
      end
      model = new();
      model.cfg = model_cfg;
      model.run(mem);
      expect_mem = new();
      model.write_back(expect_mem);
      if (model.res.err) begin
        exp_status = model.res.status;
        check_outputs = 0;
      end else if (model.res.hang) begin
        exp_status = STATUS_TIMEOUT;
        check_outputs = 0;
      end
    endfunction
  endclass

  // result checks

  class fb_scoreboard;
    int unsigned errors;
    int unsigned checked_jobs;
    int unsigned checked_elems;
    int unsigned max_report = 8;
    real         worst_ratio;

    function void fail(fb_job j, string msg);
      errors++;
      if (errors <= 50) $error("job %s: %s", j.name, msg);
    endfunction

    function void check_record(fb_job j);
      if (j.record.tail_words[0] != 0 || j.record.tail_words[1] != 0 || j.record.reserved_bits != 0) begin
        fail(j, "record reserved bits not zero");
      end
      if (j.record.status == STATUS_OK && (j.record.err_unit != 0 || j.record.err_addr != 0 ||
                                            j.record.err_info != 0)) begin
        fail(j, $sformatf("error fields set in an OK record: %s", j.record.str()));
      end
      if (j.record.tag != j.tag) fail(j, $sformatf("record tag %h, expected %h", j.record.tag, j.tag));
      if (j.record.cls != j.cls) fail(j, $sformatf("record class %0d", j.record.cls));
      if (j.exp_any_error) begin
        if (j.record.status == STATUS_OK) fail(j, "record status OK, expected an error");
      end else if (j.record.status != j.exp_status) begin
        fail(j, $sformatf("record status %s, expected %s (%s)", j.record.status.name(),
                          j.exp_status.name(), j.record.str()));
      end
    endfunction

    function void check_outputs(fb_job j, fb_sparse_mem mem);
      int unsigned bad = 0;
      if (!j.check_outputs || j.record.status != STATUS_OK) return;
      checked_jobs++;

      // summary of the logical cluster that holds the writers; the others have none enabled
      for (int c = 0; c < j.desc.clusters; c++) begin
        logic [47:0] at = j.summary_addr + 32 * c;
        for (int w = 0; w < NUM_WRITERS; w++) begin
          for (int a = 0; a < 3; a++) begin
            logic [31:0] seen = mem.rd32(at + 4 * (3 * w + a));
            logic [31:0] exp = (c == j.out_cluster) ? j.model.count(w, fb_array_e'(a)) : 0;
            if (seen !== exp) fail(j, $sformatf("summary of logical cluster %0d writer %0d array %0d: %0d, expected %0d",
                                                c, w, a, seen, exp));
          end
        end
        for (int k = 6; k < 8; k++) begin
          if (mem.rd32(at + 4 * k) !== 0) fail(j, $sformatf("summary of logical cluster %0d word %0d not zero", c, k));
        end
      end

      // arrays bit for bit, then guard bytes untouched past each array
      for (int o = 0; o < 5; o++) begin
        int a = A_X_I_SEG + o;
        int w = (o < 2) ? 0 : 1;
        fb_array_e arr = (o == 0 || o == 2) ? ARRAY_SEG : (o == 4) ? ARRAY_VAL : ARRAY_CRD;
        int unsigned n = j.model.count(w, arr) * j.model.writer[w].elem_bytes(arr);
        for (int unsigned b = 0; b < j.alloc[a]; b++) begin
          logic [7:0] seen = mem.rd8(j.addr[a] + b);
          logic [7:0] exp = (b < n) ? j.expect_mem.rd8(j.addr[a] + b) : GUARD;
          if (seen !== exp) begin
            bad++;
            if (bad <= max_report) begin
              fail(j, $sformatf("%s byte %0d (element %0d): %h, expected %h%s", array_name(a), b,
                                b / 4, seen, exp, (b < n) ? "" : " (guard)"));
            end
          end
        end
      end
      if (bad > max_report) fail(j, $sformatf("%0d bytes differ in all", bad));
    endfunction

    // the model's result against SciPy in float64 (int64 for INT16)
    function void check_scipy(fb_job j);
      fb_model_writer wi;
      fb_model_writer wj;
      int unsigned e = 0;
      if (j.model == null || j.model.res.err || j.model.res.hang || !j.check_scipy) return;
      if (fb_rowwise::dense_c(j) || j.data.kernel == KERNEL_MTTKRP) begin
        fb_rowwise::check_dense(this, j);
        return;
      end
      wi = j.model.writer[0];
      wj = j.model.writer[1];
      for (int r = 0; r < wi.arr[ARRAY_CRD].size(); r++) begin
        for (int p = wj.arr[ARRAY_SEG][r]; p < wj.arr[ARRAY_SEG][r+1]; p++) begin
          logic [63:0] ri;
          logic [63:0] rj;
          logic [63:0] rv;
          logic [63:0] rm;
          logic [63:0] rn;
          logic [31:0] v = wj.arr[ARRAY_VAL][p];
          if (e >= j.data.ref_count) begin
            fail(j, $sformatf("model has more elements than SciPy (%0d)", j.data.ref_count));
            return;
          end
          ri = j.data.ref_words[5*e];
          rj = j.data.ref_words[5*e+1];
          rv = j.data.ref_words[5*e+2];
          rm = j.data.ref_words[5*e+3];
          rn = j.data.ref_words[5*e+4];
          if (ri[31:0] != wi.arr[ARRAY_CRD][r] || rj[31:0] != wj.arr[ARRAY_CRD][p]) begin
            fail(j, $sformatf("element %0d at (%h,%h), SciPy has (%h,%h)", e, wi.arr[ARRAY_CRD][r],
                              wj.arr[ARRAY_CRD][p], ri, rj));
            return;
          end
          if (j.data.vtype == VT_INT16) begin
            if (v != rv[31:0]) fail(j, $sformatf("(%h,%h) int %h, SciPy %h", ri, rj, v, rv));
          end else begin
            real got = fb_dpi_fp32_to_double(v);
            real exp = $bitstoreal(rv);
            real mag = $bitstoreal(rm);
            real bound = (real'(rn) - 1.0) * (2.0 ** -24) * mag;
            real diff = (got > exp) ? got - exp : exp - got;
            if (diff > bound) begin
              fail(j, $sformatf("(%h,%h) %g vs SciPy %g: off by %g, bound %g (n=%0d)", ri, rj, got,
                                exp, diff, bound, rn));
            end else if (bound > 0 && diff / bound > worst_ratio) begin
              worst_ratio = diff / bound;
            end
          end
          e++;
          checked_elems++;
        end
      end
      if (e != j.data.ref_count) fail(j, $sformatf("model has %0d elements, SciPy %0d", e,
                                                   j.data.ref_count));
    endfunction
  endclass

  `include "fb_tb_rowwise.svh"
  `include "fb_tb_mttkrp.svh"
  `include "fb_tb_gather.svh"

endpackage

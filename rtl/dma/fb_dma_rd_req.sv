`include "fb_assert.svh"

module fb_dma_rd_req
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic              [NUM_CLUSTERS-1:0][      JOB_W-1:0] cluster_job_i,
    input  fb_class_e         [NUM_CLUSTERS-1:0]                  cluster_cls_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the row length and the write entry go elsewhere
    input  fb_stream_table_t  [NUM_CLUSTERS-1:0]                  table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              [DATA_STREAMS-1:0]                  row_idle_o,
    input  logic              [DATA_STREAMS-1:0]                  row_take_i,
    input  logic              [DATA_STREAMS-1:0][BEAT_ADDR_W-1:0] row_addr_i,
    input  logic              [DATA_STREAMS-1:0][ROW_BEATS_W-1:0] row_beats_i,
    input  logic                                                  discard_i,
    input  logic              [       JOB_W-1:0]                  discard_job_i,
    input  fb_cmd_rd_req_t    [             1:0]                  cmd_rd_req_i,
    output logic              [             1:0]                  cmd_rd_ready_o,
    input  logic                                                  free_found_i,
    input  logic              [       TAG_W-1:0]                  free_tag_i,
    input  logic                                                  retire_valid_i,
    input  logic              [    STREAM_W-1:0]                  retire_stream_i,
    input  fb_dma_free_t                                          free_i,
    output fb_dma_alloc_t                                         alloc_o,
    output logic              [ NUM_STREAMS-1:0]                  purge_o,
    output logic              [    AXI_ID_W-1:0]                  ar_id_o,
    output logic              [  AXI_ADDR_W-1:0]                  ar_addr_o,
    output logic              [             7:0]                  ar_len_o,
    output logic              [             3:0]                  ar_qos_o,
    output logic                                                  ar_valid_o,
    input  logic                                                  ar_ready_i,
    output logic                                                  ar_fire_o,
    output logic                                                  ar_command_o,
    output logic              [       JOB_W-1:0]                  ar_job_o
);

  localparam logic [STREAM_COUNT_W-1:0] STREAM_CAP = STREAM_COUNT_W'(STREAM_TAG_CAP);
  localparam logic [TAG_COUNT_W-1:0] CLASS_CAP = TAG_COUNT_W'(CLASS_TAG_CAP);
  localparam logic [TAG_COUNT_W-1:0] ALL_TAGS = TAG_COUNT_W'(NUM_TAGS);
  // one tag per fetcher slot is kept for urgent ring-entry reads, so every other read leaves
  // four behind and back-to-back urgent doorbells each find a tag
  localparam logic [TAG_COUNT_W-1:0] OTHER_CAP = TAG_COUNT_W'(CLASS_TAG_CAP - ENTRY_TAGS);
  localparam logic [TAG_COUNT_W-1:0] SHARED_CAP = TAG_COUNT_W'(NUM_TAGS - ENTRY_TAGS);

  function automatic logic [BURST_W-1:0] burst_beats(logic [BEAT_INDEX_W-1:0] offset,
                                                     logic [READ_BEATS_W-1:0] left);
    logic [BURST_W-1:0] to_boundary;
    to_boundary = BURST_W'(BURST_BEATS) - BURST_W'(offset);
    if (left < READ_BEATS_W'(to_boundary)) begin
      return BURST_W'(left);
    end
    return to_boundary;
  endfunction

  function automatic logic [32:0] stream_end(logic [31:0] len, logic [BEAT_OFFSET_W-1:0] offset);
    logic [32:0] end_byte;
    end_byte = {1'b0, len} + 33'(offset) + 33'(BEAT_BYTES - 1);
    return end_byte;
  endfunction

  // The bytes behind a fill's first burst, from its length and start in one addition, so that
  // neither a compare of the beat count nor a second carry sits in the way. A negative result
  // means that the fill ends before its first burst boundary.
  function automatic logic [33:0] rest_bytes(logic [31:0] len, logic [BEAT_OFFSET_W-1:0] offset,
                                             logic [BEAT_INDEX_W-1:0] beat_index);
    logic [9:0] start;
    start = 10'(offset) + 10'(BEAT_BYTES - 1) + {2'b00, beat_index, BEAT_OFFSET_W'(0)} -
        10'(BURST_BEATS * BEAT_BYTES);
    return {2'b00, len} + {{24{start[9]}}, start};
  endfunction

  // Address and beat counts step in chunks of eight bits, and a chunk takes the carry only when
  // every chunk below it is all ones, so no carry runs further than eight bits. The counts are
  // too wide for a carry through every bit in one cycle.
  localparam int unsigned STEP_W = BEAT_ADDR_W - BEAT_INDEX_W;
  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned CHUNKS = (STEP_W + CHUNK_W - 1) / CHUNK_W;

  function automatic logic [STEP_W-1:0] step_up(logic [STEP_W-1:0] value, logic carry);
    logic [CHUNKS-1:0] ones;
    logic [CHUNKS-1:0] chunk_carry;
    logic run;
    logic [STEP_W-1:0] next;
    for (int c = 0; c < CHUNKS; c++) begin
      ones[c] = 1'b1;
      for (int i = c * CHUNK_W; i < (c + 1) * CHUNK_W && i < STEP_W; i++) begin
        ones[c] = ones[c] && value[i];
      end
    end
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_carry[c] = carry;
      for (int b = 0; b < c; b++) begin
        chunk_carry[c] = chunk_carry[c] && ones[b];
      end
    end
    run = 1'b0;
    for (int i = 0; i < STEP_W; i++) begin
      if (i % CHUNK_W == 0) begin
        run = chunk_carry[i/CHUNK_W];
      end
      next[i] = value[i] ^ run;
      run = run && value[i];
    end
    return next;
  endfunction

  function automatic logic [BEAT_ADDR_W-1:0] addr_step(logic [BEAT_ADDR_W-1:0] addr,
                                                       logic [BURST_W-1:0] beats);
    logic [BEAT_INDEX_W:0] low;
    low = {1'b0, addr[BEAT_INDEX_W-1:0]} + (BEAT_INDEX_W + 1)'(beats);
    return {step_up(addr[BEAT_ADDR_W-1:BEAT_INDEX_W], low[BEAT_INDEX_W]), low[BEAT_INDEX_W-1:0]};
  endfunction

  // the beats behind a full burst, eight fewer
  function automatic logic [READ_BEATS_W-1:0] rest_step(logic [READ_BEATS_W-1:0] rest);
    /* verilator lint_off UNUSEDSIGNAL */  // the count is narrower than the address
    logic [STEP_W-1:0] bursts;
    /* verilator lint_on UNUSEDSIGNAL */
    bursts = ~step_up(~STEP_W'(rest[READ_BEATS_W-1:BEAT_INDEX_W]), 1'b1);
    return {bursts[READ_BEATS_W-BEAT_INDEX_W-1:0], rest[BEAT_INDEX_W-1:0]};
  endfunction

  // bit i is set when any bit below i is set
  function automatic logic [DATA_STREAMS-1:0] any_below(logic [DATA_STREAMS-1:0] bits);
    logic [DATA_STREAMS-1:0] span;
    span = bits;
    for (int d = 1; d < DATA_STREAMS; d = d * 2) begin
      span = span | (span << d);
    end
    return span << 1;
  endfunction

  // beats in a 4 KB page
  localparam int unsigned PAGE_INDEX_W = 12 - BEAT_OFFSET_W;
  localparam int unsigned PAGE_W = BEAT_ADDR_W - PAGE_INDEX_W;

  // increment with its carries from a prefix AND, since a plain add is built as a ripple
  function automatic logic [PAGE_W-1:0] page_up(logic [PAGE_W-1:0] page);
    logic [PAGE_W-1:0] ones;
    ones = page;
    for (int d = 1; d < PAGE_W; d = d * 2) begin
      ones = ones & ~((~ones) << d);
    end
    return page ^ {ones[PAGE_W-2:0], 1'b1};
  endfunction

  // data stream state
  logic [DATA_STREAMS-1:0] active_q;
  logic [DATA_STREAMS-1:0] active_d;
  logic [DATA_STREAMS-1:0][BEAT_ADDR_W-1:0] addr_q;
  logic [DATA_STREAMS-1:0][BEAT_ADDR_W-1:0] addr_d;
  // next burst and the beats behind it; a granted burst leaves the address on a burst
  // boundary, so every later burst is the full eight beats or the rest
  logic [DATA_STREAMS-1:0][BURST_W-1:0] burst_q;
  logic [DATA_STREAMS-1:0][BURST_W-1:0] burst_d;
  logic [DATA_STREAMS-1:0][READ_BEATS_W-1:0] rest_q;
  logic [DATA_STREAMS-1:0][READ_BEATS_W-1:0] rest_d;
  fb_array_loc_t [DATA_STREAMS-1:0] dst_q;
  fb_array_loc_t [DATA_STREAMS-1:0] dst_d;

  // command streams, index fb_class_e
  logic [1:0][BEAT_ADDR_W-1:0] cmd_addr_q;
  logic [1:0][BEAT_ADDR_W-1:0] cmd_addr_d;
  logic [1:0][7:0] cmd_left_q;
  logic [1:0][7:0] cmd_left_d;
  logic [1:0] cmd_idle_q;
  // A burst that ends on a 4 KB boundary leaves the carry into the page number for the next
  // cycle, and the command's next burst waits for it. The whole address step after the burst
  // length is too long a path for one cycle.
  logic [1:0] cmd_carry_q;
  logic [1:0] cmd_carry_d;
  logic [1:0][PAGE_INDEX_W:0] cmd_page_step;
  // ring-entry reads wait in a slot of their own, so a descriptor burst waiting for a tag
  // never holds them up
  logic [1:0] entry_valid_q;
  logic [1:0] entry_valid_d;
  logic [1:0][BEAT_ADDR_W-1:0] entry_addr_q;
  logic [1:0][BEAT_ADDR_W-1:0] entry_addr_d;

  // tags held per stream and per class
  logic [NUM_STREAMS-1:0][STREAM_COUNT_W-1:0] count_q;
  logic [NUM_STREAMS-1:0][STREAM_COUNT_W-1:0] count_d;
  logic [TAG_COUNT_W-1:0] normal_used_q;
  logic [TAG_COUNT_W-1:0] normal_used_d;
  logic [TAG_COUNT_W-1:0] urgent_used_q;
  logic [TAG_COUNT_W-1:0] urgent_used_d;
  // urgent reads other than ring entries
  logic [TAG_COUNT_W-1:0] urgent_other_q;
  logic [TAG_COUNT_W-1:0] urgent_other_d;
  // every tag not held by an urgent ring-entry read
  logic [TAG_COUNT_W-1:0] shared_used_q;
  logic [TAG_COUNT_W-1:0] shared_used_d;
  logic [TAG_COUNT_W-1:0] total_used_q;
  logic [TAG_COUNT_W-1:0] total_used_d;

  // last normal grant went to a command read
  logic normal_cmd_last_q;
  logic normal_cmd_last_d;

  // address register
  logic ar_valid_q;
  logic ar_valid_d;
  logic [TAG_W-1:0] ar_tag_q;
  logic [TAG_W-1:0] ar_tag_d;
  logic [BEAT_ADDR_W-1:0] ar_beat_q;
  logic [BEAT_ADDR_W-1:0] ar_beat_d;
  logic [BURST_W-1:0] ar_beats_q;
  logic [BURST_W-1:0] ar_beats_d;
  fb_class_e ar_cls_q;
  fb_class_e ar_cls_d;
  logic ar_command_q;
  logic ar_command_d;
  logic [JOB_W-1:0] ar_job_q;
  logic [JOB_W-1:0] ar_job_d;

  logic tag_free;
  logic normal_ok;
  logic urgent_other_ok;
  logic urgent_entry_ok;
  logic alloc_entry;
  logic alloc_kept;
  fb_class_e grant_cls;
  logic free_kept;
  logic [DATA_STREAMS-1:0] stream_urgent;
  logic [DATA_STREAMS-1:0][JOB_W-1:0] stream_job;
  logic [DATA_STREAMS-1:0][BURST_W-1:0] stream_burst;
  logic [DATA_STREAMS-1:0] rest_full;
  /* verilator lint_off UNUSEDSIGNAL */  // a short fill needs only its last beat's number
  logic [NUM_CLUSTERS-1:0][32:0] load_end;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the byte offset within the last beat is dropped
  logic [NUM_CLUSTERS-1:0][33:0] load_rest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CLUSTERS-1:0][BURST_W-1:0] load_burst;
  logic [NUM_CLUSTERS-1:0][READ_BEATS_W-1:0] load_rest_beats;
  logic [DATA_STREAMS-1:0][ROW_BEATS_W-1:0] row_rest;
  logic [DATA_STREAMS-1:0][BURST_W-1:0] row_burst;
  logic [DATA_STREAMS-1:0] want;
  logic [DATA_STREAMS-1:0] purge;
  logic [DATA_STREAMS-1:0] arb_gnt;
  logic [DATA_STREAMS-1:0] open_req;
  logic [DATA_STREAMS-1:0] open_gnt;
  logic [DATA_STREAMS-1:0] open_mask;
  logic open_urgent;
  logic open_any;

  // round robin per class over one shared pointer, index fb_class_e
  logic [DATA_STREAMS-1:0] arb_mask_q;
  logic [DATA_STREAMS-1:0] arb_mask_d;
  logic [1:0][DATA_STREAMS-1:0] class_req;
  logic [1:0][DATA_STREAMS-1:0] class_masked;
  logic [1:0][DATA_STREAMS-1:0] masked_below;
  logic [1:0][DATA_STREAMS-1:0] plain_below;
  logic [1:0][DATA_STREAMS-1:0] class_gnt;
  logic [1:0][DATA_STREAMS-1:0] class_mask;
  logic [1:0] masked_any;
  logic urgent_unpicked;
  logic any_urgent;
  logic any_data;
  logic [1:0] cmd_req;
  logic [1:0][BURST_W-1:0] cmd_burst;
  logic take;
  logic grant;
  logic sel_fill;
  logic arb_take;
  fb_class_e cmd_sel;

  // fill pick, held one cycle ahead of its grant
  logic pick_valid_q;
  logic pick_valid_d;
  logic [DATA_STREAMS-1:0] pick_q;
  logic [DATA_STREAMS-1:0] pick_d;
  logic pick_urgent_q;
  logic pick_urgent_d;
  logic pick_live;
  logic pick_load;

  // tag caps per class
  assign tag_free = total_used_q != ALL_TAGS;
  assign normal_ok = tag_free && (normal_used_q < CLASS_CAP) && (shared_used_q < SHARED_CAP);
  assign urgent_other_ok = tag_free && (urgent_used_q < CLASS_CAP) &&
      (urgent_other_q < OTHER_CAP) && (shared_used_q < SHARED_CAP);
  assign urgent_entry_ok = tag_free && (urgent_used_q < CLASS_CAP);

  // requests
  always_comb begin
    for (int s = 0; s < DATA_STREAMS; s++) begin
      stream_urgent[s] = cluster_cls_i[s/RD_STREAMS] == CLASS_URGENT;
      stream_job[s] = cluster_job_i[s/RD_STREAMS];
      stream_burst[s] = burst_q[s];
      // a burst granted in the discard cycle is still issued, and the tag table marks it
      want[s] = active_q[s] && (burst_q[s] != '0) && (count_q[s] != STREAM_CAP);
      // job discard empties the order lists of every stream of the job
      purge[s] = discard_i && active_q[s] && (stream_job[s] == discard_job_i);
    end
    for (int c = 0; c < 2; c++) begin
      cmd_burst[c] = burst_beats(cmd_addr_q[c][BEAT_INDEX_W-1:0], READ_BEATS_W'(cmd_left_q[c]));
    end
    // command streams have no stream cap, the front end's credit and slots bound their reads
    cmd_req[CLASS_NORMAL] = (entry_valid_q[CLASS_NORMAL] ||
        ((cmd_left_q[CLASS_NORMAL] != '0) && !cmd_carry_q[CLASS_NORMAL])) &&
        normal_ok && !urgent_unpicked;
    cmd_req[CLASS_URGENT] = entry_valid_q[CLASS_URGENT] ? urgent_entry_ok :
        ((cmd_left_q[CLASS_URGENT] != '0) && !cmd_carry_q[CLASS_URGENT] && urgent_other_ok);
  end

  // The arbiter picks a fill in the cycle before its grant, so that neither the 64 requests nor
  // the round robin sit on the path of the grant into the stream state and the AR register. The
  // held stream is left out of the next pick, since its state still shows the granted burst. A
  // pick stays until it is granted, and a normal pick waits there for a normal tag, so that it
  // goes in the cycle the tag is freed as before. An urgent request with a tag replaces a normal
  // pick, and an urgent pick without a tag is picked again. The pick register is zero while it
  // holds no pick, so it masks the requests without a select.
  assign open_req = want & ~pick_q;

  // Both classes are arbitrated side by side from prefix ORs, and the class is chosen at the end.
  // The pointer moves one past the new pick, and that mask is the prefix OR below the grant. A
  // stream being purged is left out of the arbiter only, to keep the discard off the grant path.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      class_req[c] = open_req & ~purge &
          ((fb_class_e'(c) == CLASS_URGENT) ? stream_urgent : ~stream_urgent);
      class_masked[c] = class_req[c] & arb_mask_q;
      masked_below[c] = any_below(class_masked[c]);
      plain_below[c] = any_below(class_req[c]);
      masked_any[c] = class_masked[c] != '0;
      class_gnt[c] = masked_any[c] ? (class_masked[c] & ~masked_below[c]) :
          (class_req[c] & ~plain_below[c]);
      class_mask[c] = masked_any[c] ? masked_below[c] : plain_below[c];
    end
  end

  assign open_urgent = ((open_req & stream_urgent) != '0) && urgent_other_ok;
  assign open_any = open_urgent ? (class_req[CLASS_URGENT] != '0) : (class_req[CLASS_NORMAL] != '0);
  assign open_gnt = open_urgent ? class_gnt[CLASS_URGENT] : class_gnt[CLASS_NORMAL];
  assign open_mask = open_urgent ? class_mask[CLASS_URGENT] : class_mask[CLASS_NORMAL];
  assign arb_mask_d = (pick_load && open_any) ? open_mask : arb_mask_q;

  // the stream's state and burst do not change while it is held, so only its class's tags and a
  // discard are checked again
  assign pick_live = pick_valid_q && (pick_urgent_q ? urgent_other_ok : normal_ok);
  assign pick_load = !pick_valid_q || arb_take || (open_urgent && !pick_urgent_q) ||
      (pick_urgent_q && !urgent_other_ok);

  always_comb begin
    pick_valid_d = pick_valid_q && ((pick_q & purge) == '0);
    pick_d = pick_q & ~purge;
    pick_urgent_d = pick_urgent_q;
    if (pick_load) begin
      pick_valid_d = open_any;
      pick_d = open_gnt;
      pick_urgent_d = open_urgent;
    end
  end

  // An urgent fill that has a tag but is not picked yet keeps every normal read out of the cycle,
  // so that a freed tag still goes to the urgent class first.
  assign urgent_unpicked = open_urgent && !(pick_live && pick_urgent_q);

  assign arb_gnt = pick_q;
  assign any_urgent = pick_live && pick_urgent_q;
  assign any_data = pick_live && (pick_urgent_q || !urgent_unpicked);

  // urgent command, urgent fills, normal command, normal fills
  assign take = !ar_valid_q || ar_ready_i;

  // a normal fill goes ahead of a waiting normal command read when the last normal grant was a
  // command read, so a stream of descriptor bursts cannot starve normal fills of freed tags
  assign sel_fill = !cmd_req[CLASS_URGENT] &&
      (any_urgent || (any_data && (!cmd_req[CLASS_NORMAL] || normal_cmd_last_q)));
  assign cmd_sel = cmd_req[CLASS_URGENT] ? CLASS_URGENT : CLASS_NORMAL;
  assign grant = take && (cmd_req[CLASS_URGENT] || cmd_req[CLASS_NORMAL] || any_data);
  assign arb_take = take && sel_fill;
  assign alloc_entry = !sel_fill && entry_valid_q[cmd_sel];

  // A granted fill is urgent exactly when any urgent stream asked, so the class comes from the
  // requests and not from the arbiter's grant.
  assign grant_cls = sel_fill ? (any_urgent ? CLASS_URGENT : CLASS_NORMAL) : cmd_sel;

  // granted burst
  always_comb begin
    alloc_o = '0;
    alloc_o.valid = grant;
    alloc_o.tag = free_tag_i;
    alloc_o.cls = grant_cls;
    if (sel_fill) begin
      // and-or select on the one-hot grant
      for (int s = 0; s < DATA_STREAMS; s++) begin
        alloc_o.stream = alloc_o.stream | (STREAM_W'(s) & {STREAM_W{arb_gnt[s]}});
        alloc_o.dest = alloc_o.dest |
            ((DEST_W'((s / RD_STREAMS) * NUM_TILES) + DEST_W'(dst_q[s].tile)) &
             {DEST_W{arb_gnt[s]}});
        alloc_o.region = alloc_o.region | (dst_q[s].region & {REGION_W{arb_gnt[s]}});
        alloc_o.job = alloc_o.job | (stream_job[s] & {JOB_W{arb_gnt[s]}});
        alloc_o.beats = alloc_o.beats | (stream_burst[s] & {BURST_W{arb_gnt[s]}});
        alloc_o.addr  = alloc_o.addr | (addr_q[s] & {BEAT_ADDR_W{arb_gnt[s]}});
      end
    end else begin
      alloc_o.stream = STREAM_W'(CMD_STREAM + cmd_sel);
      alloc_o.command = 1'b1;
      alloc_o.entry = alloc_entry;
      alloc_o.dest = DEST_W'(CMD_DEST + cmd_sel);
      if (alloc_entry) begin
        alloc_o.beats = BURST_W'(1);
        alloc_o.last  = 1'b1;
        alloc_o.addr  = entry_addr_q[cmd_sel];
      end else begin
        alloc_o.beats = cmd_burst[cmd_sel];
        alloc_o.last  = 8'(cmd_burst[cmd_sel]) == cmd_left_q[cmd_sel];
        alloc_o.addr  = cmd_addr_q[cmd_sel];
      end
    end
  end

  // next bursts of a granted stream, a new row and a loaded fill
  always_comb begin
    for (int s = 0; s < DATA_STREAMS; s++) begin
      rest_full[s] = rest_q[s] >= READ_BEATS_W'(BURST_BEATS);
      row_burst[s] = burst_beats(row_addr_i[s][BEAT_INDEX_W-1:0], READ_BEATS_W'(row_beats_i[s]));
      row_rest[s] = row_beats_i[s] - ROW_BEATS_W'(row_burst[s]);
    end
    // one table entry a cluster, worked out once for whichever stream it names
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      load_end[c] = stream_end(table_i[c].rd.len, table_i[c].rd.addr[BEAT_OFFSET_W-1:0]);
      load_rest[c] = rest_bytes(
          table_i[c].rd.len, table_i[c].rd.addr[BEAT_OFFSET_W-1:0],
          table_i[c].rd.addr[BEAT_OFFSET_W+BEAT_INDEX_W-1:BEAT_OFFSET_W]);
      // a gather stream's length bounds its rows, and it reads nothing until a row comes.
      // A fill that ends before its first burst boundary is one short burst.
      load_burst[c] = '0;
      load_rest_beats[c] = '0;
      if (table_i[c].rd.kind == RD_FILL) begin
        if (load_rest[c][33]) begin
          load_burst[c] = BURST_W'(load_end[c][BEAT_OFFSET_W+BURST_W-1:BEAT_OFFSET_W]);
        end else begin
          load_burst[c] = BURST_W'(BURST_BEATS) -
              BURST_W'(table_i[c].rd.addr[BEAT_OFFSET_W+BEAT_INDEX_W-1:BEAT_OFFSET_W]);
          load_rest_beats[c] = load_rest[c][32:BEAT_OFFSET_W];
        end
      end
    end
  end

  // stream updates
  always_comb begin
    active_d = active_q;
    addr_d = addr_q;
    burst_d = burst_q;
    rest_d = rest_q;
    dst_d = dst_q;
    cmd_addr_d = cmd_addr_q;
    cmd_left_d = cmd_left_q;
    cmd_carry_d = '0;
    entry_valid_d = entry_valid_q;
    entry_addr_d = entry_addr_q;
    count_d = count_q;

    // issue
    for (int s = 0; s < DATA_STREAMS; s++) begin
      // a gather stream takes its next row once the last burst of the row was granted. The row
      // is never taken in a grant cycle, and it is selected first to keep the grant's path short
      if (row_take_i[s]) begin
        addr_d[s]  = row_addr_i[s];
        burst_d[s] = row_burst[s];
        rest_d[s]  = READ_BEATS_W'(row_rest[s]);
      end
      if (arb_take && arb_gnt[s]) begin
        addr_d[s]  = addr_step(addr_q[s], burst_q[s]);
        burst_d[s] = rest_full[s] ? BURST_W'(BURST_BEATS) : BURST_W'(rest_q[s]);
        rest_d[s]  = rest_full[s] ? rest_step(rest_q[s]) : '0;
      end
    end
    for (int c = 0; c < 2; c++) begin
      cmd_page_step[c] = {1'b0, cmd_addr_q[c][PAGE_INDEX_W-1:0]} + (PAGE_INDEX_W + 1)'(cmd_burst[c]);
      if (cmd_carry_q[c]) begin
        cmd_addr_d[c][BEAT_ADDR_W-1:PAGE_INDEX_W] =
            page_up(cmd_addr_q[c][BEAT_ADDR_W-1:PAGE_INDEX_W]);
      end
      if (grant && !sel_fill && (cmd_sel == fb_class_e'(c))) begin
        if (entry_valid_q[c]) begin
          entry_valid_d[c] = 1'b0;
        end else begin
          cmd_addr_d[c][PAGE_INDEX_W-1:0] = cmd_page_step[c][PAGE_INDEX_W-1:0];
          cmd_carry_d[c] = cmd_page_step[c][PAGE_INDEX_W];
          cmd_left_d[c] = cmd_left_q[c] - 8'(cmd_burst[c]);
        end
      end
      if (cmd_rd_req_i[c].valid && cmd_rd_ready_o[c]) begin
        if (cmd_rd_req_i[c].entry) begin
          entry_valid_d[c] = 1'b1;
          entry_addr_d[c]  = cmd_rd_req_i[c].addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
        end else begin
          cmd_addr_d[c] = cmd_rd_req_i[c].addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
          cmd_left_d[c] = cmd_rd_req_i[c].beats;
        end
      end
    end

    // tags per stream
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (s < DATA_STREAMS ? (arb_take && arb_gnt[s % DATA_STREAMS]) :
          (grant && !sel_fill && (cmd_sel == fb_class_e'(s - DATA_STREAMS)))) begin
        count_d[s] = count_d[s] + 1'b1;
      end
      if (retire_valid_i && (retire_stream_i == STREAM_W'(s))) begin
        count_d[s] = count_d[s] - 1'b1;
      end
    end

    // table entries, one stream a cluster a cycle
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int r = 0; r < RD_STREAMS; r++) begin
        if (table_i[c].valid && (table_i[c].index == RD_STREAM_W'(r))) begin
          active_d[c*RD_STREAMS+r] = table_i[c].rd.kind inside {RD_FILL, RD_GATHER};
          addr_d[c*RD_STREAMS+r]   = table_i[c].rd.addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
          burst_d[c*RD_STREAMS+r]  = load_burst[c];
          rest_d[c*RD_STREAMS+r]   = load_rest_beats[c];
          dst_d[c*RD_STREAMS+r]    = table_i[c].rd.dst;
          count_d[c*RD_STREAMS+r]  = '0;
        end
      end
    end

    // job discard
    for (int s = 0; s < DATA_STREAMS; s++) begin
      if (purge[s]) begin
        active_d[s] = 1'b0;
        burst_d[s]  = '0;
        rest_d[s]   = '0;
        count_d[s]  = '0;
      end
    end
  end

  assign purge_o = {2'b00, purge};

  // urgent ring-entry reads are the ones that may use the kept tags
  assign alloc_kept = alloc_entry && (cmd_sel == CLASS_URGENT);
  assign free_kept  = free_i.entry && (free_i.cls == CLASS_URGENT);

  // tags held per class
  always_comb begin
    normal_used_d = normal_used_q;
    urgent_used_d = urgent_used_q;
    urgent_other_d = urgent_other_q;
    shared_used_d = shared_used_q;
    total_used_d = total_used_q;
    normal_cmd_last_d = normal_cmd_last_q;
    if (grant && (grant_cls == CLASS_NORMAL)) begin
      normal_cmd_last_d = !sel_fill;
    end
    if (grant) begin
      total_used_d = total_used_d + 1'b1;
      if (!alloc_kept) begin
        shared_used_d = shared_used_d + 1'b1;
      end
      if (grant_cls == CLASS_URGENT) begin
        urgent_used_d = urgent_used_d + 1'b1;
        if (!alloc_kept) begin
          urgent_other_d = urgent_other_d + 1'b1;
        end
      end else begin
        normal_used_d = normal_used_d + 1'b1;
      end
    end
    if (free_i.valid) begin
      total_used_d = total_used_d - 1'b1;
      if (!free_kept) begin
        shared_used_d = shared_used_d - 1'b1;
      end
      if (free_i.cls == CLASS_URGENT) begin
        urgent_used_d = urgent_used_d - 1'b1;
        if (!free_kept) begin
          urgent_other_d = urgent_other_d - 1'b1;
        end
      end else begin
        normal_used_d = normal_used_d - 1'b1;
      end
    end
  end

  // address register, refilled when empty or taken
  always_comb begin
    ar_valid_d = ar_valid_q;
    ar_tag_d = ar_tag_q;
    ar_beat_d = ar_beat_q;
    ar_beats_d = ar_beats_q;
    ar_cls_d = ar_cls_q;
    ar_command_d = ar_command_q;
    ar_job_d = ar_job_q;
    if (take) begin
      ar_valid_d = grant;
      if (grant) begin
        ar_tag_d = alloc_o.tag;
        ar_beat_d = alloc_o.addr;
        ar_beats_d = alloc_o.beats;
        ar_cls_d = alloc_o.cls;
        ar_command_d = alloc_o.command;
        ar_job_d = alloc_o.job;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      addr_q <= '0;
      burst_q <= '0;
      rest_q <= '0;
      dst_q <= '0;
      cmd_addr_q <= '0;
      cmd_left_q <= '0;
      cmd_idle_q <= '1;
      cmd_carry_q <= '0;
      entry_valid_q <= '0;
      entry_addr_q <= '0;
      count_q <= '0;
      normal_used_q <= '0;
      urgent_used_q <= '0;
      urgent_other_q <= '0;
      shared_used_q <= '0;
      total_used_q <= '0;
      normal_cmd_last_q <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_tag_q <= '0;
      ar_beat_q <= '0;
      ar_beats_q <= '0;
      ar_cls_q <= CLASS_NORMAL;
      ar_command_q <= 1'b0;
      ar_job_q <= '0;
      pick_valid_q <= 1'b0;
      pick_q <= '0;
      pick_urgent_q <= 1'b0;
      arb_mask_q <= '1;
    end else begin
      active_q <= active_d;
      addr_q <= addr_d;
      burst_q <= burst_d;
      rest_q <= rest_d;
      dst_q <= dst_d;
      cmd_addr_q <= cmd_addr_d;
      cmd_left_q <= cmd_left_d;
      cmd_carry_q <= cmd_carry_d;
      for (int c = 0; c < 2; c++) begin
        cmd_idle_q[c] <= cmd_left_d[c] == '0;
      end
      entry_valid_q <= entry_valid_d;
      entry_addr_q <= entry_addr_d;
      count_q <= count_d;
      normal_used_q <= normal_used_d;
      urgent_used_q <= urgent_used_d;
      urgent_other_q <= urgent_other_d;
      shared_used_q <= shared_used_d;
      total_used_q <= total_used_d;
      normal_cmd_last_q <= normal_cmd_last_d;
      ar_valid_q <= ar_valid_d;
      ar_tag_q <= ar_tag_d;
      ar_beat_q <= ar_beat_d;
      ar_beats_q <= ar_beats_d;
      ar_cls_q <= ar_cls_d;
      ar_command_q <= ar_command_d;
      ar_job_q <= ar_job_d;
      pick_valid_q <= pick_valid_d;
      pick_q <= pick_d;
      pick_urgent_q <= pick_urgent_d;
      arb_mask_q <= arb_mask_d;
    end
  end

  always_comb begin
    for (int s = 0; s < DATA_STREAMS; s++) begin
      row_idle_o[s] = active_q[s] && (burst_q[s] == '0);
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      // both terms are flops, the request's entry bit only selects
      cmd_rd_ready_o[c] = cmd_rd_req_i[c].entry ? !entry_valid_q[c] : cmd_idle_q[c];
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_id_o = AXI_ID_W'(ar_tag_q);
  assign ar_addr_o = {ar_beat_q, BEAT_OFFSET_W'(0)};
  assign ar_len_o = 8'(ar_beats_q) - 8'd1;
  assign ar_qos_o = {3'b000, ar_cls_q == CLASS_URGENT};
  assign ar_fire_o = ar_valid_q && ar_ready_i;
  assign ar_command_o = ar_command_q;
  assign ar_job_o = ar_job_q;

  `FB_ASSERT(tag_available, grant |-> free_found_i)
  `FB_ASSERT(normal_cap, normal_used_q <= CLASS_CAP)
  `FB_ASSERT(urgent_cap, urgent_used_q <= CLASS_CAP)
  `FB_ASSERT(urgent_other_cap, urgent_other_q <= OTHER_CAP)
  `FB_ASSERT(kept_tags, shared_used_q <= SHARED_CAP)
  `FB_ASSERT(tags_add_up, (32'(normal_used_q) + 32'(urgent_used_q)) == 32'(total_used_q))
  `FB_ASSERT(shared_adds_up, (32'(normal_used_q) + 32'(urgent_other_q)) == 32'(shared_used_q))
  `FB_ASSERT(total_within_pool, total_used_q <= ALL_TAGS)
  `FB_ASSERT(
      normal_fill_turn,
      take && normal_cmd_last_q && !cmd_req[CLASS_URGENT] && !any_urgent && any_data |-> sel_fill)
  `FB_ASSERT(entry_is_command, alloc_o.valid && alloc_o.entry |-> alloc_o.command)
  `FB_ASSERT_ONEHOT0(pick_onehot, pick_q)
  `FB_ASSERT(pick_still_wants, pick_valid_q |-> (pick_q & want) != '0)
  `FB_ASSERT(pick_zero_unless_valid, pick_valid_q == (pick_q != '0))
  `FB_ASSERT_ONEHOT0(open_onehot, open_gnt)
  `FB_ASSERT(open_requested, (open_gnt & ~open_req) == '0)
  `FB_ASSERT(open_when_request, open_any == (open_gnt != '0))
  `FB_ASSERT(cmd_carry_waits, grant && !sel_fill && !alloc_entry |-> !cmd_carry_q[cmd_sel])
  `FB_ASSERT(cmd_page_wraps, cmd_carry_d[0] |-> cmd_addr_d[0][PAGE_INDEX_W-1:0] == '0)
  `FB_ASSERT(cmd_urgent_page_wraps, cmd_carry_d[1] |-> cmd_addr_d[1][PAGE_INDEX_W-1:0] == '0)
  `FB_ASSERT(page_steps,
             page_up(cmd_addr_q[0][BEAT_ADDR_W-1:PAGE_INDEX_W]) ==
             cmd_addr_q[0][BEAT_ADDR_W-1:PAGE_INDEX_W] + 1'b1)
  `FB_ASSERT(pick_class, pick_valid_q |-> ((pick_q & stream_urgent) != '0) == pick_urgent_q)
  `FB_ASSERT(fill_class, arb_take && (arb_gnt != '0) |->
                            ((arb_gnt & stream_urgent) != '0) == (grant_cls == CLASS_URGENT))
  `FB_ASSERT(
      free_counted,
      free_i.valid |-> ((free_i.cls == CLASS_URGENT) ? (urgent_used_q != '0) : (normal_used_q != '0)))
  `FB_ASSERT(free_kept_counted, free_i.valid && free_kept |-> urgent_used_q != urgent_other_q)
  `FB_ASSERT(
      burst_in_block,
      ar_valid_o |-> ((32'(ar_beat_q[BEAT_INDEX_W-1:0]) + 32'(ar_beats_q)) <= BURST_BEATS) && (ar_beats_q != '0))
  `FB_ASSERT_STABLE(ar_stable, ar_valid_o, ar_ready_i, {ar_id_o, ar_addr_o, ar_len_o, ar_qos_o})
  `FB_ASSERT(cmd_idle_flop, cmd_idle_q == {cmd_left_q[1] == '0, cmd_left_q[0] == '0})
  `FB_ASSERT(cmd_beats_nonzero, cmd_rd_req_i[0].valid |-> cmd_rd_req_i[0].beats != '0)
  `FB_ASSERT(cmd_urgent_beats_nonzero, cmd_rd_req_i[1].valid |-> cmd_rd_req_i[1].beats != '0)
  `FB_ASSERT(entry_one_beat,
             cmd_rd_req_i[0].valid && cmd_rd_req_i[0].entry |-> cmd_rd_req_i[0].beats == 8'd1)
  `FB_ASSERT(urgent_entry_one_beat,
             cmd_rd_req_i[1].valid && cmd_rd_req_i[1].entry |-> cmd_rd_req_i[1].beats == 8'd1)

`ifdef FB_ASSERTIONS_ON
  // a stream that keeps asking sees fewer picks of others than there are streams
  localparam int unsigned WAIT_W = $clog2(DATA_STREAMS + 1);
  logic [DATA_STREAMS-1:0] arb_req;
  assign arb_req = open_urgent ? class_req[CLASS_URGENT] : class_req[CLASS_NORMAL];
  for (genvar s = 0; s < DATA_STREAMS; s++) begin : gen_wait
    logic [WAIT_W-1:0] passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= '0;
      end else if (!arb_req[s] || (open_gnt[s] && pick_load)) begin
        passed_q <= '0;
      end else if (pick_load && open_any && (passed_q != WAIT_W'(DATA_STREAMS))) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    `FB_ASSERT(bounded_wait, passed_q < WAIT_W'(DATA_STREAMS))
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream_check
    if (s < DATA_STREAMS) begin : gen_capped
      `FB_ASSERT(stream_cap, count_q[s] <= STREAM_CAP)
      `FB_ASSERT(rest_steps,
                 !rest_full[s] || (32'(rest_step(rest_q[s])) == 32'(rest_q[s]) - BURST_BEATS))
      `FB_ASSERT(addr_steps, addr_step(addr_q[s], burst_q[s]) == addr_q[s] + BEAT_ADDR_W'(burst_q[s]))
      `FB_ASSERT(row_whole, row_take_i[s] |-> row_idle_o[s] && !(arb_take && arb_gnt[s]))
      `FB_ASSERT(load_once, table_i[s/RD_STREAMS].valid &&
                 (table_i[s/RD_STREAMS].index == RD_STREAM_W'(s % RD_STREAMS)) |-> !active_q[s])
    end else begin : gen_uncapped
      `FB_ASSERT(stream_count_no_wrap, count_q[s] != '1)
    end
    `FB_ASSERT(
        retire_counted,
        retire_valid_i && (retire_stream_i == STREAM_W'(s)) |-> (count_q[s] != '0) || purge_o[s])
  end
`endif

endmodule

`include "fb_assert.svh"

module fb_dma_rob
  import fb_pkg::*;
  import fb_dma_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic               [    AXI_ID_W-1:0] r_id_i,
    input  logic               [  AXI_DATA_W-1:0] r_data_i,
    input  logic               [             1:0] r_resp_i,
    input  logic                                  r_last_i,
    input  logic                                  r_valid_i,
    output logic                                  r_ready_o,
    output logic                                  rx_valid_o,
    output logic               [       TAG_W-1:0] rx_tag_o,
    output logic                                  rx_err_o,
    output logic                                  rx_last_o,
    input  logic               [BEAT_INDEX_W-1:0] rx_beat_i,
    input  logic                                  rx_drop_i,
    input  logic                                  rx_report_i,
    input  logic               [ BEAT_ADDR_W-1:0] rx_addr_i,
    input  logic               [       JOB_W-1:0] rx_job_i,
    input  logic                                  rx_command_i,
    output fb_dma_err_t                           rd_err_o,
    output logic                                  rx_active_o,
    output logic               [       JOB_W-1:0] rx_active_job_o,
    input  logic               [    NUM_TAGS-1:0] req_i,
    input  logic               [    NUM_TAGS-1:0] urgent_i,
    output logic               [    NUM_TAGS-1:0] gnt_o,
    input  fb_dma_deliver_t                       deliver_i,
    output logic               [   NUM_DESTS-1:0] room_o,
    output logic               [  FILL_DESTS-1:0] fill_push_o,
    output fb_dma_fill_entry_t                    fill_entry_o,
    input  logic               [  FILL_DESTS-1:0] fill_pop_i,
    input  logic               [  FILL_DESTS-1:0] fill_flush_i,
    output fb_cmd_rd_beat_t    [             1:0] cmd_rd_beat_o,
    input  logic                                  discard_i,
    input  logic               [       JOB_W-1:0] discard_job_i,
    input  logic                                  late_discard_i,
    input  logic               [       JOB_W-1:0] late_job_i
);

  localparam logic [CREDIT_W-1:0] FULL_CREDIT = CREDIT_W'(FILL_DEPTH);

  // response register
  logic r_ready_q;
  logic r_take;
  logic r_valid_q;
  logic [TAG_W-1:0] r_tag_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic r_err_q;
  logic r_last_q;

  // Ready comes from a register so that the reset reaches reset pins alone. It rises a cycle
  // after the reset ends.
  assign r_take = r_valid_i && r_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_tag_q   <= '0;
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= r_take;
      if (r_take) begin
        r_tag_q  <= TAG_W'(r_id_i);
        r_err_q  <= r_resp_i[1];
        r_last_q <= r_last_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_data_q <= r_data_i;
    end
  end

  assign r_ready_o = r_ready_q;
  assign rx_valid_o = r_valid_q;
  assign rx_tag_o = r_tag_q;
  assign rx_err_o = r_err_q;
  assign rx_last_o = r_last_q;

  assign rd_err_o.valid = rx_report_i;
  assign rd_err_o.job = rx_job_i;
  assign rd_err_o.kind = DMA_ERR_READ;
  assign rd_err_o.addr = {rx_addr_i, BEAT_OFFSET_W'(0)};

  assign rx_active_o = r_valid_q && !rx_command_i;
  assign rx_active_job_o = rx_job_i;

  // Delivery choice: urgent heads first, then round robin. The urgent heads and all heads are
  // picked side by side, and the urgent pick is taken when it finds one, which keeps the wide OR
  // of the urgent requests off the path into the pickers.
  logic [1:0][NUM_TAGS-1:0] pick_req;
  logic [NUM_TAGS-1:0] mask_q;
  logic [NUM_TAGS-1:0] mask_d;
  logic [1:0] after_found;
  logic [1:0][TAG_W-1:0] after_tag;
  logic [1:0][NUM_TAGS-1:0] after_onehot;
  logic [1:0] first_found;
  logic [1:0][TAG_W-1:0] first_tag;
  logic [1:0][NUM_TAGS-1:0] first_onehot;
  logic [1:0][NUM_TAGS-1:0] pick_gnt;
  logic [1:0][TAG_W-1:0] pick_tag;
  logic any_urgent;
  logic [TAG_W-1:0] gnt_tag;
  logic deliver;

  assign pick_req[0] = req_i & urgent_i;
  assign pick_req[1] = req_i;

  // round robin: the lowest request above the last grant, else the lowest of all
  for (genvar p = 0; p < 2; p++) begin : gen_pick
    fb_dma_first #(
        .WIDTH(NUM_TAGS),
        .GROUP(8)
    ) u_pick_after (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (pick_req[p] & mask_q),
        .found_o (after_found[p]),
        .index_o (after_tag[p]),
        .onehot_o(after_onehot[p])
    );

    fb_dma_first #(
        .WIDTH(NUM_TAGS),
        .GROUP(8)
    ) u_pick_first (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (pick_req[p]),
        .found_o (first_found[p]),
        .index_o (first_tag[p]),
        .onehot_o(first_onehot[p])
    );

    assign pick_gnt[p] = after_found[p] ? after_onehot[p] : first_onehot[p];
    assign pick_tag[p] = after_found[p] ? after_tag[p] : first_tag[p];
  end

  assign any_urgent = first_found[0];
  assign deliver = first_found[1];
  assign gnt_o = any_urgent ? pick_gnt[0] : pick_gnt[1];
  assign gnt_tag = any_urgent ? pick_tag[0] : pick_tag[1];

  always_comb begin
    mask_d = mask_q;
    if (deliver) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        mask_d[t] = TAG_W'(t) > gnt_tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  // A beat of a job being discarded never reaches its fill queue. The tag is marked from the
  // cycle after the discard, so a beat chosen up to two cycles earlier is checked against the
  // discard and its late copy both while the buffer reads and when it leaves.
  function automatic logic killed(logic [DEST_W-1:0] dest, logic [JOB_W-1:0] job, logic discard,
                                  logic [JOB_W-1:0] discard_job, logic late_discard,
                                  logic [JOB_W-1:0] late_job);
    return (dest < DEST_W'(FILL_DESTS)) &&
        ((discard && (job == discard_job)) || (late_discard && (job == late_job)));
  endfunction

  // The buffer is read a cycle after the choice, from registers, because the choice and the
  // tag table's beat count are too slow for the RAM's address setup. A slot is written again only
  // after its tag is freed and reissued on AR, which takes longer than this cycle.
  fb_dma_beat_t read_q;
  logic [TAG_W-1:0] read_tag_q;
  logic [BEAT_INDEX_W-1:0] read_beat_q;
  logic read_killed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      read_tag_q <= '0;
      read_beat_q <= '0;
    end else begin
      read_q.valid <= deliver;
      if (deliver) begin
        read_tag_q <= gnt_tag;
        read_beat_q <= deliver_i.beat;
        read_q.dest <= deliver_i.dest;
        read_q.region <= deliver_i.region;
        read_q.job <= deliver_i.job;
        read_q.entry <= deliver_i.entry;
        read_q.last <= deliver_i.last;
        read_q.err <= deliver_i.err;
      end
    end
  end

  // reorder buffer, one slot per tag and beat
  logic [AXI_DATA_W-1:0] rob_rdata;

  fb_ram_rob u_rob (
      .clk_i  (clk_i),
      .we_i   (r_valid_q && !rx_drop_i),
      .waddr_i({r_tag_q, rx_beat_i}),
      .wdata_i(r_data_q),
      .re_i   (read_q.valid),
      .raddr_i({read_tag_q, read_beat_q}),
      .rdata_o(rob_rdata)
  );

  // beat leaving the buffer with its data
  fb_dma_beat_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      read_killed_q <= 1'b0;
    end else begin
      beat_q <= read_q;
      read_killed_q <= read_q.valid && killed(
          read_q.dest, read_q.job, discard_i, discard_job_i, late_discard_i, late_job_i
      );
    end
  end

  // fill queue credits; a delivery is taken off a cycle late, from a registered one-hot of its
  // queue, and that queue's room already counts it, so the grant no longer feeds the counters
  logic [FILL_DESTS-1:0][CREDIT_W-1:0] credit_q;
  logic [FILL_DESTS-1:0][CREDIT_W-1:0] credit_d;
  logic [FILL_DESTS-1:0] delivered_q;
  logic [FILL_DESTS-1:0] flushed_q;
  logic [FILL_DESTS-1:0] spent;
  logic [FILL_DESTS-1:0] room_one_q;
  logic [FILL_DESTS-1:0] room_two_q;

  always_comb begin
    for (int d = 0; d < FILL_DESTS; d++) begin
      spent[d] = delivered_q[d] && !flushed_q[d];
      credit_d[d] = credit_q[d];
      if (spent[d]) begin
        credit_d[d] = credit_d[d] - 1'b1;
      end
      if (fill_pop_i[d]) begin
        credit_d[d] = credit_d[d] + 1'b1;
      end
      if (fill_flush_i[d]) begin
        credit_d[d] = FULL_CREDIT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q    <= {FILL_DESTS{FULL_CREDIT}};
      delivered_q <= '0;
      flushed_q   <= '0;
      room_one_q  <= '1;
      room_two_q  <= '1;
    end else begin
      credit_q  <= credit_d;
      flushed_q <= fill_flush_i;
      for (int d = 0; d < FILL_DESTS; d++) begin
        delivered_q[d] <= deliver && (deliver_i.dest == DEST_W'(d));
        room_one_q[d]  <= credit_d[d] != '0;
        room_two_q[d]  <= credit_d[d] > CREDIT_W'(1);
      end
    end
  end

  // Room is chosen between two registered answers by the delivery of the last cycle, which keeps
  // the credit compare off the path through the grant. A flush restores full credit, and full
  // credit covers two beats, so a flushed queue has room either way.
  always_comb begin
    room_o = '1;
    for (int d = 0; d < FILL_DESTS; d++) begin
      room_o[d] = delivered_q[d] ? room_two_q[d] : room_one_q[d];
    end
  end

  logic beat_killed;

  assign beat_killed = read_killed_q || killed(
      beat_q.dest, beat_q.job, discard_i, discard_job_i, late_discard_i, late_job_i
  );

  always_comb begin
    for (int d = 0; d < FILL_DESTS; d++) begin
      fill_push_o[d] = beat_q.valid && !beat_killed && (beat_q.dest == DEST_W'(d));
    end
  end

  assign fill_entry_o.job = beat_q.job;
  assign fill_entry_o.region = beat_q.region;
  assign fill_entry_o.data = rob_rdata;

  // command beats
  fb_cmd_rd_beat_t [1:0] cmd_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_beat_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        cmd_beat_q[c].valid <= beat_q.valid && (beat_q.dest == DEST_W'(CMD_DEST + c));
        if (beat_q.valid && (beat_q.dest == DEST_W'(CMD_DEST + c))) begin
          cmd_beat_q[c].entry <= beat_q.entry;
          cmd_beat_q[c].last  <= beat_q.last;
          cmd_beat_q[c].err   <= beat_q.err;
          cmd_beat_q[c].data  <= rob_rdata;
        end
      end
    end
  end

  assign cmd_rd_beat_o = cmd_beat_q;

  `FB_ASSERT_INIT(room_two_at_full, FILL_DEPTH >= 2)
  `FB_ASSERT_KNOWN(r_valid_known, r_valid_i)
  `FB_ASSERT(r_id_in_range, r_valid_i |-> (32'(r_id_i) < NUM_TAGS))
  `FB_ASSERT(r_data_known, r_valid_i |-> !$isunknown({r_id_i, r_resp_i, r_last_i}))
  `FB_ASSERT_ONEHOT0(grant_onehot, gnt_o)
  `FB_ASSERT(grant_requested, (gnt_o & ~req_i) == '0)
  `FB_ASSERT(grant_urgent_first, |(req_i & urgent_i) |-> (gnt_o & urgent_i) != '0)
  `FB_ASSERT(deliver_has_credit,
             deliver && (deliver_i.dest < DEST_W'(FILL_DESTS)) |-> room_o[deliver_i.dest])

`ifdef FB_ASSERTIONS_ON
  for (genvar d = 0; d < FILL_DESTS; d++) begin : gen_credit_check
    `FB_ASSERT(credit_bounded, credit_q[d] <= FULL_CREDIT)
    `FB_ASSERT(credit_spent, spent[d] |-> credit_q[d] != '0)
    `FB_ASSERT(room_exact, room_o[d] == (credit_q[d] > CREDIT_W'(spent[d])))
  end
`endif

endmodule

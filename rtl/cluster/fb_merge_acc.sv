`include "fb_assert.svh"

module fb_merge_acc
  import fb_pkg::*;
#(
    parameter  int unsigned FIFO_DEPTH  = IN_FIFO_DEPTH,
    parameter  int unsigned CRD_DEPTH   = MERGE_CRD_FIFO_DEPTH,
    localparam int unsigned N_IN        = 2,
    localparam int unsigned N_OUT       = 2,
    localparam int unsigned OUT_DEPTH   = 4,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned SPILL_LEN_W = TILE_ADDR_W + 1
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            flush_i,
    input  fb_merge_cfg_t                   cfg_i,
    input  logic          [LINE_SIZE_W-1:0] spill_size_i,
    input  logic          [       N_IN-1:0] in_valid_i,
    input  fb_token_t     [       N_IN-1:0] in_token_i,
    output logic          [       N_IN-1:0] in_ready_o,
    output logic          [      N_OUT-1:0] out_valid_o,
    output fb_token_t     [      N_OUT-1:0] out_token_o,
    input  logic          [      N_OUT-1:0] out_ready_i,
    output fb_unit_err_t                    err_o,
    output fb_tile_req_t  [  NUM_TILES-1:0] tile_req_o,
    input  logic          [  NUM_TILES-1:0] tile_gnt_i,
    input  fb_tile_rsp_t  [  NUM_TILES-1:0] tile_rsp_i
);

  localparam int unsigned CRD = 0;
  localparam int unsigned VAL = 1;

  logic           [        N_IN-1:0]                   fifo_ready;
  logic           [        N_IN-1:0]                   head_valid;
  fb_token_t      [        N_IN-1:0]                   head;
  logic                                                take;
  logic                                                pair_valid;
  fb_merge_in_t                                        pair;
  fb_stream_err_e                                      pair_err;

  logic                                                running;
  logic                                                taking;
  logic                                                sorted;
  fb_unit_err_t                                        err_q;
  logic                                                done_q;

  // sorted mode
  logic                                                ingest_take;
  fb_unit_err_t                                        ingest_err;
  logic           [             1:0]                   ingest_write_en;
  logic           [MERGE_ADDR_W-1:0]                   ingest_write_addr;
  logic           [      WORD_W-1:0]                   ingest_write_data;
  logic                                                pass_push;
  fb_merge_pass_t                                      pass_in;
  logic                                                pass_ready;
  logic                                                pass_valid;
  fb_merge_pass_t                                      pass_head;
  logic                                                pass_pop;
  logic                                                pass_bypass;
  logic                                                pass_next_valid;
  fb_merge_pass_t                                      pass_next;
  logic                                                seq_push;
  fb_merge_seq_t                                       seq_in;
  logic                                                seq_ready;
  logic                                                seq_valid;
  fb_merge_seq_t                                       seq_head;
  logic                                                seq_pop;
  logic           [             1:0]                   bank_release;
  logic           [             1:0]                   tree_read_en;
  logic           [MERGE_ADDR_W-1:0]                   tree_read_addr;
  logic                                                spill_ready;
  logic           [ SPILL_LEN_W-1:0]                   spill_len;
  logic                                                spill_claim;
  logic                                                spill_read_want;
  logic                                                spill_read_take;
  logic                                                spill_rsp_valid;
  logic           [      WORD_W-1:0]                   spill_rsp_data;
  logic                                                spill_reads_idle;
  logic                                                root_valid;
  fb_merge_elem_t                                      root_elem;
  logic                                                root_pop;
  fb_unit_err_t                                        spill_err;
  logic                                                seq_out_valid;
  fb_token_pair_t                                      seq_out_pair;

  // dense mode
  logic                                                dense_take;
  fb_unit_err_t                                        dense_err;
  logic           [             1:0]                   dense_read_en;
  logic           [             1:0][MERGE_ADDR_W-1:0] dense_read_addr;
  logic           [             1:0]                   dense_write_en;
  logic           [MERGE_ADDR_W-1:0]                   dense_write_addr;
  logic           [      WORD_W-1:0]                   dense_write_data;
  logic                                                dense_out_valid;
  fb_token_pair_t                                      dense_out_pair;

  // banks
  logic           [             1:0]                   bank_write_en;
  logic           [MERGE_ADDR_W-1:0]                   bank_write_addr;
  logic           [      WORD_W-1:0]                   bank_write_data;
  logic           [             1:0]                   bank_read_en;
  logic           [             1:0][MERGE_ADDR_W-1:0] bank_read_addr;
  logic           [             1:0][      WORD_W-1:0] bank_read_data;

  // output
  logic                                                out_push;
  fb_token_pair_t                                      out_push_pair;
  logic                                                out_fifo_ready;
  logic                                                out_head_valid;
  fb_token_pair_t                                      out_head;
  logic           [ OUT_COUNT_W-1:0]                   out_count;
  logic           [       N_OUT-1:0]                   out_en;
  logic           [       N_OUT-1:0]                   taken_q;
  logic           [       N_OUT-1:0]                   out_done;
  logic                                                out_pop;

  assign sorted  = cfg_i.mode == MERGE_SORTED;
  assign running = cfg_i.enable && !err_q.valid;
  assign taking  = running && !done_q;

  // input fifos
  for (genvar i = 0; i < N_IN; i++) begin : gen_in
    fb_fifo #(
        .WIDTH(TOKEN_W),
        .DEPTH(i == 0 ? CRD_DEPTH : FIFO_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i[i] && cfg_i.enable),
        .in_data_i  (in_token_i[i]),
        .in_ready_o (fifo_ready[i]),
        .out_valid_o(head_valid[i]),
        .out_data_o (head[i]),
        .out_ready_i(take),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign in_ready_o[i] = fifo_ready[i] && cfg_i.enable;
  end

  // pairing
  assign pair_valid = head_valid[CRD] && head_valid[VAL];

  always_comb begin
    pair_err = SERR_NONE;
    if (head[CRD].ctl inside {CTL_RSVD, CTL_EMPTY} || head[VAL].ctl == CTL_RSVD) begin
      pair_err = SERR_RESERVED;
    end else if (head[CRD].ctl == CTL_DATA) begin
      if (!(head[VAL].ctl inside {CTL_DATA, CTL_EMPTY})) begin
        pair_err = SERR_PAIR;
      end
    end else if (head[VAL].ctl != head[CRD].ctl) begin
      pair_err = SERR_PAIR;
    end

    pair.kind = MERGE_IN_DONE;
    if (head[CRD].ctl == CTL_DATA) begin
      pair.kind = MERGE_IN_ELEM;
    end else if (fb_is_stop(head[CRD].ctl)) begin
      pair.kind = MERGE_IN_STOP;
    end
    pair.level = fb_stop_level(head[CRD].ctl);
    pair.crd   = head[CRD].data;
    pair.val   = (head[VAL].ctl == CTL_EMPTY) ? '0 : head[VAL].data;
  end

  assign take = taking && pair_valid && pair_err == SERR_NONE
      && (sorted ? ingest_take : dense_take);

  // sorted mode
  fb_merge_ingest u_ingest (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .active_i      (taking && sorted && pair_err == SERR_NONE),
      .in_valid_i    (pair_valid),
      .in_i          (pair),
      .take_o        (ingest_take),
      .err_o         (ingest_err),
      .bank_release_i(bank_release),
      .write_en_o    (ingest_write_en),
      .write_addr_o  (ingest_write_addr),
      .write_data_o  (ingest_write_data),
      .pass_valid_o  (pass_push),
      .pass_o        (pass_in),
      .pass_ready_i  (pass_ready),
      .seq_valid_o   (seq_push),
      .seq_o         (seq_in),
      .seq_ready_i   (seq_ready)
  );

  // at most two closed passes, one per bank, and an idle fetcher takes a pass as it closes
  assign pass_next_valid = pass_valid || pass_push;
  assign pass_next = pass_valid ? pass_head : pass_in;
  assign pass_bypass = !pass_valid && pass_pop;

  fb_fifo #(
      .WIDTH($bits(fb_merge_pass_t)),
      .DEPTH(2)
  ) u_pass_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (pass_push && !pass_bypass),
      .in_data_i  (pass_in),
      .in_ready_o (pass_ready),
      .out_valid_o(pass_valid),
      .out_data_o (pass_head),
      .out_ready_i(pass_pop && pass_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fb_fifo #(
      .WIDTH($bits(fb_merge_seq_t)),
      .DEPTH(4)
  ) u_seq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (seq_push),
      .in_data_i  (seq_in),
      .in_ready_o (seq_ready),
      .out_valid_o(seq_valid),
      .out_data_o (seq_head),
      .out_ready_i(seq_pop),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fb_merge_tree u_tree (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .int_i             (cfg_i.int_mode),
      .pass_valid_i      (pass_next_valid),
      .pass_i            (pass_next),
      .pass_pop_o        (pass_pop),
      .bank_release_o    (bank_release),
      .read_en_o         (tree_read_en),
      .read_addr_o       (tree_read_addr),
      .read_data_i       (bank_read_data),
      .spill_ready_i     (spill_ready),
      .spill_len_i       (spill_len),
      .spill_claim_o     (spill_claim),
      .spill_read_want_o (spill_read_want),
      .spill_read_take_i (spill_read_take),
      .spill_rsp_valid_i (spill_rsp_valid),
      .spill_rsp_data_i  (spill_rsp_data),
      .spill_reads_idle_i(spill_reads_idle),
      .root_valid_o      (root_valid),
      .root_elem_o       (root_elem),
      .root_pop_i        (root_pop)
  );

  fb_merge_spill u_spill (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .active_i          (running && sorted),
      .spill_loc_i       (cfg_i.spill),
      .spill_size_i      (spill_size_i),
      .seq_valid_i       (seq_valid),
      .seq_i             (seq_head),
      .seq_pop_o         (seq_pop),
      .root_valid_i      (root_valid),
      .root_elem_i       (root_elem),
      .root_pop_o        (root_pop),
      .out_valid_o       (seq_out_valid),
      .out_pair_o        (seq_out_pair),
      .out_ready_i       (out_fifo_ready),
      .spill_ready_o     (spill_ready),
      .spill_len_o       (spill_len),
      .spill_claim_i     (spill_claim),
      .spill_read_want_i (spill_read_want),
      .spill_read_take_o (spill_read_take),
      .spill_rsp_valid_o (spill_rsp_valid),
      .spill_rsp_data_o  (spill_rsp_data),
      .spill_reads_idle_o(spill_reads_idle),
      .err_o             (spill_err),
      .tile_req_o        (tile_req_o),
      .tile_gnt_i        (tile_gnt_i),
      .tile_rsp_i        (tile_rsp_i)
  );

  // dense mode
  fb_merge_dense #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_dense (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .active_i    (running && !sorted),
      .int_i       (cfg_i.int_mode),
      .columns_i   (cfg_i.columns),
      .in_valid_i  (pair_valid && !done_q && pair_err == SERR_NONE),
      .in_i        (pair),
      .take_o      (dense_take),
      .err_o       (dense_err),
      .read_en_o   (dense_read_en),
      .read_addr_o (dense_read_addr),
      .read_data_i (bank_read_data),
      .write_en_o  (dense_write_en),
      .write_addr_o(dense_write_addr),
      .write_data_o(dense_write_data),
      .out_valid_o (dense_out_valid),
      .out_pair_o  (dense_out_pair),
      .out_ready_i (out_fifo_ready),
      .out_count_i (out_count)
  );

  // banks
  always_comb begin
    if (sorted) begin
      bank_write_en = ingest_write_en;
      bank_write_addr = ingest_write_addr;
      bank_write_data = ingest_write_data;
      bank_read_en = tree_read_en;
      bank_read_addr = {2{tree_read_addr}};
    end else begin
      bank_write_en = dense_write_en;
      bank_write_addr = dense_write_addr;
      bank_write_data = dense_write_data;
      bank_read_en = dense_read_en;
      bank_read_addr = dense_read_addr;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    fb_ram_merge u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_write_en[b]),
        .waddr_i(bank_write_addr),
        .wdata_i(bank_write_data),
        .re_i   (bank_read_en[b]),
        .raddr_i(bank_read_addr[b]),
        .rdata_o(bank_read_data[b])
    );
  end

  // errors and done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q  <= '0;
      done_q <= 1'b0;
    end else if (flush_i) begin
      err_q  <= '0;
      done_q <= 1'b0;
    end else begin
      if (take && pair.kind == MERGE_IN_DONE) begin
        done_q <= 1'b1;
      end
      if (running && !err_q.valid) begin
        if (taking && pair_valid && pair_err != SERR_NONE) begin
          err_q <= '{valid: 1'b1, code: pair_err};
        end else if (ingest_err.valid) begin
          err_q <= ingest_err;
        end else if (dense_err.valid) begin
          err_q <= dense_err;
        end else if (spill_err.valid) begin
          err_q <= spill_err;
        end
      end
    end
  end

  assign err_o = err_q;

  // output fifo, then both outputs as one fork
  assign out_push = sorted ? seq_out_valid && out_fifo_ready : dense_out_valid;
  assign out_push_pair = sorted ? seq_out_pair : dense_out_pair;

  fb_fifo #(
      .WIDTH($bits(fb_token_pair_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_data_i  (out_push_pair),
      .in_ready_o (out_fifo_ready),
      .out_valid_o(out_head_valid),
      .out_data_o (out_head),
      .out_ready_i(out_pop),
      .count_o    (out_count)
  );

  assign out_en = {cfg_i.val_en, cfg_i.crd_en};
  assign out_token_o[CRD] = out_head.crd;
  assign out_token_o[VAL] = out_head.val;

  always_comb begin
    for (int o = 0; o < N_OUT; o++) begin
      out_valid_o[o] = out_head_valid && out_en[o] && !taken_q[o];
      out_done[o] = !out_en[o] || taken_q[o] || out_ready_i[o];
    end
  end

  assign out_pop = out_head_valid && (&out_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (flush_i || out_pop) begin
      taken_q <= '0;
    end else begin
      for (int o = 0; o < N_OUT; o++) begin
        if (out_valid_o[o] && out_ready_i[o]) begin
          taken_q[o] <= 1'b1;
        end
      end
    end
  end

  // assertions
  `FB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FB_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `FB_ASSERT(out_push_room, out_push |-> out_fifo_ready)
  `FB_ASSERT(out_pair_agrees, out_head_valid |-> out_head.crd.ctl == out_head.val.ctl)
  `FB_ASSERT(err_sticky, err_q.valid && !flush_i |=> err_q.valid && $stable(err_q.code))
  `FB_ASSERT(nothing_after_done, done_q |-> !take)

  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_tile_assert
    `FB_ASSERT(spill_in_sorted_mode, tile_req_o[t].valid |-> sorted)
  end

  for (genvar o = 0; o < N_OUT; o++) begin : gen_out_check
    `FB_ASSERT_STABLE(out_held, out_valid_o[o], out_ready_i[o] || flush_i, out_token_o[o])

    fb_stream_check #(
        .CRD_STREAM(o == CRD)
    ) u_out_check (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(out_valid_o[o]),
        .ready_i(out_ready_i[o]),
        .token_i(out_token_o[o])
    );
  end

endmodule

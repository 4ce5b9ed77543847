`include "fb_assert.svh"

module fb_merge_ingest
  import fb_pkg::*;
(
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              flush_i,
    input  logic                              active_i,
    input  logic                              in_valid_i,
    input  fb_merge_in_t                      in_i,
    output logic                              take_o,
    output fb_unit_err_t                      err_o,
    input  logic           [             1:0] bank_release_i,
    output logic           [             1:0] write_en_o,
    output logic           [MERGE_ADDR_W-1:0] write_addr_o,
    output logic           [      WORD_W-1:0] write_data_o,
    output logic                              pass_valid_o,
    output fb_merge_pass_t                    pass_o,
    input  logic                              pass_ready_i,
    output logic                              seq_valid_o,
    output fb_merge_seq_t                     seq_o,
    input  logic                              seq_ready_i
);

  localparam logic [MERGE_COUNT_W-1:0] BANK_FULL = MERGE_COUNT_W'(MERGE_BANK_WORDS);
  localparam logic [MERGE_LEAF_W:0] LEAVES_FULL = (MERGE_LEAF_W + 1)'(MERGE_LEAVES);

  // group and pass state
  logic                                        bank_q;
  logic [              1:0]                    busy_q;
  logic [MERGE_COUNT_W-1:0]                    count_q;
  logic [   MERGE_LEAF_W:0]                    leaves_q;
  logic                                        spill_in_q;
  logic                                        leaf_open_q;
  logic                                        fiber_open_q;
  logic                                        group_open_q;
  logic [       DATA_W-1:0]                    last_crd_q;
  logic [ MERGE_LEAVES-1:0][MERGE_COUNT_W-1:0] leaf_end_q;

  logic                                        cut;
  logic                                        write;
  logic                                        close;
  logic                                        final_pass;
  logic [   MERGE_LEAF_W:0]                    bank_leaves;
  logic [ MERGE_LEAF_W-1:0]                    leaf_index;

  // registered bank write
  logic                                        write_q;
  logic                                        write_bank_q;
  logic [ MERGE_ADDR_W-1:0]                    write_addr_q;
  logic [       WORD_W-1:0]                    write_data_q;

  assign bank_leaves = leaves_q - (MERGE_LEAF_W + 1)'(spill_in_q);
  assign leaf_index = leaf_open_q ? MERGE_LEAF_W'(bank_leaves - 1'b1) : MERGE_LEAF_W'(bank_leaves);

  // an element closes the pass when the bank is full, or when it opens a ninth leaf
  assign cut = in_i.kind == MERGE_IN_ELEM
      && (count_q == BANK_FULL || (!leaf_open_q && leaves_q == LEAVES_FULL));

  // decode
  always_comb begin
    take_o = 1'b0;
    write = 1'b0;
    close = 1'b0;
    final_pass = 1'b0;
    seq_valid_o = 1'b0;
    seq_o = '{kind: SEQ_STOP, level: '0, spill_in: spill_in_q};
    err_o = '0;

    if (active_i && in_valid_i) begin
      unique case (in_i.kind)
        MERGE_IN_ELEM: begin
          if (fiber_open_q && in_i.crd <= last_crd_q) begin
            err_o = '{valid: 1'b1, code: SERR_ORDER};
          end else if (cut) begin
            // the element stays at the head and goes into the next pass
            close = pass_ready_i && seq_ready_i;
            seq_valid_o = close;
            seq_o.kind = SEQ_SPILL;
          end else begin
            write  = !busy_q[bank_q];
            take_o = write;
          end
        end
        MERGE_IN_STOP: begin
          if (in_i.level == 2'd0) begin
            take_o = 1'b1;
          end else if (in_i.level == 2'd1) begin
            if (fiber_open_q) begin
              err_o = '{valid: 1'b1, code: SERR_STOP};
            end else begin
              // a group without elements needs no pass
              take_o = seq_ready_i && (pass_ready_i || leaves_q == '0);
              close = take_o && leaves_q != '0;
              final_pass = close;
              seq_valid_o = take_o;
              seq_o.kind = (leaves_q != '0) ? SEQ_FINAL : SEQ_STOP;
              seq_o.level = 2'd0;
            end
          end else if (group_open_q) begin
            err_o = '{valid: 1'b1, code: SERR_STOP};
          end else begin
            take_o = seq_ready_i;
            seq_valid_o = take_o;
            seq_o.level = in_i.level - 2'd1;
          end
        end
        default: begin
          if (group_open_q) begin
            err_o = '{valid: 1'b1, code: SERR_STOP};
          end else begin
            take_o = seq_ready_i;
            seq_valid_o = take_o;
            seq_o.kind = SEQ_DONE;
          end
        end
      endcase
    end
  end

  // the pass as the fetcher sees it, current leaf end included
  always_comb begin
    pass_o.bank = bank_q;
    pass_o.spill_in = spill_in_q;
    pass_o.bank_leaves = bank_leaves;
    pass_o.leaf_end = leaf_end_q;
  end

  assign pass_valid_o = close;

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
      busy_q <= '0;
      count_q <= '0;
      leaves_q <= '0;
      spill_in_q <= 1'b0;
      leaf_open_q <= 1'b0;
      fiber_open_q <= 1'b0;
      group_open_q <= 1'b0;
      last_crd_q <= '0;
      leaf_end_q <= '0;
    end else if (flush_i) begin
      bank_q <= 1'b0;
      busy_q <= '0;
      count_q <= '0;
      leaves_q <= '0;
      spill_in_q <= 1'b0;
      leaf_open_q <= 1'b0;
      fiber_open_q <= 1'b0;
      group_open_q <= 1'b0;
      last_crd_q <= '0;
      leaf_end_q <= '0;
    end else begin
      busy_q <= busy_q & ~bank_release_i;
      if (close) begin
        busy_q[bank_q] <= 1'b1;
        bank_q <= !bank_q;
        count_q <= '0;
        leaf_open_q <= 1'b0;
        leaves_q <= final_pass ? '0 : (MERGE_LEAF_W + 1)'(1);
        spill_in_q <= !final_pass;
      end
      if (write) begin
        count_q <= count_q + 1'b1;
        leaf_end_q[leaf_index] <= count_q + 1'b1;
        if (!leaf_open_q) begin
          leaves_q <= leaves_q + 1'b1;
        end
        leaf_open_q  <= 1'b1;
        fiber_open_q <= 1'b1;
        group_open_q <= 1'b1;
        last_crd_q   <= in_i.crd;
      end
      if (take_o && in_i.kind == MERGE_IN_STOP) begin
        if (in_i.level == 2'd0) begin
          leaf_open_q  <= 1'b0;
          fiber_open_q <= 1'b0;
          group_open_q <= 1'b1;
        end else if (in_i.level == 2'd1) begin
          group_open_q <= 1'b0;
          count_q <= '0;
          leaves_q <= '0;
          spill_in_q <= 1'b0;
        end
      end
    end
  end

  // bank write, one cycle after the element is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_bank_q <= 1'b0;
      write_addr_q <= '0;
    end else if (flush_i) begin
      write_q <= 1'b0;
      write_bank_q <= 1'b0;
      write_addr_q <= '0;
    end else begin
      write_q <= write;
      write_bank_q <= bank_q;
      write_addr_q <= count_q[MERGE_ADDR_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      write_data_q <= {in_i.val, in_i.crd};
    end
  end

  always_comb begin
    write_en_o = '0;
    write_en_o[write_bank_q] = write_q;
  end

  assign write_addr_o = write_addr_q;
  assign write_data_o = write_data_q;

  // assertions
  `FB_ASSERT(count_bounded, count_q <= BANK_FULL)
  `FB_ASSERT(leaves_bounded, leaves_q <= LEAVES_FULL)
  `FB_ASSERT(write_free_bank, write |-> !busy_q[bank_q])
  `FB_ASSERT(close_has_room, close |-> pass_ready_i && seq_ready_i)
  `FB_ASSERT(final_has_elements, final_pass |-> count_q != '0)
  `FB_ASSERT(release_busy, (bank_release_i & ~busy_q) == '0)
  `FB_ASSERT(one_action, !(write && close))

endmodule

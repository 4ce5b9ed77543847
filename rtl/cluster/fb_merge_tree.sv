`include "fb_assert.svh"

module fb_merge_tree
  import fb_pkg::*;
#(
    localparam int unsigned SPILL_LEN_W = TILE_ADDR_W + 1
) (
    input  logic                                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                          flush_i,
    input  logic                                          int_i,
    input  logic                                          pass_valid_i,
    input  fb_merge_pass_t                                pass_i,
    output logic                                          pass_pop_o,
    output logic           [             1:0]             bank_release_o,
    output logic           [             1:0]             read_en_o,
    output logic           [MERGE_ADDR_W-1:0]             read_addr_o,
    input  logic           [             1:0][WORD_W-1:0] read_data_i,
    input  logic                                          spill_ready_i,
    input  logic           [ SPILL_LEN_W-1:0]             spill_len_i,
    output logic                                          spill_claim_o,
    output logic                                          spill_read_want_o,
    input  logic                                          spill_read_take_i,
    input  logic                                          spill_rsp_valid_i,
    input  logic           [      WORD_W-1:0]             spill_rsp_data_i,
    input  logic                                          spill_reads_idle_i,
    output logic                                          root_valid_o,
    output fb_merge_elem_t                                root_elem_o,
    input  logic                                          root_pop_i
);

  // leaf 0 also takes spill reads, whose round trip through the tile is longer
  localparam int unsigned LEAF_DEPTH = 4;
  localparam int unsigned SPILL_LEAF_DEPTH = 8;
  localparam int unsigned RESERVED_W = $clog2(SPILL_LEAF_DEPTH + 1);
  localparam int unsigned NODE_DEPTH = 6;
  localparam int unsigned PAIRS = MERGE_LEAVES / 2;

  // pass being fetched
  logic                                                 active_q;
  logic                                                 bank_q;
  logic                                                 spill_in_q;
  logic                                                 claimed_q;
  logic           [MERGE_LEAVES-1:0][MERGE_COUNT_W-1:0] ptr_q;
  logic           [MERGE_LEAVES-1:0][MERGE_COUNT_W-1:0] end_q;
  logic           [MERGE_LEAVES-1:0]                    unread_q;
  logic           [MERGE_LEAVES-1:0]                    sent_q;
  logic           [MERGE_LEAVES-1:0]                    sent_d;
  logic           [ SPILL_LEN_W-1:0]                    spill_left_q;
  logic                                                 load;
  logic                                                 pass_done;

  // leaves
  logic           [MERGE_LEAVES-1:0][   RESERVED_W-1:0] reserved_q;
  logic           [MERGE_LEAVES-1:0][   RESERVED_W-1:0] reserved_d;
  logic           [MERGE_LEAVES-1:0]                    room;
  logic           [MERGE_LEAVES-1:0]                    room_q;
  logic           [MERGE_LEAVES-1:0]                    bank_leaf;
  logic           [MERGE_LEAVES-1:0]                    want;
  logic           [MERGE_LEAVES-1:0]                    grant;
  logic           [MERGE_LEAVES-1:0]                    mask_q;
  logic           [MERGE_LEAVES-1:0]                    end_push;
  logic           [MERGE_LEAVES-1:0]                    leaf_push;
  fb_merge_elem_t [MERGE_LEAVES-1:0]                    leaf_push_elem;
  logic           [MERGE_LEAVES-1:0]                    leaf_valid;
  fb_merge_elem_t [MERGE_LEAVES-1:0]                    leaf_elem;
  logic           [MERGE_LEAVES-1:0]                    leaf_pop;
  logic           [MERGE_LEAVES-1:0]                    leaf_ready;
  logic           [MERGE_LEAF_W-1:0]                    grant_leaf;

  // bank read in flight
  logic                                                 read_valid_q;
  logic                                                 read_bank_q;
  logic           [MERGE_LEAF_W-1:0]                    read_leaf_q;
  fb_merge_elem_t                                       read_elem;
  fb_merge_elem_t                                       spill_elem;

  // pass load
  assign load = !active_q && pass_valid_i;
  assign pass_pop_o = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      bank_q <= 1'b0;
      spill_in_q <= 1'b0;
      claimed_q <= 1'b0;
      ptr_q <= '0;
      end_q <= '0;
      unread_q <= '0;
      sent_q <= '0;
      spill_left_q <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      bank_q <= 1'b0;
      spill_in_q <= 1'b0;
      claimed_q <= 1'b0;
      ptr_q <= '0;
      end_q <= '0;
      unread_q <= '0;
      sent_q <= '0;
      spill_left_q <= '0;
    end else if (load) begin
      active_q <= 1'b1;
      bank_q <= pass_i.bank;
      spill_in_q <= pass_i.spill_in;
      claimed_q <= 1'b0;
      sent_q <= '0;
      for (int l = 0; l < MERGE_LEAVES; l++) begin
        // bank leaf j of the pass is tree leaf j, or j + 1 behind a spill
        automatic logic [ MERGE_LEAF_W-1:0] j = MERGE_LEAF_W'(l) - MERGE_LEAF_W'(pass_i.spill_in);
        automatic logic [MERGE_COUNT_W-1:0] start = '0;
        if (pass_i.spill_in && l == 0) begin
          ptr_q[l] <= '0;
          end_q[l] <= '0;
          unread_q[l] <= 1'b0;
        end else begin
          if (j != '0) begin
            start = pass_i.leaf_end[j-1'b1];
          end
          ptr_q[l] <= start;
          end_q[l] <= {1'b0, j} < pass_i.bank_leaves ? pass_i.leaf_end[j] : start;
          unread_q[l] <= {1'b0, j} < pass_i.bank_leaves && pass_i.leaf_end[j] != start;
        end
      end
    end else begin
      if (pass_done) begin
        active_q <= 1'b0;
      end
      sent_q <= sent_d;
      if (spill_claim_o) begin
        claimed_q <= 1'b1;
        spill_left_q <= spill_len_i;
      end else if (spill_read_take_i) begin
        spill_left_q <= spill_left_q - 1'b1;
      end
      for (int l = 0; l < MERGE_LEAVES; l++) begin
        if (grant[l]) begin
          ptr_q[l] <= ptr_q[l] + 1'b1;
          unread_q[l] <= ptr_q[l] + 1'b1 != end_q[l];
        end
      end
    end
  end

  // bank reads, one leaf a cycle
  always_comb begin
    for (int l = 0; l < MERGE_LEAVES; l++) begin
      bank_leaf[l] = !(spill_in_q && l == 0);
      room[l] = room_q[l];
      // the pointer comparison is kept in a flop, off the read address path
      want[l] = active_q && bank_leaf[l] && unread_q[l] && room[l];
    end
  end

  // round robin that restarts at leaf 0 with every pass, so leaves fill in coordinate order
  // and a pass takes the same cycles whatever ran before it
  always_comb begin
    logic [MERGE_LEAVES-1:0] masked;
    masked = want & mask_q;
    grant  = '0;
    for (int l = 0; l < MERGE_LEAVES; l++) begin
      if (masked[l] && !(|grant)) begin
        grant[l] = 1'b1;
      end
    end
    if (!(|masked)) begin
      for (int l = 0; l < MERGE_LEAVES; l++) begin
        if (want[l] && !(|grant)) begin
          grant[l] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (flush_i || load) begin
      mask_q <= '1;
    end else if (|grant) begin
      for (int l = 0; l < MERGE_LEAVES; l++) begin
        mask_q[l] <= MERGE_LEAF_W'(l) > grant_leaf;
      end
    end
  end

  always_comb begin
    grant_leaf = '0;
    for (int l = 0; l < MERGE_LEAVES; l++) begin
      if (grant[l]) begin
        grant_leaf = MERGE_LEAF_W'(l);
      end
    end
    read_en_o = '0;
    read_en_o[bank_q] = |grant;
    // an and-or of the one-hot grant, which is shorter than an index mux
    read_addr_o = '0;
    for (int l = 0; l < MERGE_LEAVES; l++) begin
      read_addr_o = read_addr_o | (ptr_q[l][MERGE_ADDR_W-1:0] & {MERGE_ADDR_W{grant[l]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_bank_q  <= 1'b0;
      read_leaf_q  <= '0;
    end else if (flush_i) begin
      read_valid_q <= 1'b0;
      read_bank_q  <= 1'b0;
      read_leaf_q  <= '0;
    end else begin
      read_valid_q <= |grant;
      read_bank_q  <= bank_q;
      read_leaf_q  <= grant_leaf;
    end
  end

  // bank and spill words hold the coordinate in [31:0] and the value in [63:32]
  assign read_elem = '{
          last: 1'b0,
          crd: read_data_i[read_bank_q][DATA_W-1:0],
          val: read_data_i[read_bank_q][WORD_W-1:DATA_W]
      };
  assign spill_elem = '{
          last: 1'b0,
          crd: spill_rsp_data_i[DATA_W-1:0],
          val: spill_rsp_data_i[WORD_W-1:DATA_W]
      };

  // the spill leaf claims the previous pass's spill, then reads it through the tile client
  assign spill_claim_o = active_q && spill_in_q && !claimed_q && spill_ready_i;
  assign spill_read_want_o = active_q && spill_in_q && claimed_q && spill_left_q != '0 && room[0];

  // end markers follow the leaf's last element
  always_comb begin
    for (int l = 0; l < MERGE_LEAVES; l++) begin
      if (bank_leaf[l]) begin
        end_push[l] = active_q && !sent_q[l] && room[l] && !unread_q[l]
            && !(read_valid_q && read_leaf_q == MERGE_LEAF_W'(l));
      end else begin
        end_push[l] = active_q && !sent_q[l] && room[l] && claimed_q && spill_left_q == '0
            && spill_reads_idle_i;
      end
    end
    sent_d = sent_q | end_push;
  end

  assign pass_done = active_q && (&sent_d);

  always_comb begin
    bank_release_o = '0;
    bank_release_o[bank_q] = pass_done;
  end

  // leaf fifos
  always_comb begin
    for (int l = 0; l < MERGE_LEAVES; l++) begin
      leaf_push[l] = (read_valid_q && read_leaf_q == MERGE_LEAF_W'(l)) || end_push[l];
      leaf_push_elem[l] = end_push[l] ? '{last: 1'b1, crd: '0, val: '0} : read_elem;
    end
    if (spill_rsp_valid_i) begin
      leaf_push[0] = 1'b1;
      leaf_push_elem[0] = spill_elem;
    end
  end

  // the room flags are formed from the next counts, so the read arbiter starts from flops
  always_comb begin
    for (int l = 0; l < MERGE_LEAVES; l++) begin
      reserved_d[l] = reserved_q[l]
          + RESERVED_W'(grant[l] || end_push[l] || (l == 0 && spill_read_take_i))
          - RESERVED_W'(leaf_pop[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      room_q <= '1;
    end else if (flush_i) begin
      reserved_q <= '0;
      room_q <= '1;
    end else begin
      reserved_q <= reserved_d;
      for (int l = 0; l < MERGE_LEAVES; l++) begin
        room_q[l] <= reserved_d[l] < RESERVED_W'((l == 0) ? SPILL_LEAF_DEPTH : LEAF_DEPTH);
      end
    end
  end

  for (genvar l = 0; l < MERGE_LEAVES; l++) begin : gen_leaf
    fb_fifo #(
        .WIDTH($bits(fb_merge_elem_t)),
        .DEPTH((l == 0) ? SPILL_LEAF_DEPTH : LEAF_DEPTH)
    ) u_leaf_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (leaf_push[l]),
        .in_data_i  (leaf_push_elem[l]),
        .in_ready_o (leaf_ready[l]),
        .out_valid_o(leaf_valid[l]),
        .out_data_o (leaf_elem[l]),
        .out_ready_i(leaf_pop[l]),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy is kept in reserved_q
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // leaf pairs, then pairs of pairs, then the root
  logic           [PAIRS-1:0] pair_valid;
  fb_merge_elem_t [PAIRS-1:0] pair_elem;
  logic           [PAIRS-1:0] pair_pop;
  logic           [      1:0] half_valid;
  fb_merge_elem_t [      1:0] half_elem;
  logic           [      1:0] half_pop;

  for (genvar n = 0; n < PAIRS; n++) begin : gen_pair
    fb_merge_node #(
        .DEPTH(NODE_DEPTH)
    ) u_node (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .int_i      (int_i),
        .a_valid_i  (leaf_valid[2*n]),
        .a_elem_i   (leaf_elem[2*n]),
        .a_pop_o    (leaf_pop[2*n]),
        .b_valid_i  (leaf_valid[2*n+1]),
        .b_elem_i   (leaf_elem[2*n+1]),
        .b_pop_o    (leaf_pop[2*n+1]),
        .out_valid_o(pair_valid[n]),
        .out_elem_o (pair_elem[n]),
        .out_pop_i  (pair_pop[n])
    );
  end

  for (genvar n = 0; n < 2; n++) begin : gen_half
    fb_merge_node #(
        .DEPTH(NODE_DEPTH)
    ) u_node (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .int_i      (int_i),
        .a_valid_i  (pair_valid[2*n]),
        .a_elem_i   (pair_elem[2*n]),
        .a_pop_o    (pair_pop[2*n]),
        .b_valid_i  (pair_valid[2*n+1]),
        .b_elem_i   (pair_elem[2*n+1]),
        .b_pop_o    (pair_pop[2*n+1]),
        .out_valid_o(half_valid[n]),
        .out_elem_o (half_elem[n]),
        .out_pop_i  (half_pop[n])
    );
  end

  fb_merge_node #(
      .DEPTH(NODE_DEPTH)
  ) u_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .int_i      (int_i),
      .a_valid_i  (half_valid[0]),
      .a_elem_i   (half_elem[0]),
      .a_pop_o    (half_pop[0]),
      .b_valid_i  (half_valid[1]),
      .b_elem_i   (half_elem[1]),
      .b_pop_o    (half_pop[1]),
      .out_valid_o(root_valid_o),
      .out_elem_o (root_elem_o),
      .out_pop_i  (root_pop_i)
  );

  // assertions
  `FB_ASSERT_ONEHOT0(grant_onehot, grant)
  `FB_ASSERT(spill_take_wanted, spill_read_take_i |-> spill_read_want_o)
  `FB_ASSERT(spill_rsp_alone,
             spill_rsp_valid_i |-> !(read_valid_q && read_leaf_q == '0) && !end_push[0])
  `FB_ASSERT(spill_rsp_in_pass, spill_rsp_valid_i |-> active_q && spill_in_q && !sent_q[0])
  `FB_ASSERT(pass_held, pass_valid_i && !pass_pop_o && !flush_i |=> pass_valid_i && $stable(pass_i))

  for (genvar l = 0; l < MERGE_LEAVES; l++) begin : gen_leaf_assert
    `FB_ASSERT(leaf_push_room, leaf_push[l] |-> leaf_ready[l])
    `FB_ASSERT(room_exact,
               room_q[l] == (reserved_q[l] < RESERVED_W'((l == 0) ? SPILL_LEAF_DEPTH : LEAF_DEPTH)))
    `FB_ASSERT(leaf_pop_data, leaf_pop[l] |-> leaf_valid[l])
    `FB_ASSERT(ptr_bounded, active_q |-> ptr_q[l] <= end_q[l])
    `FB_ASSERT(unread_exact, active_q && bank_leaf[l] |-> unread_q[l] == (ptr_q[l] != end_q[l]))
  end

endmodule

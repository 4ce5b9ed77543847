`include "fb_assert.svh"

module fb_merge_spill
  import fb_pkg::*;
#(
    localparam int unsigned SPILL_LEN_W = TILE_ADDR_W + 1
) (
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             flush_i,
    input  logic                             active_i,
    input  fb_array_loc_t                    spill_loc_i,
    input  logic           [LINE_SIZE_W-1:0] spill_size_i,
    input  logic                             seq_valid_i,
    input  fb_merge_seq_t                    seq_i,
    output logic                             seq_pop_o,
    input  logic                             root_valid_i,
    input  fb_merge_elem_t                   root_elem_i,
    output logic                             root_pop_o,
    output logic                             out_valid_o,
    output fb_token_pair_t                   out_pair_o,
    input  logic                             out_ready_i,
    output logic                             spill_ready_o,
    output logic           [SPILL_LEN_W-1:0] spill_len_o,
    input  logic                             spill_claim_i,
    input  logic                             spill_read_want_i,
    output logic                             spill_read_take_o,
    output logic                             spill_rsp_valid_o,
    output logic           [     WORD_W-1:0] spill_rsp_data_o,
    output logic                             spill_reads_idle_o,
    output fb_unit_err_t                     err_o,
    output fb_tile_req_t   [  NUM_TILES-1:0] tile_req_o,
    input  logic           [  NUM_TILES-1:0] tile_gnt_i,
    input  fb_tile_rsp_t   [  NUM_TILES-1:0] tile_rsp_i
);

  localparam int unsigned OUTSTANDING_W = 4;

  // spill positions are word offsets in the region, which wrap at its end
  logic         [  SPILL_LEN_W-1:0] words;
  logic         [  SPILL_LEN_W-1:0] write_pos_q;
  logic         [  SPILL_LEN_W-1:0] write_pos_next;
  logic         [  SPILL_LEN_W-1:0] write_count_q;
  logic         [  SPILL_LEN_W-1:0] start_q;
  logic         [  SPILL_LEN_W-1:0] prev_len_q;
  logic         [  SPILL_LEN_W-1:0] prev_len;
  logic         [  SPILL_LEN_W-1:0] read_pos_q;
  logic         [  SPILL_LEN_W-1:0] read_pos_next;
  logic                             ready_q;
  logic         [  SPILL_LEN_W-1:0] ready_start_q;
  logic         [  SPILL_LEN_W-1:0] ready_len_q;
  logic                             overflow;
  fb_unit_err_t                     err_q;

  // tile client
  fb_tile_req_t                     req_q;
  fb_tile_req_t                     req_d;
  logic                             gnt;
  fb_tile_rsp_t                     rsp;
  logic                             free;
  logic                             write_want;
  logic                             load_write;
  logic                             load_read;
  logic                             prefer_read_q;
  logic                             writes_idle;
  logic         [OUTSTANDING_W-1:0] outstanding_q;

  // sequencer
  logic                             spill_end;
  logic                             group_end;

  assign words = {spill_size_i, 2'b00};
  assign write_pos_next = (write_pos_q + 1'b1 == words) ? '0 : write_pos_q + 1'b1;
  assign read_pos_next = (read_pos_q + 1'b1 == words) ? '0 : read_pos_q + 1'b1;
  assign prev_len = seq_i.spill_in ? prev_len_q : '0;

  assign gnt = tile_gnt_i[spill_loc_i.tile];
  assign rsp = tile_rsp_i[spill_loc_i.tile];
  assign free = !req_q.valid || gnt;
  assign writes_idle = !(req_q.valid && req_q.op == TILE_WRITE) || gnt;

  // a spill may use the room that the spill it reads leaves free
  assign overflow = write_count_q + prev_len >= words;

  // order of passes, stops and done
  always_comb begin
    seq_pop_o   = 1'b0;
    root_pop_o  = 1'b0;
    out_valid_o = 1'b0;
    out_pair_o  = '0;
    write_want  = 1'b0;
    spill_end   = 1'b0;
    group_end   = 1'b0;
    if (active_i && seq_valid_i) begin
      unique case (seq_i.kind)
        SEQ_FINAL: begin
          if (root_valid_i) begin
            out_valid_o = 1'b1;
            if (root_elem_i.last) begin
              out_pair_o.crd = '{ctl: CTL_S0, data: '0};
              out_pair_o.val = '{ctl: CTL_S0, data: '0};
            end else begin
              out_pair_o.crd = '{ctl: CTL_DATA, data: root_elem_i.crd};
              out_pair_o.val = '{ctl: CTL_DATA, data: root_elem_i.val};
            end
            root_pop_o = out_ready_i;
            seq_pop_o  = out_ready_i && root_elem_i.last;
            group_end  = seq_pop_o;
          end
        end
        SEQ_SPILL: begin
          if (root_valid_i) begin
            if (root_elem_i.last) begin
              spill_end  = writes_idle;
              root_pop_o = spill_end;
              seq_pop_o  = spill_end;
            end else begin
              write_want = !overflow;
              root_pop_o = load_write;
            end
          end
        end
        SEQ_STOP: begin
          out_valid_o = 1'b1;
          out_pair_o.crd = '{ctl: fb_stop(seq_i.level), data: '0};
          out_pair_o.val = '{ctl: fb_stop(seq_i.level), data: '0};
          seq_pop_o = out_ready_i;
        end
        default: begin
          out_valid_o = 1'b1;
          out_pair_o.crd = '{ctl: CTL_DONE, data: '0};
          out_pair_o.val = '{ctl: CTL_DONE, data: '0};
          seq_pop_o = out_ready_i;
        end
      endcase
    end
  end

  // client requests, reads and writes taking turns
  assign load_write = active_i && free && write_want && (!spill_read_want_i || !prefer_read_q);
  assign load_read = active_i && free && spill_read_want_i && !load_write;
  assign spill_read_take_o = load_read;

  always_comb begin
    req_d = req_q;
    if (free) begin
      req_d.valid = load_write || load_read;
      req_d.op = load_write ? TILE_WRITE : TILE_READ;
      req_d.region = spill_loc_i.region;
      req_d.offset = load_write ? write_pos_q[TILE_ADDR_W-1:0] : read_pos_q[TILE_ADDR_W-1:0];
      req_d.wdata = {root_elem_i.val, root_elem_i.crd};
      req_d.job = '0;
    end
    if (flush_i) begin
      req_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_d;
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : gen_req
    always_comb begin
      tile_req_o[t] = req_q;
      tile_req_o[t].valid = req_q.valid && spill_loc_i.tile == TILE_SEL_W'(t);
    end
  end

  // spill state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pos_q <= '0;
      write_count_q <= '0;
      start_q <= '0;
      prev_len_q <= '0;
      read_pos_q <= '0;
      ready_q <= 1'b0;
      ready_start_q <= '0;
      ready_len_q <= '0;
      prefer_read_q <= 1'b0;
      outstanding_q <= '0;
      err_q <= '0;
    end else if (flush_i) begin
      write_pos_q <= '0;
      write_count_q <= '0;
      start_q <= '0;
      prev_len_q <= '0;
      read_pos_q <= '0;
      ready_q <= 1'b0;
      ready_start_q <= '0;
      ready_len_q <= '0;
      prefer_read_q <= 1'b0;
      outstanding_q <= '0;
      err_q <= '0;
    end else begin
      if (load_write) begin
        write_pos_q   <= write_pos_next;
        write_count_q <= write_count_q + 1'b1;
      end
      if (load_write || load_read) begin
        prefer_read_q <= load_write;
      end
      if (spill_end) begin
        write_count_q <= '0;
        start_q <= write_pos_q;
        prev_len_q <= write_count_q;
        ready_q <= 1'b1;
        ready_start_q <= start_q;
        ready_len_q <= write_count_q;
      end
      if (group_end) begin
        write_pos_q <= '0;
        start_q <= '0;
        prev_len_q <= '0;
      end
      if (spill_claim_i) begin
        ready_q <= 1'b0;
        read_pos_q <= ready_start_q;
      end else if (load_read) begin
        read_pos_q <= read_pos_next;
      end
      outstanding_q <= outstanding_q + OUTSTANDING_W'(load_read) - OUTSTANDING_W'(rsp.valid);
      if (active_i && seq_valid_i && seq_i.kind == SEQ_SPILL && root_valid_i
          && !root_elem_i.last && overflow && !err_q.valid) begin
        err_q <= '{valid: 1'b1, code: SERR_OVERFLOW};
      end
    end
  end

  assign spill_ready_o = ready_q;
  assign spill_len_o = ready_len_q;
  assign spill_rsp_valid_o = rsp.valid;
  assign spill_rsp_data_o = rsp.rdata;
  assign spill_reads_idle_o = outstanding_q == '0;
  assign err_o = err_q;

  // assertions
  `FB_ASSERT_STABLE(req_held, req_q.valid, gnt || flush_i, req_q)
  `FB_ASSERT(rsp_expected, rsp.valid |-> outstanding_q != '0)
  `FB_ASSERT(rsp_ok, rsp.valid |-> !rsp.err)
  `FB_ASSERT(claim_ready, spill_claim_i |-> ready_q)
  `FB_ASSERT(write_in_region, load_write |-> write_pos_q < words)
  `FB_ASSERT(read_in_region, load_read |-> read_pos_q < words)
  `FB_ASSERT(spill_not_empty, spill_end |-> write_count_q != '0)
  `FB_ASSERT(spill_claimed_first, spill_end |-> !ready_q)

endmodule

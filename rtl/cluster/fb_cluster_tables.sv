`include "fb_assert.svh"

module fb_cluster_tables
  import fb_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic                               flush_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the gather source and stride stay in the cluster
    input  fb_rd_stream_cfg_t [RD_STREAMS-1:0] rd_stream_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fb_wr_stream_cfg_t [WR_STREAMS-1:0] wr_stream_i,
    output fb_stream_table_t                   table_o
);

  localparam int unsigned WR_INDEX_W = $clog2(WR_STREAMS);
  localparam logic [RD_STREAM_W-1:0] LAST_INDEX = RD_STREAM_W'(RD_STREAMS - 1);

  logic copy_q;
  logic copy_d;
  logic [RD_STREAM_W-1:0] index_q;
  logic [RD_STREAM_W-1:0] index_d;
  fb_stream_table_t table_q;
  fb_stream_table_t table_d;

  // The copy starts in the cycle after the start, once the active copy holds the new tables.
  always_comb begin
    copy_d  = copy_q;
    index_d = index_q;
    table_d = '0;

    if (copy_q) begin
      table_d.valid = 1'b1;
      table_d.index = index_q;
      table_d.rd.kind = rd_stream_i[index_q].kind;
      table_d.rd.dst = rd_stream_i[index_q].dst;
      table_d.rd.addr = rd_stream_i[index_q].addr;
      table_d.rd.len = rd_stream_i[index_q].len;
      table_d.rd.row_bytes = rd_stream_i[index_q].row_bytes;
      table_d.wr_valid = 32'(index_q) < WR_STREAMS;
      table_d.wr = wr_stream_i[index_q[WR_INDEX_W-1:0]];
      index_d = index_q + 1'b1;
      if (index_q == LAST_INDEX) begin
        copy_d = 1'b0;
      end
    end

    if (start_i) begin
      copy_d  = 1'b1;
      index_d = '0;
    end

    if (flush_i) begin
      copy_d  = 1'b0;
      index_d = '0;
      table_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q  <= 1'b0;
      index_q <= '0;
      table_q <= '0;
    end else begin
      copy_q  <= copy_d;
      index_q <= index_d;
      table_q <= table_d;
    end
  end

  assign table_o = table_q;

  `FB_ASSERT(start_after_copy, start_i |-> !copy_q)
  `FB_ASSERT(entries_in_order,
             table_q.valid && table_d.valid |-> table_d.index == table_q.index + 1'b1)

endmodule

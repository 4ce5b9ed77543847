`include "fb_assert.svh"

module fb_cmd_desc_buf
  import fb_pkg::*;
#(
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertion disable terms sample the reset
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    input  logic [AXI_DATA_W-1:0] in_data_i,
    output logic                  out_valid_o,
    output logic [AXI_DATA_W-1:0] out_data_o,
    input  logic                  out_ready_i,
    output logic [   COUNT_W-1:0] count_o
);

  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic [ADDR_W-1:0] write_ptr_q;
  logic [ADDR_W-1:0] write_ptr_d;
  logic [ADDR_W-1:0] read_ptr_q;
  logic [ADDR_W-1:0] read_ptr_d;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] stored_d;
  logic read_q;
  logic read_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;

  logic ram_read;
  logic [AXI_DATA_W-1:0] ram_rdata;
  logic stage_in_ready;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic pop;

  // prefetch into the output stage, from registered counts only
  assign ram_read = stored_q != '0 &&
      (32'(stage_count) + 32'(read_q)) < STAGE_DEPTH;
  assign pop = out_valid_o && out_ready_i;

  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    stored_d = stored_q;
    read_d = ram_read;
    count_d = count_q;
    if (in_valid_i) begin
      write_ptr_d = write_ptr_q + 1'b1;
    end
    if (ram_read) begin
      read_ptr_d = read_ptr_q + 1'b1;
    end
    if (in_valid_i && !ram_read) begin
      stored_d = stored_q + 1'b1;
    end else if (ram_read && !in_valid_i) begin
      stored_d = stored_q - 1'b1;
    end
    if (in_valid_i && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !in_valid_i) begin
      count_d = count_q - 1'b1;
    end
    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d = '0;
      stored_d = '0;
      read_d = 1'b0;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      read_q <= 1'b0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      stored_q <= stored_d;
      read_q <= read_d;
      count_q <= count_d;
    end
  end

  // a word is read at the earliest in the cycle after its write, so the same-address rule never applies
  fb_ram_desc u_ram (
      .clk_i  (clk_i),
      .we_i   (in_valid_i && !flush_i),
      .waddr_i(write_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_read && !flush_i),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata)
  );

  // output stage
  fb_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_q),
      .in_data_i  (ram_rdata),
      .in_ready_o (stage_in_ready),
      .out_valid_o(out_valid_o),
      .out_data_o (out_data_o),
      .out_ready_i(out_ready_i),
      .count_o    (stage_count)
  );

  assign count_o = count_q;

  `FB_ASSERT_INIT(ram_depth, DEPTH == 128)
  `FB_ASSERT(no_overflow, in_valid_i |-> count_q != COUNT_W'(DEPTH))
  `FB_ASSERT(no_underflow, out_ready_i |-> out_valid_o)
  `FB_ASSERT(stage_room, read_q |-> stage_in_ready)
  `FB_ASSERT(count_adds_up,
             32'(count_q) == 32'(stored_q) + 32'(read_q) + 32'(stage_count))
  `FB_ASSERT_KNOWN(control_known, {in_valid_i, out_ready_i, flush_i})

endmodule

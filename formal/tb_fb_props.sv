module tb_fb_props;
  import fb_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned FIFO_SIZES = 4;
  localparam int unsigned FIFO_WIDTH = 8;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // fifo harnesses at depth 1 to 4
  logic        [FIFO_SIZES-1:0]                 fifo_flush;
  logic        [FIFO_SIZES-1:0]                 fifo_in_valid;
  logic        [FIFO_SIZES-1:0][FIFO_WIDTH-1:0] fifo_in_data;
  logic        [FIFO_SIZES-1:0]                 fifo_out_ready;
  logic        [FIFO_SIZES-1:0]                 fifo_mark_first;
  logic        [FIFO_SIZES-1:0]                 fifo_mark_second;
  int unsigned                                  fifo_leaves      [FIFO_SIZES];

  for (genvar i = 0; i < FIFO_SIZES; i++) begin : gen_fifo
    fb_fifo_props #(
        .WIDTH(FIFO_WIDTH),
        .DEPTH(i + 1)
    ) u_props (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .flush_i      (fifo_flush[i]),
        .in_valid_i   (fifo_in_valid[i]),
        .in_data_i    (fifo_in_data[i]),
        .out_ready_i  (fifo_out_ready[i]),
        .mark_first_i (fifo_mark_first[i]),
        .mark_second_i(fifo_mark_second[i])
    );

    always @(posedge clk) begin
      if (rst_n && u_props.first_leaves) begin
        fifo_leaves[i] <= fifo_leaves[i] + 1;
      end
    end
  end

  // arbiter harnesses
  logic [3:0] arb4_req;
  logic       arb4_take;
  logic [8:0] arb9_req;
  logic       arb9_take;

  fb_rr_arb_props #(
      .N(4)
  ) u_arb4 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (arb4_req),
      .take_i(arb4_take)
  );

  fb_rr_arb_props #(
      .N(9)
  ) u_arb9 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (arb9_req),
      .take_i(arb9_take)
  );

  // tile arbiter harness; a request stays up until it is granted
  logic        [TILE_CLIENTS-1:0] lb_request;
  logic        [TILE_CLIENTS-1:0] lb_hold;
  int unsigned                    lb_grants;

  fb_lb_arb_props u_lb_arb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .request_i(lb_request)
  );

  always @(posedge clk) begin
    lb_hold <= rst_n ? lb_request & ~u_lb_arb.grant : '0;
    if (rst_n && u_lb_arb.grant != '0) begin
      lb_grants <= lb_grants + 1;
    end
  end

  // crossbar harness; a source keeps its valid until it is taken
  logic                        xbar_flush;
  logic        [          2:0] route_valid;
  logic        [XBAR_DSTS-1:0] xbar_dst_ready;
  int unsigned                 xbar_pops;

  fb_xbar_props u_xbar (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (xbar_flush),
      .route_valid_i(route_valid),
      .dst_ready_i  (xbar_dst_ready)
  );

  always @(posedge clk) begin
    if (rst_n && !xbar_flush) begin
      xbar_pops <= xbar_pops + $countones(u_xbar.pop);
    end
  end

  // ring hop harnesses, passing and ejecting; an offered token stays until taken
  logic        [1:0] hop_flush;
  logic        [1:0] hop_in_valid;
  fb_token_t   [1:0] hop_in_token;
  logic        [1:0] hop_out_ready;
  logic        [1:0] hop_mark_first;
  logic        [1:0] hop_mark_second;
  logic        [1:0] hop_hold;
  int unsigned       hop_leaves      [2];

  for (genvar i = 0; i < 2; i++) begin : gen_hop
    fb_ring_props #(
        .EJECT(i)
    ) u_props (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .flush_i      (hop_flush[i]),
        .in_valid_i   (hop_in_valid[i]),
        .in_token_i   (hop_in_token[i]),
        .out_ready_i  (hop_out_ready[i]),
        .mark_first_i (hop_mark_first[i]),
        .mark_second_i(hop_mark_second[i])
    );

    always @(posedge clk) begin
      hop_hold[i] <= rst_n && !hop_flush[i] && hop_in_valid[i] && !u_props.in_ready;
      if (rst_n && u_props.second_leaves) begin
        hop_leaves[i] <= hop_leaves[i] + 1;
      end
    end
  end

  // stimulus, written at the falling edge
  logic [2:0] route_hold;

  task automatic drive();
    for (int i = 0; i < FIFO_SIZES; i++) begin
      fifo_flush[i]       = ($urandom_range(63) == 0);
      fifo_in_valid[i]    = ($urandom_range(3) != 0);
      fifo_in_data[i]     = FIFO_WIDTH'($urandom());
      fifo_out_ready[i]   = ($urandom_range(2) != 0);
      fifo_mark_first[i]  = ($urandom_range(3) == 0);
      fifo_mark_second[i] = ($urandom_range(3) == 0);
    end

    arb4_req  = 4'($urandom());
    arb4_take = ($urandom_range(3) != 0);
    arb9_req  = 9'($urandom());
    arb9_take = ($urandom_range(3) != 0);

    for (int c = 0; c < TILE_CLIENTS; c++) begin
      lb_request[c] = lb_hold[c] || ($urandom_range(2) == 0);
    end

    for (int i = 0; i < 2; i++) begin
      hop_flush[i] = ($urandom_range(255) == 0);
      if (!hop_hold[i]) begin
        hop_in_valid[i] = ($urandom_range(3) != 0);
        hop_in_token[i] = fb_token_t'({$urandom(), $urandom()});
      end
      hop_out_ready[i]   = ($urandom_range(2) != 0);
      hop_mark_first[i]  = ($urandom_range(3) == 0);
      hop_mark_second[i] = ($urandom_range(3) == 0);
    end

    xbar_flush = ($urandom_range(255) == 0);
    for (int r = 0; r < 3; r++) begin
      route_valid[r] = route_hold[r] || ($urandom_range(3) != 0);
    end
    for (int d = 0; d < XBAR_DSTS; d++) begin
      xbar_dst_ready[d] = ($urandom_range(3) != 0);
    end
  endtask

  always @(posedge clk) begin
    route_hold <= (rst_n && !xbar_flush) ? route_valid & ~u_xbar.route_ready : '0;
  end

  initial begin
    rst_n = 1'b0;
    route_hold = '0;
    xbar_pops = 0;
    hop_hold = '0;
    lb_hold = '0;
    lb_grants = 0;
    for (int i = 0; i < 2; i++) begin
      hop_leaves[i] = 0;
    end
    for (int i = 0; i < FIFO_SIZES; i++) begin
      fifo_leaves[i] = 0;
    end
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
    end

    @(negedge clk);
    for (int i = 0; i < FIFO_SIZES; i++) begin
      if (fifo_leaves[i] == 0) begin
        $error("fifo depth %0d: no marked word left", i + 1);
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (hop_leaves[i] == 0) begin
        $error("ring hop %0d: no second marked token left", i);
      end
    end
    if (lb_grants < CYCLES / 2) begin
      $error("tile arbiter granted only %0d accesses", lb_grants);
    end
    if (xbar_pops < CYCLES) begin
      $error("crossbar moved only %0d tokens", xbar_pops);
    end
    $display("PASS tb_fb_props");
    $finish;
  end

endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] memory_q[2048];

  // An unknown enable, write enable or address corrupts what the access may have touched, as the
  // macro would, rather than being taken as an idle cycle.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && !$isunknown({we_in, addr_in})) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end else begin
        rd_out <= memory_q[addr_in];
      end
    end else if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        if ($isunknown(addr_in)) begin
          for (int word = 0; word < 2048; word++) memory_q[word] <= 'x;
        end else begin
          memory_q[addr_in] <= 'x;
        end
      end
      if (we_in !== 1'b1) begin
        rd_out <= 'x;
      end
    end
  end

endmodule

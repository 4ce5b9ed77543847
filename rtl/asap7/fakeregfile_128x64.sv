module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory_q[128];

  // An unknown enable or address corrupts what the access may have touched, as the macro would,
  // rather than being taken as an idle cycle.
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int word = 0; word < 128; word++) begin
          memory_q[word] <= (memory_q[word] & ~wmask_in) | ({64{1'bx}} & wmask_in);
        end
      end else begin
        memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
      end
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= memory_q[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule

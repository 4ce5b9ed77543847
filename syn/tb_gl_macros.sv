`timescale 1ns / 1ps

module tb_gl_macros;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  // single-port macro
  logic        ce;
  logic        we;
  logic [10:0] addr;
  logic [38:0] wd;
  logic [38:0] rd;

  fakeram7_2048x39 u_ram (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wd),
      .rd_out (rd)
  );

  // 1R1W macro
  logic        ren;
  logic [ 6:0] raddr;
  logic [63:0] rdata;
  logic        wen;
  logic [ 6:0] waddr;
  logic [63:0] wdata;
  logic [63:0] wmask;

  fakeregfile_128x64 u_regfile (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (ren),
      .raddr_in (raddr),
      .rdata_out(rdata),
      .wen_in   (wen),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in (wmask)
  );

  int unsigned errors = 0;

  task automatic expect_ram(string what, logic [38:0] want);
    if (rd !== want) begin
      $error("tb_gl_macros: fakeram7_2048x39 %s: read %h, expected %h", what, rd, want);
      errors++;
    end
  endtask

  task automatic expect_regfile(string what, logic [63:0] want);
    if (rdata !== want) begin
      $error("tb_gl_macros: fakeregfile_128x64 %s: read %h, expected %h", what, rdata, want);
      errors++;
    end
  endtask

  task automatic ram_cycle(logic enable, logic write, logic [10:0] address, logic [38:0] data);
    ce   = enable;
    we   = write;
    addr = address;
    wd   = data;
    @(posedge clk);
    #0.1;
    ce = 1'b0;
  endtask

  task automatic ram_read(logic [10:0] address);
    ram_cycle(1'b1, 1'b0, address, 'x);
  endtask

  task automatic regfile_cycle(logic read, logic [6:0] read_address, logic write,
                               logic [6:0] write_address, logic [63:0] data,
                               logic [63:0] mask = '1);
    ren   = read;
    raddr = read_address;
    wen   = write;
    waddr = write_address;
    wdata = data;
    wmask = mask;
    @(posedge clk);
    #0.1;
    ren = 1'b0;
    wen = 1'b0;
  endtask

  task automatic regfile_read(logic [6:0] address);
    regfile_cycle(1'b1, address, 1'b0, 'x, 'x);
  endtask

  initial begin
    ce  = 1'b0;
    ren = 1'b0;
    wen = 1'b0;
    @(negedge clk);

    // contents are not reset
    if (rd !== 'x) begin
      $error("tb_gl_macros: fakeram7_2048x39 output %h before any read", rd);
      errors++;
    end
    ram_read(11'd5);
    expect_ram("unwritten word", 'x);

    // write, read, and the output held over idle and write cycles
    ram_cycle(1'b1, 1'b1, 11'd5, 39'h12_3456_789A);
    ram_cycle(1'b1, 1'b1, 11'd6, 39'h7F_0000_0001);
    ram_read(11'd5);
    expect_ram("written word", 39'h12_3456_789A);
    ram_cycle(1'b0, 1'b0, 11'd6, 'x);
    expect_ram("output after an idle cycle", 39'h12_3456_789A);
    ram_cycle(1'b1, 1'b1, 11'd7, 39'h0);
    expect_ram("output after a write", 39'h12_3456_789A);

    // an unknown enable on a read
    ram_cycle(1'bx, 1'b0, 11'd6, 'x);
    expect_ram("read with an unknown enable", 'x);
    ram_read(11'd6);
    expect_ram("word beside a read with an unknown enable", 39'h7F_0000_0001);

    // an unknown write enable corrupts its word only
    ram_cycle(1'b1, 1'bx, 11'd6, 39'h1);
    ram_read(11'd6);
    expect_ram("word under an unknown write enable", 'x);
    ram_read(11'd5);
    expect_ram("word beside an unknown write enable", 39'h12_3456_789A);

    // a write to an unknown address corrupts every word
    ram_cycle(1'b1, 1'b1, 11'bx, 39'h1);
    ram_read(11'd5);
    expect_ram("word after a write to an unknown address", 'x);
    ram_read(11'd7);
    expect_ram("other word after a write to an unknown address", 'x);

    // the same for the 1R1W macro
    if (rdata !== 'x) begin
      $error("tb_gl_macros: fakeregfile_128x64 output %h before any read", rdata);
      errors++;
    end
    regfile_read(7'd3);
    expect_regfile("unwritten word", 'x);

    regfile_cycle(1'b0, 'x, 1'b1, 7'd3, 64'h0123_4567_89AB_CDEF);
    regfile_cycle(1'b0, 'x, 1'b1, 7'd4, 64'hFEDC_BA98_7654_3210);
    regfile_read(7'd3);
    expect_regfile("written word", 64'h0123_4567_89AB_CDEF);
    regfile_cycle(1'b0, 'x, 1'b1, 7'd3, 64'h0);
    expect_regfile("output after a write", 64'h0123_4567_89AB_CDEF);
    regfile_read(7'd3);
    expect_regfile("rewritten word", 64'h0);

    // a read and a write of one word in one cycle return the old word
    regfile_cycle(1'b1, 7'd4, 1'b1, 7'd4, 64'h1111_2222_3333_4444);
    expect_regfile("read beside a write of the same word", 64'hFEDC_BA98_7654_3210);
    regfile_read(7'd4);
    expect_regfile("word after a read beside its write", 64'h1111_2222_3333_4444);

    // masked write
    regfile_cycle(1'b0, 'x, 1'b1, 7'd4, 64'hAAAA_AAAA_AAAA_AAAA, 64'h0000_0000_FFFF_0000);
    regfile_read(7'd4);
    expect_regfile("masked write", 64'h1111_2222_AAAA_4444);

    // unknown read enable, write enable and write address
    regfile_cycle(1'bx, 7'd4, 1'b0, 'x, 'x);
    expect_regfile("read with an unknown enable", 'x);
    regfile_cycle(1'b0, 'x, 1'bx, 7'd4, 64'h0, 64'h0000_0000_0000_FFFF);
    regfile_read(7'd4);
    expect_regfile("word under an unknown write enable", 64'h1111_2222_AAAA_XXXX);
    regfile_read(7'd3);
    expect_regfile("word beside an unknown write enable", 64'h0);
    regfile_cycle(1'b0, 'x, 1'b1, 7'bx, 64'h0, 64'hFFFF_0000_0000_0000);
    regfile_read(7'd3);
    expect_regfile("word after a write to an unknown address", 64'hXXXX_0000_0000_0000);

    if (errors == 0) $display("PASS tb_gl_macros");
    else $error("tb_gl_macros: %0d errors", errors);
    $finish;
  end

endmodule

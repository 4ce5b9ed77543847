`timescale 1ns / 1ps

package fb_mem_pkg;

  // sparse byte memory shared by the AXI slave model and the testbench
  class fb_sparse_mem;
    logic [7:0] bytes[logic [47:0]];

    function logic [7:0] rd8(logic [47:0] addr);
      return bytes.exists(addr) ? bytes[addr] : 8'h00;
    endfunction

    function void wr8(logic [47:0] addr, logic [7:0] value);
      bytes[addr] = value;
    endfunction

    function logic [31:0] rd32(logic [47:0] addr);
      return {rd8(addr + 3), rd8(addr + 2), rd8(addr + 1), rd8(addr)};
    endfunction

    function void wr32(logic [47:0] addr, logic [31:0] value);
      for (int b = 0; b < 4; b++) wr8(addr + b, value[b*8+:8]);
    endfunction

    function logic [255:0] rd_beat(logic [47:0] addr);
      logic [255:0] beat;
      for (int b = 0; b < 32; b++) beat[b*8+:8] = rd8(addr + b);
      return beat;
    endfunction

    function void fill(logic [47:0] addr, int unsigned count, logic [7:0] value);
      for (int unsigned b = 0; b < count; b++) wr8(addr + b, value);
    endfunction

    function void copy_from(fb_sparse_mem other);
      bytes = other.bytes;
    endfunction
  endclass

  fb_sparse_mem store = new();

endpackage

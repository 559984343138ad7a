// Reset sequence of tb_top and the gate-level testbench, included in a module that declares clk and rst

// Reset held from the next edge for the given number of cycles
task automatic hold_reset(int cycles);
  /*verilator no_inline_task*/
  rst <= 1'b1;
  repeat (cycles) @(posedge clk);
endtask

// Reset released, and one cycle for the design to leave it
task automatic release_reset();
  /*verilator no_inline_task*/
  rst <= 1'b0;
  @(posedge clk);
endtask

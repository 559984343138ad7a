// Single-port RAM wrapper assertions

module cvt_ram_sp_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  localparam FLOP_LIMIT_BITS = 4096;

  initial begin
    if (WIDTH * DEPTH > FLOP_LIMIT_BITS) begin
      $error("cvt_ram_sp: %0d x %0d bits needs a memory macro", DEPTH, WIDTH);
    end
  end

  assert property (@(posedge clk) en |-> !$isunknown(we) && !$isunknown(addr))
  else $error("cvt_ram_sp: unknown control with en");

  assert property (@(posedge clk) en |-> addr < DEPTH)
  else $error("cvt_ram_sp: address %0d beyond depth %0d", addr, DEPTH);

endmodule

bind cvt_ram_sp cvt_ram_sp_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cvt_ram_sp_checker (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

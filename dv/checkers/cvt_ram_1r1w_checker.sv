// Two-port RAM wrapper assertions

module cvt_ram_1r1w_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input logic                     clk,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic                     re,
    input logic [$clog2(DEPTH)-1:0] raddr
);

  localparam FLOP_LIMIT_BITS = 4096;

  initial begin
    if (WIDTH * DEPTH > FLOP_LIMIT_BITS) begin
      $error("cvt_ram_1r1w: %0d x %0d bits needs a memory macro", DEPTH, WIDTH);
    end
  end

  assert property (@(posedge clk) we |-> !$isunknown(waddr) && waddr < DEPTH)
  else $error("cvt_ram_1r1w: bad write address %0d (depth %0d)", waddr, DEPTH);

  assert property (@(posedge clk) re |-> !$isunknown(raddr) && raddr < DEPTH)
  else $error("cvt_ram_1r1w: bad read address %0d (depth %0d)", raddr, DEPTH);

endmodule

bind cvt_ram_1r1w cvt_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cvt_ram_1r1w_checker (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);

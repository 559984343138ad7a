// Single-port RAM wrapper, one-cycle read latency

module cvt_ram_sp #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // Storage
  // Arrays of up to 4,096 bits stay as flops. A larger array must be
  // replaced here by the PDK's memory macro, because synthesis refuses
  // larger flop arrays. The bound checker flags such an instance.
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // A write leaves rdata unchanged
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata_reg <= mem_reg[addr];
      end
    end
  end

  assign rdata = rdata_reg;

endmodule

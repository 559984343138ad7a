// Two-port RAM wrapper, one write and one read port, one-cycle read latency

module cvt_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

  // Storage
  // Arrays of up to 4,096 bits stay as flops. A larger array must be
  // replaced here by the PDK's register-file macro, because synthesis refuses
  // larger flop arrays. The bound checker flags such an instance.
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (we) begin
      mem_reg[waddr] <= wdata;
    end
  end

  // Read before write: a read of the address being written sees the old word
  localparam ADDR_W = $clog2(DEPTH);

  generate
    if (DEPTH == 2 ** ADDR_W) begin : g_read
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem_reg[raddr];
        end
      end
    end else begin : g_read_short
      // Addresses past the last word read zero, so that simulation and every
      // synthesis agree on them
      localparam integer LAST = DEPTH - 1;
      localparam [ADDR_W-1:0] LAST_ADDR = LAST[ADDR_W-1:0];

      always @(posedge clk) begin
        if (re) begin
          if (raddr <= LAST_ADDR) rdata_reg <= mem_reg[raddr];
          else rdata_reg <= {WIDTH{1'b0}};
        end
      end
    end
  endgenerate

  assign rdata = rdata_reg;

endmodule

`include "cvt_defs.vh"

// Syndrome of the hard decisions over rows 0..79, registered once per cycle

module cvt_dec_syndrome (
    input wire clk,
    input wire rst,

    input  wire [`CVT_CODE_BITS-1:0] hard,
    output wire                      zero
);

  localparam COLUMNS = `CVT_CODE_BITS;
  localparam ROWS = `CVT_PARITY_BITS;
  localparam LANES = `CVT_ROW_WEIGHT;

  `include "cvt_code_tables.vh"

  reg [ROWS-1:0] parity_reg;
  reg [ROWS-1:0] parity;

  integer r;
  integer j;
  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      parity[r] = 1'b0;
      for (j = 0; j < LANES; j = j + 1) begin
        parity[r] = parity[r] ^ hard[({24'd0, cvt_code_column(j[3:0])}+r)%COLUMNS];
      end
    end
  end

  // Row checks
  always @(posedge clk) begin
    if (rst) begin
      parity_reg <= {ROWS{1'b1}};
    end else begin
      parity_reg <= parity;
    end
  end

  assign zero = ~|parity_reg;

endmodule

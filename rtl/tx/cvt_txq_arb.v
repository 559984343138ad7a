`include "cvt_defs.vh"

// Round-robin arbiter for the shared encoder. In a cycle with advance high it
// grants the first requesting port after the one granted last, wrapping
// around, so a request that stays up waits for at most NUM_PORTS - 1 grants.

module cvt_txq_arb #(
    parameter NUM_PORTS = 1
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [  NUM_PORTS-1:0] request,
    input  wire                   advance,
    output wire [  NUM_PORTS-1:0] grant,
    output wire [`CVT_PORT_W-1:0] grant_index
);

  localparam PORT_W = `CVT_PORT_W;
  localparam integer LAST = NUM_PORTS - 1;
  localparam [PORT_W-1:0] PORT_LAST = LAST[PORT_W-1:0];

  reg     [   PORT_W-1:0] last_reg;
  reg     [NUM_PORTS-1:0] grant_next;
  reg     [   PORT_W-1:0] index_next;
  reg                     found;

  // Ports above the last grant first, then from port 0
  integer                 i;
  always @(*) begin
    grant_next = {NUM_PORTS{1'b0}};
    index_next = {PORT_W{1'b0}};
    found      = 1'b0;
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (!found && request[i] && (i > last_reg)) begin
        grant_next[i] = 1'b1;
        index_next    = i[PORT_W-1:0];
        found         = 1'b1;
      end
    end
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (!found && request[i]) begin
        grant_next[i] = 1'b1;
        index_next    = i[PORT_W-1:0];
        found         = 1'b1;
      end
    end
    if (!advance) begin
      grant_next = {NUM_PORTS{1'b0}};
    end
  end

  // Port 0 comes first after reset
  always @(posedge clk) begin
    if (rst) begin
      last_reg <= PORT_LAST;
    end else if (advance && found) begin
      last_reg <= index_next;
    end
  end

  assign grant       = grant_next;
  assign grant_index = index_next;

endmodule

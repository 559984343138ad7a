`include "cvt_defs.vh"

// Decoder job queue, one ring of DEPTH entries that takes up to NUM_PORTS
// pushes per cycle and gives one job per cycle at the head. Pushes of one cycle
// are stored in port order, lowest port first, so jobs leave in arrival order
// and each port's order is kept.

module cvt_dec_jobq #(
    parameter NUM_PORTS = 1,
    parameter DATA_W = 1,
    parameter DEPTH = 2 * NUM_PORTS
) (
    input wire clk,
    input wire rst,

    input wire [       NUM_PORTS-1:0] s_push,
    input wire [NUM_PORTS*DATA_W-1:0] s_data,

    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [`CVT_PORT_W-1:0] m_port,
    output wire [     DATA_W-1:0] m_data,

    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam ENTRY_W = `CVT_PORT_W + DATA_W;
  localparam [PTR_W:0] DEPTH_WIDE = DEPTH[PTR_W:0];
  localparam [PTR_W-1:0] PTR_LAST = DEPTH_WIDE[PTR_W-1:0] - 1'b1;

  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;

  function automatic [PTR_W-1:0] wrap;
    input [PTR_W:0] value;
    begin
      wrap = (value >= DEPTH_WIDE) ? value[PTR_W-1:0] - DEPTH_WIDE[PTR_W-1:0] : value[PTR_W-1:0];
    end
  endfunction

  // Slot of each push
  reg [PTR_W-1:0] push_ptr[0:NUM_PORTS-1];
  reg [PTR_W:0] push_count;
  reg [PTR_W:0] sum;
  integer p;

  always @(*) begin
    push_count = {(PTR_W + 1) {1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      sum = {1'b0, write_ptr_reg} + push_count;
      push_ptr[p] = wrap(sum);
      push_count = push_count + {{PTR_W{1'b0}}, s_push[p]};
    end
  end

  // Storage
  integer e;
  integer q;
  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      for (q = 0; q < NUM_PORTS; q = q + 1) begin
        if (s_push[q] && (push_ptr[q] == e[PTR_W-1:0])) begin
          entry_reg[e] <= {q[`CVT_PORT_W-1:0], s_data[q*DATA_W+:DATA_W]};
        end
      end
    end
  end

  // Pointers and level
  wire pop = m_valid && m_ready;
  wire [PTR_W:0] write_sum = {1'b0, write_ptr_reg} + push_count;
  wire [PTR_W-1:0] write_ptr_next = wrap(write_sum);
  wire [PTR_W-1:0] read_ptr_inc = (read_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      level_reg     <= {LEVEL_W{1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_next;
      if (pop) begin
        read_ptr_reg <= read_ptr_inc;
      end
      level_reg <= level_reg + push_count[LEVEL_W-1:0] - {{(LEVEL_W - 1) {1'b0}}, pop};
    end
  end

  // Head
  wire [ENTRY_W-1:0] head = entry_reg[read_ptr_reg];

  assign m_valid = (level_reg != {LEVEL_W{1'b0}});
  assign m_port  = head[ENTRY_W-1:DATA_W];
  assign m_data  = head[DATA_W-1:0];
  assign level   = level_reg;

endmodule

// Show-ahead FIFO with registered outputs, any depth from one entry up

// The head entry sits in the output register and the rest in a small array
// used as a ring. A push goes straight to the head when the head is empty or
// leaving, otherwise into the ring, and a pop refills the head from the ring.
// s_ready is registered from the fill level, so a full FIFO takes its next
// push in the cycle after a pop.

module cvt_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam RING_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam PTR_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH[LEVEL_W-1:0];
  localparam [PTR_W-1:0] PTR_LAST = RING_DEPTH[PTR_W-1:0] - 1'b1;

  reg  [LEVEL_W-1:0] level_reg;
  reg  [LEVEL_W-1:0] level_next;
  reg                s_ready_reg;
  reg                m_valid_reg;
  reg  [  WIDTH-1:0] head_reg;
  wire [  WIDTH-1:0] ring_head;

  // Handshakes
  // Both handshake outputs are also held low in the cycle that samples rst,
  // so nothing is taken or offered while the FIFO is being cleared.
  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;
  wire               ring_empty = (level_reg <= 1);
  wire               head_load = push && (!m_valid_reg || (pop && ring_empty));
  wire               ring_pop = pop && !ring_empty;

  assign s_ready = s_ready_reg && !rst;
  assign m_valid = m_valid_reg && !rst;
  assign m_data  = head_reg;
  assign level   = level_reg;

  // Fill level
  always @(*) begin
    level_next = level_reg;
    if (push && !pop) begin
      level_next = level_reg + 1'b1;
    end else if (pop && !push) begin
      level_next = level_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      level_reg   <= {LEVEL_W{1'b0}};
      s_ready_reg <= 1'b1;
      m_valid_reg <= 1'b0;
    end else begin
      level_reg   <= level_next;
      s_ready_reg <= (level_next != LEVEL_FULL);
      m_valid_reg <= (level_next != {LEVEL_W{1'b0}});
    end
  end

  // Head register
  always @(posedge clk) begin
    if (head_load) begin
      head_reg <= s_data;
    end else if (ring_pop) begin
      head_reg <= ring_head;
    end
  end

  // Ring behind the head
  generate
    if (DEPTH > 1) begin : g_ring
      reg [WIDTH-1:0] ring_reg[0:RING_DEPTH-1];
      reg [PTR_W-1:0] write_ptr_reg;
      reg [PTR_W-1:0] read_ptr_reg;
      wire ring_push = push && !head_load;

      always @(posedge clk) begin
        if (ring_push) begin
          ring_reg[write_ptr_reg] <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          write_ptr_reg <= {PTR_W{1'b0}};
          read_ptr_reg  <= {PTR_W{1'b0}};
        end else begin
          if (ring_push) begin
            write_ptr_reg <= (write_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
          end
          if (ring_pop) begin
            read_ptr_reg <= (read_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
          end
        end
      end

      // A plain mux, so that a ring of other than 2^n entries has no read past its end
      reg [WIDTH-1:0] ring_read;
      integer i;
      always @(*) begin
        ring_read = {WIDTH{1'b0}};
        for (i = 0; i < RING_DEPTH; i = i + 1) begin
          if (read_ptr_reg == i[PTR_W-1:0]) begin
            ring_read = ring_reg[i];
          end
        end
      end

      assign ring_head = ring_read;
    end else begin : g_no_ring
      assign ring_head = head_reg;
    end
  endgenerate

endmodule

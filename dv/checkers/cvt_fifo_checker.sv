// FIFO wrapper assertions

module cvt_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  initial begin
    if (DEPTH < 1) $error("cvt_fifo: DEPTH %0d below one", DEPTH);
  end

  // Nothing moves in reset
  assert property (@(posedge clk) rst |-> !s_ready && !m_valid)
  else $error("cvt_fifo: handshake open in reset");

  // Level and flags agree
  assert property (@(posedge clk) disable iff (rst) level <= DEPTH)
  else $error("cvt_fifo: level %0d above depth %0d", level, DEPTH);

  assert property (@(posedge clk) disable iff (rst) s_ready == (level != DEPTH))
  else $error("cvt_fifo: s_ready disagrees with level");

  assert property (@(posedge clk) disable iff (rst) m_valid == (level != 0))
  else $error("cvt_fifo: m_valid disagrees with level");

  // Level follows pushes and pops
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("cvt_fifo: level skipped");

  // Offered data holds until taken
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("cvt_fifo: head changed before it was taken");

  // Words leave in the order they came, none lost or repeated
  logic [WIDTH-1:0] shadow        [$];
  logic [WIDTH-1:0] expected_head;
  logic             shadow_empty;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow.delete();
    end else begin
      if (pop && shadow.size() != 0) void'(shadow.pop_front());
      if (push) shadow.push_back(s_data);
    end
  end

  always_comb begin
    shadow_empty  = (shadow.size() == 0);
    expected_head = shadow_empty ? '0 : shadow[0];
  end

  assert property (@(posedge clk) disable iff (rst) m_valid |-> !shadow_empty && m_data === expected_head)
  else $error("cvt_fifo: head %h, expected %h", m_data, expected_head);

  // Known handshakes out of reset
  assert property (@(posedge clk) disable iff (rst) !$isunknown({s_ready, m_valid, level}))
  else $error("cvt_fifo: unknown handshake or level");

  assert property (@(posedge clk) disable iff (rst) m_valid |-> !$isunknown(
      m_data
  ) || $isunknown(
      s_data
  ))
  else $error("cvt_fifo: unknown head data");

endmodule

bind cvt_fifo cvt_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cvt_fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);

// Decoder job queue assertions for capacity, head valid, and order with nothing lost or duplicated

module cvt_dec_jobq_checker #(
    parameter NUM_PORTS = 1,
    parameter DATA_W = 1,
    parameter DEPTH = 2 * NUM_PORTS
) (
    input logic                        clk,
    input logic                        rst,
    input logic [       NUM_PORTS-1:0] s_push,
    input logic [NUM_PORTS*DATA_W-1:0] s_data,
    input logic                        m_valid,
    input logic                        m_ready,
    input logic [                 1:0] m_port,
    input logic [          DATA_W-1:0] m_data,
    input logic [ $clog2(DEPTH+1)-1:0] level
);

  localparam ENTRY_W = 2 + DATA_W;

  wire pop = m_valid && m_ready;

  // Expected order, pushes of one cycle in port order behind everything older
  logic [ENTRY_W-1:0] expected[$];
  logic [ENTRY_W-1:0] head_expected;
  logic head_known;

  always_comb begin
    head_known = (expected.size() != 0);
    head_expected = head_known ? expected[0] : '0;
  end

  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) void'(expected.pop_front());
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_push[p]) expected.push_back({p[1:0], s_data[p*DATA_W+:DATA_W]});
      end
    end
  end

  // Capacity
  assert property (@(posedge clk) disable iff (rst) level <= DEPTH)
  else $error("cvt_dec_jobq: level %0d above depth %0d", level, DEPTH);

  assert property (@(posedge clk) disable iff (rst) (int'(level) - int'(pop) + $countones(
      s_push
  )) <= DEPTH)
  else $error("cvt_dec_jobq: push into a full queue");

  // Head valid exactly while the queue holds a job
  assert property (@(posedge clk) disable iff (rst) m_valid == (level != 0))
  else $error("cvt_dec_jobq: m_valid disagrees with the level");

  assert property (@(posedge clk) disable iff (rst) int'(level) == expected.size())
  else $error("cvt_dec_jobq: level %0d but %0d jobs pushed and not taken", level, expected.size());

  // Order kept, nothing lost or duplicated
  assert property (@(posedge clk) disable iff (rst) pop |-> head_known && ({m_port, m_data} == head_expected))
  else $error("cvt_dec_jobq: head port %0d data %0h, expected %0h", m_port, m_data, head_expected);

  assert property (@(posedge clk) disable iff (rst) m_valid |-> !$isunknown({m_port, m_data}))
  else $error("cvt_dec_jobq: unknown head");

endmodule

bind cvt_dec_jobq cvt_dec_jobq_checker #(
    .NUM_PORTS(NUM_PORTS),
    .DATA_W   (DATA_W),
    .DEPTH    (DEPTH)
) u_cvt_dec_jobq_checker (
    .clk    (clk),
    .rst    (rst),
    .s_push (s_push),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_port (m_port),
    .m_data (m_data),
    .level  (level)
);

// Encoder arbiter assertions, the same properties as its proof

module cvt_txq_arb_checker #(
    parameter NUM_PORTS = 1
) (
    input logic                 clk,
    input logic                 rst,
    input logic [NUM_PORTS-1:0] request,
    input logic                 advance,
    input logic [NUM_PORTS-1:0] grant,
    input logic [          1:0] grant_index
);

  // Reference order: the first requester after the last grant
  logic [1:0] last_reg;
  logic [NUM_PORTS-1:0] expected;

  always_comb begin
    expected = '0;
    for (int step = 1; step <= NUM_PORTS; step++) begin
      int port;
      port = (int'(last_reg) + step) % NUM_PORTS;
      if (expected == '0 && request[port]) expected[port] = 1'b1;
    end
    if (!advance) expected = '0;
  end

  always_ff @(posedge clk) begin
    if (rst) last_reg <= 2'(NUM_PORTS - 1);
    else if (grant != '0) last_reg <= grant_index;
  end

  assert property (@(posedge clk) disable iff (rst) (grant & ~request) == '0)
  else $error("cvt_txq_arb: grant to a port without a request");

  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("cvt_txq_arb: more than one grant");

  assert property (@(posedge clk) disable iff (rst) grant != '0 |-> advance)
  else $error("cvt_txq_arb: grant while the encoder cannot take a job");

  assert property (@(posedge clk) disable iff (rst) advance && request != '0 |-> grant != '0)
  else $error("cvt_txq_arb: requests left waiting");

  assert property (@(posedge clk) disable iff (rst) grant != '0 |-> grant[grant_index])
  else $error("cvt_txq_arb: grant index disagrees with the grant");

  assert property (@(posedge clk) disable iff (rst) grant == expected)
  else $error("cvt_txq_arb: grant %b out of round-robin order, expected %b", grant, expected);

  // A request that stays up is granted within NUM_PORTS advance cycles
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bound
    logic [3:0] wait_reg;

    always_ff @(posedge clk) begin
      if (rst || !request[port] || grant[port]) wait_reg <= '0;
      else if (advance) wait_reg <= wait_reg + 1'b1;
    end

    assert property (@(posedge clk) disable iff (rst) wait_reg <= NUM_PORTS - 1)
    else $error("cvt_txq_arb: port %0d waited %0d grants", port, wait_reg);

    assert property (@(posedge clk) disable iff (rst)
        request[port] && advance && wait_reg == NUM_PORTS - 1 |-> grant[port])
    else $error("cvt_txq_arb: port %0d not granted within the bound", port);
  end

endmodule

bind cvt_txq_arb cvt_txq_arb_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_cvt_txq_arb_checker (
    .clk        (clk),
    .rst        (rst),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);

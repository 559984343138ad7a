// Proof harness of the encoder arbiter: safety, round-robin order and the wait bound

module txq_arb_props #(
    parameter NUM_PORTS = 4
) (
    input logic                 clk,
    input logic                 rst,
    input logic [NUM_PORTS-1:0] request,
    input logic                 advance
);

  localparam PORT_W = 2;

  logic [NUM_PORTS-1:0] grant;
  logic [   PORT_W-1:0] grant_index;

  cvt_txq_arb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // Start in reset
  logic initial_reg = 1'b1;
  always_ff @(posedge clk) initial_reg <= 1'b0;
  always_comb if (initial_reg) assume (rst);

  // Reference order: the first requester after the last grant
  logic [PORT_W-1:0] last_reg;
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
    if (rst) last_reg <= PORT_W'(NUM_PORTS - 1);
    else if (grant != '0) last_reg <= grant_index;
  end

  // Advance cycles that each port has waited with its request up
  logic [3:0] wait_reg[NUM_PORTS];
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_wait
    always_ff @(posedge clk) begin
      if (rst || !request[port] || grant[port]) wait_reg[port] <= '0;
      else if (advance) wait_reg[port] <= wait_reg[port] + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (!rst) begin
      grant_to_requester : assert ((grant & ~request) == '0);
      at_most_one_grant : assert ((grant & (grant - 1'b1)) == '0);
      grant_only_on_advance : assert (advance || grant == '0);
      grant_when_requested : assert (!advance || request == '0 || grant != '0);
      index_matches_grant : assert (grant == '0 || grant[grant_index]);
      round_robin_order : assert (grant == expected);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bound
    always_comb begin
      if (!rst) begin
        wait_bound : assert (wait_reg[port] <= NUM_PORTS - 1);
        granted_within_bound : assert (!(request[port] && advance && wait_reg[port] == NUM_PORTS - 1) || grant[port]);
      end
    end
  end

endmodule

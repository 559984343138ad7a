// Decoder invariants across units, every slot accounted for

module cvt_dec_checker #(
    parameter NUM_PORTS = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic [NUM_PORTS*4-1:0] slot_state,
    input logic [            3:0] queue_level,
    input logic [            2:0] core_state
);

  localparam logic [1:0] SLOT_QUEUED = 2'd2;
  localparam logic [1:0] SLOT_DECODING = 2'd3;
  localparam logic [2:0] ST_LOAD = 3'd1;
  localparam logic [2:0] ST_TAIL = 3'd2;

  int queued;
  int decoding;

  always_comb begin
    queued   = 0;
    decoding = 0;
    for (int i = 0; i < 2 * NUM_PORTS; i++) begin
      queued += (slot_state[i*2+:2] == SLOT_QUEUED);
      decoding += (slot_state[i*2+:2] == SLOT_DECODING);
    end
  end

  // A queued slot has exactly one job in the queue
  assert property (@(posedge clk) disable iff (rst) queued == int'(queue_level))
  else $error("cvt_dec: %0d slots queued but %0d jobs in the queue", queued, queue_level);

  // A decoding slot belongs to the job being loaded
  assert property (@(posedge clk) disable iff (rst)
      decoding == int'((core_state == ST_LOAD) || (core_state == ST_TAIL)))
  else $error("cvt_dec: %0d slots decoding, core state %0d", decoding, core_state);

endmodule

bind cvt_dec cvt_dec_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_cvt_dec_checker (
    .clk        (clk),
    .rst        (rst),
    .slot_state (u_slots.slot_state),
    .queue_level(4'(queue_level)),
    .core_state (u_core.state_reg)
);

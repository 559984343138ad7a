// Time base assertions

module cvt_tbase_checker #(
    parameter NUM_PORTS = 1
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 strobe,
    input logic                 set_request,
    input logic [         63:0] time_now,
    input logic                 set_event,
    input logic                 pps_event,
    input logic                 strobe_error,
    input logic [NUM_PORTS-1:0] cmp_load,
    input logic [NUM_PORTS-1:0] cmp_clear,
    input logic [NUM_PORTS-1:0] cmp_armed,
    input logic [NUM_PORTS-1:0] cmp_fire,
    input logic [NUM_PORTS-1:0] cmp_late
);

  localparam LATENCY = `CVT_CMP_LATENCY;

  // The count moves only on a strobe, by one unless a set applies
  assert property (@(posedge clk) disable iff (rst) !strobe |=> $stable(time_now))
  else $error("cvt_tbase: count changed without a strobe");

  assert property (@(posedge clk) disable iff (rst) strobe && !$past(
      strobe
  ) |=> set_event || time_now == $past(
      time_now
  ) + 64'd1)
  else $error("cvt_tbase: count did not advance by one");

  assert property (@(posedge clk) disable iff (rst) set_event |-> $past(strobe))
  else $error("cvt_tbase: set shown without a strobe");

  // Single-cycle events
  assert property (@(posedge clk) disable iff (rst) pps_event |=> !pps_event)
  else $error("cvt_tbase: 1PPS event longer than one cycle");

  assert property (@(posedge clk) disable iff (rst) strobe_error |-> $past(strobe))
  else $error("cvt_tbase: strobe error without a strobe");

  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {time_now, set_event, pps_event, strobe_error, cmp_armed, cmp_fire, cmp_late}
  ))
  else $error("cvt_tbase: unknown output");

  // Compare channels
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assert property (@(posedge clk) disable iff (rst) !(cmp_fire[port] && cmp_late[port]))
    else $error("cvt_tbase: port %0d fired and was late together", port);

    assert property (@(posedge clk) disable iff (rst) cmp_fire[port] || cmp_late[port] |-> $past(
        strobe, LATENCY
    ))
    else $error("cvt_tbase: port %0d result not %0d cycles after a strobe", port, LATENCY);

    assert property (@(posedge clk) disable iff (rst) cmp_fire[port] || cmp_late[port] |-> $past(
        cmp_armed[port], LATENCY - 1
    ))
    else $error("cvt_tbase: port %0d result from a disarmed channel", port);

    assert property (@(posedge clk) disable iff (rst)
        cmp_fire[port] || cmp_late[port] |-> !cmp_armed[port])
    else $error("cvt_tbase: port %0d still armed after its result", port);

    assert property (@(posedge clk) disable iff (rst)
        cmp_clear[port] |=> !cmp_armed[port] && !cmp_fire[port] && !cmp_late[port])
    else $error("cvt_tbase: port %0d armed or reporting after a clear", port);

    assert property (@(posedge clk) disable iff (rst) set_event |-> !cmp_armed[port])
    else $error("cvt_tbase: port %0d still armed after a time set", port);
  end

endmodule

bind cvt_tbase cvt_tbase_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_cvt_tbase_checker (
    .clk         (clk),
    .rst         (rst),
    .strobe      (strobe),
    .set_request (set_request),
    .time_now    (time_now),
    .set_event   (set_event),
    .pps_event   (pps_event),
    .strobe_error(strobe_error),
    .cmp_load    (cmp_load),
    .cmp_clear   (cmp_clear),
    .cmp_armed   (cmp_armed),
    .cmp_fire    (cmp_fire),
    .cmp_late    (cmp_late)
);

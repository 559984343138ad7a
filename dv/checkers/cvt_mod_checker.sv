// Modulator port assertions

module cvt_mod_checker (
    input logic                  clk,
    input logic                  rst,
    input logic                  enable,
    input logic                  s_frame_valid,
    input logic                  s_frame_ready,
    input logic                  cmp_load,
    input logic                  cmp_clear,
    input logic                  cmp_fire,
    input logic                  cmp_armed,
    input logic                  holding,
    input logic                  time_set_event,
    input logic [`CVT_DAC_W-1:0] dac_i,
    input logic [`CVT_DAC_W-1:0] dac_q,
    input logic                  streaming,
    input logic                  ev_sent,
    input logic                  ev_refused,
    input logic                  closing,
    input logic [           8:0] symbol_index
);

  // Handshake with the launch queue
  assert property (@(posedge clk) disable iff (rst) s_frame_ready |-> s_frame_valid)
  else $error("cvt_mod: frame taken from an empty queue");

  assert property (@(posedge clk) disable iff (rst) !enable |-> !s_frame_ready)
  else $error("cvt_mod: frame taken while disabled");

  // Nothing leaves in a cycle of reset. While disabled no frame is taken or
  // armed, and only a frame that started before the disable counts as sent.
  assert property (@(posedge clk) rst |-> !s_frame_ready && !cmp_load && !ev_sent && !streaming)
  else $error("cvt_mod: activity in reset");

  assert property (@(posedge clk) disable iff (rst) !enable |-> !s_frame_ready && !cmp_load)
  else $error("cvt_mod: frame taken or armed while disabled");

  assert property (@(posedge clk) disable iff (rst) !enable && ev_sent |-> $past(enable))
  else $error("cvt_mod: frame started while disabled");

  assert property (@(posedge clk) rst |-> !ev_refused)
  else $error("cvt_mod: refusal in reset");

  // Compare channel
  assert property (@(posedge clk) disable iff (rst) !(cmp_load && cmp_clear))
  else $error("cvt_mod: compare loaded and cleared together");

  assert property (@(posedge clk) disable iff (rst) cmp_load |=> !cmp_load)
  else $error("cvt_mod: compare loaded twice in a row");

  assert property (@(posedge clk) disable iff (rst) (!enable) [* 4] |-> !cmp_armed)
  else $error("cvt_mod: compare left armed while disabled");

  // Events
  assert property (@(posedge clk) disable iff (rst) !(ev_sent && ev_refused))
  else $error("cvt_mod: one frame both sent and refused");

  // A disabled port that has gone quiet stays quiet
  assert property (@(posedge clk) disable iff (rst) !enable && !streaming |=> !streaming)
  else $error("cvt_mod: stream activity after the disabled port went quiet");

  assert property (@(posedge clk) disable iff (rst) !enable && ev_refused |-> $fell(enable))
  else $error("cvt_mod: refusal after the first disabled cycle");

  assert property (@(posedge clk) disable iff (rst) ev_sent |=> streaming)
  else $error("cvt_mod: frame sent without a stream");

  // The DAC is zero whenever no stream and no closing tail is on the air,
  // which from the end of a stream is sample E + FLUSH + 1 on
  assert property (@(posedge clk) disable iff (rst) !streaming |-> (dac_i == '0) && (dac_q == '0))
  else $error("cvt_mod: DAC not zero with no stream on the air");

  // A closing header carries its 13 header symbols and no payload symbol
  assert property (@(posedge clk) disable iff (rst) closing |-> symbol_index <= 9'd13)
  else $error("cvt_mod: payload symbol after a closing header");

  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {s_frame_ready, cmp_load, cmp_clear, streaming, ev_sent, ev_refused, dac_i, dac_q}
  ))
  else $error("cvt_mod: unknown output");

  // The stream cannot start without a fire
  logic fired;
  always_ff @(posedge clk) begin
    if (rst || !enable) fired <= 1'b0;
    else if (cmp_fire) fired <= 1'b1;
    else if (streaming) fired <= 1'b0;
  end

  assert property (@(posedge clk) disable iff (rst || !enable) $rose(streaming) |-> fired)
  else $error("cvt_mod: stream started without a compare fire");

  // The compare channel only ever carries the held frame's value, and a value
  // worked out in the old time base is never loaded on or after a set
  assert property (@(posedge clk) disable iff (rst) cmp_load |-> holding && !time_set_event)
  else $error("cvt_mod: compare value loaded without a held frame");

  assert property (@(posedge clk) disable iff (rst) cmp_armed |-> holding)
  else $error("cvt_mod: compare channel armed without a held frame");

endmodule

bind cvt_mod cvt_mod_checker u_cvt_mod_checker (
    .clk           (clk),
    .rst           (rst),
    .enable        (enable),
    .s_frame_valid (s_frame_valid),
    .s_frame_ready (s_frame_ready),
    .cmp_load      (cmp_load),
    .cmp_clear     (cmp_clear),
    .cmp_fire      (cmp_fire),
    .cmp_armed     (cmp_armed),
    .holding       (ctrl_holding),
    .time_set_event(time_set_event),
    .dac_i         (dac_i),
    .dac_q         (dac_q),
    .streaming     (streaming),
    .ev_sent       (ev_sent),
    .ev_refused    (ev_refused),
    .closing       (u_symbols.close_reg && u_symbols.active_reg),
    .symbol_index  (u_symbols.index_reg)
);

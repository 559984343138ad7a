// Drift flag assertions: the frame's flag is set at its close and held to the next

module cvt_fsync_drift_checker (
    input logic clk,
    input logic rst,
    input logic frame_close,
    input logic header_drift,
    input logic stamp_drift,
    input logic frame_drift
);

  assert property (@(posedge clk) disable iff (rst) $changed(frame_drift) |-> $past(frame_close))
  else $error("cvt_fsync_drift: TDRIFT changed between closes");

  assert property (@(posedge clk) disable iff (rst) frame_close && header_drift |=> frame_drift)
  else $error("cvt_fsync_drift: header drift lost at the close");

  assert property (@(posedge clk) disable iff (rst) !$isunknown({stamp_drift, frame_drift}))
  else $error("cvt_fsync_drift: unknown drift flag");

endmodule

bind cvt_fsync_drift cvt_fsync_drift_checker u_cvt_fsync_drift_checker (
    .clk         (clk),
    .rst         (rst),
    .frame_close (frame_close),
    .header_drift(header_drift),
    .stamp_drift (stamp_drift),
    .frame_drift (frame_drift)
);

// Frame close assertions: one close at a time, flags held between closes

`include "cvt_defs.vh"

module cvt_fsync_close_checker (
    input logic                  clk,
    input logic                  rst,
    input logic                  last_payload,
    input logic                  waiting,
    input logic                  resolve,
    input logic                  frame_end,
    input logic                  frame_unconf,
    input logic [`CVT_EVM_W-1:0] frame_evm_err,
    input logic [`CVT_EVM_W-1:0] frame_evm_ref,
    input logic                  ev_discard
);

  assert property (@(posedge clk) disable iff (rst) !(frame_end && ev_discard))
  else $error("cvt_fsync_close: close and discard in one cycle");

  // The LLR store holds the frame in progress and one waiting
  assert property (@(posedge clk) disable iff (rst) last_payload |-> !waiting)
  else $error("cvt_fsync_close: frame ended while another waits for its header");

  assert property (@(posedge clk) disable iff (rst) $rose(frame_unconf) |-> frame_end)
  else $error("cvt_fsync: UNCONF set without a frame close");

  // A discard follows a confirmed half turn, never a missing header
  assert property (@(posedge clk) disable iff (rst) ev_discard |-> !frame_unconf)
  else $error("cvt_fsync_close: discarded frame marked unconfirmed");

  // The decoder reads the flag and the EVM sums after the close
  assert property (@(posedge clk) disable iff (rst) $changed(
      {frame_unconf, frame_evm_err, frame_evm_ref}
  ) |-> $past(
      resolve
  ))
  else $error("cvt_fsync_close: frame results changed between closes");

  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {waiting, frame_end, frame_unconf, ev_discard}
  ))
  else $error("cvt_fsync_close: unknown control output");

endmodule

bind cvt_fsync_close cvt_fsync_close_checker u_cvt_fsync_close_checker (
    .clk          (clk),
    .rst          (rst),
    .last_payload (decide && last_payload && !trip),
    .waiting      (waiting),
    .resolve      (resolve),
    .frame_end    (frame_end),
    .frame_unconf (frame_unconf),
    .frame_evm_err(frame_evm_err),
    .frame_evm_ref(frame_evm_ref),
    .ev_discard   (ev_discard)
);

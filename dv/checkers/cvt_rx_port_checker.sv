// Receive port assertions: restart of the loops

module cvt_rx_port_checker (
    input logic                   clk,
    input logic                   rst,
    input logic                   enable,
    input logic [`CVT_LOCK_W-1:0] lock_state,
    input logic                   signal_step,
    input logic                   lock_lost,
    input logic                   unlocked_restart,
    input logic                   mode_restart,
    input logic                   new_signal_restart,
    input logic                   restart
);

  wire locked = lock_state == `CVT_LOCK_LOCKED;
  wire other_cause = lock_lost || unlocked_restart || mode_restart || new_signal_restart;

  assert property (@(posedge clk) disable iff (rst || !enable) !$isunknown(restart))
  else $error("cvt_rx_port: unknown loop restart");

  // A signal step in lock leaves the loops alone, and out of lock it restarts
  // them one cycle later
  assert property (@(posedge clk) disable iff (rst || !enable)
      signal_step && locked ##1 !other_cause |-> !restart)
  else $error("cvt_rx_port: loops restarted by a signal step in lock");

  assert property (@(posedge clk) disable iff (rst || !enable) signal_step && !locked |=> restart)
  else $error("cvt_rx_port: signal step out of lock did not restart the loops");

  // Every restart has a cause
  assert property (@(posedge clk) disable iff (rst || !enable)
      restart |-> other_cause || $past(signal_step && !locked))
  else $error("cvt_rx_port: loop restart without a cause");

endmodule

bind cvt_rx_port cvt_rx_port_checker u_cvt_rx_port_checker (
    .clk               (clk),
    .rst               (rst),
    .enable            (enable),
    .lock_state        (lock_state),
    .signal_step       (signal_step),
    .lock_lost         (lock_lost),
    .unlocked_restart  (unlocked_restart),
    .mode_restart      (mode_restart_reg),
    .new_signal_restart(new_signal_restart),
    .restart           (restart)
);

// Receive port assertions: restart of the loops

module cvt_rx_port_checker (
    input logic                   clk,
    input logic                   rst,
    input logic                   enable,
    input logic [`CVT_LOCK_W-1:0] lock_state,
    input logic                   symbol_valid,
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

  // The loops restart only out of lock or with a loss of lock, whatever the
  // cause and however the causes meet in one cycle
  assert property (@(posedge clk) disable iff (rst || !enable) restart |-> !locked || lock_lost)
  else $error("cvt_rx_port: loops restarted in lock without a loss of lock");

  // Fixed wait
  // We count symbols at the timing unit's output from the last reset, enable
  // or restart of the loops, and the port may enter lock only once 512 have
  // passed. The frame synchronizer sees each symbol seven cycles later, so a
  // symbol still in its pipeline at a restart counts for the wait there and
  // not here. The bound therefore allows a lock on the 512th symbol.
  localparam int WAIT_SYMBOLS = 512;
  localparam int WAIT_W = 10;

  logic [WAIT_W-1:0] wait_symbols_reg;
  logic locked_reg;

  always_ff @(posedge clk) begin
    if (rst || !enable || restart) begin
      wait_symbols_reg <= '0;
    end else if (symbol_valid && (wait_symbols_reg != WAIT_W'(WAIT_SYMBOLS))) begin
      wait_symbols_reg <= wait_symbols_reg + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || !enable) locked_reg <= 1'b0;
    else locked_reg <= locked;
  end

  assert property (@(posedge clk) disable iff (rst || !enable)
      locked && !locked_reg |-> wait_symbols_reg == WAIT_W'(WAIT_SYMBOLS))
  else $error("cvt_rx_port: lock entered %0d symbols after a restart of the loops", $sampled(wait_symbols_reg));

endmodule

bind cvt_rx_port cvt_rx_port_checker u_cvt_rx_port_checker (
    .clk               (clk),
    .rst               (rst),
    .enable            (enable),
    .lock_state        (lock_state),
    .symbol_valid      (tim_valid),
    .signal_step       (signal_step),
    .lock_lost         (lock_lost),
    .unlocked_restart  (unlocked_restart),
    .mode_restart      (mode_restart_reg),
    .new_signal_restart(new_signal_restart),
    .restart           (restart)
);

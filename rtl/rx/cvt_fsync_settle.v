`include "cvt_defs.vh"

// Settling wait and restart of an unlocked port. Lock is declared only once
// the loops have reported settled since the last reset, restart of the loops,
// loss of lock or first acquisition block of the coarse loop, and a fixed wait
// of 512 symbols (192 after the first acquisition block) has ended. A port
// that has not locked three slots after that asks for a restart of its loops,
// as a loss of lock would, also when its loops never settled.

module cvt_fsync_settle (
    input wire clk,
    input wire rst,
    input wire bpsk,

    input wire decide,
    input wire loops_restart,
    input wire loops_restart_next,
    input wire acquire_start,
    input wire loops_settled,
    input wire lost,
    input wire locked,
    input wire lock_next,

    output wire settled,
    output wire restart_request
);

  localparam SETTLE_W = 9;
  localparam [SETTLE_W-1:0] SETTLE_LAST = {SETTLE_W{1'b1}};
  localparam [SETTLE_W-1:0] SETTLE_ACQUIRE = 9'd320;
  localparam UNLOCKED_W = 10;
  localparam [UNLOCKED_W-1:0] UNLOCKED_QPSK = 10'd422;
  localparam [UNLOCKED_W-1:0] UNLOCKED_BPSK = 10'd806;

  // Loop settling
  // A header verified before the loops settle stays a candidate for the next
  // slot.
  reg settled_reg;
  wire settling = decide && loops_settled && !settled_reg;

  always @(posedge clk) begin
    if (rst || loops_restart || (decide && lost) || acquire_start) begin
      settled_reg <= 1'b0;
    end else if (settling) begin
      settled_reg <= 1'b1;
    end
  end

  // Fixed wait, ahead of the lock and the restart count
  // The coarse loop's first block restarts the timing loop's gear, and the
  // wait then ends no earlier than 192 symbols after it.
  reg [SETTLE_W-1:0] wait_count_reg;
  reg waited_reg;

  always @(posedge clk) begin
    if (rst) begin
      wait_count_reg <= {SETTLE_W{1'b0}};
      waited_reg     <= 1'b0;
    end else if (loops_restart || (decide && lost)) begin
      wait_count_reg <= {SETTLE_W{1'b0}};
      waited_reg     <= 1'b0;
    end else if (acquire_start) begin
      if (waited_reg || wait_count_reg > SETTLE_ACQUIRE) wait_count_reg <= SETTLE_ACQUIRE;
      waited_reg <= 1'b0;
    end else if (decide && !waited_reg) begin
      wait_count_reg <= wait_count_reg + 1'b1;
      if (wait_count_reg == SETTLE_LAST) waited_reg <= 1'b1;
    end
  end

  // Restart of a port that does not lock
  // Only a step or a loss restarts the loops otherwise, and a coarse loop
  // still holding the frequency of an earlier signal may keep every header
  // of a new one below the search threshold, so the port would never lock.
  // The count starts again when the loops settle, so that a port always has
  // three slots in which to lock after its loops have settled.
  reg [UNLOCKED_W-1:0] unlocked_count_reg;
  reg restart_request_reg;
  wire [UNLOCKED_W-1:0] unlocked_last = bpsk ? UNLOCKED_BPSK : UNLOCKED_QPSK;
  wire unlocked_expired = decide && waited_reg && !locked && !lock_next &&
      (unlocked_count_reg == unlocked_last);

  always @(posedge clk) begin
    if (rst) begin
      unlocked_count_reg  <= {UNLOCKED_W{1'b0}};
      restart_request_reg <= 1'b0;
    end else begin
      restart_request_reg <= unlocked_expired;
      if (!waited_reg || locked || unlocked_expired || settling) begin
        unlocked_count_reg <= {UNLOCKED_W{1'b0}};
      end else if (decide) begin
        unlocked_count_reg <= unlocked_count_reg + 1'b1;
      end
    end
  end

  // A restart that is due or under way clears the two registers only on the
  // next edge, so it holds off the lock directly.
  assign settled         = settled_reg && waited_reg && !loops_restart && !loops_restart_next;
  assign restart_request = restart_request_reg;

endmodule

`include "cvt_defs.vh"

// Settling wait and restart of an unlocked port. Lock is declared no earlier
// than 512 symbols after reset, a restart of the loops or a loss of lock, and
// no earlier than 320 symbols after the coarse loop's first acquisition block.
// A port that has not locked three slots after the wait asks for a restart of
// its loops, as a loss of lock would.

module cvt_fsync_settle (
    input wire clk,
    input wire rst,
    input wire bpsk,

    input wire decide,
    input wire loops_restart,
    input wire acquire_start,
    input wire lost,
    input wire locked,
    input wire lock_next,

    output wire settled,
    output wire restart_request
);

  localparam SETTLE_W = 9;
  localparam [SETTLE_W-1:0] SETTLE_LAST = {SETTLE_W{1'b1}};
  localparam [SETTLE_W-1:0] SETTLE_ACQUIRE = 9'd192;
  localparam UNLOCKED_W = 10;
  localparam [UNLOCKED_W-1:0] UNLOCKED_QPSK = 10'd422;
  localparam [UNLOCKED_W-1:0] UNLOCKED_BPSK = 10'd806;

  // Loop settling
  // The coarse loop's first block restarts the timing loop's gear, whose first
  // large steps would otherwise fall in the first frame taken in lock and
  // spoil its stamp. A header verified before the wait ends stays a candidate
  // for the next slot.
  reg [SETTLE_W-1:0] settle_count_reg;
  reg settled_reg;

  always @(posedge clk) begin
    if (rst) begin
      settle_count_reg <= {SETTLE_W{1'b0}};
      settled_reg      <= 1'b0;
    end else if (loops_restart || (decide && lost)) begin
      settle_count_reg <= {SETTLE_W{1'b0}};
      settled_reg      <= 1'b0;
    end else if (acquire_start) begin
      if (settled_reg || settle_count_reg > SETTLE_ACQUIRE) settle_count_reg <= SETTLE_ACQUIRE;
      settled_reg <= 1'b0;
    end else if (decide && !settled_reg) begin
      settle_count_reg <= settle_count_reg + 1'b1;
      if (settle_count_reg == SETTLE_LAST) settled_reg <= 1'b1;
    end
  end

  // Restart of a port that does not lock
  // Only a step or a loss restarts the loops otherwise, and a coarse loop
  // still holding the frequency of an earlier signal may keep every header
  // of a new one below the search threshold, so the port would never lock.
  reg [UNLOCKED_W-1:0] unlocked_count_reg;
  reg restart_request_reg;
  wire [UNLOCKED_W-1:0] unlocked_last = bpsk ? UNLOCKED_BPSK : UNLOCKED_QPSK;
  wire unlocked_expired = decide && settled_reg && !locked && !lock_next &&
      (unlocked_count_reg == unlocked_last);

  always @(posedge clk) begin
    if (rst) begin
      unlocked_count_reg  <= {UNLOCKED_W{1'b0}};
      restart_request_reg <= 1'b0;
    end else begin
      restart_request_reg <= unlocked_expired;
      if (!settled_reg || locked || unlocked_expired) begin
        unlocked_count_reg <= {UNLOCKED_W{1'b0}};
      end else if (decide) begin
        unlocked_count_reg <= unlocked_count_reg + 1'b1;
      end
    end
  end

  assign settled         = settled_reg;
  assign restart_request = restart_request_reg;

endmodule

`include "cvt_defs.vh"

// Header search before lock. Every search hit outside a barred slot phase
// becomes a candidate that waits for its second header one slot later, and up
// to four are verified side by side. A lock that ends on failures or a rival
// grid bars its header phase for a few slots of the search that follows.

module cvt_fsync_search #(
    parameter POS_W = 9
) (
    input wire clk,
    input wire rst,

    input wire             decide,
    input wire             locked,
    input wire             lock_next,
    input wire             search_next,
    input wire             hit,
    input wire             header,
    input wire             bar,
    input wire [POS_W-1:0] bar_phase,
    input wire [POS_W-1:0] phase_next,

    output wire search_hit,
    output wire verify_due,
    output wire candidates_waiting
);

  localparam CANDIDATES = 4;
  localparam SLOTS_W = 3;
  localparam [SLOTS_W-1:0] EXCLUDE_SLOTS = 3'd4;

  reg [POS_W-1:0] exclude_phase_reg;
  reg [SLOTS_W-1:0] exclude_slots_reg;
  reg [CANDIDATES-1:0] candidate_valid_reg;
  reg [CANDIDATES*POS_W-1:0] candidate_phase_reg;

  wire excluded = (exclude_slots_reg != 3'd0) && (phase_next == exclude_phase_reg);
  assign search_hit = hit && !excluded;

  // Candidates waiting for their second header
  // Several search hits are verified side by side, so a false hit in the
  // payload does not hide a true header that follows it in the same slot.
  reg [CANDIDATES-1:0] candidate_due;
  integer c;
  always @(*) begin
    for (c = 0; c < CANDIDATES; c = c + 1) begin
      candidate_due[c] = candidate_valid_reg[c] && (candidate_phase_reg[c*POS_W+:POS_W] == phase_next);
    end
  end

  wire [CANDIDATES-1:0] candidate_kept = candidate_valid_reg & ~candidate_due;
  wire [CANDIDATES-1:0] candidate_free = ~candidate_kept;
  wire [CANDIDATES-1:0] candidate_slot = candidate_free & (~candidate_free + 1'b1);
  assign verify_due = |candidate_due;
  assign candidates_waiting = (candidate_kept != {CANDIDATES{1'b0}});

  integer n;

  always @(posedge clk) begin
    if (rst) begin
      candidate_valid_reg <= {CANDIDATES{1'b0}};
      candidate_phase_reg <= {(CANDIDATES * POS_W) {1'b0}};
    end else if (decide) begin
      if (!locked) begin
        candidate_valid_reg <= candidate_kept;
        if (search_hit && !header) begin
          candidate_valid_reg <= candidate_kept | candidate_slot;
          for (n = 0; n < CANDIDATES; n = n + 1) begin
            if (candidate_slot[n]) candidate_phase_reg[n*POS_W+:POS_W] <= phase_next;
          end
        end
      end
      if (lock_next || search_next) candidate_valid_reg <= {CANDIDATES{1'b0}};
    end
  end

  // Barred slot phase
  // The header position that failed or was outrun stays barred for a few
  // slots so the search can find the true header first. A lock that decoded a
  // good frame was on the true header, so its position stays open and the
  // search takes it again after the wait.
  always @(posedge clk) begin
    if (rst) begin
      exclude_phase_reg <= {POS_W{1'b0}};
      exclude_slots_reg <= {SLOTS_W{1'b0}};
    end else if (decide) begin
      if (excluded) exclude_slots_reg <= exclude_slots_reg - 1'b1;
      if (bar) begin
        exclude_phase_reg <= bar_phase;
        exclude_slots_reg <= EXCLUDE_SLOTS;
      end
      if (lock_next && !locked) exclude_slots_reg <= {SLOTS_W{1'b0}};
    end
  end

endmodule

`include "cvt_defs.vh"

// Header search before lock. Every search hit outside a barred slot phase
// becomes a candidate that waits for its second header one slot later, and up
// to four are verified side by side. Each candidate also divides the hard
// decisions of the payload after its header by the code's generator
// polynomial. A candidate that has not been followed by a codeword, or whose
// last two payloads failed, is not verified while another one has been. A hit
// that finds every place taken marks the pool crowded: for two slots a
// candidate without a codeword then gives up its place at its second header,
// and until the next lock it also waits for any other candidate still on its
// first payload. A lock that ends on failures or a rival grid bars its header
// phase, two symbols either side, for four slots. A new modulation or
// oversampling clears the candidates and the bar.

module cvt_fsync_search #(
    parameter POS_W  = 9,
    parameter MODE_W = 5
) (
    input wire clk,
    input wire rst,

    input wire [MODE_W-1:0] mode,

    input wire             decide,
    input wire             bpsk,
    input wire [POS_W-1:0] slot_length,
    input wire             locked,
    input wire             lock_next,
    input wire             search_next,
    input wire             hit,
    input wire             hit_odd,
    input wire             hit_shifted,
    input wire             sign_i,
    input wire             sign_q,
    input wire             sign_q_last,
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
  localparam [POS_W:0] BAR_REACH = 10'd2;
  localparam CROWDED_W = POS_W + 1;

  // Cyclic code: 255 bits, generator of degree 80
  localparam SYNDROME_W = 80;
  localparam [SYNDROME_W-1:0] GENERATOR = 80'h54bb59954be01ddfdd91;
  localparam [SYNDROME_W-1:0] WHITENING = 80'h508f54a0284694219607;
  localparam [POS_W-1:0] CODE_SYMBOLS_BPSK = 9'd255;
  localparam [POS_W-1:0] CODE_SYMBOLS_QPSK = 9'd128;

  reg [MODE_W-1:0] mode_reg;
  reg mode_changed_reg;
  reg [POS_W-1:0] exclude_phase_reg;
  reg [SLOTS_W-1:0] exclude_slots_reg;
  reg exclude_entered_reg;
  reg bar_near_reg;
  reg bar_first_reg;
  reg bar_last_reg;
  reg [CANDIDATES-1:0] candidate_valid_reg;
  reg [CANDIDATES*POS_W-1:0] candidate_phase_reg;
  reg [CANDIDATES-1:0] candidate_odd_reg;
  reg [CANDIDATES-1:0] candidate_shifted_reg;
  reg [CANDIDATES*POS_W-1:0] candidate_count_reg;
  reg [CANDIDATES*SYNDROME_W-1:0] candidate_syndrome_reg;
  reg [CANDIDATES-1:0] candidate_match_reg;
  reg [CANDIDATES-1:0] candidate_ok_reg;
  reg [CANDIDATES-1:0] candidate_failed_reg;
  reg [CANDIDATES-1:0] candidate_tested_reg;
  reg [CANDIDATES-1:0] candidate_complete_reg;
  reg [CROWDED_W-1:0] crowded_count_reg;
  reg crowded_reg;
  reg crowded_seen_reg;

  // Mode change
  // A commit taken out of lock restarts the search as an enable does. The
  // old candidates' phases, counts and syndromes belong to the old slot and
  // code length, so they are cleared with the bar. The change is registered
  // so that the clear reaches the candidate registers as early as the reset.
  wire clear = rst || mode_changed_reg;

  always @(posedge clk) begin
    mode_reg <= mode;
    if (rst) mode_changed_reg <= 1'b0;
    else mode_changed_reg <= (mode != mode_reg);
  end

  // Barred window
  // A false header can come back a symbol or two off its old phase once the
  // loops have restarted, so the bar covers two symbols either side. The
  // distance is registered, which is safe because the phase and the bar move
  // only at a decision and decisions are far apart.
  wire [POS_W:0] bar_ahead = {1'b0, phase_next} - {1'b0, exclude_phase_reg};
  wire [POS_W:0] bar_distance = bar_ahead[POS_W] ? bar_ahead + {1'b0, slot_length} : bar_ahead;

  always @(posedge clk) begin
    if (rst) begin
      bar_near_reg  <= 1'b0;
      bar_first_reg <= 1'b0;
      bar_last_reg  <= 1'b0;
    end else begin
      bar_near_reg  <= (bar_distance <= BAR_REACH) || (bar_distance + BAR_REACH >= {1'b0, slot_length});
      bar_first_reg <= (bar_distance + BAR_REACH == {1'b0, slot_length});
      bar_last_reg  <= (bar_distance == BAR_REACH);
    end
  end

  wire excluded = (exclude_slots_reg != 3'd0) && bar_near_reg;
  assign search_hit = hit && !excluded;

  // Payload syndromes
  // Each candidate takes the hard decisions of the payload after its header
  // at its own rotation and pairing, first bit first, as in the code's bit
  // order. A half turn complements every bit, and the complement of a
  // codeword is a codeword, so only an odd rotation swaps the rails. A
  // candidate that has once been followed by a codeword keeps that through
  // a single failed payload, because at 10 dB a few percent of true payloads
  // fail the hard decisions and a copy would otherwise be verified in that
  // slot. Two failures in a row drop it, so a copy that renews the place of
  // a true header on a signal that has since changed does not inherit its
  // codeword for long.
  wire [POS_W-1:0] code_symbols = bpsk ? CODE_SYMBOLS_BPSK : CODE_SYMBOLS_QPSK;
  reg [CANDIDATES-1:0] candidate_due;
  wire [CANDIDATES-1:0] candidate_complete = candidate_complete_reg;
  reg [CANDIDATES-1:0] candidate_known_ok;
  reg [CANDIDATES*SYNDROME_W-1:0] syndrome_next;
  reg [SYNDROME_W-1:0] first_step;
  reg [SYNDROME_W-1:0] second_step;
  reg bit_first;
  reg bit_second;
  reg sign_pair_q;
  integer c;

  always @(*) begin
    syndrome_next = candidate_syndrome_reg;
    for (c = 0; c < CANDIDATES; c = c + 1) begin
      candidate_due[c] = candidate_valid_reg[c] && (candidate_phase_reg[c*POS_W+:POS_W] == phase_next);
      candidate_known_ok[c] = candidate_complete[c] ?
          (candidate_match_reg[c] || (candidate_ok_reg[c] && !candidate_failed_reg[c])) : candidate_ok_reg[c];

      sign_pair_q = candidate_shifted_reg[c] ? sign_q_last : sign_q;
      bit_first = bpsk ? sign_i : (candidate_odd_reg[c] ? sign_pair_q : sign_i);
      bit_second = candidate_odd_reg[c] ? !sign_i : sign_pair_q;

      first_step = {candidate_syndrome_reg[c*SYNDROME_W+:SYNDROME_W-1], 1'b0} ^
          ((candidate_syndrome_reg[c*SYNDROME_W+SYNDROME_W-1] ^ bit_first) ? GENERATOR : {SYNDROME_W{1'b0}});
      second_step = {first_step[SYNDROME_W-2:0], 1'b0} ^
          ((first_step[SYNDROME_W-1] ^ bit_second) ? GENERATOR : {SYNDROME_W{1'b0}});

      // The last QPSK symbol carries bit 254 and the pad bit
      if (!candidate_complete[c]) begin
        syndrome_next[c*SYNDROME_W+:SYNDROME_W] =
            (bpsk || candidate_count_reg[c*POS_W+:POS_W] == code_symbols - 1'b1) ? first_step : second_step;
      end
    end
  end

  // Complete payloads, registered a cycle after each decision to keep the
  // count compare and the mode off the path of the decision
  integer e;

  always @(posedge clk) begin
    if (clear) begin
      candidate_complete_reg <= {CANDIDATES{1'b0}};
    end else begin
      for (e = 0; e < CANDIDATES; e = e + 1) begin
        candidate_complete_reg[e] <= (candidate_count_reg[e*POS_W+:POS_W] == code_symbols);
      end
    end
  end

  // Candidates waiting for their second header
  // Several search hits are verified side by side, so a false hit in the
  // payload does not hide a true header that follows it in the same slot. A
  // repeated frame can carry an exact copy of a header in its payload, and
  // only the codeword tells the two apart, so a candidate without one waits
  // while another candidate holds one. Once the pool has been crowded it also
  // waits while another one is still on the first payload after its header,
  // because that may be the true header coming back. Random payload windows
  // do not repeat and rarely crowd the pool, so at low Eb/N0 a failing true
  // header is not held back by a false hit that is still on its payload.
  wire [CANDIDATES-1:0] candidate_pending = candidate_valid_reg & ~candidate_tested_reg & ~candidate_complete &
      {CANDIDATES{crowded_seen_reg}};
  wire [CANDIDATES-1:0] candidate_preferred = (candidate_valid_reg & candidate_known_ok) | candidate_pending;
  reg [CANDIDATES-1:0] candidate_blocked;
  integer d;

  always @(*) begin
    for (d = 0; d < CANDIDATES; d = d + 1) begin
      candidate_blocked[d] = !candidate_known_ok[d] &&
          ((candidate_preferred & ~({{(CANDIDATES - 1) {1'b0}}, 1'b1} << d)) != {CANDIDATES{1'b0}});
    end
  end

  // Places
  // A repeated frame can hold more header-like windows than there are places.
  // A hit that finds every place taken marks the pool crowded for two slots,
  // which covers the refused header's next occurrence and its payload. While
  // crowded, a due candidate without a codeword gives up its place instead of
  // verifying, so the places pass along the windows in slot order until the
  // true header has been tested. A place is never taken from a candidate
  // before it is due, because that starves the windows late in the slot.
  wire [CANDIDATES-1:0] candidate_kept = candidate_valid_reg & ~candidate_due;
  wire [CANDIDATES-1:0] candidate_free = ~candidate_kept;
  wire [CANDIDATES-1:0] candidate_slot = candidate_free & (~candidate_free + 1'b1);
  wire [CANDIDATES-1:0] candidate_released = candidate_due & ~candidate_known_ok & {CANDIDATES{crowded_reg}};
  wire [CANDIDATES-1:0] candidate_renewed = candidate_due & ~candidate_released & {CANDIDATES{search_hit && !header}};
  wire [CANDIDATES-1:0] candidate_taken = (candidate_due != {CANDIDATES{1'b0}}) ? candidate_renewed :
      (candidate_slot & {CANDIDATES{search_hit && !header}});
  wire refused = search_hit && (candidate_kept == {CANDIDATES{1'b1}});
  assign verify_due = ((candidate_due & ~candidate_blocked & ~candidate_released) != {CANDIDATES{1'b0}});
  assign candidates_waiting = (candidate_kept != {CANDIDATES{1'b0}});

  // Crowded pool
  // The flag is registered a cycle after the count, which is safe because
  // the count moves only at a decision and decisions are far apart.
  always @(posedge clk) begin
    if (clear) begin
      crowded_count_reg <= {CROWDED_W{1'b0}};
      crowded_reg       <= 1'b0;
      crowded_seen_reg  <= 1'b0;
    end else begin
      crowded_reg <= (crowded_count_reg != {CROWDED_W{1'b0}});
      if (decide) begin
        if (locked || lock_next) begin
          crowded_count_reg <= {CROWDED_W{1'b0}};
          crowded_seen_reg  <= 1'b0;
        end else if (refused) begin
          crowded_count_reg <= {slot_length, 1'b0};
          crowded_seen_reg  <= 1'b1;
        end else if (crowded_count_reg != {CROWDED_W{1'b0}}) begin
          crowded_count_reg <= crowded_count_reg - 1'b1;
        end
      end
    end
  end

  integer n;

  always @(posedge clk) begin
    if (clear) begin
      candidate_valid_reg    <= {CANDIDATES{1'b0}};
      candidate_phase_reg    <= {(CANDIDATES * POS_W) {1'b0}};
      candidate_odd_reg      <= {CANDIDATES{1'b0}};
      candidate_shifted_reg  <= {CANDIDATES{1'b0}};
      candidate_count_reg    <= {(CANDIDATES * POS_W) {1'b0}};
      candidate_syndrome_reg <= {(CANDIDATES * SYNDROME_W) {1'b0}};
      candidate_ok_reg       <= {CANDIDATES{1'b0}};
      candidate_failed_reg   <= {CANDIDATES{1'b0}};
      candidate_tested_reg   <= {CANDIDATES{1'b0}};
    end else if (decide) begin
      candidate_syndrome_reg <= syndrome_next;
      for (n = 0; n < CANDIDATES; n = n + 1) begin
        if (!candidate_complete[n])
          candidate_count_reg[n*POS_W+:POS_W] <= candidate_count_reg[n*POS_W+:POS_W] + 1'b1;
      end

      if (!locked) begin
        candidate_valid_reg <= candidate_kept | candidate_taken;
        for (n = 0; n < CANDIDATES; n = n + 1) begin
          if (candidate_taken[n]) begin
            candidate_phase_reg[n*POS_W+:POS_W] <= phase_next;
            candidate_odd_reg[n] <= hit_odd;
            candidate_shifted_reg[n] <= hit_shifted;
            candidate_count_reg[n*POS_W+:POS_W] <= {POS_W{1'b0}};
            candidate_syndrome_reg[n*SYNDROME_W+:SYNDROME_W] <= {SYNDROME_W{1'b0}};
            candidate_ok_reg[n] <= candidate_renewed[n] && candidate_known_ok[n];
            candidate_failed_reg[n] <= candidate_renewed[n] && candidate_complete[n] && !candidate_match_reg[n];
            candidate_tested_reg[n] <= candidate_renewed[n];
          end
        end
      end
      if (lock_next || search_next) candidate_valid_reg <= {CANDIDATES{1'b0}};
    end
  end

  // Codeword test, registered a cycle after each decision
  integer m;

  always @(posedge clk) begin
    if (clear) begin
      candidate_match_reg <= {CANDIDATES{1'b0}};
    end else begin
      for (m = 0; m < CANDIDATES; m = m + 1) begin
        candidate_match_reg[m] <= (candidate_syndrome_reg[m*SYNDROME_W+:SYNDROME_W] == WHITENING);
      end
    end
  end

  // Barred slot phase
  // The header position that failed or was outrun stays barred for four
  // slots so the search can find the true header first. A lock that decoded
  // a good frame was on the true header, so its position stays open and the
  // search takes it again after the wait. The count steps once a slot, at the
  // last symbol of the barred window. A lock can end inside the window, for
  // example one symbol after its header on a discard, and the count then
  // waits for the first window seen from its first symbol, so that every
  // barred position misses four slots.
  always @(posedge clk) begin
    if (clear) begin
      exclude_phase_reg   <= {POS_W{1'b0}};
      exclude_slots_reg   <= {SLOTS_W{1'b0}};
      exclude_entered_reg <= 1'b0;
    end else if (decide) begin
      if (excluded && bar_first_reg) exclude_entered_reg <= 1'b1;
      if (excluded && bar_last_reg && exclude_entered_reg)
        exclude_slots_reg <= exclude_slots_reg - 1'b1;
      if (bar) begin
        exclude_phase_reg   <= bar_phase;
        exclude_slots_reg   <= EXCLUDE_SLOTS;
        exclude_entered_reg <= 1'b0;
      end
      if (lock_next && !locked) exclude_slots_reg <= {SLOTS_W{1'b0}};
    end
  end

endmodule

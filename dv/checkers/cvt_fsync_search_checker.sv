// Search assertions: candidates on distinct phases, none in lock, the barred positions, the codeword preference and the crowded pool

module cvt_fsync_search_checker #(
    parameter POS_W = 9,
    parameter CANDIDATES = 4,
    parameter SLOTS_W = 3
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        decide,
    input logic                        locked,
    input logic                        lock_next,
    input logic                        mode_changed,
    input logic                        bpsk,
    input logic [           POS_W-1:0] slot_length,
    input logic [           POS_W-1:0] phase_next,
    input logic                        search_hit,
    input logic                        bar,
    input logic [           POS_W-1:0] bar_phase,
    input logic [           POS_W-1:0] exclude_phase,
    input logic [      CANDIDATES-1:0] candidate_valid,
    input logic [CANDIDATES*POS_W-1:0] candidate_phase,
    input logic [CANDIDATES*POS_W-1:0] candidate_count,
    input logic [      CANDIDATES-1:0] candidate_due,
    input logic [      CANDIDATES-1:0] candidate_known_ok,
    input logic [         SLOTS_W-1:0] exclude_slots,
    input logic                        crowded,
    input logic [      CANDIDATES-1:0] candidate_tested
);

  // The unit holds nothing before its first reset, which random-start runs
  // show, so every property waits for one
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam [SLOTS_W-1:0] EXCLUDE_SLOTS = 3'd4;
  localparam int BAR_REACH = 2;

  logic duplicate;
  logic count_over;
  int   distance;

  always_comb begin
    duplicate  = 1'b0;
    count_over = 1'b0;
    for (int a = 0; a < CANDIDATES; a++) begin
      if (candidate_count[a*POS_W+:POS_W] > (bpsk ? 255 : 128)) count_over = 1'b1;
      for (int b = a + 1; b < CANDIDATES; b++) begin
        if (candidate_valid[a] && candidate_valid[b] &&
            candidate_phase[a*POS_W+:POS_W] == candidate_phase[b*POS_W+:POS_W])
          duplicate = 1'b1;
      end
    end
    distance = (int'(phase_next) - int'(exclude_phase) + int'(slot_length)) % int'(slot_length);
  end

  wire near_bar = distance <= BAR_REACH || distance >= int'(slot_length) - BAR_REACH;

  // Barred positions, counted apart from the design
  // Each position of the window is refused at its next four decisions after
  // the bar. A lock in between or a mode change ends the bar.
  localparam int WINDOW = 2 * BAR_REACH + 1;
  localparam int BAR_SLOTS = 4;

  logic [POS_W-1:0] barred_phase;
  int               barred_left [WINDOW];
  logic             barred_now;

  always_comb begin
    barred_now = 1'b0;
    for (int o = 0; o < WINDOW; o++) begin
      if (barred_left[o] > 0 &&
          int'(phase_next) == (int'(barred_phase) + int'(slot_length) + o - BAR_REACH) % int'(slot_length))
        barred_now = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || mode_changed) begin
      for (int o = 0; o < WINDOW; o++) barred_left[o] <= 0;
    end else if (decide) begin
      for (int o = 0; o < WINDOW; o++) begin
        if (barred_left[o] > 0 &&
            int'(phase_next) == (int'(barred_phase) + int'(slot_length) + o - BAR_REACH) % int'(slot_length))
          barred_left[o] <= barred_left[o] - 1;
      end
      if (bar) begin
        barred_phase <= bar_phase;
        for (int o = 0; o < WINDOW; o++) barred_left[o] <= BAR_SLOTS;
      end
      if (lock_next && !locked) begin
        for (int o = 0; o < WINDOW; o++) barred_left[o] <= 0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen) decide && !locked && barred_now |-> !search_hit)
  else $error("cvt_fsync_search: hit accepted at phase %0d within four slots of the bar at %0d", $sampled(phase_next),
              $sampled(barred_phase));

  // A due candidate without a codeword, while another holds one, cannot
  // verify, so a lock taken from search needs a due candidate that may
  logic [CANDIDATES-1:0] may_verify;

  always_comb begin
    for (int a = 0; a < CANDIDATES; a++) begin
      may_verify[a] = candidate_due[a] &&
          (candidate_known_ok[a] || (candidate_valid & candidate_known_ok & ~(CANDIDATES'(1) << a)) == '0);
    end
  end

  // Nor, once the pool has been crowded since the last lock, while another
  // candidate is still on the first payload after its header
  logic [CANDIDATES-1:0] pending;
  logic crowded_seen;

  always_ff @(posedge clk) begin
    if (rst || mode_changed) crowded_seen <= 1'b0;
    else if (decide && (locked || lock_next)) crowded_seen <= 1'b0;
    else if (decide && search_hit && candidate_valid == '1 && candidate_due == '0) crowded_seen <= 1'b1;
  end

  always_comb begin
    for (int a = 0; a < CANDIDATES; a++)
      pending[a] = crowded_seen && candidate_valid[a] && !candidate_tested[a] &&
          candidate_count[a*POS_W+:POS_W] != (bpsk ? 255 : 128);
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
                   decide && !locked && lock_next && (candidate_due & candidate_known_ok) == '0 |->
                   (pending & ~candidate_due) == '0)
  else $error("cvt_fsync_search: lock verified without a codeword while candidate %b awaits its first result",
              $sampled(pending));

  assert property (@(posedge clk) disable iff (rst || !reset_seen) decide && !locked && lock_next |-> may_verify != '0)
  else $error("cvt_fsync_search: lock verified by a candidate without a codeword, due %b, codeword %b",
              candidate_due, candidate_known_ok);

  // Crowded pool, counted apart from the design
  // A hit that finds every place taken by a candidate that is not due marks
  // the pool crowded for two slots of decisions, and entering lock ends it.
  // While crowded, only a candidate with a codeword can verify, and a due
  // candidate without one gives up its place.
  int crowded_left;

  always_ff @(posedge clk) begin
    if (rst || mode_changed) begin
      crowded_left <= 0;
    end else if (decide) begin
      if (locked || lock_next) crowded_left <= 0;
      else if (search_hit && candidate_valid == '1 && candidate_due == '0) crowded_left <= 2 * int'(slot_length);
      else if (crowded_left > 0) crowded_left <= crowded_left - 1;
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen || mode_changed) decide |-> crowded == (crowded_left > 0))
  else $error("cvt_fsync_search: crowded %0b with %0d decisions left", crowded, crowded_left);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
                   decide && !locked && lock_next && crowded |-> (candidate_due & candidate_known_ok) != '0)
  else $error("cvt_fsync_search: lock verified in a crowded pool without a codeword, due %b, codeword %b",
              $sampled(candidate_due), $sampled(candidate_known_ok));

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
                   decide && !locked && !lock_next && crowded && (candidate_due & ~candidate_known_ok) != '0
                   |=> (candidate_valid & $past(candidate_due)) == '0)
  else $error("cvt_fsync_search: candidate without a codeword kept in a crowded pool");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !duplicate)
  else $error("cvt_fsync_search: two candidates on one slot phase");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) locked |-> candidate_valid == '0)
  else $error("cvt_fsync_search: candidate kept in lock");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) exclude_slots <= EXCLUDE_SLOTS)
  else $error("cvt_fsync_search: barred for %0d slots", exclude_slots);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(candidate_valid))
  else $error("cvt_fsync_search: unknown candidate");

  // The bar distance and the codeword test are registered a cycle behind
  assert property (@(posedge clk) disable iff (rst || !reset_seen) decide |=> !decide)
  else $error("cvt_fsync_search: decisions in consecutive cycles");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) decide && exclude_slots != '0 && near_bar |-> !search_hit)
  else $error("cvt_fsync_search: hit %0d symbols from the barred phase %0d", distance, exclude_phase);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
                   decide && bar |=> exclude_slots == EXCLUDE_SLOTS && exclude_phase == $past(bar_phase))
  else $error("cvt_fsync_search: bar not taken");

  // The counts of the old mode are cleared two edges after a change
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !mode_changed |-> !count_over)
  else $error("cvt_fsync_search: syndrome count past the code length");

endmodule

bind cvt_fsync_search cvt_fsync_search_checker #(
    .POS_W     (POS_W),
    .CANDIDATES(CANDIDATES),
    .SLOTS_W   (SLOTS_W)
) u_cvt_fsync_search_checker (
    .clk            (clk),
    .rst            (rst),
    .decide         (decide),
    .locked         (locked),
    .lock_next      (lock_next),
    .mode_changed   (mode != mode_reg || mode_changed_reg),
    .bpsk           (bpsk),
    .slot_length    (slot_length),
    .phase_next     (phase_next),
    .search_hit     (search_hit),
    .bar            (bar),
    .bar_phase      (bar_phase),
    .exclude_phase  (exclude_phase_reg),
    .candidate_valid(candidate_valid_reg),
    .candidate_phase(candidate_phase_reg),
    .candidate_count(candidate_count_reg),
    .candidate_due  (candidate_due),
    .candidate_known_ok(candidate_known_ok),
    .exclude_slots  (exclude_slots_reg),
    .crowded        (crowded_reg),
    .candidate_tested(candidate_tested_reg)
);

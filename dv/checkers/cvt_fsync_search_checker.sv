// Search assertions: candidates on distinct phases, none in lock, a bounded bar

module cvt_fsync_search_checker #(
    parameter POS_W = 9,
    parameter CANDIDATES = 4,
    parameter SLOTS_W = 3
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        locked,
    input logic [      CANDIDATES-1:0] candidate_valid,
    input logic [CANDIDATES*POS_W-1:0] candidate_phase,
    input logic [         SLOTS_W-1:0] exclude_slots
);

  localparam [SLOTS_W-1:0] EXCLUDE_SLOTS = 3'd4;

  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int a = 0; a < CANDIDATES; a++) begin
      for (int b = a + 1; b < CANDIDATES; b++) begin
        if (candidate_valid[a] && candidate_valid[b] &&
            candidate_phase[a*POS_W+:POS_W] == candidate_phase[b*POS_W+:POS_W])
          duplicate = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) !duplicate)
  else $error("cvt_fsync_search: two candidates on one slot phase");

  assert property (@(posedge clk) disable iff (rst) locked |-> candidate_valid == '0)
  else $error("cvt_fsync_search: candidate kept in lock");

  assert property (@(posedge clk) disable iff (rst) exclude_slots <= EXCLUDE_SLOTS)
  else $error("cvt_fsync_search: barred for %0d slots", exclude_slots);

  assert property (@(posedge clk) disable iff (rst) !$isunknown(candidate_valid))
  else $error("cvt_fsync_search: unknown candidate");

endmodule

bind cvt_fsync_search cvt_fsync_search_checker #(
    .POS_W     (POS_W),
    .CANDIDATES(CANDIDATES),
    .SLOTS_W   (SLOTS_W)
) u_cvt_fsync_search_checker (
    .clk            (clk),
    .rst            (rst),
    .locked         (locked),
    .candidate_valid(candidate_valid_reg),
    .candidate_phase(candidate_phase_reg),
    .exclude_slots  (exclude_slots_reg)
);

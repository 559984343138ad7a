`include "cvt_defs.vh"

// Split-header check at a header position in lock. A 180 degree carrier slip
// inside a header leaves its first symbols at the held rotation and the rest
// turned by half a turn, so neither rotation reaches a threshold and the
// header counts as missing. We scan the header window for the best split
// point, two symbols a cycle, and report a split header when the symbols before
// the split agree with the held rotation and those after it with the half
// turn. Such a header shows that the carrier still held its rotation when the
// frame before it ended.

module cvt_fsync_split (
    input wire clk,
    input wire rst,
    input wire start,
    input wire bpsk,
    input wire [1:0] held_rotation,
    input wire held_shifted,

    input wire [`CVT_HEADER_SYMBOLS-1:0] window_i,
    input wire [`CVT_HEADER_SYMBOLS-1:0] window_q,
    input wire [`CVT_HEADER_SYMBOLS-1:0] window_q_last,

    output wire found
);

  localparam HEADER_W = `CVT_HEADER_SYMBOLS;
  localparam SCORE_W = 6;
  localparam STEP_W = 3;
  localparam [STEP_W-1:0] LAST_STEP = 3'd6;
  localparam [HEADER_W-1:0] BARKER = `CVT_BARKER;
  localparam [HEADER_W-1:0] IDLE = `CVT_BARKER ^ 13'h0AAA;

  // Agreements needed out of 26 rail values: two errors on two rails, none on
  // the single BPSK rail, whose 13 values count twice
  localparam [SCORE_W-1:0] THRESHOLD = 6'd24;
  localparam [SCORE_W-1:0] THRESHOLD_BPSK = 6'd26;
  localparam [SCORE_W-1:0] SCORE_START = 6'd26;

  // Score of the split before symbol k, with A the agreements over symbols 0
  // to k-1 and G over all 13: agreements before the split plus disagreements
  // after it is 2A + 26 - 2k - G. The scan keeps 2A + 26 - 2k, which never
  // goes negative, and its best value for k = 1 to 12.
  function [SCORE_W-1:0] advance_score;
    input [SCORE_W-1:0] score;
    input [1:0] gain;
    begin
      advance_score = score + {3'd0, gain, 1'b0} - 6'd2;
    end
  endfunction

  function [SCORE_W-1:0] best_of;
    input [SCORE_W-1:0] first;
    input [SCORE_W-1:0] second;
    begin
      best_of = (second > first) ? second : first;
    end
  endfunction

  wire negative_i = (held_rotation == 2'd1) || (held_rotation == 2'd2);
  wire negative_q = held_rotation[1];
  wire [HEADER_W-1:0] pair_q = held_shifted ? window_q_last : window_q;

  // Agreement with the held rotation, first header symbol in the top bit
  reg [HEADER_W-1:0] data_i_reg;
  reg [HEADER_W-1:0] data_q_reg;
  reg [HEADER_W-1:0] idle_i_reg;
  reg [HEADER_W-1:0] idle_q_reg;
  reg busy_reg;
  reg [STEP_W-1:0] step_reg;
  reg [SCORE_W-1:0] data_score_reg;
  reg [SCORE_W-1:0] idle_score_reg;
  reg [SCORE_W-1:0] data_best_reg;
  reg [SCORE_W-1:0] idle_best_reg;
  reg [4:0] data_total_reg;
  reg [4:0] idle_total_reg;
  reg found_reg;

  // Gains of the two symbols of this step, twice the I rail alone for BPSK
  wire [1:0] data_gain_a = bpsk ? {data_i_reg[HEADER_W-1], 1'b0} :
      {1'b0, data_i_reg[HEADER_W-1]} + {1'b0, data_q_reg[HEADER_W-1]};
  wire [1:0] data_gain_b = bpsk ? {data_i_reg[HEADER_W-2], 1'b0} :
      {1'b0, data_i_reg[HEADER_W-2]} + {1'b0, data_q_reg[HEADER_W-2]};
  wire [1:0] idle_gain_a = bpsk ? {idle_i_reg[HEADER_W-1], 1'b0} :
      {1'b0, idle_i_reg[HEADER_W-1]} + {1'b0, idle_q_reg[HEADER_W-1]};
  wire [1:0] idle_gain_b = bpsk ? {idle_i_reg[HEADER_W-2], 1'b0} :
      {1'b0, idle_i_reg[HEADER_W-2]} + {1'b0, idle_q_reg[HEADER_W-2]};

  // The last step takes symbol 12 alone, and a split before it is the last one
  wire last = (step_reg == LAST_STEP);
  wire [1:0] data_second = last ? 2'd0 : data_gain_b;
  wire [1:0] idle_second = last ? 2'd0 : idle_gain_b;
  wire [SCORE_W-1:0] data_split_a = advance_score(data_score_reg, data_gain_a);
  wire [SCORE_W-1:0] data_split_b = advance_score(data_split_a, data_gain_b);
  wire [SCORE_W-1:0] idle_split_a = advance_score(idle_score_reg, idle_gain_a);
  wire [SCORE_W-1:0] idle_split_b = advance_score(idle_split_a, idle_gain_b);
  wire [4:0] data_total_next = data_total_reg + {3'd0, data_gain_a} + {3'd0, data_second};
  wire [4:0] idle_total_next = idle_total_reg + {3'd0, idle_gain_a} + {3'd0, idle_second};
  wire [SCORE_W-1:0] threshold = bpsk ? THRESHOLD_BPSK : THRESHOLD;

  always @(posedge clk) begin
    if (rst) begin
      data_i_reg     <= {HEADER_W{1'b0}};
      data_q_reg     <= {HEADER_W{1'b0}};
      idle_i_reg     <= {HEADER_W{1'b0}};
      idle_q_reg     <= {HEADER_W{1'b0}};
      busy_reg       <= 1'b0;
      step_reg       <= {STEP_W{1'b0}};
      data_score_reg <= SCORE_START;
      idle_score_reg <= SCORE_START;
      data_best_reg  <= {SCORE_W{1'b0}};
      idle_best_reg  <= {SCORE_W{1'b0}};
      data_total_reg <= 5'd0;
      idle_total_reg <= 5'd0;
      found_reg      <= 1'b0;
    end else if (start) begin
      data_i_reg     <= window_i ^ BARKER ^ {HEADER_W{negative_i}};
      data_q_reg     <= pair_q ^ BARKER ^ {HEADER_W{negative_q}};
      idle_i_reg     <= window_i ^ IDLE ^ {HEADER_W{negative_i}};
      idle_q_reg     <= pair_q ^ IDLE ^ {HEADER_W{negative_q}};
      busy_reg       <= 1'b1;
      step_reg       <= {STEP_W{1'b0}};
      data_score_reg <= SCORE_START;
      idle_score_reg <= SCORE_START;
      data_best_reg  <= {SCORE_W{1'b0}};
      idle_best_reg  <= {SCORE_W{1'b0}};
      data_total_reg <= 5'd0;
      idle_total_reg <= 5'd0;
      found_reg      <= 1'b0;
    end else if (busy_reg) begin
      data_i_reg     <= data_i_reg << 2;
      data_q_reg     <= data_q_reg << 2;
      idle_i_reg     <= idle_i_reg << 2;
      idle_q_reg     <= idle_q_reg << 2;
      step_reg       <= step_reg + 1'b1;
      data_score_reg <= data_split_b;
      idle_score_reg <= idle_split_b;
      data_total_reg <= data_total_next;
      idle_total_reg <= idle_total_next;
      if (!last) begin
        data_best_reg <= best_of(data_best_reg, best_of(data_split_a, data_split_b));
        idle_best_reg <= best_of(idle_best_reg, best_of(idle_split_a, idle_split_b));
      end else begin
        busy_reg  <= 1'b0;
        found_reg <= (data_best_reg >= threshold + {1'b0, data_total_next}) ||
            (idle_best_reg >= threshold + {1'b0, idle_total_next});
      end
    end
  end

  assign found = found_reg;

endmodule

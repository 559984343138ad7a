`include "cvt_defs.vh"

// Hard-decision header correlators. Both rails are correlated against the
// Barker code and the idle header over the last 13 symbols, and each header
// kind reports its best metric with the carrier rotation and, for OQPSK, the
// rail pairing that produced it. Each kind also reports the metric under the
// rotation and pairing of the last header, which the lock keeps unless a
// clearly better header turns up.

module cvt_fsync_corr (
    input wire clk,
    input wire rst,

    input wire                  advance,
    input wire                  sign_i,
    input wire                  sign_q,
    input wire [`CVT_MOD_W-1:0] mod,
    input wire [           1:0] held_rotation,
    input wire                  held_shifted,

    output reg       result_valid,
    output reg [4:0] data_metric,
    output reg [1:0] data_rotation,
    output reg       data_shifted,
    output reg [4:0] idle_metric,
    output reg [1:0] idle_rotation,
    output reg       idle_shifted,
    output reg [4:0] data_held_metric,
    output reg [4:0] idle_held_metric,

    output wire [`CVT_HEADER_SYMBOLS-1:0] window_i,
    output wire [`CVT_HEADER_SYMBOLS-1:0] window_q,
    output wire [`CVT_HEADER_SYMBOLS-1:0] window_q_last
);

  localparam HEADER_W = `CVT_HEADER_SYMBOLS;
  localparam COUNT_W = 4;
  localparam METRIC_W = 5;

  // Sign bits are 1 for a negative rail; the code has 1 for a positive symbol
  localparam [HEADER_W-1:0] BARKER = `CVT_BARKER;
  localparam [HEADER_W-1:0] IDLE = `CVT_BARKER ^ 13'h0AAA;
  localparam [COUNT_W-1:0] HALF = 4'd7;

  // Each rail of a two-rail header must reach this on its own. Without it, the
  // symbol before a header whose Q rail leads (OQPSK at 90 or 270 degrees)
  // scores 13 plus a sidelobe on the aligned pairing.
  localparam [METRIC_W-1:0] RAIL_MIN = 5'd5;

  function [COUNT_W-1:0] agreements;
    input [HEADER_W-1:0] window;
    input [HEADER_W-1:0] code;
    integer n;
    reg [HEADER_W-1:0] match;
    begin
      match = window ^ code;
      agreements = {COUNT_W{1'b0}};
      for (n = 0; n < HEADER_W; n = n + 1) begin
        agreements = agreements + {{(COUNT_W - 1) {1'b0}}, match[n]};
      end
    end
  endfunction

  // |C| for C = 2 * count - 13
  function [METRIC_W-1:0] magnitude;
    input [COUNT_W-1:0] count;
    begin
      if (count >= HALF) magnitude = {count, 1'b0} - 5'd13;
      else magnitude = 5'd13 - {count, 1'b0};
    end
  endfunction

  function [1:0] rotation;
    input negative_i;
    input negative_q;
    begin
      case ({
        negative_i, negative_q
      })
        2'b00:   rotation = 2'd0;
        2'b10:   rotation = 2'd1;
        2'b11:   rotation = 2'd2;
        default: rotation = 2'd3;
      endcase
    end
  endfunction

  // Correlation of a rail towards the expected sign, floored at zero
  function [METRIC_W-1:0] toward;
    input [COUNT_W-1:0] count;
    input expect_negative;
    begin
      if (count >= HALF && !expect_negative) toward = {count, 1'b0} - 5'd13;
      else if (count < HALF && expect_negative) toward = 5'd13 - {count, 1'b0};
      else toward = {METRIC_W{1'b0}};
    end
  endfunction

  // Metric of one header kind under a given rotation and pairing. Both rails
  // must reach the floor, as for the free metric.
  function [METRIC_W-1:0] held;
    input [`CVT_MOD_W-1:0] modulation;
    input [COUNT_W-1:0] count_i;
    input [COUNT_W-1:0] count_q;
    input [COUNT_W-1:0] count_q_last;
    input [1:0] rot;
    input shifted;
    reg negative_i;
    reg negative_q;
    reg [METRIC_W-1:0] term_i;
    reg [METRIC_W-1:0] term_q;
    begin
      negative_i = (rot == 2'd1) || (rot == 2'd2);
      negative_q = rot[1];
      term_i = toward(count_i, negative_i);
      term_q = toward(shifted ? count_q_last : count_q, negative_q);
      if (modulation == `CVT_MOD_BPSK) held = term_i << 1;
      else if (term_i >= RAIL_MIN && term_q >= RAIL_MIN) held = term_i + term_q;
      else held = {METRIC_W{1'b0}};
    end
  endfunction

  // Windows, newest symbol in bit 0
  reg [HEADER_W-1:0] window_i_reg;
  reg [HEADER_W-1:0] window_q_reg;
  reg                q_oldest_reg;
  reg                count_valid_reg;
  reg                metric_valid_reg;
  reg [ COUNT_W-1:0] data_i_reg;
  reg [ COUNT_W-1:0] data_q_reg;
  reg [ COUNT_W-1:0] idle_i_reg;
  reg [ COUNT_W-1:0] idle_q_reg;
  reg [ COUNT_W-1:0] data_q_last_reg;
  reg [ COUNT_W-1:0] idle_q_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      window_i_reg     <= {HEADER_W{1'b0}};
      window_q_reg     <= {HEADER_W{1'b0}};
      q_oldest_reg     <= 1'b0;
      count_valid_reg  <= 1'b0;
      metric_valid_reg <= 1'b0;
      data_i_reg       <= {COUNT_W{1'b0}};
      data_q_reg       <= {COUNT_W{1'b0}};
      idle_i_reg       <= {COUNT_W{1'b0}};
      idle_q_reg       <= {COUNT_W{1'b0}};
    end else begin
      if (advance) begin
        window_i_reg <= {window_i_reg[HEADER_W-2:0], sign_i};
        window_q_reg <= {window_q_reg[HEADER_W-2:0], sign_q};
        q_oldest_reg <= window_q_reg[HEADER_W-1];
      end
      count_valid_reg  <= advance;
      metric_valid_reg <= count_valid_reg;
      if (count_valid_reg) begin
        data_i_reg <= agreements(window_i_reg, BARKER);
        data_q_reg <= agreements(window_q_reg, BARKER);
        idle_i_reg <= agreements(window_i_reg, IDLE);
        idle_q_reg <= agreements(window_q_reg, IDLE);
      end
    end
  end

  // Metrics of one header kind for the modulation
  task automatic evaluate;
    input [`CVT_MOD_W-1:0] modulation;
    input [COUNT_W-1:0] count_i;
    input [COUNT_W-1:0] count_q;
    input [COUNT_W-1:0] count_q_last;
    output [METRIC_W-1:0] metric;
    output [1:0] rot;
    output shifted;
    reg negative_i;
    reg negative_q;
    reg negative_q_last;
    reg [METRIC_W-1:0] aligned;
    reg [METRIC_W-1:0] offset;
    reg [METRIC_W-1:0] single;
    reg [METRIC_W-1:0] single_q;
    reg [METRIC_W-1:0] single_q_last;
    reg aligned_ok;
    reg offset_ok;
    begin
      negative_i = (count_i < HALF);
      negative_q = (count_q < HALF);
      negative_q_last = (count_q_last < HALF);
      aligned = magnitude(count_i) + magnitude(count_q);
      offset = magnitude(count_i) + magnitude(count_q_last);
      single = magnitude(count_i);
      single_q = magnitude(count_q);
      single_q_last = magnitude(count_q_last);
      aligned_ok = (negative_i == negative_q) && single >= RAIL_MIN && single_q >= RAIL_MIN;
      offset_ok = (negative_i != negative_q_last) && single >= RAIL_MIN && single_q_last >= RAIL_MIN;
      metric = (single >= RAIL_MIN && single_q >= RAIL_MIN) ? aligned : {METRIC_W{1'b0}};
      rot = rotation(negative_i, negative_q);
      shifted = 1'b0;
      if (modulation == `CVT_MOD_BPSK) begin
        metric = single << 1;
        rot = negative_i ? 2'd2 : 2'd0;
      end else if (modulation == `CVT_MOD_OQPSK) begin
        // At 90 and 270 degrees the Q rail carries the transmitter's I rail
        // half a symbol early, so its header ends one symbol before the I rail's.
        if (offset_ok && (!aligned_ok || offset > aligned)) begin
          metric  = offset;
          rot     = rotation(negative_i, negative_q_last);
          shifted = 1'b1;
        end else if (!aligned_ok) begin
          metric = {METRIC_W{1'b0}};
        end
      end
    end
  endtask

  reg  [METRIC_W-1:0] data_metric_next;
  reg  [         1:0] data_rotation_next;
  reg                 data_shifted_next;
  reg  [METRIC_W-1:0] idle_metric_next;
  reg  [         1:0] idle_rotation_next;
  reg                 idle_shifted_next;
  wire                held_pairing = (mod == `CVT_MOD_OQPSK) && held_shifted;

  always @(*) begin
    evaluate(mod, data_i_reg, data_q_reg, data_q_last_reg, data_metric_next, data_rotation_next,
             data_shifted_next);
    evaluate(mod, idle_i_reg, idle_q_reg, idle_q_last_reg, idle_metric_next, idle_rotation_next,
             idle_shifted_next);
  end

  always @(posedge clk) begin
    if (rst) begin
      result_valid     <= 1'b0;
      data_metric      <= {METRIC_W{1'b0}};
      data_rotation    <= 2'd0;
      data_shifted     <= 1'b0;
      idle_metric      <= {METRIC_W{1'b0}};
      idle_rotation    <= 2'd0;
      idle_shifted     <= 1'b0;
      data_held_metric <= {METRIC_W{1'b0}};
      idle_held_metric <= {METRIC_W{1'b0}};
      data_q_last_reg  <= HALF;
      idle_q_last_reg  <= HALF;
    end else begin
      result_valid <= metric_valid_reg;
      if (metric_valid_reg) begin
        data_metric <= data_metric_next;
        data_rotation <= data_rotation_next;
        data_shifted <= data_shifted_next;
        idle_metric <= idle_metric_next;
        idle_rotation <= idle_rotation_next;
        idle_shifted <= idle_shifted_next;
        data_held_metric <= held(
            mod, data_i_reg, data_q_reg, data_q_last_reg, held_rotation, held_pairing
        );
        idle_held_metric <= held(
            mod, idle_i_reg, idle_q_reg, idle_q_last_reg, held_rotation, held_pairing
        );
        data_q_last_reg <= data_q_reg;
        idle_q_last_reg <= idle_q_reg;
      end
    end
  end

  // Sign windows for the split-header check, the Q rail also one symbol back
  assign window_i      = window_i_reg;
  assign window_q      = window_q_reg;
  assign window_q_last = {q_oldest_reg, window_q_reg[HEADER_W-1:1]};

endmodule

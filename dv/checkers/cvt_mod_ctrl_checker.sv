// Stream control invariants
`include "cvt_defs.vh"

module cvt_mod_ctrl_checker (
    input logic       clk,
    input logic       rst,
    input logic [1:0] state_reg,
    input logic       hold_valid_reg,
    input logic       hold_successor_reg,
    input logic       end_pending_reg,
    input logic       start_pending_reg,
    input logic       s_frame_valid,
    input logic       s_frame_ready,
    input logic       enable,
    input logic       opening,
    input logic       open_act,
    input logic       open_taken,
    input logic       stopping,
    input logic [`CVT_TIME_W-1:0] s_frame_launch,
    input logic [`CVT_MOD_W-1:0] s_frame_mod,
    input logic [`CVT_LOG2F_W-1:0] s_frame_log2f,
    input logic [`CVT_MOD_W-1:0] stream_mod,
    input logic [`CVT_LOG2F_W-1:0] stream_log2f,
    input logic [`CVT_TIME_W-1:0] grid_reg,
    input logic       boundary,
    input logic       load,
    input logic       load_close,
    input logic       start,
    input logic [2:0] grid_carry_reg,
    input logic       act,
    input logic       strobe,
    input logic       time_set_event,
    input logic [`CVT_TIME_W-1:0] time_now,
    input logic       load_idle,
    input logic [`CVT_MOD_W-1:0] load_mod,
    input logic [`CVT_LOG2F_W-1:0] load_log2f,
    input logic       ev_refused
);

  // The unit holds nothing before its first reset, which random-start runs
  // show, so every property waits for one
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_ARMED = 2'd1;
  localparam logic [1:0] STATE_STREAM = 2'd2;

  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_reg != 2'd3)
  else $error("cvt_mod_ctrl: illegal state");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_reg == STATE_ARMED |-> hold_valid_reg)
  else $error("cvt_mod_ctrl: armed without a held frame");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) hold_successor_reg |-> hold_valid_reg && state_reg != STATE_IDLE)
  else $error("cvt_mod_ctrl: successor held while idle");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_reg == STATE_IDLE |-> !hold_valid_reg && !start_pending_reg)
  else $error("cvt_mod_ctrl: idle with a frame held");

  // While the stream ends, only the new-stream limit takes or refuses the
  // head, and a frame it takes is held as the next stream's first frame
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_frame_ready && state_reg == STATE_STREAM && end_pending_reg |-> open_act)
  else $error("cvt_mod_ctrl: frame taken while the stream ends without the limit test");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) open_taken && state_reg == STATE_STREAM |=> hold_successor_reg)
  else $error("cvt_mod_ctrl: frame taken while the stream ends not held for the next stream");

  // A head frame under the new-stream limit frees its place within OPEN_BOUND
  // cycles, five for the test and one for a slot boundary in the way. Only a
  // disable or the launch queue dropping the frame ends the wait otherwise.
  localparam int OPEN_BOUND = 6;

  assert property (@(posedge clk) disable iff (rst || !reset_seen) opening |-> ##[0:OPEN_BOUND] (s_frame_ready || !s_frame_valid || !enable))
  else $error("cvt_mod_ctrl: head frame held past the new-stream limit test");

  // In a running stream a head frame is due when the rules leave it no wait:
  // a frame of the stream's mode at or behind G, or off the grid within the
  // 2**22-sample window, and a frame of another mode once no idle frame fits
  // before it. We work this out from the launch and G alone.
  localparam int STREAM_BOUND = 35;
  localparam longint WINDOW = 64'sd1 << 22;

  function automatic longint slot_of(input logic [`CVT_MOD_W-1:0] modulation,
                                     input logic [`CVT_LOG2F_W-1:0] log2f);
    return ((modulation == `CVT_MOD_BPSK) ? 1076 : 564) << log2f;
  endfunction

  // LEAD and FLUSH per LOG2F, as the interface specification lists them
  function automatic longint lead_of(input logic [`CVT_LOG2F_W-1:0] log2f);
    case (log2f)
      3'd0: return 18;
      3'd1: return 40;
      3'd2: return 84;
      3'd3: return 172;
      default: return 348;
    endcase
  endfunction

  function automatic longint flush_of(input logic [`CVT_MOD_W-1:0] modulation,
                                      input logic [`CVT_LOG2F_W-1:0] log2f);
    logic oqpsk;
    oqpsk = modulation == `CVT_MOD_OQPSK;
    case (log2f)
      3'd0: return oqpsk ? 66 : 64;
      3'd1: return oqpsk ? 137 : 133;
      3'd2: return oqpsk ? 279 : 271;
      3'd3: return oqpsk ? 563 : 547;
      default: return oqpsk ? 1131 : 1099;
    endcase
  endfunction

  longint offset;
  logic same_mode;
  logic due;

  always_comb begin
    offset = longint'(s_frame_launch - grid_reg);
    same_mode = (s_frame_mod == stream_mod) && (s_frame_log2f == stream_log2f);
    if (same_mode) begin
      due = (offset <= 0) || ((offset < WINDOW) && (offset % slot_of(stream_mod, stream_log2f) != 0));
    end else begin
      due = offset - lead_of(s_frame_log2f) - flush_of(stream_mod, stream_log2f) <
          slot_of(stream_mod, stream_log2f);
    end
  end

  // Seven cycles for the distance and sixteen for the grid test, which one
  // slot boundary can restart after a further four
  wire judged = state_reg == STATE_STREAM && !stopping && !hold_valid_reg && s_frame_valid &&
      grid_carry_reg == 3'b000 && !boundary;

  assert property (@(posedge clk) disable iff (rst || !reset_seen) judged && due |-> ##[0:STREAM_BOUND] (s_frame_ready || !s_frame_valid || stopping))
  else $error("cvt_mod_ctrl: due head frame neither taken nor refused within %0d cycles", STREAM_BOUND);

  // New-stream limit
  // We keep E + FLUSH of the old stream from the frames seen to start, in
  // samples of the count. A frame starts on the strobe of sample G - LEAD + 1,
  // and in that strobe's cycle the count still reads G - LEAD, so the frame
  // ends at E = count + LEAD + slot. A mode change counts from the last data
  // frame, while a disable or a time set counts from the last frame of either
  // kind. A time set moves both bounds into the new time base.
  logic [`CVT_TIME_W-1:0] data_limit_reg;
  logic [`CVT_TIME_W-1:0] frame_limit_reg;
  logic [`CVT_TIME_W-1:0] time_last_reg;
  logic limit_known_reg;
  logic dropped_reg;

  wire frame_start = load && !load_close;
  wire [`CVT_TIME_W-1:0] frame_limit = time_now +
      `CVT_TIME_W'(lead_of(load_log2f) + slot_of(load_mod, load_log2f) + flush_of(load_mod, load_log2f));
  wire [`CVT_TIME_W-1:0] set_shift = time_now - time_last_reg - 1'b1;

  always_ff @(posedge clk) begin
    time_last_reg <= time_now;
    if (rst) begin
      limit_known_reg <= 1'b0;
      dropped_reg <= 1'b0;
      data_limit_reg <= '0;
      frame_limit_reg <= '0;
    end else begin
      if (time_set_event) begin
        data_limit_reg <= data_limit_reg + set_shift;
        frame_limit_reg <= frame_limit_reg + set_shift;
      end
      if (strobe && frame_start) begin
        frame_limit_reg <= frame_limit;
        if (!load_idle) data_limit_reg <= frame_limit;
      end
      if (start) begin
        limit_known_reg <= 1'b1;
        dropped_reg <= 1'b0;
      end else if (limit_known_reg && (!enable || time_set_event)) begin
        dropped_reg <= 1'b1;
      end
    end
  end

  function automatic logic not_before(input logic [`CVT_TIME_W-1:0] sample,
                                      input logic [`CVT_TIME_W-1:0] bound);
    logic [`CVT_TIME_W-1:0] difference;
    difference = sample - bound;
    return !difference[`CVT_TIME_W-1];
  endfunction

  wire [`CVT_TIME_W-1:0] limit = dropped_reg ? frame_limit_reg : data_limit_reg;
  wire [`CVT_TIME_W-1:0] head_compare = s_frame_launch - `CVT_TIME_W'(lead_of(s_frame_log2f));
  wire head_meets = !limit_known_reg || not_before(head_compare, limit);
  wire old_over = !limit_known_reg || not_before(time_now, limit);
  wire head_behind = not_before(time_now, head_compare);

  // Heads that the limit decides: while the stream ends or drains, and heads
  // of another mode in a running stream. In idle with the old stream over,
  // every head is armed, and the compare refuses one that is already late.
  wire other_mode = (s_frame_mod != stream_mod) || (s_frame_log2f != stream_log2f);
  wire limit_head = s_frame_ready && (state_reg == STATE_IDLE ||
      (state_reg == STATE_STREAM && (end_pending_reg || other_mode)));

  assert property (@(posedge clk) disable iff (rst || !reset_seen) limit_head && !ev_refused |->
      head_meets || (state_reg == STATE_IDLE && old_over))
  else
    $error(
        "cvt_mod_ctrl: frame with L - LEAD = %0d taken short of the new-stream limit %0d",
        $sampled(head_compare),
        $sampled(limit)
    );

  // A frame that has fallen behind is refused whatever the limit
  assert property (@(posedge clk) disable iff (rst || !reset_seen) limit_head && ev_refused |-> !head_meets || head_behind)
  else
    $error(
        "cvt_mod_ctrl: frame with L - LEAD = %0d refused though it meets the new-stream limit %0d",
        $sampled(head_compare),
        $sampled(limit)
    );

  // Every stream starts on the strobe after sample L - LEAD, at or after the
  // old stream's limit
  assert property (@(posedge clk) disable iff (rst || !reset_seen) start && limit_known_reg |-> old_over)
  else
    $error(
        "cvt_mod_ctrl: stream started with L - LEAD = %0d before the new-stream limit %0d",
        $sampled(time_now),
        $sampled(limit)
    );

  // A start is always a load; a boundary load only within a stream
  assert property (@(posedge clk) disable iff (rst || !reset_seen) start |-> load && state_reg != STATE_IDLE)
  else $error("cvt_mod_ctrl: start while idle");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) load && !start |-> boundary)
  else $error("cvt_mod_ctrl: frame loaded off a slot boundary");

  // Every stream that ends short of a reset loads its closing header, and
  // a closing header is loaded only where a stream ends
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_reg == STATE_STREAM && !start |=>
      state_reg == STATE_STREAM || $past(load_close))
  else $error("cvt_mod_ctrl: stream ended without a closing header");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) load_close |-> boundary ##1 state_reg != STATE_STREAM)
  else $error("cvt_mod_ctrl: closing header loaded inside a stream");

  // The carry of G ripples one chunk at a time, and no head frame is acted
  // on while it does
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(grid_carry_reg))
  else $error("cvt_mod_ctrl: two carries of G in flight");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) (grid_carry_reg != 3'b000) |-> !act)
  else $error("cvt_mod_ctrl: head frame judged against a G still rippling");

endmodule

bind cvt_mod_ctrl cvt_mod_ctrl_checker u_cvt_mod_ctrl_checker (
    .clk               (clk),
    .rst               (rst),
    .state_reg         (state_reg),
    .hold_valid_reg    (hold_valid_reg),
    .hold_successor_reg(hold_successor_reg),
    .end_pending_reg   (end_pending_reg),
    .start_pending_reg (start_pending_reg),
    .s_frame_valid     (s_frame_valid),
    .s_frame_ready     (s_frame_ready),
    .enable            (enable),
    .opening           (opening),
    .open_act          (open_act),
    .open_taken        (open_taken),
    .stopping          (stopping),
    .s_frame_launch    (s_frame_launch),
    .s_frame_mod       (s_frame_mod),
    .s_frame_log2f     (s_frame_log2f),
    .stream_mod        (stream_mod),
    .stream_log2f      (stream_log2f),
    .grid_reg          (grid_reg),
    .boundary          (boundary),
    .load              (load),
    .load_close        (load_close),
    .start             (start),
    .grid_carry_reg    (grid_carry_reg),
    .act               (act),
    .strobe            (strobe),
    .time_set_event    (time_set_event),
    .time_now          (time_now),
    .load_idle         (load_idle),
    .load_mod          (load_mod),
    .load_log2f        (load_log2f),
    .ev_refused        (ev_refused)
);

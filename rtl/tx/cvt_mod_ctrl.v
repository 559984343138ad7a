`include "cvt_defs.vh"

// Stream control for one modulator. With no stream running, the head frame is
// armed in the time base's compare channel at launch - LEAD, and its fire
// starts a stream. While a stream runs we keep G, the launch of the next slot,
// and compare each head frame with it: equal takes the slot, later and on the
// slot grid waits behind idle frames, earlier or off the grid is refused. A
// frame of another mode is armed at once if it leaves room for the flush after
// the last data frame; its fire starts the new stream, cutting short whatever
// of the old one is on the air. Every stream ends with a closing header at a
// slot boundary, whether a mode change, a time set or a disable ends it. While
// a stream ends or its tail drains, the head frame is tested against the
// new-stream limit as soon as it arrives, and armed or refused on the spot.

module cvt_mod_ctrl (
    input wire clk,
    input wire rst,
    input wire enable,
    input wire strobe,
    input wire set_pending,
    input wire time_set_event,
    input wire [`CVT_TIME_W-1:0] time_now,

    input  wire                       s_frame_valid,
    output wire                       s_frame_ready,
    input  wire [`CVT_FRAME_BITS-1:0] s_frame_bits,
    input  wire [    `CVT_TIME_W-1:0] s_frame_launch,
    input  wire [     `CVT_MOD_W-1:0] s_frame_mod,
    input  wire [   `CVT_LOG2F_W-1:0] s_frame_log2f,

    output wire                   cmp_load,
    output wire [`CVT_TIME_W-1:0] cmp_value,
    output wire                   cmp_clear,
    input  wire                   cmp_fire,
    input  wire                   cmp_late,

    input wire tick,
    input wire at_boundary,

    output wire                       start,
    output wire                       load,
    output wire                       load_idle,
    output wire                       load_close,
    output wire [`CVT_FRAME_BITS-1:0] load_bits,
    output wire [     `CVT_MOD_W-1:0] load_mod,
    output wire [   `CVT_LOG2F_W-1:0] load_log2f,
    output reg  [     `CVT_MOD_W-1:0] stream_mod,
    output reg  [   `CVT_LOG2F_W-1:0] stream_log2f,

    output wire active,
    output wire holding,
    output wire ev_sent,
    output wire ev_refused
);

  `include "cvt_lead.vh"

  localparam TIME_W = `CVT_TIME_W;
  localparam DIFF_W = 24;
  localparam NARROW_W = DIFF_W - 1;
  localparam SETTLE_W = 5;
  localparam [SETTLE_W-1:0] SETTLED = 5'd7;
  localparam [SETTLE_W-1:0] RESIDUE_START = 5'd4;
  localparam [SETTLE_W-1:0] RESIDUE_DONE = 5'd15;
  localparam [SETTLE_W-1:0] SETTLE_LAST = 5'd16;
  localparam CHUNK_W = 16;
  localparam RESIDUE_BITS = 20;
  localparam MODULUS_W = 15;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_ARMED = 2'd1;
  localparam [1:0] STATE_STREAM = 2'd2;

  localparam [1:0] VERDICT_WAIT = 2'd0;
  localparam [1:0] VERDICT_TAKE = 2'd1;
  localparam [1:0] VERDICT_REFUSE = 2'd2;

  function automatic [15:0] slot_length;
    input [`CVT_MOD_W-1:0] modulation;
    input [`CVT_LOG2F_W-1:0] log2f;
    begin
      slot_length = ((modulation == `CVT_MOD_BPSK) ? 16'd1076 : 16'd564) << log2f;
    end
  endfunction

  // A quarter of the slot length: 141 or 269 times F
  function automatic [MODULUS_W-1:0] grid_modulus;
    input [`CVT_MOD_W-1:0] modulation;
    input [`CVT_LOG2F_W-1:0] log2f;
    begin
      grid_modulus = ((modulation == `CVT_MOD_BPSK) ? 15'd269 : 15'd141) << log2f;
    end
  endfunction

  function automatic [MODULUS_W-1:0] grid_modulus_triple;
    input [`CVT_MOD_W-1:0] modulation;
    input [`CVT_LOG2F_W-1:0] log2f;
    begin
      grid_modulus_triple = ((modulation == `CVT_MOD_BPSK) ? 15'd807 : 15'd423) << log2f;
    end
  endfunction

  reg [1:0] state_reg;
  reg start_pending_reg;
  reg end_pending_reg;
  reg [15:0] drain_reg;
  reg [1:0] quiet_wait_reg;

  // Strobes still to come up to the one of sample E + FLUSH. They count
  // strobes, not samples of the count, so a time set leaves them right in the
  // new time base. The frame count takes E at the end of the last frame sent
  // and the data count at the end of the last data frame. The limit count is
  // the one the head is tested against, the data count after a mode change and
  // the frame count otherwise.
  reg [15:0] frame_wait_reg;
  reg [15:0] data_wait_reg;
  reg [15:0] limit_wait_reg;

  // Held frame: armed in the compare channel or committed to the next slot
  reg hold_valid_reg;
  reg hold_successor_reg;
  reg [`CVT_FRAME_BITS-1:0] hold_bits_reg;
  reg [TIME_W-1:0] hold_launch_reg;
  reg [`CVT_MOD_W-1:0] hold_mod_reg;
  reg [`CVT_LOG2F_W-1:0] hold_log2f_reg;
  reg [15:0] hold_lead_reg;
  reg [15:0] hold_tail_reg;

  // Drain time of the running stream, LEAD + FLUSH - 2 strobes of its mode
  reg [15:0] stream_tail_reg;

  // Slot lengths of the held frame and of the running stream, and the
  // running stream's FLUSH
  reg [15:0] hold_slot_reg;
  reg [15:0] stream_slot_reg;
  reg [15:0] hold_flush_reg;
  reg [15:0] stream_flush_reg;

  // Launch of the next slot, its carry rippling one 16-bit chunk per cycle
  reg [TIME_W-1:0] grid_reg;
  reg [2:0] grid_carry_reg;

  // Distance from the end of the last data frame to G, saturating
  localparam [DIFF_W-1:0] GAP_LIMIT = 24'h200000;
  reg [DIFF_W-1:0] gap_reg;

  wire stream = (state_reg == STATE_STREAM);
  wire armed_state = (state_reg == STATE_ARMED);

  // A strobe that takes the set value starts no frame, so the set refuses the
  // frame of that slot. The set event itself comes a cycle after the strobe,
  // too late for the tick, so we look at the pending set instead.
  wire set_due = strobe && set_pending;
  wire start_now = start_pending_reg && strobe && !time_set_event && !set_due && enable;
  wire boundary = stream && tick && at_boundary && !start_now;
  wire stopping = end_pending_reg || time_set_event || set_due || !enable;
  wire send_held = boundary && !stopping && hold_valid_reg && !hold_successor_reg;
  wire send_idle = boundary && !stopping && !hold_valid_reg;
  wire stop_stream = boundary && (stopping || (hold_valid_reg && hold_successor_reg));

  // Head evaluation pipeline
  localparam CHUNKS = TIME_W / CHUNK_W;

  // A stream that runs on compares the head with G. Otherwise the head is
  // measured from the count, for the new-stream limit.
  wire opening_phase = !stream || end_pending_reg;
  wire [TIME_W-1:0] reference = opening_phase ? time_now : grid_reg;

  reg [TIME_W-1:0] diff_plain_reg;
  reg [CHUNKS-2:0] borrow_plain_reg;
  reg [TIME_W-1:CHUNK_W] diff_less_reg;
  reg [CHUNKS-2:1] borrow_less_reg;
  reg [TIME_W-1:0] diff_reg;
  reg [DIFF_W-1:0] distance_reg;
  reg [1:0] verdict_reg;
  reg [SETTLE_W-1:0] settle_reg;
  reg same_mode_reg;
  reg distance_far_reg;

  // Head frame, registered before it is compared
  reg [TIME_W-1:0] head_launch_reg;
  reg [`CVT_MOD_W-1:0] head_mod_reg;
  reg [`CVT_LOG2F_W-1:0] head_log2f_reg;

  always @(posedge clk) begin
    head_launch_reg <= s_frame_launch;
    head_mod_reg <= s_frame_mod;
    head_log2f_reg <= s_frame_log2f;
  end

  // Each 16-bit chunk of L - G (or L - count) is formed with and without a borrow in, and
  // the next cycle ripples the borrows through the four chunks and picks, so
  // no carry chain is longer than one chunk.
  reg [CHUNK_W:0] chunk_plain;
  reg [CHUNK_W:0] chunk_less;
  reg [TIME_W-1:0] diff_plain;
  reg [CHUNKS-2:0] borrow_plain;
  reg [TIME_W-1:CHUNK_W] diff_less;
  reg [CHUNKS-2:1] borrow_less;
  reg [CHUNKS-1:1] borrow_in;
  reg [TIME_W-1:0] diff_joined;

  integer chunk;
  always @(*) begin
    borrow_plain = {(CHUNKS - 1) {1'b0}};
    borrow_less = {(CHUNKS - 2) {1'b0}};
    diff_less = {(TIME_W - CHUNK_W) {1'b0}};
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      chunk_plain = {1'b0, head_launch_reg[chunk*CHUNK_W+:CHUNK_W]} - {1'b0, reference[chunk*CHUNK_W+:CHUNK_W]};
      chunk_less = chunk_plain - {{CHUNK_W{1'b0}}, 1'b1};
      diff_plain[chunk*CHUNK_W+:CHUNK_W] = chunk_plain[CHUNK_W-1:0];
      if (chunk > 0) begin
        diff_less[chunk*CHUNK_W+:CHUNK_W] = chunk_less[CHUNK_W-1:0];
      end
      if (chunk < CHUNKS - 1) begin
        borrow_plain[chunk] = chunk_plain[CHUNK_W];
      end
      if (chunk > 0 && chunk < CHUNKS - 1) begin
        borrow_less[chunk] = chunk_less[CHUNK_W];
      end
    end
  end

  always @(*) begin
    borrow_in[1] = borrow_plain_reg[0];
    for (chunk = 2; chunk < CHUNKS; chunk = chunk + 1) begin
      borrow_in[chunk] = borrow_in[chunk-1] ? borrow_less_reg[chunk-1] : borrow_plain_reg[chunk-1];
    end
    diff_joined[CHUNK_W-1:0] = diff_plain_reg[CHUNK_W-1:0];
    for (chunk = 1; chunk < CHUNKS; chunk = chunk + 1) begin
      diff_joined[chunk*CHUNK_W+:CHUNK_W] = borrow_in[chunk] ? diff_less_reg[chunk*CHUNK_W+:CHUNK_W] :
          diff_plain_reg[chunk*CHUNK_W+:CHUNK_W];
    end
  end

  // Distances beyond 2**22 samples are clamped, which keeps every later
  // subtraction of a LEAD, FLUSH or slot length inside DIFF_W bits.
  wire [TIME_W-NARROW_W:0] diff_top = diff_reg[TIME_W-1:NARROW_W-1];
  wire fits_in_window = (diff_top == {(TIME_W - NARROW_W + 1) {1'b0}}) || (diff_top == {(TIME_W - NARROW_W + 1) {1'b1}});
  wire [DIFF_W-1:0] diff_clamped = fits_in_window ? {diff_reg[NARROW_W-1], diff_reg[NARROW_W-1:0]} :
      (diff_reg[TIME_W-1] ? {2'b11, {(NARROW_W - 1) {1'b0}}} : {2'b00, {(NARROW_W - 1) {1'b1}}});

  // Mode-change room and the old slot are registered beside the first stage
  wire same_mode = (head_mod_reg == stream_mod) && (head_log2f_reg == stream_log2f);
  wire [DIFF_W-1:0] change_room = {8'd0, cvt_lead(head_mod_reg, head_log2f_reg)} + {8'd0, stream_flush_reg};
  wire [DIFF_W-1:0] old_slot = {8'd0, stream_slot_reg};

  reg [DIFF_W-1:0] change_room_reg;
  reg [DIFF_W-1:0] data_room_reg;
  reg [DIFF_W-1:0] old_slot_reg;
  reg [DIFF_W-1:0] change_margin_reg;
  reg [DIFF_W-1:0] data_margin_reg;
  reg distance_negative_reg;
  reg distance_zero_reg;

  // The limit counts from the end of the last data frame, E = G - gap; an
  // idle frame still goes out only if it ends in time for the new stream
  wire margin_negative = data_margin_reg[DIFF_W-1];
  wire idle_fits = !change_margin_reg[DIFF_W-1] && ($signed(
      change_margin_reg
  ) >= $signed(
      old_slot_reg
  ));

  // Grid test: (L - G) mod (4 * modulus) must be zero. We reduce bits 21:2
  // of the distance modulo 141F or 269F, two bits per cycle, in the ten
  // cycles after the distance settles. A clamped distance is never called
  // off the grid, and the test is repeated once G has come closer.
  reg [RESIDUE_BITS-1:0] residue_bits_reg;
  reg [MODULUS_W-1:0] residue_reg;
  reg residue_low_zero_reg;
  reg residue_far_reg;
  reg [MODULUS_W-1:0] modulus_reg;
  reg [MODULUS_W-1:0] modulus_double_reg;
  reg [MODULUS_W-1:0] modulus_triple_reg;

  wire [MODULUS_W-1:0] residue_shifted = {
    residue_reg[MODULUS_W-3:0], residue_bits_reg[RESIDUE_BITS-1-:2]
  };
  wire [MODULUS_W:0] minus_single = {1'b0, residue_shifted} - {1'b0, modulus_reg};
  wire [MODULUS_W:0] minus_double = {1'b0, residue_shifted} - {1'b0, modulus_double_reg};
  wire [MODULUS_W:0] minus_triple = {1'b0, residue_shifted} - {1'b0, modulus_triple_reg};
  wire [MODULUS_W-1:0] residue_next = !minus_triple[MODULUS_W] ? minus_triple[MODULUS_W-1:0] :
      !minus_double[MODULUS_W] ? minus_double[MODULUS_W-1:0] :
      !minus_single[MODULUS_W] ? minus_single[MODULUS_W-1:0] : residue_shifted;
  wire [MODULUS_W-1:0] stream_modulus = grid_modulus(stream_mod, stream_log2f);
  reg residue_step_reg;
  wire residue_done = (settle_reg >= RESIDUE_DONE);
  wire off_grid = !residue_far_reg && (!residue_low_zero_reg || (residue_reg != {MODULUS_W{1'b0}}));

  always @(posedge clk) begin
    if (settle_reg == RESIDUE_START) begin
      residue_bits_reg <= distance_reg[RESIDUE_BITS+1:2];
      residue_reg <= {MODULUS_W{1'b0}};
      residue_low_zero_reg <= (distance_reg[1:0] == 2'b00);
      residue_far_reg <= distance_far_reg;
      modulus_reg <= stream_modulus;
      modulus_double_reg <= stream_modulus << 1;
      modulus_triple_reg <= grid_modulus_triple(stream_mod, stream_log2f);
    end else if (residue_step_reg) begin
      residue_bits_reg <= residue_bits_reg << 2;
      residue_reg <= residue_next;
    end
  end

  reg [1:0] verdict;
  always @(*) begin
    if (same_mode_reg) begin
      if (distance_negative_reg) begin
        verdict = VERDICT_REFUSE;
      end else if (distance_zero_reg) begin
        verdict = VERDICT_TAKE;
      end else if (residue_done && off_grid) begin
        verdict = VERDICT_REFUSE;
      end else begin
        verdict = VERDICT_WAIT;
      end
    end else if (margin_negative) begin
      verdict = VERDICT_REFUSE;
    end else if (idle_fits) begin
      verdict = VERDICT_WAIT;
    end else begin
      verdict = VERDICT_TAKE;
    end
  end

  // New-stream limit: L - LEAD(new) >= E + FLUSH(old) = count + limit wait.
  // The wait is sampled in the cycle that reads the count and follows the
  // distance down the pipeline, so a strobe between stages changes both
  // alike and the test needs no restart.
  localparam REACH_W = 17;
  localparam [2:0] OPEN_SETTLED = 3'd5;

  reg [REACH_W-1:0] open_reach_reg;
  reg [REACH_W-1:0] open_reach_joined_reg;
  reg [REACH_W-1:0] open_reach_distance_reg;
  reg [DIFF_W-1:0] open_margin_reg;
  reg [2:0] open_settle_reg;

  always @(posedge clk) begin
    open_reach_reg <= {1'b0, cvt_lead(head_mod_reg, head_log2f_reg)} + {1'b0, limit_wait_reg};
    open_reach_joined_reg <= open_reach_reg;
    open_reach_distance_reg <= open_reach_joined_reg;
    open_margin_reg <= distance_reg - {{(DIFF_W - REACH_W) {1'b0}}, open_reach_distance_reg};
  end

  wire open_short = open_margin_reg[DIFF_W-1];

  // The head is tested while the stream ends and until the strobe of E +
  // FLUSH. A set strobe and its event are left out, because the launch queue
  // drops its frames there.
  wire ending = stream && end_pending_reg;
  wire draining = (state_reg == STATE_IDLE) && (limit_wait_reg != 16'd0);
  wire opening = (ending || draining) && s_frame_valid && !hold_valid_reg && enable && !time_set_event && !set_due;
  wire open_act = opening && (open_settle_reg >= OPEN_SETTLED) && !boundary;
  wire open_refused = open_act && open_short;
  wire open_taken = open_act && !open_short;

  always @(posedge clk) begin
    if (rst || !opening || s_frame_ready) begin
      open_settle_reg <= 3'd0;
    end else if (open_settle_reg != OPEN_SETTLED) begin
      open_settle_reg <= open_settle_reg + 3'd1;
    end
  end

  wire evaluating = stream && !stopping && !hold_valid_reg && s_frame_valid;
  wire grid_moves = boundary || start_now || (grid_carry_reg != 3'b000);
  wire act = evaluating && (settle_reg >= SETTLED) && !boundary;
  wire head_refused = act && (verdict_reg == VERDICT_REFUSE);
  wire head_taken = act && (verdict_reg == VERDICT_TAKE);

  // Idle with the last stream's limit passed: arm the head at once
  wire arm = (state_reg == STATE_IDLE) && s_frame_valid && (limit_wait_reg == 16'd0) && !time_set_event && enable;
  wire hold_take = arm || head_taken || open_taken;

  // The residue steps while the settle count runs from RESIDUE_START + 1 to
  // RESIDUE_DONE - 1. That window is decoded a cycle early into its own
  // register, so the step enable is not behind the count's compares.
  always @(posedge clk) begin
    if (rst) begin
      settle_reg <= {SETTLE_W{1'b0}};
      residue_step_reg <= 1'b0;
    end else if (!evaluating || grid_moves || s_frame_ready) begin
      settle_reg <= {SETTLE_W{1'b0}};
      residue_step_reg <= 1'b0;
    end else begin
      if (settle_reg != SETTLE_LAST) begin
        settle_reg <= settle_reg + {{(SETTLE_W - 1) {1'b0}}, 1'b1};
      end
      residue_step_reg <= (settle_reg >= RESIDUE_START) && (settle_reg < RESIDUE_DONE - 5'd1);
    end
  end

  always @(posedge clk) begin
    diff_plain_reg <= diff_plain;
    borrow_plain_reg <= borrow_plain;
    diff_less_reg <= diff_less;
    borrow_less_reg <= borrow_less;
    diff_reg <= diff_joined;
    distance_reg <= diff_clamped;
    distance_far_reg <= !fits_in_window;
    same_mode_reg <= same_mode;
    change_room_reg <= change_room;
    data_room_reg <= change_room_reg - gap_reg;
    old_slot_reg <= old_slot;
    change_margin_reg <= distance_reg - change_room_reg;
    data_margin_reg <= distance_reg - data_room_reg;
    distance_negative_reg <= distance_reg[DIFF_W-1];
    distance_zero_reg <= (distance_reg == {DIFF_W{1'b0}});
    verdict_reg <= verdict;
  end

  // Compare value, launch - LEAD, one 16-bit chunk per cycle with the borrow
  // registered between chunks
  reg [3:0] value_wait_reg;
  reg value_loaded_reg;
  reg [TIME_W-1:0] value_reg;
  reg [2:0] value_borrow_reg;

  wire [CHUNK_W:0] value_chunk0 = {1'b0, hold_launch_reg[CHUNK_W-1:0]} - {1'b0, hold_lead_reg};
  wire [CHUNK_W:0] value_chunk1 = {1'b0, hold_launch_reg[2*CHUNK_W-1:CHUNK_W]} -
      {{CHUNK_W{1'b0}}, value_borrow_reg[0]};
  wire [CHUNK_W:0] value_chunk2 = {1'b0, hold_launch_reg[3*CHUNK_W-1:2*CHUNK_W]} -
      {{CHUNK_W{1'b0}}, value_borrow_reg[1]};
  wire [CHUNK_W-1:0] value_chunk3 = hold_launch_reg[4*CHUNK_W-1:3*CHUNK_W] -
      {{(CHUNK_W - 1) {1'b0}}, value_borrow_reg[2]};

  always @(posedge clk) begin
    value_reg <= {
      value_chunk3, value_chunk2[CHUNK_W-1:0], value_chunk1[CHUNK_W-1:0], value_chunk0[CHUNK_W-1:0]
    };
    value_borrow_reg <= {value_chunk2[CHUNK_W], value_chunk1[CHUNK_W], value_chunk0[CHUNK_W]};
  end

  // The held frame owns the compare channel when armed, and also while a
  // stream runs if it is the next stream's first frame
  wire compare_owner = hold_valid_reg && (armed_state || (stream && hold_successor_reg));
  wire drop_event = time_set_event || set_due || !enable;
  wire armed_refused = compare_owner && value_loaded_reg && !start_pending_reg && cmp_late;
  wire armed_dropped = compare_owner && drop_event;
  wire hold_dropped = hold_valid_reg && !compare_owner && drop_event;

  assign cmp_load = compare_owner && (value_wait_reg == 4'b0000) && !value_loaded_reg && !drop_event;
  assign cmp_value = value_reg;
  assign cmp_clear = armed_dropped;

  // Control state
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
      start_pending_reg <= 1'b0;
      end_pending_reg <= 1'b0;
      value_wait_reg <= 4'b0000;
      value_loaded_reg <= 1'b0;
      stream_mod <= `CVT_MOD_BPSK;
      stream_log2f <= {`CVT_LOG2F_W{1'b0}};
      stream_tail_reg <= 16'd0;
      stream_slot_reg <= slot_length(`CVT_MOD_BPSK, {`CVT_LOG2F_W{1'b0}});
      stream_flush_reg <= cvt_flush(`CVT_MOD_BPSK, {`CVT_LOG2F_W{1'b0}});
    end else begin
      value_wait_reg <= {1'b0, value_wait_reg[3:1]};
      if (hold_take) begin
        value_wait_reg   <= 4'b1111;
        value_loaded_reg <= 1'b0;
      end else if (cmp_load) begin
        value_loaded_reg <= 1'b1;
      end

      if (armed_dropped || armed_refused || start_now) begin
        start_pending_reg <= 1'b0;
      end else if (compare_owner && value_loaded_reg && cmp_fire) begin
        start_pending_reg <= 1'b1;
      end

      if (start_now) begin
        state_reg <= STATE_STREAM;
        end_pending_reg <= 1'b0;
        stream_mod <= hold_mod_reg;
        stream_log2f <= hold_log2f_reg;
        stream_tail_reg <= hold_tail_reg;
        stream_slot_reg <= hold_slot_reg;
        stream_flush_reg <= hold_flush_reg;
      end else begin
        case (state_reg)
          STATE_IDLE: begin
            if (arm || open_taken) begin
              state_reg <= STATE_ARMED;
            end
          end
          STATE_ARMED: begin
            if (armed_dropped || armed_refused) begin
              state_reg <= STATE_IDLE;
            end
          end
          STATE_STREAM: begin
            if (drop_event) begin
              end_pending_reg <= 1'b1;
            end
            if (stop_stream) begin
              end_pending_reg <= 1'b0;
              if (hold_successor_reg && !armed_dropped && !armed_refused) begin
                state_reg <= STATE_ARMED;
              end else begin
                state_reg <= STATE_IDLE;
              end
            end
          end
          default: state_reg <= STATE_IDLE;
        endcase
      end
    end
  end

  // Tail of the stream that just ended, in strobes
  // The drain runs out at the strobe before E + FLUSH, where E ends the last
  // frame. The port stays active two strobes longer, up to the strobe of E +
  // FLUSH + 1, so a disable never zeroes the DAC before the last sample of the
  // tail has left.
  always @(posedge clk) begin
    if (rst) begin
      drain_reg <= 16'd0;
      quiet_wait_reg <= 2'd0;
    end else if (stop_stream) begin
      drain_reg <= stream_tail_reg;
      quiet_wait_reg <= 2'd2;
    end else if (strobe) begin
      if (drain_reg != 16'd0) begin
        drain_reg <= drain_reg - 16'd1;
      end else if (quiet_wait_reg != 2'd0) begin
        quiet_wait_reg <= quiet_wait_reg - 2'd1;
      end
    end
  end

  // A frame starts on the strobe of G - LEAD + 1 and ends at G + slot, so the
  // limit lies slot + LEAD + FLUSH - 1 strobes ahead. A closing header loads
  // nothing, because it starts where the last frame ends.
  wire [15:0] start_wait = hold_slot_reg + hold_tail_reg + 16'd1;
  wire [15:0] slot_wait = stream_slot_reg + stream_tail_reg + 16'd1;

  always @(posedge clk) begin
    if (rst) begin
      frame_wait_reg <= 16'd0;
      data_wait_reg  <= 16'd0;
    end else begin
      if (start_now) begin
        frame_wait_reg <= start_wait;
      end else if (send_held || send_idle) begin
        frame_wait_reg <= slot_wait;
      end else if (strobe && (frame_wait_reg != 16'd0)) begin
        frame_wait_reg <= frame_wait_reg - 16'd1;
      end

      if (start_now) begin
        data_wait_reg <= start_wait;
      end else if (send_held) begin
        data_wait_reg <= slot_wait;
      end else if (strobe && (data_wait_reg != 16'd0)) begin
        data_wait_reg <= data_wait_reg - 16'd1;
      end
    end
  end

  // Limit count
  // A stream that a frame of another mode ends switches to the data count, and
  // keeps it if the compare channel then refuses that frame. A later disable or
  // time set switches back, because neither may cut the closing header or its
  // tail.
  //
  // The value for a boundary is picked from registers, so the boundary stays
  // the last select as it was before. The boundary lies on a strobe, so the
  // data count steps there.
  wire [15:0] data_wait_stepped = (data_wait_reg != 16'd0) ? data_wait_reg - 16'd1 : 16'd0;
  wire [15:0] frame_wait_stepped = (strobe && (frame_wait_reg != 16'd0)) ? frame_wait_reg - 16'd1 :
      frame_wait_reg;
  wire [15:0] boundary_wait = (hold_valid_reg && hold_successor_reg) ? data_wait_stepped : slot_wait;

  always @(posedge clk) begin
    if (rst) begin
      limit_wait_reg <= 16'd0;
    end else if (start_now) begin
      limit_wait_reg <= start_wait;
    end else if (boundary && !stopping) begin
      limit_wait_reg <= boundary_wait;
    end else if (drop_event) begin
      limit_wait_reg <= frame_wait_stepped;
    end else if (strobe && (limit_wait_reg != 16'd0)) begin
      limit_wait_reg <= limit_wait_reg - 16'd1;
    end
  end

  // Held frame
  wire hold_release = start_now || send_held || hold_dropped || armed_dropped || armed_refused;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
      hold_successor_reg <= 1'b0;
    end else if (hold_take) begin
      hold_valid_reg <= 1'b1;
      hold_successor_reg <= stream && (end_pending_reg || !same_mode_reg);
    end else if (hold_release) begin
      hold_valid_reg <= 1'b0;
      hold_successor_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hold_take) begin
      hold_bits_reg <= s_frame_bits;
      hold_launch_reg <= s_frame_launch;
      hold_mod_reg <= s_frame_mod;
      hold_log2f_reg <= s_frame_log2f;
      hold_lead_reg <= cvt_lead(s_frame_mod, s_frame_log2f);
      hold_slot_reg <= slot_length(s_frame_mod, s_frame_log2f);
      hold_flush_reg <= cvt_flush(s_frame_mod, s_frame_log2f);
      hold_tail_reg <= cvt_lead(
          s_frame_mod, s_frame_log2f
      ) + cvt_flush(
          s_frame_mod, s_frame_log2f
      ) - 16'd2;
    end
  end

  // Slot grid
  // Both sums of the low chunk are formed before the strobe picks one, which
  // keeps the adder off the path from the strobe.
  wire [TIME_W-1:CHUNK_W] grid_base = start_now ? hold_launch_reg[TIME_W-1:CHUNK_W] :
      grid_reg[TIME_W-1:CHUNK_W];
  wire [CHUNK_W:0] grid_start_sum = {1'b0, hold_launch_reg[CHUNK_W-1:0]} + {1'b0, hold_slot_reg};
  wire [CHUNK_W:0] grid_next_sum = {1'b0, grid_reg[CHUNK_W-1:0]} + {1'b0, stream_slot_reg};
  wire [CHUNK_W:0] grid_chunk0 = start_now ? grid_start_sum : grid_next_sum;
  wire [CHUNK_W:0] grid_chunk1 = {1'b0, grid_reg[2*CHUNK_W-1:CHUNK_W]} + {{CHUNK_W{1'b0}}, grid_carry_reg[0]};
  wire [CHUNK_W:0] grid_chunk2 = {1'b0, grid_reg[3*CHUNK_W-1:2*CHUNK_W]} + {{CHUNK_W{1'b0}}, grid_carry_reg[1]};
  wire [CHUNK_W-1:0] grid_chunk3 = grid_reg[4*CHUNK_W-1:3*CHUNK_W] + {{(CHUNK_W - 1) {1'b0}}, grid_carry_reg[2]};

  always @(posedge clk) begin
    if (rst) begin
      grid_reg <= {TIME_W{1'b0}};
      grid_carry_reg <= 3'b000;
    end else if (start_now || send_held || send_idle) begin
      grid_reg <= {grid_base[TIME_W-1:CHUNK_W], grid_chunk0[CHUNK_W-1:0]};
      grid_carry_reg <= {2'b00, grid_chunk0[CHUNK_W]};
    end else if (grid_carry_reg != 3'b000) begin
      grid_reg[TIME_W-1:CHUNK_W] <= {
        grid_chunk3, grid_chunk2[CHUNK_W-1:0], grid_chunk1[CHUNK_W-1:0]
      };
      grid_carry_reg <= {grid_chunk2[CHUNK_W], grid_chunk1[CHUNK_W], 1'b0};
    end
  end

  always @(posedge clk) begin
    if (rst || start_now || send_held) begin
      gap_reg <= {DIFF_W{1'b0}};
    end else if (send_idle) begin
      gap_reg <= (gap_reg >= GAP_LIMIT) ? GAP_LIMIT :
          gap_reg + {8'd0, stream_slot_reg};
    end
  end

  // Outputs
  assign start = start_now;
  assign load = start_now || send_held || send_idle || stop_stream;
  assign load_idle = send_idle || stop_stream;
  assign load_close = stop_stream;
  assign load_bits = hold_bits_reg;
  assign load_mod = start_now ? hold_mod_reg : stream_mod;
  assign load_log2f = start_now ? hold_log2f_reg : stream_log2f;
  assign s_frame_ready = arm || head_taken || head_refused || open_act;
  assign active = stream || (drain_reg != 16'd0) || (quiet_wait_reg != 2'd0);
  assign holding = hold_valid_reg;
  assign ev_sent = start_now || send_held;
  assign ev_refused = head_refused || open_refused || hold_dropped || armed_dropped || armed_refused;

endmodule

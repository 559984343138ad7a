`include "cvt_defs.vh"

// Frame synchronization. Each symbol runs through a fixed schedule: header
// correlation, EVM error terms, a small history of tags and errors, and one
// step of the search, verify and lock state machine. Every header found sets
// the rotation and OQPSK rail pairing used to derotate the payload that
// follows, and a data header in lock stamps the frame and opens it to the
// demapper. A data frame is closed only at the next header found in the same
// lock, and it is discarded when that header shows a half turn, or when the
// lock ends first, because a carrier slip may have inverted its payload. The
// decoder's result for every frame ends a lock whose frames keep failing.

module cvt_fsync (
    input wire clk,
    input wire rst,
    input wire enable,
    // Only the modulation is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`CVT_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [`CVT_TIME_W-1:0] time_now,
    input wire                   time_set_event,
    input wire                   result_queued,
    input wire                   result_valid,
    input wire                   result_ok,
    input wire                   loops_restart,
    input wire                   acquire_start,

    input wire                     s_valid,
    input wire [`CVT_SAMPLE_W-1:0] s_i,
    input wire [`CVT_SAMPLE_W-1:0] s_q,
    input wire [   `CVT_TAG_W-1:0] s_tag_i,
    input wire [  `CVT_FRAC_W-1:0] s_frac_i,
    input wire [   `CVT_TAG_W-1:0] s_tag_q,
    input wire [  `CVT_FRAC_W-1:0] s_frac_q,

    output wire                        sym_valid,
    output wire [   `CVT_SAMPLE_W-1:0] sym_i,
    output wire [   `CVT_SAMPLE_W-1:0] sym_q,
    output wire [`CVT_LLR_INDEX_W-1:0] sym_index,

    output wire                    frame_start,
    output wire [`CVT_STAMP_W-1:0] frame_stamp,
    output wire                    frame_tset,
    output wire                    frame_end,
    output wire [  `CVT_EVM_W-1:0] frame_evm_err,
    output wire [  `CVT_EVM_W-1:0] frame_evm_ref,
    output wire                    frame_abort,
    output wire                    frame_boundary,

    output wire [`CVT_LOCK_W-1:0] lock_state,
    output wire                   ev_frame,
    output wire                   ev_loss,
    output wire                   ev_discard,
    output wire                   restart_request
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam TAG_W = `CVT_TAG_W;
  localparam FRAC_W = `CVT_FRAC_W;
  localparam HALF_W = `CVT_TIME_W / 2;
  localparam EVM_W = `CVT_EVM_W;
  localparam INDEX_W = `CVT_LLR_INDEX_W;
  localparam DEV_W = 12;
  localparam ERR_W = 23;
  localparam WINDOW_W = 27;
  localparam POS_W = 9;
  localparam METRIC_W = 5;
  localparam SINCE_W = 16;

  // Frame format
  localparam [POS_W-1:0] SLOT_QPSK = 9'd141;
  localparam [POS_W-1:0] SLOT_BPSK = 9'd269;
  localparam [POS_W-1:0] PAYLOAD_QPSK = 9'd128;
  localparam [POS_W-1:0] PAYLOAD_BPSK = 9'd256;
  localparam [3:0] HEADER_SYMBOLS = `CVT_HEADER_SYMBOLS;

  // Detection
  localparam [METRIC_W-1:0] THRESHOLD_SEARCH = 5'd20;
  localparam [METRIC_W-1:0] THRESHOLD_LOCK = 5'd14;
  localparam [METRIC_W-1:0] THRESHOLD_SEARCH_BPSK = 5'd26;
  localparam [METRIC_W-1:0] THRESHOLD_LOCK_BPSK = 5'd18;
  localparam [1:0] MISS_LIMIT = 2'd3;
  localparam [2:0] FAIL_LIMIT = 3'd4;
  localparam PENDING_W = 3;
  localparam [2:0] EXCLUDE_SLOTS = 3'd4;
  localparam CANDIDATES = 4;
  localparam SETTLE_W = 9;
  localparam [SETTLE_W-1:0] SETTLE_LAST = {SETTLE_W{1'b1}};
  localparam [SETTLE_W-1:0] SETTLE_ACQUIRE = 9'd192;
  localparam UNLOCKED_W = 10;
  localparam [UNLOCKED_W-1:0] UNLOCKED_QPSK = 10'd422;
  localparam [UNLOCKED_W-1:0] UNLOCKED_BPSK = 10'd806;

  // EVM reference points
  localparam [SAMPLE_W-1:0] AMPLITUDE_QPSK = 16'd11180;
  localparam [SAMPLE_W-1:0] AMPLITUDE_BPSK = 16'd16170;
  localparam [EVM_W-1:0] EVM_REF_QPSK = 32'd137391528;
  localparam [EVM_W-1:0] EVM_REF_BPSK = 32'd274406900;

  // History of tags and errors, one entry a symbol
  localparam HISTORY_DEPTH = 16;
  localparam ADDR_W = 4;
  localparam ENTRY_W = 2 * (TAG_W + FRAC_W) + 2 * ERR_W;
  localparam E_TAG_I = ENTRY_W - 1;
  localparam E_FRAC_I = E_TAG_I - TAG_W;
  localparam E_TAG_Q = E_FRAC_I - FRAC_W;
  localparam E_FRAC_Q = E_TAG_Q - TAG_W;
  localparam E_ERR_I = E_FRAC_Q - FRAC_W;
  localparam E_ERR_Q = E_ERR_I - ERR_W;

  // Symbol schedule steps after s_valid
  localparam STEPS = 10;
  localparam ST_SIGN = 0;
  localparam ST_SQUARE_I = 1;
  localparam ST_ERROR_I = 3;
  localparam ST_ERROR_Q = 4;
  localparam ST_WINDOW = 5;
  localparam ST_DECIDE = 6;
  localparam ST_STAMP_READ = 7;
  localparam ST_STAMP_EXTEND = 8;
  localparam ST_STAMP_OUT = 9;

  localparam [`CVT_LOCK_W-1:0] SEARCH = `CVT_LOCK_SEARCH;
  localparam [`CVT_LOCK_W-1:0] VERIFY = `CVT_LOCK_VERIFY;
  localparam [`CVT_LOCK_W-1:0] LOCKED = `CVT_LOCK_LOCKED;

  wire run = enable && !rst;

  function [SAMPLE_W-1:0] negate;
    input [SAMPLE_W-1:0] value;
    begin
      if (value == {1'b1, {(SAMPLE_W - 1) {1'b0}}}) negate = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      else negate = ~value + 1'b1;
    end
  endfunction

  // Nearest-point deviation of a rail, in units of 16 LSB
  function [DEV_W-1:0] deviation_of;
    input [SAMPLE_W-1:0] value;
    input [SAMPLE_W-1:0] amplitude;
    input ideal_zero;
    reg [SAMPLE_W-1:0] magnitude;
    // The deviation fits 12 bits for any amplitude used here
    /* verilator lint_off UNUSEDSIGNAL */
    reg [  SAMPLE_W:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      magnitude  = value[SAMPLE_W-1] ? negate(value) : value;
      difference = {1'b0, magnitude} - {1'b0, amplitude};
      if (ideal_zero) deviation_of = magnitude[SAMPLE_W-1:SAMPLE_W-DEV_W];
      else deviation_of = difference[SAMPLE_W-1:SAMPLE_W-DEV_W];
    end
  endfunction

  wire [`CVT_MOD_W-1:0] mod = cfg[`CVT_CFG_MOD];
  wire bpsk = (mod == `CVT_MOD_BPSK);
  wire [POS_W-1:0] slot_length = bpsk ? SLOT_BPSK : SLOT_QPSK;
  wire [POS_W-1:0] payload_length = bpsk ? PAYLOAD_BPSK : PAYLOAD_QPSK;

  // Input symbol
  reg [STEPS-1:0] step_reg;
  reg [SAMPLE_W-1:0] in_i_reg;
  reg [SAMPLE_W-1:0] in_q_reg;
  reg [TAG_W-1:0] in_tag_i_reg;
  reg [FRAC_W-1:0] in_frac_i_reg;
  reg [TAG_W-1:0] in_tag_q_reg;
  reg [FRAC_W-1:0] in_frac_q_reg;

  always @(posedge clk) begin
    if (!run) begin
      step_reg      <= {STEPS{1'b0}};
      in_i_reg      <= {SAMPLE_W{1'b0}};
      in_q_reg      <= {SAMPLE_W{1'b0}};
      in_tag_i_reg  <= {TAG_W{1'b0}};
      in_frac_i_reg <= {FRAC_W{1'b0}};
      in_tag_q_reg  <= {TAG_W{1'b0}};
      in_frac_q_reg <= {FRAC_W{1'b0}};
    end else begin
      step_reg <= {step_reg[STEPS-2:0], s_valid};
      if (s_valid) begin
        in_i_reg      <= s_i;
        in_q_reg      <= s_q;
        in_tag_i_reg  <= s_tag_i;
        in_frac_i_reg <= s_frac_i;
        in_tag_q_reg  <= s_tag_q;
        in_frac_q_reg <= s_frac_q;
      end
    end
  end

  // Header correlators
  wire                corr_valid;
  wire [METRIC_W-1:0] data_metric;
  wire [         1:0] data_rotation;
  wire                data_shifted;
  wire [METRIC_W-1:0] idle_metric;
  wire [         1:0] idle_rotation;
  wire                idle_shifted;
  wire [METRIC_W-1:0] data_held_metric;
  wire [METRIC_W-1:0] idle_held_metric;
  wire [HEADER_SYMBOLS-1:0] sign_window_i;
  wire [HEADER_SYMBOLS-1:0] sign_window_q;
  wire [HEADER_SYMBOLS-1:0] sign_window_q_last;
  reg  [         1:0] rotation_reg;
  reg                 shifted_reg;

  cvt_fsync_corr u_corr (
      .clk             (clk),
      .rst             (!run),
      .advance         (step_reg[ST_SIGN]),
      .sign_i          (in_i_reg[SAMPLE_W-1]),
      .sign_q          (in_q_reg[SAMPLE_W-1]),
      .mod             (mod),
      .held_rotation   (rotation_reg),
      .held_shifted    (shifted_reg),
      .result_valid    (corr_valid),
      .data_metric     (data_metric),
      .data_rotation   (data_rotation),
      .data_shifted    (data_shifted),
      .idle_metric     (idle_metric),
      .idle_rotation   (idle_rotation),
      .idle_shifted    (idle_shifted),
      .data_held_metric(data_held_metric),
      .idle_held_metric(idle_held_metric),
      .window_i        (sign_window_i),
      .window_q        (sign_window_q),
      .window_q_last   (sign_window_q_last)
  );

  // EVM error terms
  reg  [   DEV_W-1:0] deviation_i_reg;
  reg  [   DEV_W-1:0] deviation_q_reg;
  reg  [   ERR_W-1:0] error_i_reg;
  reg  [   ERR_W-1:0] error_q_reg;
  reg  [   ERR_W-1:0] error_q_last_reg;
  // A square of a 12-bit deviation is at most 2^22
  /* verilator lint_off UNUSEDSIGNAL */
  wire [27:0] square;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SAMPLE_W-1:0] amplitude = bpsk ? AMPLITUDE_BPSK : AMPLITUDE_QPSK;
  wire [   DEV_W-1:0] square_input = step_reg[ST_SQUARE_I] ? deviation_i_reg : deviation_q_reg;

  cvt_mul12x16 u_square (
      .clk(clk),
      .en (1'b1),
      .a  (square_input),
      .b  ({{(16 - DEV_W) {square_input[DEV_W-1]}}, square_input}),
      .p  (square)
  );

  always @(posedge clk) begin
    if (!run) begin
      deviation_i_reg <= {DEV_W{1'b0}};
      deviation_q_reg <= {DEV_W{1'b0}};
      error_i_reg     <= {ERR_W{1'b0}};
      error_q_reg     <= {ERR_W{1'b0}};
    end else begin
      if (step_reg[ST_SIGN]) begin
        deviation_i_reg <= deviation_of(in_i_reg, amplitude, 1'b0);
        deviation_q_reg <= deviation_of(in_q_reg, amplitude, bpsk);
      end
      if (step_reg[ST_ERROR_I]) error_i_reg <= square[ERR_W-1:0];
      if (step_reg[ST_ERROR_Q]) error_q_reg <= square[ERR_W-1:0];
    end
  end

  // Tag and error history
  reg  [ ADDR_W-1:0] write_addr_reg;
  reg  [        3:0] fill_reg;
  reg                stamp_shifted_reg;
  wire [ENTRY_W-1:0] history_rdata;
  wire               history_we = step_reg[ST_ERROR_Q];
  wire               history_re = step_reg[ST_ERROR_Q] || step_reg[ST_STAMP_READ];

  // Entry n - 13 leaves the error windows; the stamp needs entry n - 12, or
  // n - 13 when the Q rail leads.
  wire [ ADDR_W-1:0] oldest_addr = write_addr_reg - HEADER_SYMBOLS;
  wire [ ADDR_W-1:0] header_addr = stamp_shifted_reg ? oldest_addr : oldest_addr + 1'b1;
  wire [ ADDR_W-1:0] read_addr = step_reg[ST_STAMP_READ] ? header_addr : oldest_addr;

  cvt_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(HISTORY_DEPTH)
  ) u_history (
      .clk(clk),
      .we(history_we),
      .waddr(write_addr_reg),
      .wdata({
        in_tag_i_reg, in_frac_i_reg, in_tag_q_reg, in_frac_q_reg, error_i_reg, square[ERR_W-1:0]
      }),
      .re(history_re),
      .raddr(read_addr),
      .rdata(history_rdata)
  );

  // Error windows over the last 13 symbols
  reg [WINDOW_W-1:0] window_i_reg;
  reg [WINDOW_W-1:0] window_q_reg;
  reg [WINDOW_W-1:0] window_q_last_reg;

  wire full_history = (fill_reg >= HEADER_SYMBOLS);
  wire [ERR_W-1:0] leaving_i = full_history ? history_rdata[E_ERR_I-:ERR_W] : {ERR_W{1'b0}};
  wire [ERR_W-1:0] leaving_q = full_history ? history_rdata[E_ERR_Q-:ERR_W] : {ERR_W{1'b0}};

  always @(posedge clk) begin
    if (!run) begin
      window_i_reg      <= {WINDOW_W{1'b0}};
      window_q_reg      <= {WINDOW_W{1'b0}};
      window_q_last_reg <= {WINDOW_W{1'b0}};
    end else if (step_reg[ST_WINDOW]) begin
      window_i_reg      <= window_i_reg + {4'd0, error_i_reg} - {4'd0, leaving_i};
      window_q_reg      <= window_q_reg + {4'd0, error_q_reg} - {4'd0, leaving_q};
      window_q_last_reg <= window_q_reg;
    end
  end

  // Header hits of this symbol
  reg [METRIC_W-1:0] data_metric_reg;
  reg [         1:0] data_rotation_reg;
  reg                data_shifted_reg;
  reg [METRIC_W-1:0] idle_metric_reg;
  reg [         1:0] idle_rotation_reg;
  reg                idle_shifted_reg;
  reg [METRIC_W-1:0] data_held_reg;
  reg [METRIC_W-1:0] idle_held_reg;

  always @(posedge clk) begin
    if (!run) begin
      data_held_reg     <= {METRIC_W{1'b0}};
      idle_held_reg     <= {METRIC_W{1'b0}};
      data_metric_reg   <= {METRIC_W{1'b0}};
      data_rotation_reg <= 2'd0;
      data_shifted_reg  <= 1'b0;
      idle_metric_reg   <= {METRIC_W{1'b0}};
      idle_rotation_reg <= 2'd0;
      idle_shifted_reg  <= 1'b0;
    end else if (corr_valid) begin
      data_held_reg     <= data_held_metric;
      idle_held_reg     <= idle_held_metric;
      data_metric_reg   <= data_metric;
      data_rotation_reg <= data_rotation;
      data_shifted_reg  <= data_shifted;
      idle_metric_reg   <= idle_metric;
      idle_rotation_reg <= idle_rotation;
      idle_shifted_reg  <= idle_shifted;
    end
  end

  wire detect_ready = (fill_reg >= HEADER_SYMBOLS);
  wire data_over_idle = (data_metric_reg > idle_metric_reg);
  wire idle_over_data = (idle_metric_reg > data_metric_reg);
  // BPSK correlates one rail only. Random payload matches 12 of 13 symbols
  // about once a slot, so its search takes a perfect header and its lock
  // threshold sits higher.
  wire [METRIC_W-1:0] threshold_search = bpsk ? THRESHOLD_SEARCH_BPSK : THRESHOLD_SEARCH;
  wire data_strong = detect_ready && data_over_idle && data_metric_reg >= threshold_search;
  wire idle_strong = detect_ready && idle_over_data && idle_metric_reg >= threshold_search;
  wire [METRIC_W-1:0] threshold_lock = bpsk ? THRESHOLD_LOCK_BPSK : THRESHOLD_LOCK;
  wire data_weak = detect_ready && data_over_idle && data_metric_reg >= threshold_lock;
  wire idle_weak = detect_ready && idle_over_data && idle_metric_reg >= threshold_lock;

  // Frame state
  reg [`CVT_LOCK_W-1:0] state_reg;
  reg [POS_W-1:0] pos_reg;
  reg in_data_reg;
  reg [1:0] miss_count_reg;
  reg [2:0] fail_count_reg;
  reg [POS_W-1:0] phase_reg;
  reg [POS_W-1:0] header_phase_reg;
  reg [POS_W-1:0] exclude_phase_reg;
  reg [2:0] exclude_slots_reg;
  reg [CANDIDATES-1:0] candidate_valid_reg;
  reg [CANDIDATES*POS_W-1:0] candidate_phase_reg;
  reg [EVM_W-1:0] evm_err_reg;
  reg [SAMPLE_W-1:0] q_last_reg;

  // Outputs of a decision
  reg sym_valid_reg;
  reg [SAMPLE_W-1:0] sym_i_reg;
  reg [SAMPLE_W-1:0] sym_q_reg;
  reg [INDEX_W-1:0] sym_index_reg;
  reg end_wait_reg;
  reg frame_end_reg;
  reg [EVM_W-1:0] evm_ref_reg;
  reg [EVM_W-1:0] end_evm_err_reg;
  reg [EVM_W-1:0] end_evm_ref_reg;
  reg abort_reg;
  reg ev_discard_reg;
  reg boundary_reg;
  reg ev_frame_reg;
  reg ev_loss_reg;
  reg stamp_pending_reg;

  wire decide = step_reg[ST_DECIDE];
  wire [POS_W-1:0] pos_next = pos_reg + 1'b1;
  wire [POS_W-1:0] phase_next = (phase_reg + 1'b1 == slot_length) ? {POS_W{1'b0}} : phase_reg + 1'b1;
  wire excluded = (exclude_slots_reg != 3'd0) && (phase_next == exclude_phase_reg);
  wire fail_trip = (fail_count_reg >= FAIL_LIMIT);

  // Header search windows
  wire at_nominal = (pos_next == slot_length);
  wire at_early = (pos_next == slot_length - 1'b1);
  wire at_late = (pos_next == slot_length + 1'b1);
  wire search_hit = (data_strong || idle_strong) && !excluded;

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
  wire verify_due = |candidate_due;
  wire verify_data = verify_due && (bpsk ? data_weak : data_strong);
  wire verify_idle = verify_due && (bpsk ? idle_weak : idle_strong);

  // Headers in lock
  // The rotation and pairing of the last header pass at the lock threshold. A
  // different one must reach the search threshold and beat them, because a
  // noisy header can score 14 to 18 at a wrong pairing. A BPSK header one
  // symbol off its slot is held to the lock threshold, not the perfect-header
  // search threshold, since the Barker sidelobes keep its neighbours far below.
  wire [METRIC_W-1:0] threshold_shifted = bpsk ? THRESHOLD_LOCK_BPSK : THRESHOLD_SEARCH;
  wire [METRIC_W-1:0] threshold_held = at_nominal ? threshold_lock : threshold_shifted;
  wire in_window = at_nominal || at_early || at_late;
  wire data_new = data_strong && (data_metric_reg > data_held_reg);
  wire idle_new = idle_strong && (idle_metric_reg > idle_held_reg);
  wire data_kept = detect_ready && data_over_idle && (data_held_reg >= threshold_held);
  wire idle_kept = detect_ready && idle_over_data && (idle_held_reg >= threshold_held);
  wire lock_data = in_window && (data_kept || data_new);
  wire lock_idle = in_window && (idle_kept || idle_new);
  wire payload = (state_reg == LOCKED) && in_data_reg && (pos_next <= payload_length);
  wire last_payload = payload && (pos_next == payload_length);

  reg [SETTLE_W-1:0] settle_count_reg;
  reg settled_reg;

  reg header_data;
  reg header_idle;
  reg [`CVT_LOCK_W-1:0] state_next;

  always @(*) begin
    header_data = 1'b0;
    header_idle = 1'b0;
    state_next  = state_reg;
    case (state_reg)
      SEARCH, VERIFY: begin
        header_data = verify_data && settled_reg;
        header_idle = verify_idle && settled_reg;
        if (header_data || header_idle) state_next = LOCKED;
        else if (candidate_kept != {CANDIDATES{1'b0}} || search_hit) state_next = VERIFY;
        else state_next = SEARCH;
      end
      default: begin
        if (fail_trip) begin
          state_next = SEARCH;
        end else begin
          header_data = lock_data;
          header_idle = lock_idle;
          if (at_late && !header_data && !header_idle && miss_count_reg + 1'b1 == MISS_LIMIT) begin
            state_next = SEARCH;
          end
        end
      end
    endcase
  end

  wire header = header_data || header_idle;
  // Every return to search is a loss of lock, including the one after four
  // failing frames, because the frame it abandons already has a sequence number.
  wire lost = (state_reg == LOCKED) && (state_next == SEARCH);
  wire data_in_lock = header_data && (state_next == LOCKED);

  // Rotation and pairing of the header taken
  wire held_choice = (state_reg == LOCKED) && !(header_data ? data_new : idle_new);
  wire held_negative_i = (rotation_reg == 2'd1) || (rotation_reg == 2'd2);
  wire [1:0] held_rotation = bpsk ? {held_negative_i, 1'b0} : rotation_reg;
  wire held_shifted = (mod == `CVT_MOD_OQPSK) && shifted_reg;
  wire free_shifted = header_data ? data_shifted_reg : idle_shifted_reg;
  wire [1:0] free_rotation = header_data ? data_rotation_reg : idle_rotation_reg;
  wire chosen_shifted = held_choice ? held_shifted : free_shifted;
  wire [1:0] chosen_rotation = held_choice ? held_rotation : free_rotation;

  // Split header at the nominal position, ready by the late position's decision
  wire split_found;

  cvt_fsync_split u_split (
      .clk          (clk),
      .rst          (!run),
      .start        (decide && (state_reg == LOCKED) && at_nominal),
      .bpsk         (bpsk),
      .held_rotation(rotation_reg),
      .held_shifted (held_shifted),
      .window_i     (sign_window_i),
      .window_q     (sign_window_q),
      .window_q_last(sign_window_q_last),
      .found        (split_found)
  );

  // Loop settling
  // Lock is declared no earlier than 512 symbols after reset, a signal step or
  // a loss of lock, and no earlier than 320 symbols after the coarse loop's
  // first acquisition block, which restarts the timing loop's gear. The timing
  // loop's first large steps would otherwise fall in the first frame taken in
  // lock and spoil its stamp. A header verified before then stays a candidate
  // for the next slot.
  always @(posedge clk) begin
    if (!run) begin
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
  // Three slots after the wait without a lock the loops are restarted as on
  // a loss. Only a step or a loss restarts them otherwise, and a coarse loop
  // still holding the frequency of an earlier signal may keep every header
  // of a new one below the search threshold, so the port would never lock.
  reg [UNLOCKED_W-1:0] unlocked_count_reg;
  reg restart_request_reg;
  wire [UNLOCKED_W-1:0] unlocked_last = bpsk ? UNLOCKED_BPSK : UNLOCKED_QPSK;
  wire unlocked_expired = decide && settled_reg && (state_reg != LOCKED) &&
      (state_next != LOCKED) && (unlocked_count_reg == unlocked_last);

  always @(posedge clk) begin
    if (!run) begin
      unlocked_count_reg  <= {UNLOCKED_W{1'b0}};
      restart_request_reg <= 1'b0;
    end else begin
      restart_request_reg <= unlocked_expired;
      if (!settled_reg || state_reg == LOCKED || unlocked_expired) begin
        unlocked_count_reg <= {UNLOCKED_W{1'b0}};
      end else if (decide) begin
        unlocked_count_reg <= unlocked_count_reg + 1'b1;
      end
    end
  end

  // Derotation into the transmitter's frame
  reg  [SAMPLE_W-1:0] out_i;
  reg  [SAMPLE_W-1:0] out_q;
  wire [SAMPLE_W-1:0] pair_q = shifted_reg ? q_last_reg : in_q_reg;

  always @(*) begin
    case (rotation_reg)
      2'd0: begin
        out_i = in_i_reg;
        out_q = in_q_reg;
      end
      2'd1: begin
        out_i = pair_q;
        out_q = negate(in_i_reg);
      end
      2'd2: begin
        out_i = negate(in_i_reg);
        out_q = negate(in_q_reg);
      end
      default: begin
        out_i = negate(pair_q);
        out_q = in_i_reg;
      end
    endcase
  end

  // Frame close
  // A frame waits from its last payload symbol for the next header found in
  // lock, across up to two missing headers, which leave the held rotation as
  // it was. A header that turns the held rotation by 180 degrees at the same
  // pairing discards it, and any other header closes it, as does a missing
  // header split by a half turn, whose first symbols still show the held
  // rotation. A lock that ends first (third miss or fourth failure) discards
  // it with the loss, because no header will ever confirm its rotation. Only
  // the half turn is discarded, because it alone can leave a codeword, and a
  // carrier that still drifts during acquisition moves the rotation a quarter
  // turn at a time. The frame's EVM sums are kept for the close, because a
  // data header in the same step starts the next frame's sums.
  wire half_turn = !held_choice && (chosen_rotation == (held_rotation ^ 2'd2)) &&
      (chosen_shifted == held_shifted);
  wire miss_final = at_late && (miss_count_reg + 1'b1 == MISS_LIMIT);
  wire split_confirm = at_late && !header && !fail_trip && split_found;
  wire end_resolve = decide && end_wait_reg && (state_reg == LOCKED) &&
      (fail_trip || header || miss_final || split_confirm);
  wire end_discard = header ? half_turn : !split_confirm;
  wire end_turned = header && half_turn;

  wire [ERR_W-1:0] pair_error_q = shifted_reg ? error_q_last_reg : error_q_reg;
  wire [WINDOW_W-1:0] header_window_q = chosen_shifted ? window_q_last_reg : window_q_reg;

  integer n;

  always @(posedge clk) begin
    if (!run) begin
      state_reg           <= SEARCH;
      pos_reg             <= {POS_W{1'b0}};
      in_data_reg         <= 1'b0;
      rotation_reg        <= 2'd0;
      shifted_reg         <= 1'b0;
      miss_count_reg      <= 2'd0;
      phase_reg           <= {POS_W{1'b0}};
      header_phase_reg    <= {POS_W{1'b0}};
      exclude_phase_reg   <= {POS_W{1'b0}};
      exclude_slots_reg   <= 3'd0;
      candidate_valid_reg <= {CANDIDATES{1'b0}};
      candidate_phase_reg <= {(CANDIDATES * POS_W) {1'b0}};
      evm_err_reg         <= {EVM_W{1'b0}};
      q_last_reg          <= {SAMPLE_W{1'b0}};
      error_q_last_reg    <= {ERR_W{1'b0}};
      fill_reg            <= 4'd0;
      write_addr_reg      <= {ADDR_W{1'b0}};
      stamp_shifted_reg   <= 1'b0;
      sym_valid_reg       <= 1'b0;
      sym_i_reg           <= {SAMPLE_W{1'b0}};
      sym_q_reg           <= {SAMPLE_W{1'b0}};
      sym_index_reg       <= {INDEX_W{1'b0}};
      end_wait_reg        <= 1'b0;
      frame_end_reg       <= 1'b0;
      end_evm_err_reg     <= {EVM_W{1'b0}};
      end_evm_ref_reg     <= {EVM_W{1'b0}};
      ev_discard_reg      <= 1'b0;
      abort_reg           <= 1'b0;
      boundary_reg        <= 1'b0;
      ev_frame_reg        <= 1'b0;
      ev_loss_reg         <= 1'b0;
      stamp_pending_reg   <= 1'b0;
      evm_ref_reg         <= {EVM_W{1'b0}};
    end else begin
      sym_valid_reg  <= 1'b0;
      abort_reg      <= 1'b0;
      boundary_reg   <= 1'b0;
      ev_frame_reg   <= 1'b0;
      ev_loss_reg    <= 1'b0;
      frame_end_reg  <= 1'b0;
      ev_discard_reg <= 1'b0;
      if (step_reg[ST_STAMP_OUT]) begin
        stamp_pending_reg <= 1'b0;
        write_addr_reg    <= write_addr_reg + 1'b1;
        if (fill_reg != 4'hF) fill_reg <= fill_reg + 1'b1;
      end

      if (decide) begin
        state_reg        <= state_next;
        q_last_reg       <= in_q_reg;
        error_q_last_reg <= error_q_reg;

        // Slot phase and the barred position
        phase_reg        <= phase_next;
        if (excluded) exclude_slots_reg <= exclude_slots_reg - 1'b1;

        if (state_reg != LOCKED) begin
          candidate_valid_reg <= candidate_kept;
          if (search_hit && !(header_data || header_idle)) begin
            candidate_valid_reg <= candidate_kept | candidate_slot;
            for (n = 0; n < CANDIDATES; n = n + 1) begin
              if (candidate_slot[n]) candidate_phase_reg[n*POS_W+:POS_W] <= phase_next;
            end
          end
        end
        if (state_next == LOCKED || state_next == SEARCH) candidate_valid_reg <= {CANDIDATES{1'b0}};

        // Payload of a data frame
        if (payload && !fail_trip) begin
          sym_valid_reg <= 1'b1;
          sym_i_reg     <= out_i;
          sym_q_reg     <= out_q;
          sym_index_reg <= pos_reg[INDEX_W-1:0];
          evm_err_reg   <= evm_err_reg + {9'd0, error_i_reg} + {9'd0, pair_error_q};
          if (last_payload) begin
            end_wait_reg <= 1'b1;
            in_data_reg  <= 1'b0;
          end
        end
        if (state_reg == LOCKED && state_next == LOCKED && pos_next == payload_length)
          boundary_reg <= 1'b1;

        if (header) begin
          pos_reg          <= {POS_W{1'b0}};
          header_phase_reg <= phase_next;
          rotation_reg     <= chosen_rotation;
          shifted_reg      <= chosen_shifted;
          miss_count_reg   <= 2'd0;
          in_data_reg      <= data_in_lock;
          if (data_in_lock) begin
            evm_err_reg       <= {{(EVM_W - WINDOW_W) {1'b0}}, window_i_reg} +
                {{(EVM_W - WINDOW_W) {1'b0}}, header_window_q};
            evm_ref_reg <= bpsk ? EVM_REF_BPSK : EVM_REF_QPSK;
            stamp_pending_reg <= 1'b1;
            stamp_shifted_reg <= chosen_shifted;
            ev_frame_reg <= 1'b1;
          end
        end else if (state_reg == LOCKED && at_late) begin
          // Missing header: keep the slot grid of the nominal position
          pos_reg        <= 9'd1;
          miss_count_reg <= miss_count_reg + 1'b1;
          in_data_reg    <= 1'b0;
        end else begin
          pos_reg <= pos_next;
        end

        if (state_reg == LOCKED && state_next == SEARCH) begin
          in_data_reg <= 1'b0;
          abort_reg   <= in_data_reg;
          ev_loss_reg <= lost;
          if (fail_trip) begin
            // The failing header position stays barred for a few slots so the
            // search can find the true header first.
            exclude_phase_reg <= header_phase_reg;
            exclude_slots_reg <= EXCLUDE_SLOTS;
          end
        end
        if (state_next == LOCKED && state_reg != LOCKED) exclude_slots_reg <= 3'd0;

        // Close of the frame that waited for this header
        if (end_resolve) begin
          end_wait_reg    <= 1'b0;
          end_evm_err_reg <= evm_err_reg;
          end_evm_ref_reg <= evm_ref_reg;
          if (end_discard) abort_reg <= 1'b1;
          else frame_end_reg <= 1'b1;
          ev_discard_reg <= end_turned;
        end
      end
    end
  end

  // Decoder results
  // A frame queued before this lock began can report after it, so as many
  // results as were outstanding at the lock are skipped. The decoder finishes
  // its frames through a cleared enable, so the outstanding count is reset by
  // rst alone.
  reg [PENDING_W-1:0] pending_reg;
  reg [PENDING_W-1:0] stale_reg;

  wire lock_entry = decide && (state_reg != LOCKED) && (state_next == LOCKED);
  wire [PENDING_W-1:0] pending_next = pending_reg + {{(PENDING_W - 1) {1'b0}}, result_queued} -
      {{(PENDING_W - 1) {1'b0}}, result_valid};
  wire result_counted = result_valid && (stale_reg == {PENDING_W{1'b0}}) && (state_reg == LOCKED);

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {PENDING_W{1'b0}};
      stale_reg   <= {PENDING_W{1'b0}};
    end else begin
      pending_reg <= pending_next;
      if (lock_entry) stale_reg <= pending_next;
      else if (result_valid && stale_reg != {PENDING_W{1'b0}}) stale_reg <= stale_reg - 1'b1;
    end
  end

  // Failures in a row
  // A frame discarded after a half turn counts as failed when it is
  // discarded, because it is never decoded. A carrier that keeps turning would
  // otherwise have every frame discarded and the lock would never end.
  wire discard_counted = end_resolve && end_turned;
  wire result_failed = result_counted && !result_ok;
  wire [2:0] fail_sum = fail_count_reg + {2'd0, result_failed} + {2'd0, discard_counted};

  always @(posedge clk) begin
    if (!run) begin
      fail_count_reg <= 3'd0;
    end else if (lock_entry) begin
      fail_count_reg <= 3'd0;
    end else if (decide && state_reg == LOCKED && fail_trip) begin
      fail_count_reg <= 3'd0;
    end else if (result_counted && result_ok) begin
      fail_count_reg <= {2'd0, discard_counted};
    end else if (result_failed || discard_counted) begin
      fail_count_reg <= (fail_sum > FAIL_LIMIT) ? FAIL_LIMIT : fail_sum;
    end
  end

  // Arrival time
  reg [SINCE_W-1:0] since_set_reg;
  reg now_bit_reg;
  reg [TAG_W-1:0] stamp_low_reg;
  reg [FRAC_W-1:0] stamp_frac_reg;
  reg [`CVT_TIME_W-1:0] now_reg;
  reg [HALF_W-1:0] now_high_reg;
  reg [TAG_W-1:0] age_reg;
  reg borrow_reg;
  reg [SINCE_W-1:0] since_snap_reg;
  reg frame_start_reg;
  reg [`CVT_STAMP_W-1:0] frame_stamp_reg;
  reg frame_tset_reg;

  wire [TAG_W-1:0] header_tag = stamp_shifted_reg ? history_rdata[E_TAG_Q-:TAG_W] : history_rdata[E_TAG_I-:TAG_W];
  wire [FRAC_W-1:0] header_frac = stamp_shifted_reg ? history_rdata[E_FRAC_Q-:FRAC_W] : history_rdata[E_FRAC_I-:FRAC_W];
  wire [HALF_W-1:0] now_low = now_reg[HALF_W-1:0];

  // Strobes since the last time set, counted by the time base's low bit
  always @(posedge clk) begin
    if (!run) begin
      since_set_reg <= {SINCE_W{1'b1}};
      now_bit_reg   <= 1'b0;
    end else begin
      now_bit_reg <= time_now[0];
      if (time_set_event) since_set_reg <= {SINCE_W{1'b0}};
      else if (time_now[0] != now_bit_reg && since_set_reg != {SINCE_W{1'b1}})
        since_set_reg <= since_set_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!run) begin
      stamp_low_reg   <= {TAG_W{1'b0}};
      stamp_frac_reg  <= {FRAC_W{1'b0}};
      now_reg         <= {`CVT_TIME_W{1'b0}};
      now_high_reg    <= {HALF_W{1'b0}};
      age_reg         <= {TAG_W{1'b0}};
      borrow_reg      <= 1'b0;
      since_snap_reg  <= {SINCE_W{1'b0}};
      frame_start_reg <= 1'b0;
      frame_stamp_reg <= {`CVT_STAMP_W{1'b0}};
      frame_tset_reg  <= 1'b0;
    end else begin
      frame_start_reg <= 1'b0;
      // The time base is taken a step ahead of the tag, so that the long route
      // from the time base ends in a register before the subtraction.
      if (step_reg[ST_STAMP_READ] && stamp_pending_reg) begin
        now_reg        <= time_now;
        since_snap_reg <= time_set_event ? {SINCE_W{1'b0}} : since_set_reg;
      end
      if (step_reg[ST_STAMP_EXTEND] && stamp_pending_reg) begin
        stamp_low_reg  <= header_tag;
        stamp_frac_reg <= header_frac;
        now_high_reg   <= now_reg[`CVT_TIME_W-1:HALF_W];
        age_reg        <= now_low - header_tag;
        borrow_reg     <= header_tag > now_low;
      end
      if (step_reg[ST_STAMP_OUT] && stamp_pending_reg && in_data_reg) begin
        frame_start_reg <= 1'b1;
        frame_stamp_reg <= {
          now_high_reg - {{(HALF_W - 1) {1'b0}}, borrow_reg}, stamp_low_reg, stamp_frac_reg
        };
        // A tag older than the last time set was taken on the old count
        frame_tset_reg <= age_reg > {{(TAG_W - SINCE_W) {1'b0}}, since_snap_reg};
      end
    end
  end

  assign sym_valid       = sym_valid_reg;
  assign sym_i           = sym_i_reg;
  assign sym_q           = sym_q_reg;
  assign sym_index       = sym_index_reg;
  assign frame_start     = frame_start_reg;
  assign frame_stamp     = frame_stamp_reg;
  assign frame_tset      = frame_tset_reg;
  assign frame_end       = frame_end_reg;
  assign frame_evm_err   = end_evm_err_reg;
  assign frame_evm_ref   = end_evm_ref_reg;
  assign frame_abort     = abort_reg;
  assign frame_boundary  = boundary_reg;
  assign lock_state      = state_reg;
  assign restart_request = restart_request_reg;
  assign ev_frame        = ev_frame_reg;
  assign ev_loss         = ev_loss_reg;
  assign ev_discard      = ev_discard_reg;

endmodule

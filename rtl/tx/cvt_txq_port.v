`include "cvt_defs.vh"

// One port of the transmit queue, with the packet ingest and a ring of three
// frame slots. The slot at the fill pointer takes a packet's words, and a good
// packet then waits there for the encoder and stays until the modulator takes
// the coded frame. Each slot goes free, fill, wait, code, done and back to
// free, and the grant, parity and head pointers follow the ring in order, so
// frames keep their order and an encoder result always finds its slot.

module cvt_txq_port (
    input wire clk,
    input wire rst,
    input wire enable,

    input wire [  `CVT_MOD_W-1:0] cfg_mod,
    input wire [`CVT_LOG2F_W-1:0] cfg_log2f,
    input wire [ `CVT_TIME_W-1:0] time_now,
    input wire                    time_set_event,

    input  wire [31:0] s_axis_tdata,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire        s_axis_tlast,

    output wire                        enc_request,
    input  wire                        enc_grant,
    output wire [  `CVT_INFO_BITS-1:0] enc_info,
    input  wire                        enc_done,
    input  wire [`CVT_PARITY_BITS-1:0] enc_parity,

    output wire                       m_frame_valid,
    input  wire                       m_frame_ready,
    output wire [`CVT_FRAME_BITS-1:0] m_frame_bits,
    output wire [    `CVT_TIME_W-1:0] m_frame_launch,
    output wire [     `CVT_MOD_W-1:0] m_frame_mod,
    output wire [   `CVT_LOG2F_W-1:0] m_frame_log2f,

    output wire       ev_malformed,
    output wire [3:0] ev_refused_count
);

  `include "cvt_lead.vh"

  localparam INFO_W = `CVT_INFO_BITS;
  localparam PARITY_W = `CVT_PARITY_BITS;
  localparam TIME_W = `CVT_TIME_W;
  localparam HALF_W = TIME_W / 2;
  localparam MOD_W = `CVT_MOD_W;
  localparam LOG2F_W = `CVT_LOG2F_W;
  localparam LEAD_W = 16;

  // The ingest test asks for LEAD plus this margin, which leaves time to code
  // and queue the frame before its compare value is due.
  localparam [LEAD_W-1:0] LEAD_MARGIN = 16'd8;
  localparam COUNT_W = 4;
  localparam JOB_W = 2;

  // Packet words
  localparam WORD_W = 3;
  localparam [WORD_W-1:0] WORD_LAUNCH_LOW = 3'd0;
  localparam [WORD_W-1:0] WORD_LAUNCH_HIGH = 3'd1;
  localparam integer WORDS = `CVT_TX_WORDS;
  localparam [WORD_W-1:0] WORD_LAST = WORDS[WORD_W-1:0] - 1'b1;
  localparam LAST_INFO_W = INFO_W - 32 * (`CVT_TX_PAYLOAD_WORDS - 1);

  // Slots
  localparam SLOTS = 3;
  localparam SLOT_W = 2;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOTS - 1;
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] SLOT_FREE = 3'd0;
  localparam [STATE_W-1:0] SLOT_FILL = 3'd1;
  localparam [STATE_W-1:0] SLOT_WAIT = 3'd2;
  localparam [STATE_W-1:0] SLOT_CODE = 3'd3;
  localparam [STATE_W-1:0] SLOT_DONE = 3'd4;

  function automatic [SLOT_W-1:0] slot_after;
    input [SLOT_W-1:0] slot;
    begin
      slot_after = (slot == SLOT_LAST) ? {SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  reg     [        SLOT_W-1:0] fill_ptr_reg;
  reg     [        SLOT_W-1:0] grant_ptr_reg;
  reg     [        SLOT_W-1:0] parity_ptr_reg;
  reg     [        SLOT_W-1:0] head_ptr_reg;
  reg     [        WORD_W-1:0] word_reg;
  reg                          skip_reg;
  reg                          tainted_reg;
  reg     [         JOB_W-1:0] dead_reg;
  reg                          late_reg;

  wire    [ SLOTS*STATE_W-1:0] state_flat;
  wire    [  SLOTS*TIME_W-1:0] launch_flat;
  wire    [   SLOTS*MOD_W-1:0] mod_flat;
  wire    [ SLOTS*LOG2F_W-1:0] log2f_flat;
  wire    [  SLOTS*INFO_W-1:0] info_flat;
  wire    [SLOTS*PARITY_W-1:0] parity_flat;

  // Slot views at the pointers
  reg     [       STATE_W-1:0] fill_state;
  reg     [       STATE_W-1:0] grant_state;
  reg     [       STATE_W-1:0] head_state;
  reg     [        HALF_W-1:0] fill_launch_low;
  reg     [         MOD_W-1:0] fill_mod;
  reg     [       LOG2F_W-1:0] fill_log2f;
  reg     [        INFO_W-1:0] grant_info;
  reg     [        TIME_W-1:0] head_launch;
  reg     [         MOD_W-1:0] head_mod;
  reg     [       LOG2F_W-1:0] head_log2f;
  reg     [        INFO_W-1:0] head_info;
  reg     [      PARITY_W-1:0] head_parity;
  reg     [       COUNT_W-1:0] busy_count;
  reg     [       COUNT_W-1:0] queued_count;
  reg     [         JOB_W-1:0] code_count;

  integer                      k;
  always @(*) begin
    fill_state      = SLOT_FREE;
    grant_state     = SLOT_FREE;
    head_state      = SLOT_FREE;
    fill_launch_low = {HALF_W{1'b0}};
    fill_mod        = {MOD_W{1'b0}};
    fill_log2f      = {LOG2F_W{1'b0}};
    grant_info      = {INFO_W{1'b0}};
    head_launch     = {TIME_W{1'b0}};
    head_mod        = {MOD_W{1'b0}};
    head_log2f      = {LOG2F_W{1'b0}};
    head_info       = {INFO_W{1'b0}};
    head_parity     = {PARITY_W{1'b0}};
    busy_count      = {COUNT_W{1'b0}};
    queued_count    = {COUNT_W{1'b0}};
    code_count      = {JOB_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (fill_ptr_reg == k[SLOT_W-1:0]) begin
        fill_state      = state_flat[k*STATE_W+:STATE_W];
        fill_launch_low = launch_flat[k*TIME_W+:HALF_W];
        fill_mod        = mod_flat[k*MOD_W+:MOD_W];
        fill_log2f      = log2f_flat[k*LOG2F_W+:LOG2F_W];
      end
      if (grant_ptr_reg == k[SLOT_W-1:0]) begin
        grant_state = state_flat[k*STATE_W+:STATE_W];
        grant_info  = info_flat[k*INFO_W+:INFO_W];
      end
      if (head_ptr_reg == k[SLOT_W-1:0]) begin
        head_state  = state_flat[k*STATE_W+:STATE_W];
        head_launch = launch_flat[k*TIME_W+:TIME_W];
        head_mod    = mod_flat[k*MOD_W+:MOD_W];
        head_log2f  = log2f_flat[k*LOG2F_W+:LOG2F_W];
        head_info   = info_flat[k*INFO_W+:INFO_W];
        head_parity = parity_flat[k*PARITY_W+:PARITY_W];
      end
      if (state_flat[k*STATE_W+:STATE_W] != SLOT_FREE) begin
        busy_count = busy_count + 1'b1;
      end
      if (state_flat[k*STATE_W+:STATE_W] >= SLOT_WAIT) begin
        queued_count = queued_count + 1'b1;
      end
      if (state_flat[k*STATE_W+:STATE_W] == SLOT_CODE) begin
        code_count = code_count + 1'b1;
      end
    end
  end

  // Ingest
  // A disabled port is held flushed. The set refuses every queued frame at
  // once and marks the frame being assembled, which is refused when complete.
  wire flush = !enable;
  wire ingest_open = (fill_state == SLOT_FREE) || (fill_state == SLOT_FILL);
  wire beat = s_axis_tvalid && s_axis_tready;
  wire word_beat = beat && !skip_reg;
  wire last_word = (word_reg == WORD_LAST);
  wire padding_ok = (s_axis_tdata & `CVT_TX_PAD_MASK) == 32'd0;
  wire packet_short = word_beat && s_axis_tlast && !last_word;
  wire packet_long = word_beat && last_word && !s_axis_tlast;
  wire padding_bad = word_beat && last_word && s_axis_tlast && !padding_ok;
  wire malformed = packet_short || packet_long || padding_bad;
  wire complete = word_beat && last_word && s_axis_tlast && padding_ok;
  wire refuse_complete = complete && (tainted_reg || time_set_event || late_reg);
  wire accept_complete = complete && !refuse_complete;
  wire packet_end = word_beat && (s_axis_tlast || last_word);
  wire launch_high_beat = word_beat && (word_reg == WORD_LAUNCH_HIGH);

  assign s_axis_tready = enable && !rst && (skip_reg || ingest_open);

  always @(posedge clk) begin
    if (rst || flush) begin
      word_reg    <= {WORD_W{1'b0}};
      skip_reg    <= 1'b0;
      tainted_reg <= 1'b0;
    end else begin
      if (word_beat) begin
        word_reg <= packet_end ? {WORD_W{1'b0}} : word_reg + 1'b1;
      end
      if (packet_long) begin
        skip_reg <= 1'b1;
      end else if (beat && skip_reg && s_axis_tlast) begin
        skip_reg <= 1'b0;
      end
      if (packet_end) begin
        tainted_reg <= 1'b0;
      end else if (time_set_event && (word_beat || fill_state == SLOT_FILL)) begin
        tainted_reg <= 1'b1;
      end
    end
  end

  // Launch check, stage 1: the low half of launch - time_now, and the high
  // word and time of the launch-high beat held for the next cycle. The check
  // runs against time_now of that beat, and its result is ready long before
  // the packet's last word.
  reg [HALF_W-1:0] check_low_reg;
  reg              check_borrow_reg;
  reg [HALF_W-1:0] launch_high_reg;
  reg [HALF_W-1:0] time_high_reg;
  reg [HALF_W-1:0] check_high_reg;
  reg              check_high_valid_reg;
  reg              check_valid_reg;

  always @(posedge clk) begin
    if (launch_high_beat) begin
      {check_borrow_reg, check_low_reg} <= {1'b0, fill_launch_low} - {1'b0, time_now[HALF_W-1:0]};
      launch_high_reg <= s_axis_tdata;
      time_high_reg <= time_now[TIME_W-1:HALF_W];
    end
  end

  // Launch check, stage 2: the high half
  always @(posedge clk) begin
    if (check_high_valid_reg) begin
      check_high_reg <= launch_high_reg - time_high_reg;
    end
  end

  // Launch check, stage 3: late when the difference is negative or below the minimum lead
  wire [HALF_W-1:0] check_high = check_high_reg - {{(HALF_W - 1) {1'b0}}, check_borrow_reg};
  wire check_high_zero = (check_high_reg == {{(HALF_W - 1) {1'b0}}, check_borrow_reg});
  wire [LEAD_W-1:0] lead = cvt_lead(fill_mod, fill_log2f) + LEAD_MARGIN;
  wire check_low_below = (check_low_reg[HALF_W-1:LEAD_W] == {(HALF_W - LEAD_W) {1'b0}}) &&
      (check_low_reg[LEAD_W-1:0] < lead);

  always @(posedge clk) begin
    if (rst) begin
      check_high_valid_reg <= 1'b0;
      check_valid_reg      <= 1'b0;
      late_reg             <= 1'b0;
    end else begin
      check_high_valid_reg <= launch_high_beat;
      check_valid_reg      <= check_high_valid_reg;
      if (check_valid_reg) begin
        late_reg <= check_high[HALF_W-1] || (check_high_zero && check_low_below);
      end
    end
  end

  // Encoder jobs
  // Jobs of a flushed frame still come back. They are older than any later
  // job of the port, so the first dead_reg results are dropped.
  wire cancel = flush || time_set_event;
  wire done_dead = enc_done && (dead_reg != {JOB_W{1'b0}});
  wire done_live = enc_done && (dead_reg == {JOB_W{1'b0}});
  wire [JOB_W-1:0] cancelled_jobs = code_count - {{(JOB_W - 1) {1'b0}}, done_live};
  wire [    JOB_W-1:0] dead_next = dead_reg - {{(JOB_W - 1) {1'b0}}, done_dead} +
      (cancel ? cancelled_jobs : {JOB_W{1'b0}});

  assign enc_request = enable && !rst && !time_set_event && (grant_state == SLOT_WAIT);
  assign enc_info    = grant_info;

  always @(posedge clk) begin
    if (rst) begin
      dead_reg <= {JOB_W{1'b0}};
    end else begin
      dead_reg <= dead_next;
    end
  end

  // Head of the queue
  // Nothing leaves in the cycle of a time set, so the set refuses every
  // frame still here.
  wire pop = m_frame_valid && m_frame_ready;

  assign m_frame_valid  = enable && !rst && !time_set_event && (head_state == SLOT_DONE);
  assign m_frame_bits   = {1'b0, head_parity, head_info};
  assign m_frame_launch = head_launch;
  assign m_frame_mod    = head_mod;
  assign m_frame_log2f  = head_log2f;

  // Pointers
  always @(posedge clk) begin
    if (rst || flush) begin
      fill_ptr_reg   <= {SLOT_W{1'b0}};
      grant_ptr_reg  <= {SLOT_W{1'b0}};
      parity_ptr_reg <= {SLOT_W{1'b0}};
      head_ptr_reg   <= {SLOT_W{1'b0}};
    end else if (time_set_event) begin
      grant_ptr_reg  <= fill_ptr_reg;
      parity_ptr_reg <= fill_ptr_reg;
      head_ptr_reg   <= fill_ptr_reg;
    end else begin
      if (accept_complete) begin
        fill_ptr_reg <= slot_after(fill_ptr_reg);
      end
      if (enc_grant) begin
        grant_ptr_reg <= slot_after(grant_ptr_reg);
      end
      if (done_live) begin
        parity_ptr_reg <= slot_after(parity_ptr_reg);
      end
      if (pop) begin
        head_ptr_reg <= slot_after(head_ptr_reg);
      end
    end
  end

  // Slots
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      reg [STATE_W-1:0] state_reg;
      reg [TIME_W-1:0] launch_reg;
      reg [MOD_W-1:0] mod_reg;
      reg [LOG2F_W-1:0] log2f_reg;
      reg [INFO_W-1:0] info_reg;
      reg [PARITY_W-1:0] parity_reg;

      wire at_fill = (fill_ptr_reg == slot);
      wire at_grant = (grant_ptr_reg == slot);
      wire at_parity = (parity_ptr_reg == slot);
      wire at_head = (head_ptr_reg == slot);
      wire                queued = (state_reg == SLOT_WAIT) || (state_reg == SLOT_CODE) ||
          (state_reg == SLOT_DONE);

      always @(posedge clk) begin
        if (rst || flush) begin
          state_reg <= SLOT_FREE;
        end else if (time_set_event && queued) begin
          state_reg <= SLOT_FREE;
        end else begin
          case (state_reg)
            SLOT_FREE: begin
              if (at_fill && word_beat && !packet_end) begin
                state_reg <= SLOT_FILL;
              end
            end
            SLOT_FILL: begin
              if (at_fill && accept_complete) begin
                state_reg <= SLOT_WAIT;
              end else if (at_fill && packet_end) begin
                state_reg <= SLOT_FREE;
              end
            end
            SLOT_WAIT: begin
              if (at_grant && enc_grant) begin
                state_reg <= SLOT_CODE;
              end
            end
            SLOT_CODE: begin
              if (at_parity && done_live) begin
                state_reg <= SLOT_DONE;
              end
            end
            SLOT_DONE: begin
              if (at_head && pop) begin
                state_reg <= SLOT_FREE;
              end
            end
            default: state_reg <= SLOT_FREE;
          endcase
        end
      end

      // Packet words into the slot
      always @(posedge clk) begin
        if (at_fill && word_beat) begin
          case (word_reg)
            WORD_LAUNCH_LOW: begin
              launch_reg[HALF_W-1:0] <= s_axis_tdata;
              mod_reg                <= cfg_mod;
              log2f_reg              <= cfg_log2f;
            end
            WORD_LAUNCH_HIGH: launch_reg[TIME_W-1:HALF_W] <= s_axis_tdata;
            3'd2: info_reg[0+:32] <= s_axis_tdata;
            3'd3: info_reg[32+:32] <= s_axis_tdata;
            3'd4: info_reg[64+:32] <= s_axis_tdata;
            3'd5: info_reg[96+:32] <= s_axis_tdata;
            3'd6: info_reg[128+:32] <= s_axis_tdata;
            default: info_reg[160+:LAST_INFO_W] <= s_axis_tdata[LAST_INFO_W-1:0];
          endcase
        end
      end

      always @(posedge clk) begin
        if (at_parity && done_live) begin
          parity_reg <= enc_parity;
        end
      end

      assign state_flat[slot*STATE_W+:STATE_W]    = state_reg;
      assign launch_flat[slot*TIME_W+:TIME_W]     = launch_reg;
      assign mod_flat[slot*MOD_W+:MOD_W]          = mod_reg;
      assign log2f_flat[slot*LOG2F_W+:LOG2F_W]    = log2f_reg;
      assign info_flat[slot*INFO_W+:INFO_W]       = info_reg;
      assign parity_flat[slot*PARITY_W+:PARITY_W] = parity_reg;
    end
  endgenerate

  // Events
  // Refusals of one cycle are counted together, so a flush counts every
  // frame it discards.
  reg [COUNT_W-1:0] refused_next;
  reg [COUNT_W-1:0] ev_refused_reg;
  reg               ev_malformed_reg;

  always @(*) begin
    if (flush) begin
      refused_next = busy_count;
    end else if (time_set_event) begin
      refused_next = queued_count + {{(COUNT_W - 1) {1'b0}}, refuse_complete};
    end else begin
      refused_next = {{(COUNT_W - 1) {1'b0}}, refuse_complete};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ev_refused_reg   <= {COUNT_W{1'b0}};
      ev_malformed_reg <= 1'b0;
    end else begin
      ev_refused_reg   <= refused_next;
      ev_malformed_reg <= malformed;
    end
  end

  assign ev_malformed     = ev_malformed_reg;
  assign ev_refused_count = ev_refused_reg;

endmodule

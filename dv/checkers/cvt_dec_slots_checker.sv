// LLR slot assertions for legal state changes, one filling slot per port and drops only when full

module cvt_dec_slots_checker #(
    parameter NUM_PORTS = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic [  NUM_PORTS-1:0] rx_enable,
    input logic [  NUM_PORTS-1:0] llr_start,
    input logic [  NUM_PORTS-1:0] job_push,
    input logic [  NUM_PORTS-1:0] job_slot,
    input logic                   take_valid,
    input logic [            1:0] take_port,
    input logic                   take_slot,
    input logic                   release_valid,
    input logic [            1:0] load_port_reg,
    input logic                   load_slot_reg,
    input logic [  NUM_PORTS-1:0] ev_overflow,
    input logic [NUM_PORTS*4-1:0] slot_state
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FILLING = 2'd1;
  localparam logic [1:0] SLOT_QUEUED = 2'd2;
  localparam logic [1:0] SLOT_DECODING = 2'd3;

  // Out-of-range ports read as unknown, so every check on them fails
  function automatic logic [1:0] state_of(input logic [NUM_PORTS*4-1:0] states, input int port,
                                          input int slot);
    if (port >= NUM_PORTS) return 2'bxx;
    return states[(port*2+slot)*2+:2];
  endfunction

  // Previous cycle, kept in registers so that every check below is a one-cycle implication
  logic [NUM_PORTS*4-1:0] state_prev_reg;
  logic take_prev_reg;
  logic [1:0] take_port_prev_reg;
  logic take_slot_prev_reg;
  logic release_prev_reg;
  logic [1:0] load_port_prev_reg;
  logic load_slot_prev_reg;
  logic started_reg;

  always @(posedge clk) begin
    state_prev_reg <= slot_state;
    take_prev_reg <= take_valid;
    take_port_prev_reg <= take_port;
    take_slot_prev_reg <= take_slot;
    release_prev_reg <= release_valid;
    load_port_prev_reg <= load_port_reg;
    load_slot_prev_reg <= load_slot_reg;
    started_reg <= !rst;
  end

  genvar p, s;
  generate
    for (p = 0; p < NUM_PORTS; p++) begin : g_port
      wire [1:0] state0 = slot_state[(p*2)*2+:2];
      wire [1:0] state1 = slot_state[(p*2+1)*2+:2];
      wire [1:0] prev0 = state_prev_reg[(p*2)*2+:2];
      wire [1:0] prev1 = state_prev_reg[(p*2+1)*2+:2];
      logic start_prev_reg;
      logic push_prev_reg;
      logic push_slot_prev_reg;

      always @(posedge clk) begin
        start_prev_reg <= llr_start[p] && rx_enable[p];
        push_prev_reg <= job_push[p];
        push_slot_prev_reg <= job_slot[p];
      end

      // One frame fills at a time
      assert property (@(posedge clk) disable iff (rst)
          !((state0 == SLOT_FILLING) && (state1 == SLOT_FILLING)))
      else $error("cvt_dec_slots: port %0d fills two slots", p);

      // A drop only when neither slot was free
      assert property (@(posedge clk) disable iff (rst)
          ev_overflow[p] |-> started_reg && start_prev_reg && (prev0 != SLOT_FREE) && (prev1 != SLOT_FREE))
      else $error("cvt_dec_slots: port %0d dropped a frame with a free slot", p);

      // A job comes from the filling slot, which is queued next
      assert property (@(posedge clk) disable iff (rst)
          job_push[p] |-> ((job_slot[p] ? state1 : state0) == SLOT_FILLING))
      else $error("cvt_dec_slots: port %0d pushed a job from a slot not filling", p);

      assert property (@(posedge clk) disable iff (rst)
          started_reg && push_prev_reg |-> ((push_slot_prev_reg ? state1 : state0) == SLOT_QUEUED))
      else $error("cvt_dec_slots: port %0d pushed a job whose slot is not queued", p);

      for (s = 0; s < 2; s++) begin : g_slot
        wire [1:0] state = slot_state[(p*2+s)*2+:2];
        wire [1:0] prev = state_prev_reg[(p*2+s)*2+:2];
        wire taken = take_prev_reg && (take_port_prev_reg == p) && (take_slot_prev_reg == s);
        wire released = release_prev_reg && (load_port_prev_reg == p) && (load_slot_prev_reg == s);

        // Legal changes, free to filling to queued to decoding to free
        assert property (@(posedge clk) disable iff (rst)
            started_reg && (prev == SLOT_FREE) |-> (state == SLOT_FREE) || (state == SLOT_FILLING))
        else $error("cvt_dec_slots: port %0d slot %0d left free for another state", p, s);

        assert property (@(posedge clk) disable iff (rst)
            started_reg && (prev == SLOT_QUEUED) |-> (state == (taken ? SLOT_DECODING : SLOT_QUEUED)))
        else $error("cvt_dec_slots: port %0d slot %0d left queued without a take", p, s);

        // A header in the cycle of the release may take the slot at once
        assert property (@(posedge clk) disable iff (rst)
            started_reg && (prev == SLOT_DECODING) && !released |-> (state == SLOT_DECODING))
        else $error("cvt_dec_slots: port %0d slot %0d left decoding without a release", p, s);

        assert property (@(posedge clk) disable iff (rst)
            started_reg && (prev == SLOT_DECODING) && released |->
            (state == SLOT_FREE) || (start_prev_reg && (state == SLOT_FILLING)))
        else $error("cvt_dec_slots: port %0d slot %0d released to state %0d", p, s, state);
      end
    end
  endgenerate

  // Takes and releases
  assert property (@(posedge clk) disable iff (rst) take_valid |-> (state_of(
      slot_state, take_port, take_slot
  ) == SLOT_QUEUED))
  else $error("cvt_dec_slots: take of port %0d slot %0d, not queued", take_port, take_slot);

  assert property (@(posedge clk) disable iff (rst) release_valid |-> (state_of(
      slot_state, load_port_reg, load_slot_reg
  ) == SLOT_DECODING))
  else $error("cvt_dec_slots: release of a slot not decoding");

endmodule

bind cvt_dec_slots cvt_dec_slots_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_cvt_dec_slots_checker (
    .clk          (clk),
    .rst          (rst),
    .rx_enable    (rx_enable),
    .llr_start    (llr_start),
    .job_push     (job_push),
    .job_slot     (job_slot),
    .take_valid   (take_valid),
    .take_port    (take_port),
    .take_slot    (take_slot),
    .release_valid(release_valid),
    .load_port_reg(load_port_reg),
    .load_slot_reg(load_slot_reg),
    .ev_overflow  (ev_overflow),
    .slot_state   (slot_state)
);

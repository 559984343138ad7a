// Proof harness of the decoder job queue at two ports and depth four

module cvt_dec_jobq_formal (
    input logic       clk,
    input logic [1:0] push_in,
    input logic       ready_in,
    input logic [3:0] watch_tag
);

  localparam NUM_PORTS = 2;
  localparam DATA_W = 4;
  localparam DEPTH = 2 * NUM_PORTS;
  localparam LEVEL_W = $clog2(DEPTH + 1);

  // Reset in the first cycle only
  logic started_reg = 1'b0;
  wire  rst = !started_reg;

  always @(posedge clk) started_reg <= 1'b1;

  // Every job carries a tag, its rank among all pushes
  logic [DATA_W-1:0] push_tag_reg = '0;
  logic [DATA_W-1:0] pop_tag_reg = '0;
  wire [DATA_W-1:0] tag0 = push_tag_reg;
  wire [DATA_W-1:0] tag1 = push_tag_reg + {3'd0, push_in[0]};
  wire [1:0] push_count = {1'b0, push_in[0]} + {1'b0, push_in[1]};

  logic m_valid;
  logic [1:0] m_port;
  logic [DATA_W-1:0] m_data;
  logic [LEVEL_W-1:0] level;
  wire pop = m_valid && ready_in;

  cvt_dec_jobq #(
      .NUM_PORTS(NUM_PORTS),
      .DATA_W   (DATA_W),
      .DEPTH    (DEPTH)
  ) u_jobq (
      .clk    (clk),
      .rst    (rst),
      .s_push (push_in),
      .s_data ({tag1, tag0}),
      .m_valid(m_valid),
      .m_ready(ready_in),
      .m_port (m_port),
      .m_data (m_data),
      .level  (level)
  );

  // Port that pushed each tag
  logic [15:0] port_of_tag_reg;

  always @(posedge clk) begin
    if (push_in[0]) port_of_tag_reg[tag0] <= 1'b0;
    if (push_in[1]) port_of_tag_reg[tag1] <= 1'b1;
    if (!rst) begin
      push_tag_reg <= push_tag_reg + {2'd0, push_count};
      if (pop) pop_tag_reg <= pop_tag_reg + 1'b1;
    end
  end

  // One watched job, for the progress bound
  logic watch_stable_reg = 1'b0;
  logic [3:0] watch_prev_reg;
  logic watched_in_reg = 1'b0;
  logic [2:0] waited_reg = '0;
  wire watch_pushed = (push_in[0] && tag0 == watch_tag) || (push_in[1] && tag1 == watch_tag);
  wire watch_popped = watched_in_reg && pop && (m_data == watch_tag);

  always @(posedge clk) begin
    watch_stable_reg <= 1'b1;
    watch_prev_reg   <= watch_tag;
    if (!rst) begin
      if (watch_pushed) begin
        watched_in_reg <= 1'b1;
        waited_reg <= '0;
      end else if (watch_popped) begin
        watched_in_reg <= 1'b0;
      end else if (watched_in_reg && ready_in) begin
        waited_reg <= waited_reg + 1'b1;
      end
    end
  end

  // Environment: the tag is fixed, and the queue is never pushed past its depth,
  // which the decoder's two slots per port guarantee
  always @(*) begin
    if (watch_stable_reg) assume (watch_tag == watch_prev_reg);
    if (rst) assume (push_in == 2'b00);
    assume ((level - {2'd0, pop} + {1'b0, push_count}) <= DEPTH);
  end

  // Properties
  always @(posedge clk) begin
    if (!rst) begin
      // Capacity
      assert (level <= DEPTH);

      // Head valid exactly while the queue holds a job
      assert (m_valid == (level != 0));

      // Order kept, nothing lost or duplicated: the head is the oldest tag
      if (m_valid) assert (m_data == pop_tag_reg);
      if (m_valid) assert (m_port == port_of_tag_reg[m_data]);
      assert (level == (push_tag_reg - pop_tag_reg));

      // Progress: a job leaves within DEPTH cycles in which the consumer is ready
      if (watched_in_reg) assert (m_valid);
      if (watched_in_reg) assert (waited_reg < DEPTH);
    end
  end

endmodule

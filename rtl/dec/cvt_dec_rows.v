`include "cvt_defs.vh"

// Row pipeline of the layered min-sum decoder. NUM_LANES columns of a row
// enter per cycle (all 16, or four per cycle over four cycles), Q = P - R_old
// is clamped to 6 bits, a two-level-per-stage comparator tree finds the two
// minima, and the scaled messages and the 16 posterior deltas follow. A delta
// waits for the next rotation of the posterior store, where it is written.

module cvt_dec_rows #(
    parameter NUM_LANES = 16,
    parameter POST_W = 9,
    parameter DELTA_W = 8,
    parameter MSG_W = 32,
    parameter ROW_W = 7
) (
    input wire clk,
    input wire rst,

    input wire             s1_valid,
    input wire [ROW_W-1:0] s1_row,
    input wire [      1:0] s1_group,
    input wire             s1_first,
    input wire             s1_last,

    input wire [`CVT_ROW_WEIGHT*POST_W-1:0] post_value,
    input wire [                 MSG_W-1:0] msg_rdata,

    output wire             msg_we,
    output wire [ROW_W-1:0] msg_waddr,
    output wire [MSG_W-1:0] msg_wdata,

    input  wire                               shift,
    output wire                               wb_write,
    output wire [`CVT_ROW_WEIGHT*DELTA_W-1:0] wb_delta
);

  localparam LANES = `CVT_ROW_WEIGHT;
  localparam L = NUM_LANES;
  localparam NODES = NUM_LANES / 4;
  localparam MAG_W = 6;
  localparam IDX_W = 4;
  localparam R_W = MAG_W + 1;
  localparam Q_W = POST_W + 1;
  localparam NODE_W = IDX_W + 2 * MAG_W;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};

  // Compressed message fields
  localparam MSG_M1_LSB = 0;
  localparam MSG_M2_LSB = MAG_W;
  localparam MSG_IDX_LSB = 2 * MAG_W;
  localparam MSG_SGN_LSB = 2 * MAG_W + IDX_W;

  // Signed check-to-variable message of column j
  function automatic [R_W-1:0] r_value;
    input [MSG_W-1:0] msg;
    input [IDX_W-1:0] j;
    reg [MAG_W-1:0] magnitude;
    begin
      magnitude = (j == msg[MSG_IDX_LSB+:IDX_W]) ? msg[MSG_M2_LSB+:MAG_W] : msg[MSG_M1_LSB+:MAG_W];
      r_value   = msg[MSG_SGN_LSB+j] ? -{1'b0, magnitude} : {1'b0, magnitude};
    end
  endfunction

  // Two-minimum merge. Node a holds the lower column indices and wins a tie.
  function automatic [NODE_W-1:0] merge;
    input [NODE_W-1:0] a;
    input [NODE_W-1:0] b;
    reg [MAG_W-1:0] a_min1, a_min2, b_min1, b_min2;
    begin
      a_min1 = a[0+:MAG_W];
      a_min2 = a[MAG_W+:MAG_W];
      b_min1 = b[0+:MAG_W];
      b_min2 = b[MAG_W+:MAG_W];
      if (b_min1 < a_min1) begin
        merge = {b[2*MAG_W+:IDX_W], (a_min1 < b_min2) ? a_min1 : b_min2, b_min1};
      end else begin
        merge = {a[2*MAG_W+:IDX_W], (b_min1 < a_min2) ? b_min1 : a_min2, a_min1};
      end
    end
  endfunction

  // Message and operands of the row in stage 1
  reg  [MSG_W-1:0] msg_hold_reg;
  wire [MSG_W-1:0] msg_now = s1_first ? msg_rdata : msg_hold_reg;

  always @(posedge clk) begin
    if (s1_first) begin
      msg_hold_reg <= msg_rdata;
    end
  end

  // Stage 1, operands of the group's columns
  wire [LANES*R_W-1:0] r_all;
  reg [L*POST_W-1:0] p_select;
  reg [L*R_W-1:0] r_select;
  integer g;
  integer k;

  genvar c;
  generate
    for (c = 0; c < LANES; c = c + 1) begin : g_column
      assign r_all[c*R_W+:R_W] = r_value(msg_now, c[IDX_W-1:0]);
    end
  endgenerate

  always @(*) begin
    p_select = post_value[0+:L*POST_W];
    r_select = r_all[0+:L*R_W];
    for (g = 1; g < LANES / L; g = g + 1) begin
      if (s1_group == g[1:0]) begin
        for (k = 0; k < L; k = k + 1) begin
          p_select[k*POST_W+:POST_W] = post_value[(g*L+k)*POST_W+:POST_W];
          r_select[k*R_W+:R_W] = r_all[(g*L+k)*R_W+:R_W];
        end
      end
    end
  end

  // A row taken in groups gets a register after the operand select, which
  // keeps the group multiplexer and the Q subtraction in separate cycles. The
  // delta is then ready seven cycles after the last group is read, which is
  // still before the rotation at the end of row r + 2, so K does not change.
  wire q_valid;
  wire q_last;
  wire [1:0] q_group;
  wire [ROW_W-1:0] q_row;
  wire [MSG_W-1:0] q_msg;
  wire [L*POST_W-1:0] q_p;
  wire [L*R_W-1:0] q_r;

  generate
    if (L < LANES) begin : g_select_stage
      reg valid_reg;
      reg last_reg;
      reg [1:0] group_reg;
      reg [ROW_W-1:0] row_reg;
      reg [MSG_W-1:0] msg_reg;
      reg [L*POST_W-1:0] p_reg;
      reg [L*R_W-1:0] r_reg;

      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= s1_valid;
        end
        last_reg  <= s1_last;
        group_reg <= s1_group;
        row_reg   <= s1_row;
        msg_reg   <= msg_now;
        p_reg     <= p_select;
        r_reg     <= r_select;
      end

      assign q_valid = valid_reg;
      assign q_last  = last_reg;
      assign q_group = group_reg;
      assign q_row   = row_reg;
      assign q_msg   = msg_reg;
      assign q_p     = p_reg;
      assign q_r     = r_reg;
    end else begin : g_direct
      assign q_valid = s1_valid;
      assign q_last  = s1_last;
      assign q_group = s1_group;
      assign q_row   = s1_row;
      assign q_msg   = msg_now;
      assign q_p     = p_select;
      assign q_r     = r_select;
    end
  endgenerate

  // Q = P - R_old
  reg s2_valid_reg;
  reg s2_last_reg;
  reg [1:0] s2_group_reg;
  reg [ROW_W-1:0] s2_row_reg;
  reg [MSG_W-1:0] s2_msg_reg;
  reg [L*Q_W-1:0] s2_q_reg;

  genvar l;
  generate
    for (l = 0; l < L; l = l + 1) begin : g_lane
      wire [POST_W-1:0] p_read = q_p[l*POST_W+:POST_W];
      wire [R_W-1:0] r_old = q_r[l*R_W+:R_W];
      wire [Q_W-1:0] q = {p_read[POST_W-1], p_read} - {{(Q_W - R_W) {r_old[R_W-1]}}, r_old};

      always @(posedge clk) begin
        s2_q_reg[l*Q_W+:Q_W] <= q;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= q_valid;
    end
    s2_last_reg  <= q_last;
    s2_group_reg <= q_group;
    s2_row_reg   <= q_row;
    s2_msg_reg   <= q_msg;
  end

  // Stage 2, magnitude clamped to 63 and sign
  reg s3_valid_reg;
  reg s3_last_reg;
  reg [1:0] s3_group_reg;
  reg [ROW_W-1:0] s3_row_reg;
  reg [MSG_W-1:0] s3_msg_reg;
  reg [L*MAG_W-1:0] s3_mag_reg;
  reg [L-1:0] s3_neg_reg;

  generate
    for (l = 0; l < L; l = l + 1) begin : g_mag
      wire [Q_W-1:0] q = s2_q_reg[l*Q_W+:Q_W];
      wire [Q_W-1:0] abs_q = q[Q_W-1] ? -q : q;
      wire [MAG_W-1:0] mag = (abs_q > {{(Q_W - MAG_W) {1'b0}}, MAG_MAX}) ? MAG_MAX : abs_q[MAG_W-1:0];

      always @(posedge clk) begin
        s3_mag_reg[l*MAG_W+:MAG_W] <= mag;
        s3_neg_reg[l] <= q[Q_W-1];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_last_reg  <= s2_last_reg;
    s3_group_reg <= s2_group_reg;
    s3_row_reg   <= s2_row_reg;
    s3_msg_reg   <= s2_msg_reg;
  end

  // Stage 3, first two tree levels, four lanes to a node
  reg s4_valid_reg;
  // Group and last flags are read only when a row takes several groups
  /* verilator lint_off UNUSEDSIGNAL */
  reg s4_last_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] s4_group_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ROW_W-1:0] s4_row_reg;
  reg [MSG_W-1:0] s4_msg_reg;
  reg [NODES*NODE_W-1:0] s4_node_reg;
  reg [L-1:0] s4_neg_reg;

  genvar n;
  generate
    for (n = 0; n < NODES; n = n + 1) begin : g_node
      wire [NODE_W-1:0] leaf[0:3];
      genvar i;
      for (i = 0; i < 4; i = i + 1) begin : g_leaf
        wire [IDX_W-1:0] j = s3_group_reg * L[IDX_W-1:0] + (4 * n + i);
        assign leaf[i] = {j, MAG_MAX, s3_mag_reg[(4*n+i)*MAG_W+:MAG_W]};
      end

      wire [NODE_W-1:0] pair0 = merge(leaf[0], leaf[1]);
      wire [NODE_W-1:0] pair1 = merge(leaf[2], leaf[3]);

      always @(posedge clk) begin
        s4_node_reg[n*NODE_W+:NODE_W] <= merge(pair0, pair1);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
    s4_last_reg  <= s3_last_reg;
    s4_group_reg <= s3_group_reg;
    s4_row_reg   <= s3_row_reg;
    s4_msg_reg   <= s3_msg_reg;
    s4_neg_reg   <= s3_neg_reg;
  end

  // Stage 4, the row's two minima and its 16 signs
  reg s5_valid_reg;
  reg [ROW_W-1:0] s5_row_reg;
  reg [MSG_W-1:0] s5_msg_reg;
  reg [NODE_W-1:0] s5_node_reg;
  reg [LANES-1:0] s5_neg_reg;

  generate
    if (NODES == 4) begin : g_tree
      wire [NODE_W-1:0] half0 = merge(s4_node_reg[0+:NODE_W], s4_node_reg[NODE_W+:NODE_W]);
      wire [NODE_W-1:0] half1 = merge(s4_node_reg[2*NODE_W+:NODE_W], s4_node_reg[3*NODE_W+:NODE_W]);

      always @(posedge clk) begin
        if (rst) begin
          s5_valid_reg <= 1'b0;
        end else begin
          s5_valid_reg <= s4_valid_reg;
        end
        s5_node_reg <= merge(half0, half1);
        s5_neg_reg  <= s4_neg_reg;
        s5_row_reg  <= s4_row_reg;
        s5_msg_reg  <= s4_msg_reg;
      end
    end else begin : g_accumulate
      // Groups arrive in column order, so the running node holds the lower indices
      reg [NODE_W-1:0] acc_reg;
      wire first_group = (s4_group_reg == 2'd0);
      wire [NODE_W-1:0] acc_next = first_group ? s4_node_reg[0+:NODE_W] : merge(
          acc_reg, s4_node_reg[0+:NODE_W]
      );
      reg [LANES-1:0] neg_collect;
      integer h;

      always @(*) begin
        neg_collect = s5_neg_reg;
        for (h = 0; h < LANES / L; h = h + 1) begin
          if (s4_group_reg == h[1:0]) begin
            neg_collect[h*L+:L] = s4_neg_reg;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          s5_valid_reg <= 1'b0;
        end else begin
          s5_valid_reg <= s4_valid_reg && s4_last_reg;
        end
        if (s4_valid_reg) begin
          acc_reg <= acc_next;
          s5_neg_reg <= neg_collect;
        end
        s5_node_reg <= acc_next;
        s5_row_reg  <= s4_row_reg;
        s5_msg_reg  <= s4_msg_reg;
      end
    end
  endgenerate

  // Stage 5, scale by 0.75 and new compressed message
  wire [MAG_W-1:0] min1 = s5_node_reg[0+:MAG_W];
  wire [MAG_W-1:0] min2 = s5_node_reg[MAG_W+:MAG_W];
  wire [IDX_W-1:0] min_idx = s5_node_reg[2*MAG_W+:IDX_W];
  // The two low bits of 3 * min are dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAG_W+1:0] min1_x3 = {2'b00, min1} + {1'b0, min1, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAG_W+1:0] min2_x3 = {2'b00, min2} + {1'b0, min2, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire parity = ^s5_neg_reg;
  wire [LANES-1:0] sgn_new = s5_neg_reg ^ {LANES{parity}};
  wire [MSG_W-1:0] msg_new = {sgn_new, min_idx, min2_x3[MAG_W+1:2], min1_x3[MAG_W+1:2]};

  assign msg_we = s5_valid_reg;
  assign msg_waddr = s5_row_reg;
  assign msg_wdata = msg_new;

  reg s6_valid_reg;
  reg [MSG_W-1:0] s6_old_reg;
  reg [MSG_W-1:0] s6_new_reg;

  always @(posedge clk) begin
    if (rst) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
    s6_old_reg <= s5_msg_reg;
    s6_new_reg <= msg_new;
  end

  // Stage 6, posterior deltas R_new - R_old
  reg pending_reg;
  reg [LANES*DELTA_W-1:0] delta_reg;

  genvar d;
  generate
    for (d = 0; d < LANES; d = d + 1) begin : g_delta
      wire [R_W-1:0] r_new = r_value(s6_new_reg, d[IDX_W-1:0]);
      wire [R_W-1:0] r_old = r_value(s6_old_reg, d[IDX_W-1:0]);
      wire [DELTA_W-1:0] delta = {{(DELTA_W - R_W) {r_new[R_W-1]}}, r_new} -
          {{(DELTA_W - R_W) {r_old[R_W-1]}}, r_old};

      always @(posedge clk) begin
        if (s6_valid_reg) begin
          delta_reg[d*DELTA_W+:DELTA_W] <= delta;
        end
      end
    end
  endgenerate

  // Write-back at the next rotation
  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
    end else if (s6_valid_reg) begin
      pending_reg <= 1'b1;
    end else if (shift) begin
      pending_reg <= 1'b0;
    end
  end

  // Rows in flight, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire busy = q_valid || s2_valid_reg || s3_valid_reg || s4_valid_reg || s5_valid_reg || s6_valid_reg || pending_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wb_write = pending_reg && shift;
  assign wb_delta = delta_reg;

endmodule

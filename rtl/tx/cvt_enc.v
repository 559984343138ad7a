`include "cvt_defs.vh"

// Shared LDPC encoder, the dual-diagonal recursion of Algorithm 2 in "Low-Power
// SDR Design on an FPGA for Intersatellite Communications". A job holds the 175
// information bits and walks the 80 rows of the mask table, one row per cycle,
// through a three-stage AND-XOR pipeline, so one parity bit p_j = p_(j-1) ^ h_j
// leaves the accumulator every cycle. The next job is taken in the cycle of the
// last row, so jobs follow each other every 80 cycles.

module cvt_enc (
    input wire clk,
    input wire rst,

    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [`CVT_INFO_BITS-1:0] s_info,
    input  wire [   `CVT_PORT_W-1:0] s_tag,

    output wire                        m_valid,
    output wire [`CVT_PARITY_BITS-1:0] m_parity,
    output wire [     `CVT_PORT_W-1:0] m_tag
);

  `include "cvt_code_tables.vh"

  localparam INFO_W = `CVT_INFO_BITS;
  localparam PARITY_W = `CVT_PARITY_BITS;
  localparam TAG_W = `CVT_PORT_W;
  localparam ROW_W = 7;
  localparam GROUP_W = 16;
  localparam GROUPS = (INFO_W + GROUP_W - 1) / GROUP_W;

  // Row sequencer
  // The row is kept one-hot, so the mask lookup is an OR of the selected
  // constant rows rather than a 7-bit decode feeding 175 outputs.
  reg                 busy_reg;
  reg  [PARITY_W-1:0] row_reg;
  reg  [  INFO_W-1:0] info_reg;
  reg  [   TAG_W-1:0] tag_reg;

  wire                last_row = row_reg[PARITY_W-1];
  wire                accept = s_valid && s_ready;

  assign s_ready = (!busy_reg || last_row) && !rst;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      row_reg  <= {PARITY_W{1'b0}};
    end else if (accept) begin
      busy_reg <= 1'b1;
      row_reg  <= {{(PARITY_W - 1) {1'b0}}, 1'b1};
    end else if (busy_reg) begin
      busy_reg <= !last_row;
      row_reg  <= {row_reg[PARITY_W-2:0], 1'b0};
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      info_reg <= s_info;
      tag_reg  <= s_tag;
    end
  end

  // Stage 1: mask lookup and AND
  reg     [INFO_W-1:0] mask;
  reg                  select_valid_reg;
  reg                  select_first_reg;
  reg                  select_last_reg;
  reg     [ TAG_W-1:0] select_tag_reg;
  reg     [INFO_W-1:0] select_reg;

  integer              row;
  always @(*) begin
    mask = {INFO_W{1'b0}};
    for (row = 0; row < PARITY_W; row = row + 1) begin
      mask = mask | ({INFO_W{row_reg[row]}} & cvt_enc_mask(row[ROW_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      select_valid_reg <= 1'b0;
    end else begin
      select_valid_reg <= busy_reg;
    end
  end

  always @(posedge clk) begin
    select_first_reg <= row_reg[0];
    select_last_reg  <= last_row;
    select_tag_reg   <= tag_reg;
    select_reg       <= info_reg & mask;
  end

  // Stage 2: XOR of 16-bit groups
  reg                          group_valid_reg;
  reg                          group_first_reg;
  reg                          group_last_reg;
  reg     [         TAG_W-1:0] group_tag_reg;
  reg     [        GROUPS-1:0] group_reg;
  reg     [        GROUPS-1:0] group_next;
  reg     [GROUPS*GROUP_W-1:0] select_padded;

  integer                      g;
  always @(*) begin
    select_padded = {(GROUPS * GROUP_W) {1'b0}};
    select_padded[INFO_W-1:0] = select_reg;
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_next[g] = ^select_padded[g*GROUP_W+:GROUP_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      group_valid_reg <= 1'b0;
    end else begin
      group_valid_reg <= select_valid_reg;
    end
  end

  always @(posedge clk) begin
    group_first_reg <= select_first_reg;
    group_last_reg  <= select_last_reg;
    group_tag_reg   <= select_tag_reg;
    group_reg       <= group_next;
  end

  // Stage 3: parity recursion
  reg                 parity_bit_reg;
  reg  [PARITY_W-1:0] parity_reg;
  reg                 done_reg;
  reg  [   TAG_W-1:0] done_tag_reg;
  wire                parity_bit = (group_first_reg ? 1'b0 : parity_bit_reg) ^ (^group_reg);

  always @(posedge clk) begin
    if (group_valid_reg) begin
      parity_bit_reg <= parity_bit;
      parity_reg     <= {parity_bit, parity_reg[PARITY_W-1:1]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= group_valid_reg && group_last_reg;
    end
  end

  always @(posedge clk) begin
    if (group_valid_reg && group_last_reg) begin
      done_tag_reg <= group_tag_reg;
    end
  end

  assign m_valid  = done_reg;
  assign m_parity = parity_reg;
  assign m_tag    = done_tag_reg;

endmodule

// Derotation assertions: a turn by quarters keeps the rail magnitudes

`include "cvt_defs.vh"

module cvt_fsync_derotate_checker (
    input logic                        clk,
    input logic                        rst,
    input logic                        shifted,
    input logic [   `CVT_SAMPLE_W-1:0] in_i,
    input logic [   `CVT_SAMPLE_W-1:0] in_q,
    input logic [   `CVT_SAMPLE_W-1:0] out_i,
    input logic [   `CVT_SAMPLE_W-1:0] out_q,
    input logic                        sym_valid,
    input logic [   `CVT_SAMPLE_W-1:0] sym_i,
    input logic [   `CVT_SAMPLE_W-1:0] sym_q,
    input logic [`CVT_LLR_INDEX_W-1:0] sym_index
);

  localparam SAMPLE_W = `CVT_SAMPLE_W;

  // Magnitude with the most negative value saturated, as the negation does
  function automatic logic [SAMPLE_W-1:0] magnitude(input logic [SAMPLE_W-1:0] value);
    if (value == {1'b1, {(SAMPLE_W - 1) {1'b0}}}) return {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    return value[SAMPLE_W-1] ? -value : value;
  endfunction

  wire [SAMPLE_W-1:0] in_i_magnitude = magnitude(in_i);
  wire [SAMPLE_W-1:0] in_q_magnitude = magnitude(in_q);
  wire [SAMPLE_W-1:0] out_i_magnitude = magnitude(out_i);
  wire [SAMPLE_W-1:0] out_q_magnitude = magnitude(out_q);

  assert property (@(posedge clk) disable iff (rst) !shifted |->
      (out_i_magnitude == in_i_magnitude && out_q_magnitude == in_q_magnitude) ||
      (out_i_magnitude == in_q_magnitude && out_q_magnitude == in_i_magnitude))
  else $error("cvt_fsync_derotate: derotation changed the rail magnitudes");

  assert property (@(posedge clk) disable iff (rst) !$isunknown(sym_valid))
  else $error("cvt_fsync_derotate: unknown sym_valid");

  assert property (@(posedge clk) disable iff (rst) sym_valid |-> !$isunknown(
      {sym_i, sym_q, sym_index}
  ))
  else $error("cvt_fsync_derotate: unknown payload symbol");

endmodule

bind cvt_fsync_derotate cvt_fsync_derotate_checker u_cvt_fsync_derotate_checker (
    .clk      (clk),
    .rst      (rst),
    .shifted  (shifted),
    .in_i     (in_i),
    .in_q     (in_q),
    .out_i    (out_i),
    .out_q    (out_q),
    .sym_valid(sym_valid),
    .sym_i    (sym_i),
    .sym_q    (sym_q),
    .sym_index(sym_index)
);

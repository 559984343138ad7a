// Demapper assertions: slot write protocol and input spacing

module cvt_demap_checker (
    input logic       clk,
    input logic       rst,
    input logic       enable,
    input logic       sym_valid,
    input logic       frame_start,
    input logic       frame_end,
    input logic       frame_abort,
    input logic       llr_start,
    input logic       llr_valid,
    input logic [7:0] llr_index,
    input logic [6:0] llr_value,
    input logic       llr_done,
    input logic       llr_abort,
    input logic       in_frame_reg
);

  wire        run = enable && !rst;

  // Frame the decoder sees: open from llr_start to llr_done or llr_abort
  logic       open_reg;
  logic [8:0] count_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_reg  <= 1'b0;
      count_reg <= '0;
    end else begin
      if (llr_start) begin
        open_reg  <= 1'b1;
        count_reg <= '0;
      end else if (llr_done || llr_abort) begin
        open_reg <= 1'b0;
      end
      if (llr_valid) count_reg <= count_reg + 1'b1;
    end
  end

  // Inputs from frame synchronization
  assert property (@(posedge clk) disable iff (!run) sym_valid |-> in_frame_reg)
  else $error("cvt_demap: symbol outside a data frame");

  assert property (@(posedge clk) disable iff (!run) sym_valid |=> !sym_valid [* 7])
  else $error("cvt_demap: symbols closer than eight cycles");

  assert property (@(posedge clk) disable iff (!run) frame_start |-> !in_frame_reg)
  else $error("cvt_demap: data header inside a frame");

  assert property (@(posedge clk) disable iff (!run) frame_start |=> !sym_valid [* 7])
  else $error("cvt_demap: symbol within the scale computation");

  assert property (@(posedge clk) disable iff (!run) $onehot0(
      {frame_start, frame_end, frame_abort}
  ))
  else $error("cvt_demap: frame events in one cycle");

  // Slot writes
  assert property (@(posedge clk) disable iff (rst) llr_valid |-> open_reg && !llr_start && !llr_done)
  else $error("cvt_demap: LLR outside a frame");

  assert property (@(posedge clk) disable iff (rst) llr_valid |-> llr_index == count_reg[7:0] && !count_reg[8])
  else $error("cvt_demap: LLR index %0d out of order", llr_index);

  assert property (@(posedge clk) disable iff (rst) llr_valid |-> llr_value != 7'h40)
  else $error("cvt_demap: LLR code -64");

  assert property (@(posedge clk) disable iff (rst) llr_done |-> open_reg && count_reg == 9'd256)
  else $error("cvt_demap: llr_done after %0d LLRs", count_reg);

  assert property (@(posedge clk) disable iff (rst) llr_start |-> !open_reg || llr_abort)
  else $error("cvt_demap: llr_start with a frame open");

  assert property (@(posedge clk) disable iff (rst) llr_abort |-> open_reg && !llr_done)
  else $error("cvt_demap: llr_abort without an open frame");

  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {llr_start, llr_valid, llr_done, llr_abort}
  ))
  else $error("cvt_demap: unknown control output");

  assert property (@(posedge clk) disable iff (rst) llr_valid |-> !$isunknown(
      {llr_index, llr_value}
  ))
  else $error("cvt_demap: unknown LLR");

endmodule

bind cvt_demap cvt_demap_checker u_cvt_demap_checker (
    .clk         (clk),
    .rst         (rst),
    .enable      (enable),
    .sym_valid   (sym_valid),
    .frame_start (frame_start),
    .frame_end   (frame_end),
    .frame_abort (frame_abort),
    .llr_start   (llr_start),
    .llr_valid   (llr_valid),
    .llr_index   (llr_index),
    .llr_value   (llr_value),
    .llr_done    (llr_done),
    .llr_abort   (llr_abort),
    .in_frame_reg(in_frame_reg)
);

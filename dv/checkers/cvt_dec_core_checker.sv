// Decoder core assertions for the job take, write-back timing and the drained pipeline at the jump

module cvt_dec_core_checker (
    input logic       clk,
    input logic       rst,
    input logic [2:0] state_reg,
    input logic       job_valid,
    input logic       job_take,
    input logic       read_enable,
    input logic       release_valid,
    input logic       shift,
    input logic       rows_shift,
    input logic       row_last_group,
    input logic       jump,
    input logic       wb_write,
    input logic       rows_pending,
    input logic       rows_s6_valid,
    input logic       rows_busy,
    input logic       fin_valid,
    input logic [4:0] fin_iter,
    input logic [4:0] max_iter_reg
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LOAD = 3'd1;
  localparam logic [2:0] ST_TAIL = 3'd2;
  localparam logic [2:0] ST_ROWS = 3'd5;
  localparam logic [2:0] ST_JUMP = 3'd6;

  // A waiting job is taken as soon as the core is idle
  assert property (@(posedge clk) disable iff (rst) (state_reg == ST_IDLE) && job_valid |-> job_take)
  else $error("cvt_dec_core: idle with a job waiting");

  assert property (@(posedge clk) disable iff (rst) job_take |-> (state_reg == ST_IDLE))
  else $error("cvt_dec_core: take while busy");

  // Channel LLRs are read only while loading, and the slot is released once
  assert property (@(posedge clk) disable iff (rst) read_enable |-> (state_reg == ST_LOAD))
  else $error("cvt_dec_core: slot read outside the load");

  assert property (@(posedge clk) disable iff (rst) release_valid |-> (state_reg == ST_TAIL))
  else $error("cvt_dec_core: release outside the load tail");

  // The registered rotation and jump match the sequencer state
  assert property (@(posedge clk) disable iff (rst)
      rows_shift == ((state_reg == ST_ROWS) && row_last_group))
  else $error("cvt_dec_core: rotation out of step with the row pass");

  assert property (@(posedge clk) disable iff (rst) jump == (state_reg == ST_JUMP))
  else $error("cvt_dec_core: jump out of step with the sequencer");

  // Write-backs ride on a rotation and are never overwritten before it
  assert property (@(posedge clk) disable iff (rst) wb_write |-> shift)
  else $error("cvt_dec_core: write-back without a rotation");

  assert property (@(posedge clk) disable iff (rst) rows_s6_valid && rows_pending |-> shift)
  else $error("cvt_dec_core: delta overwritten before its write-back");

  assert property (@(posedge clk) disable iff (rst) shift && jump |-> 1'b0)
  else $error("cvt_dec_core: rotation and jump together");

  // Every write-back of the iteration is done before the jump
  assert property (@(posedge clk) disable iff (rst) jump |-> !rows_busy)
  else $error("cvt_dec_core: jump with rows in flight");

  assert property (@(posedge clk) disable iff (rst) rows_busy |-> (state_reg == ST_ROWS))
  else $error("cvt_dec_core: row pipeline busy outside the row pass");

  assert property (@(posedge clk) disable iff (rst) fin_valid |-> (fin_iter <= max_iter_reg))
  else $error("cvt_dec_core: %0d iterations above MAX_ITER %0d", fin_iter, max_iter_reg);

  assert property (@(posedge clk) disable iff (rst) fin_valid |=> !fin_valid)
  else $error("cvt_dec_core: finish held two cycles");

endmodule

bind cvt_dec_core cvt_dec_core_checker u_cvt_dec_core_checker (
    .clk(clk),
    .rst(rst),
    .state_reg(state_reg),
    .job_valid(job_valid),
    .job_take(job_take),
    .read_enable(read_enable),
    .release_valid(release_valid),
    .shift(shift),
    .rows_shift(rows_shift_reg),
    .row_last_group(row_last_group),
    .jump(jump),
    .wb_write(wb_write),
    .rows_pending(u_rows.pending_reg),
    .rows_s6_valid(u_rows.s6_valid_reg),
    .rows_busy(u_rows.busy),
    .fin_valid(fin_valid),
    .fin_iter(fin_iter),
    .max_iter_reg(max_iter_reg)
);

`include "cvt_defs.vh"

// Decoder core. It takes one job at a time, shifts its channel LLRs into the
// posterior store while clearing the message RAM, checks the channel syndrome,
// then runs iterations of 80 rows plus K drain rows, a jump back to offset zero
// and a syndrome check each. The job ends on a zero syndrome with early
// termination, or after MAX_ITER iterations.

module cvt_dec_core #(
    parameter NUM_LANES = 16
) (
    input wire clk,
    input wire rst,

    input  wire                   job_valid,
    output wire                   job_take,
    input  wire [`CVT_PORT_W-1:0] job_port,

    input wire [`CVT_STAMP_W-1:0] take_stamp,
    input wire                    take_tset,
    input wire                    take_unconf,
    input wire                    take_drift,
    input wire [  `CVT_MOD_W-1:0] take_mod,
    input wire [ `CVT_ITER_W-1:0] take_max_iter,
    input wire                    take_et,
    input wire [  `CVT_EVM_W-1:0] take_evm_err,
    input wire [  `CVT_EVM_W-1:0] take_evm_ref,
    input wire [  `CVT_SEQ_W-1:0] take_seq,

    output wire                        read_enable,
    output wire [`CVT_LLR_INDEX_W-1:0] read_index,
    input  wire [      `CVT_LLR_W-1:0] read_value,
    output wire                        release_valid,

    output wire                      fin_valid,
    output wire [   `CVT_PORT_W-1:0] fin_port,
    output wire [  `CVT_STAMP_W-1:0] fin_stamp,
    output wire                      fin_tset,
    output wire                      fin_unconf,
    output wire                      fin_drift,
    output wire [    `CVT_MOD_W-1:0] fin_mod,
    output wire [   `CVT_ITER_W-1:0] fin_iter,
    output wire                      fin_syn_ok,
    output wire [    `CVT_EVM_W-1:0] fin_evm_err,
    output wire [    `CVT_EVM_W-1:0] fin_evm_ref,
    output wire [    `CVT_SEQ_W-1:0] fin_seq,
    output wire [`CVT_INFO_BITS-1:0] fin_payload
);

  localparam GROUPS = `CVT_ROW_WEIGHT / NUM_LANES;
  // Rows between a read and its write-back. The delta is ready DEPTH cycles after
  // the row's last read and waits for the next rotation, so K = ceil(DEPTH / GROUPS).
  localparam DEPTH = (GROUPS > 1) ? 7 : 6;
  localparam K = (DEPTH + GROUPS - 1) / GROUPS;
  localparam ROWS = `CVT_PARITY_BITS;
  localparam PASS_ROWS = ROWS + K;
  localparam ROW_W = 7;
  localparam POST_W = 9;
  localparam DELTA_W = 8;
  localparam MSG_W = 32;
  localparam LAST_INDEX = `CVT_CODE_BITS - 1;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_LOAD = 3'd1;
  localparam [STATE_W-1:0] ST_TAIL = 3'd2;
  localparam [STATE_W-1:0] ST_CHECK = 3'd3;
  localparam [STATE_W-1:0] ST_DECIDE = 3'd4;
  localparam [STATE_W-1:0] ST_ROWS = 3'd5;
  localparam [STATE_W-1:0] ST_JUMP = 3'd6;
  localparam [STATE_W-1:0] ST_FINISH = 3'd7;

  localparam [ROW_W-1:0] ROW_LAST = ROWS - 1;
  localparam integer PASS_LAST_INT = PASS_ROWS - 1;
  localparam integer GROUP_LAST_INT = GROUPS - 1;
  localparam [ROW_W-1:0] PASS_LAST = PASS_LAST_INT[ROW_W-1:0];
  localparam [1:0] GROUP_LAST = GROUP_LAST_INT[1:0];
  localparam [`CVT_LLR_INDEX_W-1:0] INDEX_LAST = LAST_INDEX;

  reg [STATE_W-1:0] state_reg;
  reg [`CVT_LLR_INDEX_W-1:0] load_count_reg;
  reg load_shift_reg;
  reg [ROW_W-1:0] row_reg;
  reg [1:0] group_reg;
  reg [`CVT_ITER_W-1:0] iter_reg;

  // Job context, copied from the slot at the take
  reg [`CVT_PORT_W-1:0] port_reg;
  reg [`CVT_STAMP_W-1:0] stamp_reg;
  reg tset_reg;
  reg unconf_reg;
  reg drift_reg;
  reg [`CVT_MOD_W-1:0] mod_reg;
  reg [`CVT_ITER_W-1:0] max_iter_reg;
  reg et_reg;
  reg [`CVT_EVM_W-1:0] evm_err_reg;
  reg [`CVT_EVM_W-1:0] evm_ref_reg;
  reg [`CVT_SEQ_W-1:0] seq_reg;

  wire syndrome_zero;
  wire row_last_group = (group_reg == GROUP_LAST);
  wire done = (et_reg && syndrome_zero) || (iter_reg >= max_iter_reg);

  assign job_take = (state_reg == ST_IDLE) && job_valid;

  // Rotation and jump of the posterior store, registered one cycle ahead
  // because they fan out to every posterior register
  reg rows_shift_reg;
  reg jump_reg;
  wire pass_end = (state_reg == ST_ROWS) && row_last_group && (row_reg == PASS_LAST);
  wire rows_start = (state_reg == ST_DECIDE) && !done;
  wire rows_shift_next = (GROUPS == 1) ? (rows_start || ((state_reg == ST_ROWS) && !pass_end)) :
      ((state_reg == ST_ROWS) && (group_reg == GROUP_LAST - 2'd1));

  always @(posedge clk) begin
    if (rst) begin
      rows_shift_reg <= 1'b0;
      jump_reg <= 1'b0;
    end else begin
      rows_shift_reg <= rows_shift_next;
      jump_reg <= pass_end;
    end
  end

  // Sequencer
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      load_count_reg <= {`CVT_LLR_INDEX_W{1'b0}};
      load_shift_reg <= 1'b0;
      row_reg <= {ROW_W{1'b0}};
      group_reg <= 2'd0;
      iter_reg <= {`CVT_ITER_W{1'b0}};
    end else begin
      load_shift_reg <= (state_reg == ST_LOAD);
      case (state_reg)
        ST_IDLE: begin
          if (job_valid) begin
            state_reg <= ST_LOAD;
            load_count_reg <= {`CVT_LLR_INDEX_W{1'b0}};
            iter_reg <= {`CVT_ITER_W{1'b0}};
          end
        end
        ST_LOAD: begin
          load_count_reg <= load_count_reg + 1'b1;
          if (load_count_reg == INDEX_LAST) begin
            state_reg <= ST_TAIL;
          end
        end
        ST_TAIL: begin
          state_reg <= ST_CHECK;
        end
        ST_CHECK: begin
          state_reg <= ST_DECIDE;
        end
        ST_DECIDE: begin
          if (done) begin
            state_reg <= ST_FINISH;
          end else begin
            state_reg <= ST_ROWS;
            row_reg   <= {ROW_W{1'b0}};
            group_reg <= 2'd0;
          end
        end
        ST_ROWS: begin
          group_reg <= row_last_group ? 2'd0 : group_reg + 1'b1;
          if (row_last_group) begin
            row_reg <= row_reg + 1'b1;
            if (row_reg == PASS_LAST) begin
              state_reg <= ST_JUMP;
            end
          end
        end
        ST_JUMP: begin
          iter_reg  <= iter_reg + 1'b1;
          state_reg <= ST_CHECK;
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      port_reg <= job_port;
      stamp_reg <= take_stamp;
      tset_reg <= take_tset;
      unconf_reg <= take_unconf;
      drift_reg <= take_drift;
      mod_reg <= take_mod;
      max_iter_reg <= take_max_iter;
      et_reg <= take_et;
      evm_err_reg <= take_evm_err;
      evm_ref_reg <= take_evm_ref;
      seq_reg <= take_seq;
    end
  end

  // Channel LLRs from the slot
  assign read_enable = (state_reg == ST_LOAD);
  assign read_index = load_count_reg;
  assign release_valid = (state_reg == ST_TAIL);

  // Row issue, one row per GROUPS cycles
  wire in_rows = (state_reg == ST_ROWS);
  wire s1_valid = in_rows && (row_reg <= ROW_LAST);
  wire shift = rows_shift_reg || load_shift_reg;
  wire jump = jump_reg;
  wire [ROW_W-1:0] next_row = row_reg + 1'b1;

  // Message RAM, cleared during the load and read one cycle ahead of each row
  wire rows_msg_we;
  wire [ROW_W-1:0] rows_msg_waddr;
  wire [MSG_W-1:0] rows_msg_wdata;
  reg clear_we_reg;
  reg [ROW_W-1:0] clear_addr_reg;
  wire clear_we = clear_we_reg;

  // The clear trails the load counter by a cycle to keep the state decode off the RAM's write path
  always @(posedge clk) begin
    if (rst) begin
      clear_we_reg <= 1'b0;
    end else begin
      clear_we_reg <= (state_reg == ST_LOAD) && (load_count_reg < ROWS);
    end
    clear_addr_reg <= load_count_reg[ROW_W-1:0];
  end
  wire msg_re = (state_reg == ST_DECIDE) || (in_rows && row_last_group && (next_row <= ROW_LAST));
  wire [ROW_W-1:0] msg_raddr = (state_reg == ST_DECIDE) ? {ROW_W{1'b0}} : next_row;
  wire [MSG_W-1:0] msg_rdata;

  cvt_ram_1r1w #(
      .WIDTH(MSG_W),
      .DEPTH(ROWS)
  ) u_msg_ram (
      .clk  (clk),
      .we   (rows_msg_we || clear_we),
      .waddr(clear_we ? clear_addr_reg : rows_msg_waddr),
      .wdata(clear_we ? {MSG_W{1'b0}} : rows_msg_wdata),
      .re   (msg_re),
      .raddr(msg_raddr),
      .rdata(msg_rdata)
  );

  // Posterior store and row pipeline
  wire [`CVT_ROW_WEIGHT*POST_W-1:0] post_value;
  wire [`CVT_CODE_BITS-1:0] hard;
  wire wb_write;
  wire [`CVT_ROW_WEIGHT*DELTA_W-1:0] wb_delta;

  cvt_dec_post #(
      .K      (K),
      .POST_W (POST_W),
      .DELTA_W(DELTA_W)
  ) u_post (
      .clk        (clk),
      .shift      (shift),
      .load       (load_shift_reg),
      .load_value (read_value),
      .jump       (jump),
      .write      (wb_write),
      .write_delta(wb_delta),
      .read_value (post_value),
      .hard       (hard)
  );

  cvt_dec_rows #(
      .NUM_LANES(NUM_LANES),
      .POST_W   (POST_W),
      .DELTA_W  (DELTA_W),
      .MSG_W    (MSG_W),
      .ROW_W    (ROW_W)
  ) u_rows (
      .clk       (clk),
      .rst       (rst),
      .s1_valid  (s1_valid),
      .s1_row    (row_reg),
      .s1_group  (group_reg),
      .s1_first  (group_reg == 2'd0),
      .s1_last   (row_last_group),
      .post_value(post_value),
      .msg_rdata (msg_rdata),
      .msg_we    (rows_msg_we),
      .msg_waddr (rows_msg_waddr),
      .msg_wdata (rows_msg_wdata),
      .shift     (shift),
      .wb_write  (wb_write),
      .wb_delta  (wb_delta)
  );

  cvt_dec_syndrome u_syndrome (
      .clk (clk),
      .rst (rst),
      .hard(hard),
      .zero(syndrome_zero)
  );

  // Result of the job
  reg syn_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      syn_ok_reg <= 1'b0;
    end else if (state_reg == ST_DECIDE) begin
      syn_ok_reg <= syndrome_zero;
    end
  end

  assign fin_valid = (state_reg == ST_FINISH);
  assign fin_port = port_reg;
  assign fin_stamp = stamp_reg;
  assign fin_tset = tset_reg;
  assign fin_unconf = unconf_reg;
  assign fin_drift = drift_reg;
  assign fin_mod = mod_reg;
  assign fin_iter = iter_reg;
  assign fin_syn_ok = syn_ok_reg;
  assign fin_evm_err = evm_err_reg;
  assign fin_evm_ref = evm_ref_reg;
  assign fin_seq = seq_reg;
  assign fin_payload = hard[`CVT_INFO_BITS-1:0];

endmodule

`include "cvt_defs.vh"

// Shared LDPC decoder. Each port fills its two LLR slots, finished frames
// queue as jobs in arrival order, and one layered min-sum core decodes them
// one after another. Decoded packets go to an output FIFO, or are dropped
// whole when it lacks room, so the receive chains never stall.

module cvt_dec #(
    parameter NUM_PORTS = 1,
    parameter NUM_LANES = 4
) (
    input wire clk,
    input wire rst,
    input wire [NUM_PORTS-1:0] rx_enable,

    input wire [                 NUM_PORTS-1:0] llr_start,
    input wire [    NUM_PORTS*`CVT_STAMP_W-1:0] llr_stamp,
    input wire [                 NUM_PORTS-1:0] llr_tset,
    input wire [                 NUM_PORTS-1:0] llr_drift,
    input wire [      NUM_PORTS*`CVT_MOD_W-1:0] llr_mod,
    input wire [     NUM_PORTS*`CVT_ITER_W-1:0] llr_max_iter,
    input wire [                 NUM_PORTS-1:0] llr_et,
    input wire [                 NUM_PORTS-1:0] llr_valid,
    input wire [NUM_PORTS*`CVT_LLR_INDEX_W-1:0] llr_index,
    input wire [      NUM_PORTS*`CVT_LLR_W-1:0] llr_value,
    input wire [                 NUM_PORTS-1:0] llr_done,
    input wire [                 NUM_PORTS-1:0] llr_unconf,
    input wire [      NUM_PORTS*`CVT_EVM_W-1:0] llr_evm_err,
    input wire [      NUM_PORTS*`CVT_EVM_W-1:0] llr_evm_ref,
    input wire [                 NUM_PORTS-1:0] llr_abort,

    output wire [           31:0] m_axis_tdata,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire                   m_axis_tlast,
    output wire [`CVT_PORT_W-1:0] m_axis_tid,

    output wire [NUM_PORTS-1:0] ev_overflow,
    output wire [NUM_PORTS-1:0] ev_decoded,
    output wire [NUM_PORTS-1:0] ev_synfail,
    output wire [NUM_PORTS-1:0] ev_hostdrop,
    output wire [NUM_PORTS-1:0] ev_unconf,

    output wire [NUM_PORTS-1:0] result_queued,
    output wire [NUM_PORTS-1:0] result_valid,
    output wire [NUM_PORTS-1:0] result_ok
);

  localparam QUEUE_DEPTH = 2 * NUM_PORTS;
  localparam QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  // LLR slots
  wire [NUM_PORTS-1:0] job_push;
  wire [NUM_PORTS-1:0] job_slot;
  wire job_valid;
  wire job_take;
  wire [`CVT_PORT_W-1:0] job_port;
  wire job_head_slot;

  wire [`CVT_STAMP_W-1:0] take_stamp;
  wire take_tset;
  wire take_unconf;
  wire take_drift;
  wire [`CVT_MOD_W-1:0] take_mod;
  wire [`CVT_ITER_W-1:0] take_max_iter;
  wire take_et;
  wire [`CVT_EVM_W-1:0] take_evm_err;
  wire [`CVT_EVM_W-1:0] take_evm_ref;
  wire [`CVT_SEQ_W-1:0] take_seq;

  wire read_enable;
  wire [`CVT_LLR_INDEX_W-1:0] read_index;
  wire [`CVT_LLR_W-1:0] read_value;
  wire release_valid;

  cvt_dec_slots #(
      .NUM_PORTS(NUM_PORTS)
  ) u_slots (
      .clk          (clk),
      .rst          (rst),
      .rx_enable    (rx_enable),
      .llr_start    (llr_start),
      .llr_stamp    (llr_stamp),
      .llr_tset     (llr_tset),
      .llr_drift    (llr_drift),
      .llr_mod      (llr_mod),
      .llr_max_iter (llr_max_iter),
      .llr_et       (llr_et),
      .llr_valid    (llr_valid),
      .llr_index    (llr_index),
      .llr_value    (llr_value),
      .llr_done     (llr_done),
      .llr_unconf   (llr_unconf),
      .llr_evm_err  (llr_evm_err),
      .llr_evm_ref  (llr_evm_ref),
      .llr_abort    (llr_abort),
      .job_push     (job_push),
      .job_slot     (job_slot),
      .take_valid   (job_take),
      .take_port    (job_port),
      .take_slot    (job_head_slot),
      .take_stamp   (take_stamp),
      .take_tset    (take_tset),
      .take_unconf  (take_unconf),
      .take_drift   (take_drift),
      .take_mod     (take_mod),
      .take_max_iter(take_max_iter),
      .take_et      (take_et),
      .take_evm_err (take_evm_err),
      .take_evm_ref (take_evm_ref),
      .take_seq     (take_seq),
      .read_enable  (read_enable),
      .read_index   (read_index),
      .read_value   (read_value),
      .release_valid(release_valid),
      .ev_overflow  (ev_overflow),
      .ev_unconf    (ev_unconf)
  );

  // Frames queued, for each port's count of results due
  reg [NUM_PORTS-1:0] queued_reg;

  always @(posedge clk) begin
    if (rst) queued_reg <= {NUM_PORTS{1'b0}};
    else queued_reg <= job_push;
  end

  assign result_queued = queued_reg;

  // Job queue
  // The level is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_LEVEL_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  cvt_dec_jobq #(
      .NUM_PORTS(NUM_PORTS),
      .DATA_W   (1),
      .DEPTH    (QUEUE_DEPTH)
  ) u_jobq (
      .clk    (clk),
      .rst    (rst),
      .s_push (job_push),
      .s_data (job_slot),
      .m_valid(job_valid),
      .m_ready(job_take),
      .m_port (job_port),
      .m_data (job_head_slot),
      .level  (queue_level)
  );

  // Core
  wire fin_valid;
  wire [`CVT_PORT_W-1:0] fin_port;
  wire [`CVT_STAMP_W-1:0] fin_stamp;
  wire fin_tset;
  wire fin_unconf;
  wire fin_drift;
  wire [`CVT_MOD_W-1:0] fin_mod;
  wire [`CVT_ITER_W-1:0] fin_iter;
  wire fin_syn_ok;
  wire [`CVT_EVM_W-1:0] fin_evm_err;
  wire [`CVT_EVM_W-1:0] fin_evm_ref;
  wire [`CVT_SEQ_W-1:0] fin_seq;
  wire [`CVT_INFO_BITS-1:0] fin_payload;

  cvt_dec_core #(
      .NUM_LANES(NUM_LANES)
  ) u_core (
      .clk          (clk),
      .rst          (rst),
      .job_valid    (job_valid),
      .job_take     (job_take),
      .job_port     (job_port),
      .take_stamp   (take_stamp),
      .take_tset    (take_tset),
      .take_unconf  (take_unconf),
      .take_drift   (take_drift),
      .take_mod     (take_mod),
      .take_max_iter(take_max_iter),
      .take_et      (take_et),
      .take_evm_err (take_evm_err),
      .take_evm_ref (take_evm_ref),
      .take_seq     (take_seq),
      .read_enable  (read_enable),
      .read_index   (read_index),
      .read_value   (read_value),
      .release_valid(release_valid),
      .fin_valid    (fin_valid),
      .fin_port     (fin_port),
      .fin_stamp    (fin_stamp),
      .fin_tset     (fin_tset),
      .fin_unconf   (fin_unconf),
      .fin_drift    (fin_drift),
      .fin_mod      (fin_mod),
      .fin_iter     (fin_iter),
      .fin_syn_ok   (fin_syn_ok),
      .fin_evm_err  (fin_evm_err),
      .fin_evm_ref  (fin_evm_ref),
      .fin_seq      (fin_seq),
      .fin_payload  (fin_payload)
  );

  // Output
  cvt_dec_out #(
      .NUM_PORTS(NUM_PORTS)
  ) u_out (
      .clk          (clk),
      .rst          (rst),
      .fin_valid    (fin_valid),
      .fin_port     (fin_port),
      .fin_stamp    (fin_stamp),
      .fin_tset     (fin_tset),
      .fin_unconf   (fin_unconf),
      .fin_drift    (fin_drift),
      .fin_mod      (fin_mod),
      .fin_iter     (fin_iter),
      .fin_syn_ok   (fin_syn_ok),
      .fin_evm_err  (fin_evm_err),
      .fin_evm_ref  (fin_evm_ref),
      .fin_seq      (fin_seq),
      .fin_payload  (fin_payload),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .ev_decoded   (ev_decoded),
      .ev_synfail   (ev_synfail),
      .ev_hostdrop  (ev_hostdrop),
      .result_valid (result_valid),
      .result_ok    (result_ok)
  );

endmodule

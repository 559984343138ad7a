`include "cvt_defs.vh"

// Transmit queues: one cvt_txq_port per port and the round-robin grant of
// the shared encoder. A granted job waits in a request register until the
// encoder takes it, and the result returns to the port named by its tag.

module cvt_txq #(
    parameter NUM_PORTS = 1
) (
    input wire clk,
    input wire rst,

    input  wire [NUM_PORTS*32-1:0] s_axis_tdata,
    input  wire [   NUM_PORTS-1:0] s_axis_tvalid,
    output wire [   NUM_PORTS-1:0] s_axis_tready,
    input  wire [   NUM_PORTS-1:0] s_axis_tlast,

    input wire [           NUM_PORTS-1:0] tx_enable,
    input wire [NUM_PORTS*`CVT_CFG_W-1:0] cfg,
    input wire [         `CVT_TIME_W-1:0] time_now,
    input wire                            time_set_event,

    output wire                        enc_req_valid,
    input  wire                        enc_req_ready,
    output wire [  `CVT_INFO_BITS-1:0] enc_req_info,
    output wire [     `CVT_PORT_W-1:0] enc_req_tag,
    input  wire                        enc_done_valid,
    input  wire [`CVT_PARITY_BITS-1:0] enc_done_parity,
    input  wire [     `CVT_PORT_W-1:0] enc_done_tag,

    output wire [                NUM_PORTS-1:0] m_frame_valid,
    input  wire [                NUM_PORTS-1:0] m_frame_ready,
    output wire [NUM_PORTS*`CVT_FRAME_BITS-1:0] m_frame_bits,
    output wire [    NUM_PORTS*`CVT_TIME_W-1:0] m_frame_launch,
    output wire [     NUM_PORTS*`CVT_MOD_W-1:0] m_frame_mod,
    output wire [   NUM_PORTS*`CVT_LOG2F_W-1:0] m_frame_log2f,

    output wire [  NUM_PORTS-1:0] ev_malformed,
    output wire [NUM_PORTS*4-1:0] ev_refused_count
);

  localparam INFO_W = `CVT_INFO_BITS;
  localparam PORT_W = `CVT_PORT_W;
  localparam CFG_W = `CVT_CFG_W;

  wire [       NUM_PORTS-1:0] request;
  wire [       NUM_PORTS-1:0] grant;
  wire [          PORT_W-1:0] grant_index;
  wire [NUM_PORTS*INFO_W-1:0] port_info;

  // Request register
  reg                         request_valid_reg;
  reg  [          INFO_W-1:0] request_info_reg;
  reg  [          PORT_W-1:0] request_tag_reg;
  reg  [          INFO_W-1:0] grant_info;

  wire                        advance = !request_valid_reg || enc_req_ready;

  cvt_txq_arb #(
      .NUM_PORTS(NUM_PORTS)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index)
  );

  integer p;
  always @(*) begin
    grant_info = {INFO_W{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (grant[p]) begin
        grant_info = port_info[p*INFO_W+:INFO_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg <= 1'b0;
    end else if (advance) begin
      request_valid_reg <= |grant;
    end
  end

  always @(posedge clk) begin
    if (advance && (|grant)) begin
      request_info_reg <= grant_info;
      request_tag_reg  <= grant_index;
    end
  end

  assign enc_req_valid = request_valid_reg;
  assign enc_req_info  = request_info_reg;
  assign enc_req_tag   = request_tag_reg;

  // Ports
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      // The transmit half reads only MOD and LOG2F of the port's configuration
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CFG_W-1:0] port_cfg = cfg[port*CFG_W+:CFG_W];
      /* verilator lint_on UNUSEDSIGNAL */

      cvt_txq_port u_port (
          .clk             (clk),
          .rst             (rst),
          .enable          (tx_enable[port]),
          .cfg_mod         (port_cfg[`CVT_CFG_MOD]),
          .cfg_log2f       (port_cfg[`CVT_CFG_LOG2F]),
          .time_now        (time_now),
          .time_set_event  (time_set_event),
          .s_axis_tdata    (s_axis_tdata[port*32+:32]),
          .s_axis_tvalid   (s_axis_tvalid[port]),
          .s_axis_tready   (s_axis_tready[port]),
          .s_axis_tlast    (s_axis_tlast[port]),
          .enc_request     (request[port]),
          .enc_grant       (grant[port]),
          .enc_info        (port_info[port*INFO_W+:INFO_W]),
          .enc_done        (enc_done_valid && (enc_done_tag == port)),
          .enc_parity      (enc_done_parity),
          .m_frame_valid   (m_frame_valid[port]),
          .m_frame_ready   (m_frame_ready[port]),
          .m_frame_bits    (m_frame_bits[port*`CVT_FRAME_BITS+:`CVT_FRAME_BITS]),
          .m_frame_launch  (m_frame_launch[port*`CVT_TIME_W+:`CVT_TIME_W]),
          .m_frame_mod     (m_frame_mod[port*`CVT_MOD_W+:`CVT_MOD_W]),
          .m_frame_log2f   (m_frame_log2f[port*`CVT_LOG2F_W+:`CVT_LOG2F_W]),
          .ev_malformed    (ev_malformed[port]),
          .ev_refused_count(ev_refused_count[port*4+:4])
      );
    end
  endgenerate

endmodule

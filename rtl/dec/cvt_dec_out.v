`include "cvt_defs.vh"

// Decoded packets into the output FIFO. A finished job either finds room for
// all 12 words, and they are written one per cycle, or its packet is dropped
// and counted, so the core never waits for the host.

module cvt_dec_out #(
    parameter NUM_PORTS = 1,
    parameter FIFO_PACKETS = 4
) (
    input wire clk,
    input wire rst,

    input wire                      fin_valid,
    input wire [   `CVT_PORT_W-1:0] fin_port,
    input wire [  `CVT_STAMP_W-1:0] fin_stamp,
    input wire                      fin_tset,
    input wire                      fin_unconf,
    input wire                      fin_drift,
    input wire [    `CVT_MOD_W-1:0] fin_mod,
    input wire [   `CVT_ITER_W-1:0] fin_iter,
    input wire                      fin_syn_ok,
    input wire [    `CVT_EVM_W-1:0] fin_evm_err,
    input wire [    `CVT_EVM_W-1:0] fin_evm_ref,
    input wire [    `CVT_SEQ_W-1:0] fin_seq,
    input wire [`CVT_INFO_BITS-1:0] fin_payload,

    output wire [           31:0] m_axis_tdata,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire                   m_axis_tlast,
    output wire [`CVT_PORT_W-1:0] m_axis_tid,

    output wire [NUM_PORTS-1:0] ev_decoded,
    output wire [NUM_PORTS-1:0] ev_synfail,
    output wire [NUM_PORTS-1:0] ev_hostdrop,

    output wire [NUM_PORTS-1:0] result_valid,
    output wire [NUM_PORTS-1:0] result_ok
);

  localparam WORDS = `CVT_RX_WORDS;
  localparam DEPTH = FIFO_PACKETS * WORDS;
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam ENTRY_W = 32 + `CVT_PORT_W + 1;
  localparam COUNT_W = 4;
  localparam PAYLOAD_W = `CVT_TX_PAYLOAD_WORDS * 32;
  localparam [LEVEL_W-1:0] ROOM_LIMIT = DEPTH - WORDS;
  localparam [COUNT_W-1:0] WORD_LAST = WORDS - 1;

  wire [LEVEL_W-1:0] level;
  wire fifo_ready;
  wire room = (level <= ROOM_LIMIT);

  reg writing_reg;
  reg [COUNT_W-1:0] word_reg;
  reg [`CVT_PORT_W-1:0] port_reg;
  reg [31:0] status_reg;
  reg [`CVT_STAMP_W-1:0] stamp_reg;
  reg [`CVT_EVM_W-1:0] evm_err_reg;
  reg [`CVT_EVM_W-1:0] evm_ref_reg;
  reg [PAYLOAD_W-1:0] payload_reg;
  reg [NUM_PORTS-1:0] decoded_reg;
  reg [NUM_PORTS-1:0] synfail_reg;
  reg [NUM_PORTS-1:0] hostdrop_reg;

  // Status word
  wire [31:0] status;
  assign status[`CVT_ST_PORT] = fin_port;
  assign status[`CVT_ST_MOD] = fin_mod;
  assign status[`CVT_ST_ITER] = fin_iter;
  assign status[`CVT_ST_SYN_OK] = fin_syn_ok;
  assign status[`CVT_ST_TSET] = fin_tset;
  assign status[`CVT_ST_UNCONF] = fin_unconf;
  assign status[`CVT_ST_TDRIFT] = fin_drift;
  assign status[15:13] = 3'd0;
  assign status[`CVT_ST_SEQ] = fin_seq;

  wire accept = fin_valid && room && !writing_reg;

  // Packet words
  always @(posedge clk) begin
    if (rst) begin
      writing_reg <= 1'b0;
      word_reg <= {COUNT_W{1'b0}};
    end else if (accept) begin
      writing_reg <= 1'b1;
      word_reg <= {COUNT_W{1'b0}};
    end else if (writing_reg && fifo_ready) begin
      word_reg <= word_reg + 1'b1;
      if (word_reg == WORD_LAST) begin
        writing_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      port_reg <= fin_port;
      status_reg <= status;
      stamp_reg <= fin_stamp;
      evm_err_reg <= fin_evm_err;
      evm_ref_reg <= fin_evm_ref;
      payload_reg <= {{(PAYLOAD_W - `CVT_INFO_BITS) {1'b0}}, fin_payload};
    end
  end

  reg [31:0] word;
  always @(*) begin
    case (word_reg)
      4'd0: word = status_reg;
      4'd1: word = {16'd0, stamp_reg[15:0]};
      4'd2: word = stamp_reg[47:16];
      4'd3: word = stamp_reg[79:48];
      4'd4: word = evm_err_reg;
      4'd5: word = evm_ref_reg;
      4'd6: word = payload_reg[31:0];
      4'd7: word = payload_reg[63:32];
      4'd8: word = payload_reg[95:64];
      4'd9: word = payload_reg[127:96];
      4'd10: word = payload_reg[159:128];
      default: word = payload_reg[191:160];
    endcase
  end

  // Output FIFO
  wire [ENTRY_W-1:0] fifo_out;

  cvt_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(writing_reg),
      .s_ready(fifo_ready),
      .s_data ({word_reg == WORD_LAST, port_reg, word}),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_data (fifo_out),
      .level  (level)
  );

  assign m_axis_tlast = fifo_out[ENTRY_W-1];
  assign m_axis_tid   = fifo_out[32+:`CVT_PORT_W];
  assign m_axis_tdata = fifo_out[31:0];

  // Events and per-frame results
  // Every finished frame reports to its port's frame synchronizer, also when
  // its packet is dropped here.
  reg [NUM_PORTS-1:0] result_ok_reg;
  integer p;
  always @(posedge clk) begin
    if (rst) begin
      decoded_reg   <= {NUM_PORTS{1'b0}};
      synfail_reg   <= {NUM_PORTS{1'b0}};
      hostdrop_reg  <= {NUM_PORTS{1'b0}};
      result_ok_reg <= {NUM_PORTS{1'b0}};
    end else begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        decoded_reg[p]   <= fin_valid && (fin_port == p[`CVT_PORT_W-1:0]);
        synfail_reg[p]   <= fin_valid && !fin_syn_ok && (fin_port == p[`CVT_PORT_W-1:0]);
        hostdrop_reg[p]  <= fin_valid && !accept && (fin_port == p[`CVT_PORT_W-1:0]);
        result_ok_reg[p] <= fin_valid && fin_syn_ok && (fin_port == p[`CVT_PORT_W-1:0]);
      end
    end
  end

  assign ev_decoded = decoded_reg;
  assign ev_synfail = synfail_reg;
  assign ev_hostdrop = hostdrop_reg;
  assign result_valid = decoded_reg;
  assign result_ok = result_ok_reg;

endmodule

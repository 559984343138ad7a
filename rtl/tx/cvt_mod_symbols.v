`include "cvt_defs.vh"

// Frame symbol source: header, then the whitened coded bits mapped to +1/-1.
// A frame is loaded on the tick that sends its first symbol. A closing header
// is an idle frame cut after its 13 header symbols, and the source sends zeros
// once it ends.

module cvt_mod_symbols (
    input wire clk,
    input wire rst,
    input wire tick,

    input wire                       load,
    input wire                       load_idle,
    input wire                       load_close,
    input wire [`CVT_FRAME_BITS-1:0] load_bits,
    input wire [     `CVT_MOD_W-1:0] load_mod,

    output reg  [1:0] symbol_i,
    output reg  [1:0] symbol_q,
    output wire       at_boundary
);

  localparam FRAME_BITS = `CVT_FRAME_BITS;
  localparam HEADER = `CVT_HEADER_SYMBOLS;
  localparam [8:0] SYMBOLS_BPSK = 9'd269;
  localparam [8:0] SYMBOLS_QUAD = 9'd141;
  localparam [8:0] HEADER_SYMBOLS = HEADER;
  localparam [1:0] SYMBOL_ZERO = 2'b00;
  localparam [1:0] SYMBOL_PLUS = 2'b10;
  localparam [1:0] SYMBOL_MINUS = 2'b11;
  localparam [`CVT_HEADER_SYMBOLS-1:0] BARKER = `CVT_BARKER;
  localparam [15:0] BARKER_PADDED = {BARKER, 3'b000};
  localparam [8:0] PN9_SEED = 9'h1ff;

  reg active_reg;
  reg idle_reg;
  reg close_reg;
  reg [`CVT_MOD_W-1:0] mod_reg;
  reg [8:0] index_reg;
  reg [FRAME_BITS-1:0] bits_reg;
  reg [8:0] whitening_reg;

  wire bpsk = (mod_reg == `CVT_MOD_BPSK);
  wire [8:0] data_symbols = bpsk ? SYMBOLS_BPSK : SYMBOLS_QUAD;
  wire [8:0] frame_symbols = close_reg ? HEADER_SYMBOLS : data_symbols;

  assign at_boundary = active_reg && !close_reg && (index_reg == frame_symbols);

  // PN9 of x^9 + x^5 + 1: bit 0 holds the current whitening bit
  wire [8:0] whitening_one = {whitening_reg[5] ^ whitening_reg[0], whitening_reg[8:1]};
  wire [8:0] whitening_two = {whitening_one[5] ^ whitening_one[0], whitening_one[8:1]};

  // Header: Barker, alternate symbols negated in an idle frame
  wire [3:0] header_index = index_reg[3:0];
  wire       barker_bit = BARKER_PADDED[4'd15-header_index];
  wire       header_negative = ~barker_bit ^ (idle_reg & header_index[0]);
  wire [1:0] header_symbol = header_negative ? SYMBOL_MINUS : SYMBOL_PLUS;

  // Payload: bit b maps to 1 - 2b
  wire       bit_first = bits_reg[0] ^ whitening_reg[0];
  wire       bit_second = bits_reg[1] ^ whitening_reg[1];
  wire [1:0] payload_i = bit_first ? SYMBOL_MINUS : SYMBOL_PLUS;
  wire [1:0] payload_q = bit_second ? SYMBOL_MINUS : SYMBOL_PLUS;

  wire       in_frame = active_reg && (index_reg < frame_symbols);
  wire       in_header = index_reg < HEADER;

  // Symbol 0 is the first Barker symbol for data and idle frames alike
  always @(*) begin
    if (load) begin
      symbol_i = SYMBOL_PLUS;
      symbol_q = (load_mod == `CVT_MOD_BPSK) ? SYMBOL_ZERO : SYMBOL_PLUS;
    end else if (in_frame && in_header) begin
      symbol_i = header_symbol;
      symbol_q = bpsk ? SYMBOL_ZERO : header_symbol;
    end else if (in_frame) begin
      symbol_i = payload_i;
      symbol_q = bpsk ? SYMBOL_ZERO : payload_q;
    end else begin
      symbol_i = SYMBOL_ZERO;
      symbol_q = SYMBOL_ZERO;
    end
  end

  // Frame state
  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      idle_reg <= 1'b0;
      close_reg <= 1'b0;
      mod_reg <= `CVT_MOD_BPSK;
      index_reg <= 9'd0;
    end else if (tick) begin
      if (load) begin
        active_reg <= 1'b1;
        idle_reg <= load_idle;
        close_reg <= load_close;
        mod_reg <= load_mod;
        index_reg <= 9'd1;
      end else if (in_frame) begin
        index_reg <= index_reg + 9'd1;
      end else begin
        active_reg <= 1'b0;
      end
    end
  end

  // Coded bits and whitening, consumed one or two per payload symbol
  always @(posedge clk) begin
    if (rst) begin
      bits_reg <= {FRAME_BITS{1'b0}};
      whitening_reg <= PN9_SEED;
    end else if (tick) begin
      if (load) begin
        bits_reg <= load_idle ? {FRAME_BITS{1'b0}} : load_bits;
        whitening_reg <= PN9_SEED;
      end else if (in_frame && !in_header) begin
        if (bpsk) begin
          bits_reg <= {1'b0, bits_reg[FRAME_BITS-1:1]};
          whitening_reg <= whitening_one;
        end else begin
          bits_reg <= {2'b00, bits_reg[FRAME_BITS-1:2]};
          whitening_reg <= whitening_two;
        end
      end
    end
  end

endmodule

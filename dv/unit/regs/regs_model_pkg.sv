// Register map model, written from the Registers section of the interface specification

package regs_model_pkg;

  localparam int MAX_PORTS = 4;
  localparam int NUM_COUNTERS = 10;

  // Global page
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] VERSION = 12'h004;
  localparam bit [11:0] BUILD = 12'h008;
  localparam bit [11:0] TIME_LO = 12'h010;
  localparam bit [11:0] TIME_HI = 12'h014;
  localparam bit [11:0] TSET_LO = 12'h018;
  localparam bit [11:0] TSET_HI = 12'h01C;
  localparam bit [11:0] PPS_LO = 12'h020;
  localparam bit [11:0] PPS_HI = 12'h024;
  localparam bit [11:0] IRQ_STATUS = 12'h028;
  localparam bit [11:0] IRQ_ENABLE = 12'h02C;
  localparam bit [11:0] ERROR = 12'h030;

  // Port page offsets
  localparam bit [7:0] MODE = 8'h00;
  localparam bit [7:0] AGC = 8'h04;
  localparam bit [7:0] CFC = 8'h08;
  localparam bit [7:0] FFC = 8'h0C;
  localparam bit [7:0] TIM = 8'h10;
  localparam bit [7:0] COMMIT = 8'h14;
  localparam bit [7:0] CTRL = 8'h18;
  localparam bit [7:0] STATUS = 8'h1C;
  localparam bit [7:0] COUNTER_BASE = 8'h20;

  // Counter order from TX_SENT at 0x20 to RX_UNCONFIRMED at 0x44
  localparam int TX_SENT = 0;
  localparam int TX_MALFORMED = 1;
  localparam int TX_REFUSED = 2;
  localparam int RX_FRAMES = 3;
  localparam int RX_LOSS = 4;
  localparam int RX_OVERFLOW = 5;
  localparam int DEC_FRAMES = 6;
  localparam int DEC_SYNFAIL = 7;
  localparam int DEC_HOSTDROP = 8;
  localparam int RX_UNCONFIRMED = 9;

  localparam bit [31:0] ID_VALUE = 32'h4356_5449;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] MODE_RESET = 32'h0001_1001;
  localparam bit [31:0] MODE_FIELDS = 32'h0001_1F73;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // Everything the block sees in one cycle
  typedef struct packed {
    bit [63:0] time_now;
    bit [63:0] pps_time;
    bit pps_event;
    bit strobe_error;
    bit [MAX_PORTS-1:0][1:0] lock_state;
    bit [MAX_PORTS-1:0] tx_streaming;
    bit [MAX_PORTS-1:0] tx_sent;
    bit [MAX_PORTS-1:0] tx_malformed;
    bit [MAX_PORTS-1:0][3:0] tx_refused_count;
    bit [MAX_PORTS-1:0] tx_refused_launch;
    bit [MAX_PORTS-1:0] rx_frame;
    bit [MAX_PORTS-1:0] rx_loss;
    bit [MAX_PORTS-1:0] rx_overflow;
    bit [MAX_PORTS-1:0] dec_frame;
    bit [MAX_PORTS-1:0] dec_synfail;
    bit [MAX_PORTS-1:0] dec_hostdrop;
    bit [MAX_PORTS-1:0] rx_unconfirmed;
  } cycle_inputs_t;

  class regs_model;
    int num_ports;
    int num_lanes;
    bit [15:0] reset_gain[5][2];

    // Pending and committed configuration
    bit [31:0] mode[MAX_PORTS];
    bit [31:0] agc[MAX_PORTS];
    bit [31:0] cfc[MAX_PORTS];
    bit [31:0] ffc[MAX_PORTS];
    bit [31:0] tim[MAX_PORTS];
    bit [31:0] ctrl[MAX_PORTS];
    bit [127:0] cfg[MAX_PORTS];
    bit commit_pulse[MAX_PORTS];
    bit [31:0] counter[MAX_PORTS][NUM_COUNTERS];

    // Global page
    bit [31:0] irq_status;
    bit [31:0] irq_enable;
    bit [31:0] error;
    bit [31:0] tset_lo;
    bit [31:0] tset_hi;
    bit [63:0] set_value;
    bit set_request;
    bit [31:0] time_hi;
    bit [31:0] pps_hi;
    bit irq;

    function new(int num_ports, int num_lanes, bit [15:0] agc_reset, bit [15:0] cfc_reset,
                 bit [15:0] ffc_kp, bit [15:0] ffc_ki, bit [15:0] tim_kp, bit [15:0] tim_ki);
      this.num_ports = num_ports;
      this.num_lanes = num_lanes;
      reset_gain[0]  = '{agc_reset, 16'h0};
      reset_gain[1]  = '{cfc_reset, 16'h0};
      reset_gain[2]  = '{ffc_kp, ffc_ki};
      reset_gain[3]  = '{tim_kp, tim_ki};
      reset();
    endfunction

    function bit [127:0] bundle(int p);
      return {tim[p], ffc[p], cfc[p][15:0], agc[p][15:0], mode[p]};
    endfunction

    function void reset();
      for (int p = 0; p < MAX_PORTS; p++) begin
        mode[p] = MODE_RESET;
        agc[p] = {16'h0, reset_gain[0][0]};
        cfc[p] = {16'h0, reset_gain[1][0]};
        ffc[p] = {reset_gain[2][1], reset_gain[2][0]};
        tim[p] = {reset_gain[3][1], reset_gain[3][0]};
        ctrl[p] = 0;
        cfg[p] = bundle(p);
        commit_pulse[p] = 0;
        for (int c = 0; c < NUM_COUNTERS; c++) counter[p][c] = 0;
      end
      irq_status = 0;
      irq_enable = 0;
      error = 0;
      tset_lo = 0;
      tset_hi = 0;
      set_value = 0;
      set_request = 0;
      time_hi = 0;
      pps_hi = 0;
      irq = 0;
    endfunction

    // Bits that exist in IRQ_STATUS and IRQ_ENABLE for this build
    function bit [31:0] irq_bits();
      bit [31:0] bits = 32'h0003_0000;
      for (int p = 0; p < num_ports; p++) bits |= 32'hF << (4 * p);
      return bits;
    endfunction

    function bit mapped(bit [11:0] address);
      bit [11:0] word = {address[11:2], 2'b00};
      int page = word[11:8];
      if (page == 0) begin
        return word inside {ID, VERSION, BUILD, TIME_LO, TIME_HI, TSET_LO, TSET_HI, PPS_LO, PPS_HI,
                            IRQ_STATUS, IRQ_ENABLE, ERROR};
      end
      return (page <= num_ports) && (word[7:0] <= 8'h44);
    endfunction

    static function bit [31:0] bytes(bit [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    static function bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb,
                                     bit [31:0] fields);
      return ((old_value & ~bytes(strb)) | (data & bytes(strb))) & fields;
    endfunction

    static function bit mode_valid(bit [31:0] value);
      int max_iter = value[12:8];
      return (value[1:0] != 3) && (value[6:4] <= 4) && (max_iter >= 1) && (max_iter <= 16);
    endfunction

    // Value of a read in this cycle, before its capture side effect
    function bit [33:0] read(bit [11:0] address, cycle_inputs_t in);
      bit [11:0] word = {address[11:2], 2'b00};
      int page = word[11:8];
      int p = page - 1;
      bit [7:0] offset = word[7:0];
      if (!mapped(address)) return {SLVERR, 32'h0};
      if (page == 0) begin
        case (word)
          ID: return {OKAY, ID_VALUE};
          VERSION: return {OKAY, VERSION_VALUE};
          BUILD: return {OKAY, 32'(num_ports) | (32'(num_lanes) << 8)};
          TIME_LO: return {OKAY, in.time_now[31:0]};
          TIME_HI: return {OKAY, time_hi};
          TSET_LO: return {OKAY, tset_lo};
          TSET_HI: return {OKAY, tset_hi};
          PPS_LO: return {OKAY, in.pps_time[31:0]};
          PPS_HI: return {OKAY, pps_hi};
          IRQ_STATUS: return {OKAY, irq_status};
          IRQ_ENABLE: return {OKAY, irq_enable};
          ERROR: return {OKAY, error};
          default: return {SLVERR, 32'h0};
        endcase
      end
      case (offset)
        MODE: return {OKAY, mode[p]};
        AGC: return {OKAY, agc[p]};
        CFC: return {OKAY, cfc[p]};
        FFC: return {OKAY, ffc[p]};
        TIM: return {OKAY, tim[p]};
        COMMIT: return {OKAY, 32'h0};
        CTRL: return {OKAY, ctrl[p]};
        STATUS: return {OKAY, 32'(in.lock_state[p]) | (32'(in.tx_streaming[p]) << 2)};
        default: return {OKAY, counter[p][(offset-COUNTER_BASE)/4]};
      endcase
    endfunction

    static function bit [31:0] saturate(bit [31:0] count, int step);
      longint sum = longint'(count) + step;
      return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
    endfunction

    // One clock cycle: a read and a completing write, if any, and the events
    function void cycle(cycle_inputs_t in, bit read_fire, bit [11:0] read_address,
                        output bit [33:0] read_result, input bit write_fire,
                        bit [11:0] write_address, bit [31:0] data, bit [3:0] strb,
                        output bit [1:0] write_response);
      bit [31:0] status_before = irq_status;
      bit [31:0] enable_before = irq_enable;
      bit [31:0] error_before = error;
      bit [31:0] irq_clear = 0;
      bit [31:0] error_clear = 0;
      bit [31:0] error_events = 0;
      bit [31:0] irq_events = 0;
      bit request = 0;
      bit commit[MAX_PORTS];
      foreach (commit[p]) commit[p] = 0;
      read_result = '0;
      write_response = OKAY;

      // Reads see the state before this cycle
      if (read_fire) begin
        bit [11:0] word = {read_address[11:2], 2'b00};
        read_result = read(read_address, in);
        if (word == TIME_LO) time_hi = in.time_now[63:32];
        if (word == PPS_LO) pps_hi = in.pps_time[63:32];
      end

      if (write_fire) begin
        bit [11:0] word = {write_address[11:2], 2'b00};
        int page = word[11:8];
        int p = page - 1;
        write_response = mapped(write_address) ? OKAY : SLVERR;
        if (write_response == OKAY && page == 0) begin
          case (word)
            TSET_LO: tset_lo = merge(tset_lo, data, strb, '1);
            TSET_HI: begin
              if (strb != 0) begin
                tset_hi   = merge(tset_hi, data, strb, '1);
                set_value = {tset_hi, tset_lo};
                request   = 1;
              end
            end
            IRQ_STATUS: irq_clear = data & bytes(strb);
            IRQ_ENABLE: irq_enable = merge(irq_enable, data, strb, irq_bits());
            ERROR: error_clear = data & bytes(strb);
            default: ;
          endcase
        end else if (write_response == OKAY) begin
          case (word[7:0])
            MODE: mode[p] = merge(mode[p], data, strb, MODE_FIELDS);
            AGC: agc[p] = merge(agc[p], data, strb, 32'hFFFF);
            CFC: cfc[p] = merge(cfc[p], data, strb, 32'hFFFF);
            FFC: ffc[p] = merge(ffc[p], data, strb, '1);
            TIM: tim[p] = merge(tim[p], data, strb, '1);
            CTRL: ctrl[p] = merge(ctrl[p], data, strb, 32'h3);
            COMMIT: begin
              if (strb[0] && data[0]) begin
                if (mode_valid(mode[p])) begin
                  cfg[p] = bundle(p);
                  commit[p] = 1;
                end else begin
                  error_events[1] = 1;
                end
              end
            end
            default: ;
          endcase
        end
      end

      // Events win over a same-cycle clear
      error_events[0] = in.strobe_error;
      error = (error_before & ~error_clear) | error_events;
      for (int p = 0; p < num_ports; p++) begin
        int refused = int'(in.tx_refused_count[p]) + int'(in.tx_refused_launch[p]);
        irq_events[4*p+0] = (refused != 0);
        irq_events[4*p+1] = in.rx_overflow[p];
        irq_events[4*p+2] = in.dec_hostdrop[p];
        irq_events[4*p+3] = in.rx_loss[p];
        counter[p][TX_SENT] = saturate(counter[p][TX_SENT], in.tx_sent[p]);
        counter[p][TX_MALFORMED] = saturate(counter[p][TX_MALFORMED], in.tx_malformed[p]);
        counter[p][TX_REFUSED] = saturate(counter[p][TX_REFUSED], refused);
        counter[p][RX_FRAMES] = saturate(counter[p][RX_FRAMES], in.rx_frame[p]);
        counter[p][RX_LOSS] = saturate(counter[p][RX_LOSS], in.rx_loss[p]);
        counter[p][RX_OVERFLOW] = saturate(counter[p][RX_OVERFLOW], in.rx_overflow[p]);
        counter[p][DEC_FRAMES] = saturate(counter[p][DEC_FRAMES], in.dec_frame[p]);
        counter[p][DEC_SYNFAIL] = saturate(counter[p][DEC_SYNFAIL], in.dec_synfail[p]);
        counter[p][DEC_HOSTDROP] = saturate(counter[p][DEC_HOSTDROP], in.dec_hostdrop[p]);
        counter[p][RX_UNCONFIRMED] = saturate(counter[p][RX_UNCONFIRMED], in.rx_unconfirmed[p]);
      end
      irq_events[16] = in.pps_event;
      irq_events[17] = |(error_events & ~error_before);
      irq_status = (status_before & ~irq_clear) | irq_events;

      // Registered outputs of the next cycle
      irq = |(status_before & enable_before);
      set_request = request;
      foreach (commit[p]) commit_pulse[p] = commit[p];
    endfunction

  endclass

endpackage

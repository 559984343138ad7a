// Cover points of the test plan, bound to the units that show them

`include "cvt_defs.vh"

// Lock states and transitions, and the carrier rotation and rail pairing of each data frame
module cvt_fsync_cover (
    input wire                   clk,
    input wire                   rst,
    input wire [`CVT_CFG_W-1:0]  cfg,
    input wire [`CVT_LOCK_W-1:0] lock_state,
    input wire                   sym_valid,
    input wire [`CVT_LLR_INDEX_W-1:0] sym_index,
    input wire [            1:0] rotation
);

  localparam [1:0] MOD_BPSK = 2'd0;
  localparam [1:0] MOD_QPSK = 2'd1;
  localparam [1:0] MOD_OQPSK = 2'd2;

  covergroup lock_cover with function sample (int state);
    coverpoint state {
      bins search = {`CVT_LOCK_SEARCH}; bins verify = {`CVT_LOCK_VERIFY}; bins locked = {`CVT_LOCK_LOCKED};
    }
  endgroup

  // A transition is coded as 4 x from + to
  covergroup lock_transition_cover with function sample (int transition);
    coverpoint transition {
      bins search_to_verify = {4 * `CVT_LOCK_SEARCH + `CVT_LOCK_VERIFY};
      bins verify_to_search = {4 * `CVT_LOCK_VERIFY + `CVT_LOCK_SEARCH};
      bins verify_to_locked = {4 * `CVT_LOCK_VERIFY + `CVT_LOCK_LOCKED};
      bins locked_to_search = {4 * `CVT_LOCK_LOCKED + `CVT_LOCK_SEARCH};
    }
  endgroup

  // The fourfold phase ambiguity of QPSK and OQPSK; OQPSK at 90 and 270 degrees also swaps its rails
  covergroup ambiguity_cover with function sample (int hypothesis);
    coverpoint hypothesis {
      bins qpsk_0 = {0}; bins qpsk_90 = {1}; bins qpsk_180 = {2}; bins qpsk_270 = {3};
      bins oqpsk_0 = {4}; bins oqpsk_90_swapped = {5}; bins oqpsk_180 = {6}; bins oqpsk_270_swapped = {7};
    }
  endgroup

  covergroup bpsk_ambiguity_cover with function sample (int rotation_code);
    coverpoint rotation_code {bins bpsk_0 = {0}; bins bpsk_180 = {2};}
  endgroup

  lock_cover lock_coverage = new();
  lock_transition_cover lock_transition_coverage = new();
  ambiguity_cover ambiguity_coverage = new();
  bpsk_ambiguity_cover bpsk_ambiguity_coverage = new();

  reg [`CVT_LOCK_W-1:0] state_seen_reg;
  reg sampled_reg;

  always @(posedge clk) begin
    if (rst) begin
      sampled_reg <= 1'b0;
    end else begin
      sampled_reg <= 1'b1;
      state_seen_reg <= lock_state;
      if (!sampled_reg || lock_state != state_seen_reg) lock_coverage.sample(int'(lock_state));
      if (sampled_reg && lock_state != state_seen_reg) begin
        lock_transition_coverage.sample(4 * int'(state_seen_reg) + int'(lock_state));
      end
    end
  end

  // Rotation in use at the first payload symbol of a data frame
  always @(posedge clk) begin
    if (!rst && sym_valid && sym_index == '0) begin
      case (cfg[`CVT_CFG_MOD])
        MOD_QPSK: ambiguity_coverage.sample(int'(rotation));
        MOD_OQPSK: ambiguity_coverage.sample(4 + int'(rotation));
        MOD_BPSK: bpsk_ambiguity_coverage.sample(int'(rotation));
        default: ;
      endcase
    end
  end

endmodule

// Iteration counts, early termination and unconfirmed frames of finished jobs
module cvt_dec_cover (
    input wire                     clk,
    input wire                     rst,
    input wire                     job_take,
    input wire [`CVT_ITER_W-1:0]   take_max_iter,
    input wire                     take_et,
    input wire                     fin_valid,
    input wire [`CVT_ITER_W-1:0]   fin_iter,
    input wire                     fin_syn_ok,
    input wire                     fin_unconf
);

  covergroup iteration_cover with function sample (int iterations, bit syn_ok);
    coverpoint iterations {bins none = {0}; bins few = {[1 : 4]}; bins many = {[5 : 15]}; bins most = {16};}
    coverpoint syn_ok;
  endgroup

  // Outcome: 0 ET off, 1 ET stopped before MAX_ITER, 2 ET on and MAX_ITER reached
  covergroup termination_cover with function sample (int outcome);
    coverpoint outcome {bins et_off = {0}; bins et_stopped_early = {1}; bins et_ran_out = {2};}
  endgroup

  // Frames handed on at the second missing header carry UNCONF
  covergroup unconf_cover with function sample (bit unconf);
    coverpoint unconf {bins confirmed = {0}; bins unconfirmed = {1};}
  endgroup

  iteration_cover iteration_coverage = new();
  termination_cover termination_coverage = new();
  unconf_cover unconf_coverage = new();

  reg [`CVT_ITER_W-1:0] max_iter_reg;
  reg et_reg;

  always @(posedge clk) begin
    if (job_take) begin
      max_iter_reg <= take_max_iter;
      et_reg <= take_et;
    end
    if (!rst && fin_valid) begin
      iteration_coverage.sample(int'(fin_iter), fin_syn_ok);
      termination_coverage.sample(!et_reg ? 0 : (fin_iter < max_iter_reg) ? 1 : 2);
      unconf_coverage.sample(fin_unconf);
    end
  end

endmodule

// Packets written or dropped for want of output room
module cvt_hostdrop_cover #(
    parameter NUM_PORTS = 1
) (
    input wire                 clk,
    input wire                 rst,
    input wire [NUM_PORTS-1:0] ev_decoded,
    input wire [NUM_PORTS-1:0] ev_hostdrop
);

  covergroup hostdrop_cover with function sample (bit dropped);
    coverpoint dropped {bins written = {0}; bins host_drop = {1};}
  endgroup

  hostdrop_cover hostdrop_coverage = new();

  always @(posedge clk) begin
    if (!rst) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ev_decoded[port]) hostdrop_coverage.sample(ev_hostdrop[port]);
      end
    end
  end

endmodule

// Register accesses by the access type of the address, from the interface's register map
module cvt_regs_cover #(
    parameter NUM_PORTS = 1
) (
    input wire                        clk,
    input wire                        rst,
    input wire [`CVT_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                        s_axil_awvalid,
    input wire                        s_axil_awready,
    input wire [                 3:0] s_axil_wstrb,
    input wire                        s_axil_wvalid,
    input wire                        s_axil_wready,
    input wire                        s_axil_bvalid,
    input wire                        s_axil_bready,
    input wire [`CVT_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire                        s_axil_arvalid,
    input wire                        s_axil_arready
);

  localparam ACCESS_RO = 0;
  localparam ACCESS_RW = 1;
  localparam ACCESS_W1C = 2;
  localparam ACCESS_WO = 3;
  localparam ACCESS_UNMAPPED = 4;

  function automatic int access_type(input logic [`CVT_AXIL_ADDR_W-1:0] address);
    int page, offset;
    page = int'(address) / 256;
    offset = int'(address) % 256 & ~3;
    if (page == 0) begin
      case (offset)
        'h000, 'h004, 'h008, 'h010, 'h014, 'h020, 'h024: return ACCESS_RO;
        'h018, 'h01C, 'h02C: return ACCESS_RW;
        'h028, 'h030: return ACCESS_W1C;
        default: return ACCESS_UNMAPPED;
      endcase
    end
    if (page > NUM_PORTS) return ACCESS_UNMAPPED;
    if (offset <= 'h10 || offset == 'h18) return ACCESS_RW;
    if (offset == 'h14) return ACCESS_WO;
    if (offset <= 'h40) return ACCESS_RO;
    return ACCESS_UNMAPPED;
  endfunction

  covergroup read_cover with function sample (int access);
    coverpoint access {
      bins read_ro = {ACCESS_RO}; bins read_rw = {ACCESS_RW}; bins read_w1c = {ACCESS_W1C};
      bins read_wo = {ACCESS_WO}; bins read_unmapped = {ACCESS_UNMAPPED};
    }
  endgroup

  covergroup write_cover with function sample (int access, bit partial);
    coverpoint access {
      bins write_ro = {ACCESS_RO}; bins write_rw = {ACCESS_RW}; bins write_w1c = {ACCESS_W1C};
      bins write_wo = {ACCESS_WO}; bins write_unmapped = {ACCESS_UNMAPPED};
    }
    coverpoint partial {bins all_bytes = {0}; bins some_bytes = {1};}
  endgroup

  read_cover read_coverage = new();
  write_cover write_coverage = new();

  reg [`CVT_AXIL_ADDR_W-1:0] write_address_reg;
  reg [3:0] write_strobe_reg;

  always @(posedge clk) begin
    if (!rst) begin
      if (s_axil_arvalid && s_axil_arready) read_coverage.sample(access_type(s_axil_araddr));
      if (s_axil_awvalid && s_axil_awready) write_address_reg <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) write_strobe_reg <= s_axil_wstrb;
      if (s_axil_bvalid && s_axil_bready) begin
        write_coverage.sample(access_type(write_address_reg), write_strobe_reg != 4'hF);
      end
    end
  end

endmodule

bind cvt_fsync cvt_fsync_cover u_cvt_fsync_cover (
    .clk        (clk),
    .rst        (rst),
    .cfg        (cfg),
    .lock_state (lock_state),
    .sym_valid  (sym_valid),
    .sym_index  (sym_index),
    .rotation   (rotation_reg)
);

bind cvt_dec_core cvt_dec_cover u_cvt_dec_cover (
    .clk          (clk),
    .rst          (rst),
    .job_take     (job_take),
    .take_max_iter(take_max_iter),
    .take_et      (take_et),
    .fin_valid    (fin_valid),
    .fin_iter     (fin_iter),
    .fin_syn_ok   (fin_syn_ok),
    .fin_unconf   (fin_unconf)
);

bind cvt_dec cvt_hostdrop_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_cvt_hostdrop_cover (
    .clk        (clk),
    .rst        (rst),
    .ev_decoded (ev_decoded),
    .ev_hostdrop(ev_hostdrop)
);

bind cvt_regs cvt_regs_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_cvt_regs_cover (
    .clk           (clk),
    .rst           (rst),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready)
);

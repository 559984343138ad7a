`include "cvt_defs.vh"

// Soft demapper. Each payload rail value is multiplied by a per-frame scale,
// rounded and saturated to a (5,1) LLR, de-whitened and written to the
// decoder's LLR slot. The scale is 4 A / s^2 from running averages of the rail
// magnitude and its squared deviation, fixed at each data header. One symbol
// runs through a short schedule on a single shared multiplier.

module cvt_demap (
    input wire clk,
    input wire rst,
    input wire enable,
    // Only the modulation and the decoder settings of cfg are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`CVT_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                        sym_valid,
    input wire [   `CVT_SAMPLE_W-1:0] sym_i,
    input wire [   `CVT_SAMPLE_W-1:0] sym_q,
    input wire [`CVT_LLR_INDEX_W-1:0] sym_index,

    input wire                    frame_start,
    input wire [`CVT_STAMP_W-1:0] frame_stamp,
    input wire                    frame_tset,
    input wire                    frame_end,
    input wire [  `CVT_EVM_W-1:0] frame_evm_err,
    input wire [  `CVT_EVM_W-1:0] frame_evm_ref,
    input wire                    frame_abort,

    output wire                        llr_start,
    output wire [    `CVT_STAMP_W-1:0] llr_stamp,
    output wire                        llr_tset,
    output wire [      `CVT_MOD_W-1:0] llr_mod,
    output wire [     `CVT_ITER_W-1:0] llr_max_iter,
    output wire                        llr_et,
    output wire                        llr_valid,
    output wire [`CVT_LLR_INDEX_W-1:0] llr_index,
    output wire [      `CVT_LLR_W-1:0] llr_value,
    output wire                        llr_done,
    output wire [      `CVT_EVM_W-1:0] llr_evm_err,
    output wire [      `CVT_EVM_W-1:0] llr_evm_ref,
    output wire                        llr_abort
);

  localparam RAIL_W = `CVT_SAMPLE_W;
  localparam MAG_W = RAIL_W - 1;
  localparam AMP_W = 24;
  localparam AMP_FRAC_W = 8;
  localparam VAR_W = 30;
  localparam DEV_W = 12;
  localparam SQUARE_W = 23;
  localparam LEAD_W = 5;
  localparam PRODUCT_SHIFT_W = 4;
  localparam TABLE_INDEX_W = 6;
  localparam MANT_W = 12;
  localparam PRODUCT_W = 28;
  localparam SCALE_PRODUCT_W = 26;
  localparam SHIFT_W = 5;
  localparam SHIFT_MAX = 31;
  localparam ROUND_W = PRODUCT_W + 1;
  localparam LLR_W = `CVT_LLR_W;
  localparam PN_W = 9;

  localparam [AMP_W-1:0] AMP_RESET = 24'd2862080;
  localparam [VAR_W-1:0] VAR_RESET = 30'd31248100;
  localparam signed [LLR_W-1:0] LLR_MAX = 7'sd63;
  localparam signed [ROUND_W-1:0] ROUND_MAX = 63;
  localparam [PN_W-1:0] PN_SEED = {PN_W{1'b1}};

  // Scale schedule steps after frame_start. The multiplier's operands are
  // registered, so a product is ready three steps after its operands are
  // chosen.
  localparam SCALE_STEPS = 7;
  localparam SC_LEAD = 0;
  localparam SC_INDEX = 1;
  localparam SC_TABLE = 2;
  localparam SC_PRODUCT = 5;
  localparam SC_NORM = 6;

  // Symbol schedule steps after sym_valid
  localparam SYM_STEPS = 7;
  localparam ST_MUL_I = 0;
  localparam ST_MUL_Q = 1;
  localparam ST_AMP_Q = 2;
  localparam ST_LLR_I = 3;
  localparam ST_LLR_Q = 4;
  localparam ST_VAR_I = 5;
  localparam ST_VAR_Q = 6;

  wire run = enable && !rst;

  function [LEAD_W-1:0] leading_one;
    input [VAR_W-1:0] value;
    integer n;
    begin
      leading_one = {LEAD_W{1'b0}};
      for (n = 0; n < VAR_W; n = n + 1) begin
        if (value[n]) leading_one = n[LEAD_W-1:0];
      end
    end
  endfunction

  function [TABLE_INDEX_W-1:0] bits_below_lead;
    input [VAR_W-1:0] value;
    input [LEAD_W-1:0] lead;
    // Only the six bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [VAR_W-1:0] normalized;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      normalized = value << (VAR_W - 1 - lead);
      bits_below_lead = normalized[VAR_W-2-:TABLE_INDEX_W];
    end
  endfunction

  function [MANT_W-1:0] mantissa_of;
    input [SCALE_PRODUCT_W-1:0] value;
    input [PRODUCT_SHIFT_W-1:0] shift;
    // The shifted product is below 2^11 by construction
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SCALE_PRODUCT_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shifted = value >> shift;
      mantissa_of = shifted[MANT_W-1:0];
    end
  endfunction

  // The deviation spans -32767..32767, so e >>> 4 always fits 12 bits
  function [DEV_W-1:0] deviation_of;
    input [MAG_W-1:0] value;
    input [MAG_W-1:0] mean;
    // The low four bits are dropped by the scaling
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MAG_W:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      difference   = {1'b0, value} - {1'b0, mean};
      deviation_of = difference[MAG_W:MAG_W+1-DEV_W];
    end
  endfunction

  function [MAG_W-1:0] magnitude;
    input [RAIL_W-1:0] value;
    begin
      if (!value[RAIL_W-1]) magnitude = value[MAG_W-1:0];
      else if (value[MAG_W-1:0] == {MAG_W{1'b0}}) magnitude = {MAG_W{1'b1}};
      else magnitude = ~value[MAG_W-1:0] + 1'b1;
    end
  endfunction

  // Frame control
  reg in_frame_reg;
  reg [`CVT_MOD_W-1:0] mod_reg;
  reg start_reg;
  reg [`CVT_STAMP_W-1:0] stamp_reg;
  reg tset_reg;
  reg [`CVT_ITER_W-1:0] max_iter_reg;
  reg et_reg;
  reg done_pending_reg;
  reg done_reg;
  reg [`CVT_EVM_W-1:0] evm_err_reg;
  reg [`CVT_EVM_W-1:0] evm_ref_reg;
  reg abort_reg;

  wire two_rails = (mod_reg != `CVT_MOD_BPSK);
  wire accept_symbol = sym_valid && in_frame_reg;
  wire abandon = frame_abort && in_frame_reg;

  reg [SYM_STEPS-1:0] sym_step_reg;
  reg round_valid_reg;
  reg code_valid_reg;
  reg llr_valid_reg;

  wire lanes_busy = (|sym_step_reg[ST_LLR_Q:0]) || round_valid_reg || code_valid_reg || llr_valid_reg;

  always @(posedge clk) begin
    if (!run) begin
      in_frame_reg     <= 1'b0;
      mod_reg          <= `CVT_MOD_BPSK;
      start_reg        <= 1'b0;
      stamp_reg        <= {`CVT_STAMP_W{1'b0}};
      tset_reg         <= 1'b0;
      max_iter_reg     <= {`CVT_ITER_W{1'b0}};
      et_reg           <= 1'b0;
      done_pending_reg <= 1'b0;
      done_reg         <= 1'b0;
      evm_err_reg      <= {`CVT_EVM_W{1'b0}};
      evm_ref_reg      <= {`CVT_EVM_W{1'b0}};
      abort_reg        <= 1'b0;
    end else begin
      start_reg <= frame_start;
      done_reg  <= 1'b0;
      abort_reg <= abandon || (frame_start && in_frame_reg);

      if (frame_start) begin
        in_frame_reg     <= 1'b1;
        mod_reg          <= cfg[`CVT_CFG_MOD];
        stamp_reg        <= frame_stamp;
        tset_reg         <= frame_tset;
        max_iter_reg     <= cfg[`CVT_CFG_MAX_ITER];
        et_reg           <= cfg[`CVT_CFG_ET];
        done_pending_reg <= 1'b0;
      end else if (abandon) begin
        in_frame_reg     <= 1'b0;
        done_pending_reg <= 1'b0;
      end else if (frame_end && in_frame_reg) begin
        done_pending_reg <= 1'b1;
        evm_err_reg      <= frame_evm_err;
        evm_ref_reg      <= frame_evm_ref;
      end else if (done_pending_reg && !lanes_busy) begin
        done_pending_reg <= 1'b0;
        in_frame_reg     <= 1'b0;
        done_reg         <= 1'b1;
      end
    end
  end

  // Shared multiplier
  reg  [SCALE_STEPS-1:0] scale_step_reg;
  reg  [ TABLE_INDEX_W-1:0] table_index_reg;
  wire [MANT_W-1:0] table_value;
  reg  [ MANT_W-1:0] mantissa_reg;
  reg  [  RAIL_W-1:0] rail_i_reg;
  reg  [  RAIL_W-1:0] rail_q_reg;
  reg  [   DEV_W-1:0] deviation_reg;
  reg  [   AMP_W-1:0] amp_reg;
  reg  [   MAG_W-1:0] amp_snap_reg;

  // Operand select. The table is read straight into the operand register, so
  // the scale product keeps its old step.
  reg  [  MANT_W-1:0] mul_a_reg;
  reg  [  RAIL_W-1:0] mul_b_reg;
  wire [PRODUCT_W-1:0] mul_p;

  always @(posedge clk) begin
    if (!run) begin
      mul_a_reg <= {MANT_W{1'b0}};
      mul_b_reg <= {RAIL_W{1'b0}};
    end else if (scale_step_reg[SC_TABLE]) begin
      mul_a_reg <= table_value;
      mul_b_reg <= {1'b0, amp_snap_reg};
    end else if (sym_step_reg[ST_MUL_I]) begin
      mul_a_reg <= mantissa_reg;
      mul_b_reg <= rail_i_reg;
    end else if (sym_step_reg[ST_MUL_Q]) begin
      mul_a_reg <= mantissa_reg;
      mul_b_reg <= rail_q_reg;
    end else begin
      mul_a_reg <= deviation_reg;
      mul_b_reg <= {{(RAIL_W - DEV_W) {deviation_reg[DEV_W-1]}}, deviation_reg};
    end
  end

  cvt_mul12x16 u_mul (
      .clk(clk),
      .en (1'b1),
      .a  (mul_a_reg),
      .b  (mul_b_reg),
      .p  (mul_p)
  );

  cvt_demap_recip u_recip (
      .index(table_index_reg),
      .value(table_value)
  );

  // Scale at the data header
  reg [VAR_W-1:0] var_reg;
  reg [VAR_W-1:0] var_snap_reg;
  reg [LEAD_W-1:0] var_lead_reg;
  reg [PRODUCT_SHIFT_W-1:0] product_shift_reg;
  reg [SCALE_PRODUCT_W-1:0] scale_product_reg;
  reg [SHIFT_W-1:0] shift_less_reg;
  reg shift_zero_reg;

  wire [SCALE_PRODUCT_W-1:0] scale_product = mul_p[SCALE_PRODUCT_W-1:0];
  wire [LEAD_W-1:0] product_lead_raw = leading_one(
      {{(VAR_W - SCALE_PRODUCT_W) {1'b0}}, scale_product}
  );
  // The product's lead, at least 10, is kept as its distance above 10, which
  // is the shift that normalizes the product (at most 15 in 26 bits)
  wire [PRODUCT_SHIFT_W-1:0] product_shift = (product_lead_raw < 5'd10) ? {PRODUCT_SHIFT_W{1'b0}} :
      product_lead_raw[PRODUCT_SHIFT_W-1:0] - 4'd10;
  // The rounding shift is 19 + lead(var) - lead(product), limited to 0..31.
  // We keep it less one and a flag for zero, so the symbol path shifts by a
  // register with no decrement in front.
  wire signed [LEAD_W+2:0] shift_less_wide = 7'sd8 + $signed(
      {2'b00, var_lead_reg}
  ) - $signed(
      {3'b000, product_shift_reg}
  );

  always @(posedge clk) begin
    if (!run) begin
      scale_step_reg    <= {SCALE_STEPS{1'b0}};
      var_snap_reg      <= VAR_RESET;
      amp_snap_reg      <= AMP_RESET[AMP_W-2:AMP_FRAC_W];
      var_lead_reg      <= {LEAD_W{1'b0}};
      table_index_reg   <= {TABLE_INDEX_W{1'b0}};
      scale_product_reg <= {SCALE_PRODUCT_W{1'b0}};
      product_shift_reg <= {PRODUCT_SHIFT_W{1'b0}};
      mantissa_reg      <= {MANT_W{1'b0}};
      shift_less_reg    <= {SHIFT_W{1'b0}};
      shift_zero_reg    <= 1'b1;
    end else begin
      scale_step_reg <= {scale_step_reg[SCALE_STEPS-2:0], frame_start};

      if (frame_start) begin
        var_snap_reg <= (var_reg == {VAR_W{1'b0}}) ? {{(VAR_W - 1) {1'b0}}, 1'b1} : var_reg;
        amp_snap_reg <= amp_reg[AMP_W-2:AMP_FRAC_W];
      end

      if (scale_step_reg[SC_LEAD]) begin
        var_lead_reg <= leading_one(var_snap_reg);
      end

      if (scale_step_reg[SC_INDEX]) begin
        table_index_reg <= bits_below_lead(var_snap_reg, var_lead_reg);
      end

      if (scale_step_reg[SC_PRODUCT]) begin
        scale_product_reg <= scale_product;
        product_shift_reg <= product_shift;
      end

      if (scale_step_reg[SC_NORM]) begin
        mantissa_reg <= mantissa_of(scale_product_reg, product_shift_reg);
        shift_zero_reg <= (shift_less_wide < 0);
        if (shift_less_wide > SHIFT_MAX - 1) shift_less_reg <= SHIFT_MAX[SHIFT_W-1:0] - 1'b1;
        else shift_less_reg <= shift_less_wide[SHIFT_W-1:0];
      end
    end
  end

  // Symbol schedule
  reg [`CVT_LLR_INDEX_W-1:0] symbol_index_reg;
  reg [MAG_W-1:0] mag_reg;

  always @(posedge clk) begin
    if (!run) begin
      sym_step_reg     <= {SYM_STEPS{1'b0}};
      rail_i_reg       <= {RAIL_W{1'b0}};
      rail_q_reg       <= {RAIL_W{1'b0}};
      symbol_index_reg <= {`CVT_LLR_INDEX_W{1'b0}};
      mag_reg          <= {MAG_W{1'b0}};
    end else begin
      sym_step_reg <= {sym_step_reg[SYM_STEPS-2:0], accept_symbol};
      if (accept_symbol) begin
        rail_i_reg       <= sym_i;
        rail_q_reg       <= sym_q;
        symbol_index_reg <= sym_index;
      end
      if (sym_step_reg[ST_MUL_I]) mag_reg <= magnitude(rail_i_reg);
      if (sym_step_reg[ST_MUL_Q]) mag_reg <= magnitude(rail_q_reg);
    end
  end

  // Noise estimator
  // The I update lands before the Q deviation is formed, so the Q deviation
  // sees the mean that already includes the I value of the same symbol.
  wire update_amp_i = sym_step_reg[ST_MUL_Q];
  wire update_amp_q = sym_step_reg[ST_AMP_Q] && two_rails;
  wire [MAG_W-1:0] amp_input = mag_reg;
  // The low bits are dropped by the forgetting factor
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMP_W:0] amp_step = {1'b0, amp_input, {AMP_FRAC_W{1'b0}}} - {1'b0, amp_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AMP_W-AMP_FRAC_W:0] amp_delta = amp_step[AMP_W:AMP_FRAC_W];
  wire [AMP_W-1:0] amp_next = amp_reg + {{(AMP_FRAC_W - 1) {amp_delta[AMP_W-AMP_FRAC_W]}}, amp_delta};

  wire update_var_i = sym_step_reg[ST_VAR_I];
  wire update_var_q = sym_step_reg[ST_VAR_Q] && two_rails;
  wire [SQUARE_W-1:0] square = mul_p[SQUARE_W-1:0];
  // The low bits are dropped by the forgetting factor
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VAR_W+1:0] var_step = {1'b0, square, 8'd0} - {2'b00, var_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VAR_W-7:0] var_delta = var_step[VAR_W+1:8];
  wire [VAR_W-1:0] var_next = var_reg + {{6{var_delta[VAR_W-7]}}, var_delta};

  always @(posedge clk) begin
    if (!run) begin
      amp_reg       <= AMP_RESET;
      var_reg       <= VAR_RESET;
      deviation_reg <= {DEV_W{1'b0}};
    end else begin
      if (update_amp_i || update_amp_q) begin
        amp_reg       <= amp_next;
        deviation_reg <= deviation_of(amp_input, amp_reg[AMP_W-2:AMP_FRAC_W]);
      end
      if (update_var_i || update_var_q) begin
        var_reg <= var_next;
      end
    end
  end

  // Rounding, saturation and de-whitening
  reg [ROUND_W-1:0] round_reg;
  reg [`CVT_LLR_INDEX_W-1:0] round_index_reg;
  reg signed [LLR_W-1:0] code_reg;
  reg [`CVT_LLR_INDEX_W-1:0] code_index_reg;
  reg [LLR_W-1:0] llr_value_reg;
  reg [`CVT_LLR_INDEX_W-1:0] llr_index_reg;
  reg [PN_W-1:0] pn_reg;

  wire rail_i_product = sym_step_reg[ST_LLR_I];
  wire rail_q_product = sym_step_reg[ST_LLR_Q] && two_rails;
  wire [`CVT_LLR_INDEX_W-1:0] rail_index = two_rails ?
      {symbol_index_reg[`CVT_LLR_INDEX_W-2:0], rail_q_product} : symbol_index_reg;

  // The value is kept one bit wider with the rounding bit at the bottom, so
  // the next stage adds it without a second variable shift.
  wire signed [ROUND_W-1:0] product_wide = {mul_p[PRODUCT_W-1], mul_p};
  wire signed [ROUND_W-1:0] product_shifted = product_wide >>> shift_less_reg;
  wire [ROUND_W-1:0] round_next = shift_zero_reg ? {mul_p, 1'b0} : product_shifted;

  wire signed [ROUND_W-1:0] rounded = ($signed(
      round_reg
  ) >>> 1) + $signed(
      {{(ROUND_W - 1) {1'b0}}, round_reg[0]}
  );
  wire signed [LLR_W-1:0] saturated = (rounded > ROUND_MAX) ? LLR_MAX :
      (rounded < -ROUND_MAX) ? -LLR_MAX : rounded[LLR_W-1:0];

  always @(posedge clk) begin
    if (!run) begin
      round_valid_reg <= 1'b0;
      round_reg       <= {ROUND_W{1'b0}};
      round_index_reg <= {`CVT_LLR_INDEX_W{1'b0}};
      code_valid_reg  <= 1'b0;
      code_reg        <= {LLR_W{1'b0}};
      code_index_reg  <= {`CVT_LLR_INDEX_W{1'b0}};
      llr_valid_reg   <= 1'b0;
      llr_value_reg   <= {LLR_W{1'b0}};
      llr_index_reg   <= {`CVT_LLR_INDEX_W{1'b0}};
      pn_reg          <= PN_SEED;
    end else begin
      round_valid_reg <= (rail_i_product || rail_q_product) && in_frame_reg && !abandon;
      code_valid_reg  <= round_valid_reg && !abandon;
      llr_valid_reg   <= code_valid_reg && !abandon;

      round_reg       <= round_next;
      round_index_reg <= rail_index;
      code_reg        <= saturated;
      code_index_reg  <= round_index_reg;

      if (code_valid_reg) begin
        llr_value_reg <= pn_reg[0] ? -code_reg : code_reg;
        llr_index_reg <= code_index_reg;
      end

      if (frame_start) pn_reg <= PN_SEED;
      else if (code_valid_reg) pn_reg <= {pn_reg[5] ^ pn_reg[0], pn_reg[PN_W-1:1]};
    end
  end

  // Outputs
  assign llr_start    = start_reg && enable;
  assign llr_stamp    = stamp_reg;
  assign llr_tset     = tset_reg;
  assign llr_mod      = mod_reg;
  assign llr_max_iter = max_iter_reg;
  assign llr_et       = et_reg;
  assign llr_valid    = llr_valid_reg && enable;
  assign llr_index    = llr_index_reg;
  assign llr_value    = llr_value_reg;
  assign llr_done     = done_reg && enable;
  assign llr_evm_err  = evm_err_reg;
  assign llr_evm_ref  = evm_ref_reg;

  // A cleared enable resets the unit, so the frame it abandons is reported
  // from the register state of the cycle before the reset takes hold.
  assign llr_abort    = abort_reg || (in_frame_reg && !enable);

endmodule

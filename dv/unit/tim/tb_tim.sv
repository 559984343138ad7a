`include "cvt_defs.vh"

// Receive chain from the coarse frequency unit to timing recovery, driven from a stimulus file
module tb_tim;

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam TAG_W = `CVT_TAG_W;
  localparam FRAC_W = `CVT_FRAC_W;
  localparam MAX_SAMPLES = 1 << 20;

  reg clk = 1'b0;
  reg rst = 1'b1;
  reg enable = 1'b0;
  reg [`CVT_CFG_W-1:0] cfg;
  reg s_valid = 1'b0;
  reg [SAMPLE_W-1:0] s_i = '0;
  reg [SAMPLE_W-1:0] s_q = '0;
  reg [TAG_W-1:0] s_tag = '0;

  always #1 clk = ~clk;

  // Chain
  wire cfc_valid;
  wire [SAMPLE_W-1:0] cfc_i;
  wire [SAMPLE_W-1:0] cfc_q;
  wire [TAG_W-1:0] cfc_tag;
  wire ffc_valid;
  wire [SAMPLE_W-1:0] ffc_i;
  wire [SAMPLE_W-1:0] ffc_q;
  wire [TAG_W-1:0] ffc_tag;
  wire m_valid;
  wire [SAMPLE_W-1:0] m_i;
  wire [SAMPLE_W-1:0] m_q;
  wire [TAG_W-1:0] m_tag_i;
  wire [FRAC_W-1:0] m_frac_i;
  wire [TAG_W-1:0] m_tag_q;
  wire [FRAC_W-1:0] m_frac_q;

  // Ahead of the timing loop the carrier units can be bypassed
  reg bypass = 1'b0;
  wire acquire_start;
  wire acquired;
  wire acquiring;

  cvt_cfc u_cfc (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .restart(1'b0),
      .cfg    (cfg),
      .s_valid(s_valid),
      .s_i    (s_i),
      .s_q    (s_q),
      .s_tag  (s_tag),
      .m_valid(cfc_valid),
      .m_i    (cfc_i),
      .m_q    (cfc_q),
      .m_tag  (cfc_tag),

      .acquire_start(acquire_start),
      .acquired     (acquired),
      .acquiring    (acquiring)
  );

  cvt_ffc u_ffc (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .restart(acquired),
      .hold   (acquiring),
      .cfg    (cfg),
      .s_valid(cfc_valid),
      .s_i    (cfc_i),
      .s_q    (cfc_q),
      .s_tag  (cfc_tag),
      .m_valid(ffc_valid),
      .m_i    (ffc_i),
      .m_q    (ffc_q),
      .m_tag  (ffc_tag)
  );

  cvt_tim dut (
      .clk     (clk),
      .rst     (rst),
      .enable  (enable),
      .restart (acquire_start && !bypass),
      .cfg     (cfg),
      .s_valid (bypass ? s_valid : ffc_valid),
      .s_i     (bypass ? s_i : ffc_i),
      .s_q     (bypass ? s_q : ffc_q),
      .s_tag   (bypass ? s_tag : ffc_tag),
      .m_valid (m_valid),
      .m_i     (m_i),
      .m_q     (m_q),
      .m_tag_i (m_tag_i),
      .m_frac_i(m_frac_i),
      .m_tag_q (m_tag_q),
      .m_frac_q(m_frac_q)
  );

  string outdir;
  string stim_path;
  integer mod_code;
  integer log2f;
  integer kp;
  integer ki;
  integer cfc_gain;
  integer spacing;
  integer checks = 0;
  integer errors = 0;
  integer sent = 0;
  integer symbols = 0;
  integer reset_at;
  integer dump;
  reg [TAG_W-1:0] last_tag;
  integer settle = 64;

  // After the loop has settled, symbols are about one symbol period apart
  always @(posedge clk) begin
    if (m_valid) begin
      symbols = symbols + 1;
      $fdisplay(dump, "%0d %0d %0d %0d %0d %0d", $signed(m_i), $signed(m_q), $signed(m_tag_i),
                m_frac_i, $signed(m_tag_q), m_frac_q);
      if ($isunknown({m_i, m_q, m_tag_i, m_frac_i, m_tag_q, m_frac_q})) begin
        errors = errors + 1;
        $error("unknown symbol output");
      end
      if (symbols > settle) begin
        checks = checks + 1;
        if ((m_tag_i - last_tag) < (3 << log2f) || (m_tag_i - last_tag) > (5 << log2f)) begin
          errors = errors + 1;
          $error("symbol times %0d and %0d not a symbol apart", last_tag, m_tag_i);
        end
      end
      last_tag = m_tag_i;
    end
  end

  initial begin
    integer fd;
    integer code;
    integer value_i;
    integer value_q;
    integer value_tag;
    integer cycle;
    integer expected;

    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = {outdir, "/stim.hex"};
    if (!$value$plusargs("mod=%d", mod_code)) mod_code = 1;
    if (!$value$plusargs("log2f=%d", log2f)) log2f = 0;
    if (!$value$plusargs("tim_kp=%h", kp)) kp = `CVT_DEF_TIM_KP;
    if (!$value$plusargs("tim_ki=%h", ki)) ki = `CVT_DEF_TIM_KI;
    if (!$value$plusargs("cfc_gain=%h", cfc_gain)) cfc_gain = `CVT_DEF_CFC_GAIN;
    if ($test$plusargs("bypass")) bypass = 1'b1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    spacing = 15 << log2f;

    cfg = '0;
    cfg[`CVT_CFG_MOD] = mod_code[1:0];
    cfg[`CVT_CFG_LOG2F] = log2f[2:0];
    cfg[`CVT_CFG_CFC_GAIN] = cfc_gain[15:0];
    cfg[`CVT_CFG_FFC_KP] = `CVT_DEF_FFC_KP;
    cfg[`CVT_CFG_FFC_KI] = `CVT_DEF_FFC_KI;
    cfg[`CVT_CFG_TIM_KP] = kp[15:0];
    cfg[`CVT_CFG_TIM_KI] = ki[15:0];

    dump = $fopen({outdir, "/symbols.txt"}, "w");
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    enable <= 1'b1;
    repeat (3) @(posedge clk);

    while (!$feof(
        fd
    ) && sent < MAX_SAMPLES) begin
      code = $fscanf(fd, "%h %h %h\n", value_i, value_q, value_tag);
      if (code != 3) break;

      // Receive disable in mid-traffic: two samples go by in reset, and the
      // next one arrives in the first cycle after the enable returns
      if (sent == reset_at) begin
        enable <= 1'b0;
        repeat (2 * spacing) @(posedge clk);
        enable <= 1'b1;
        settle = symbols + 64;
      end

      s_valid <= 1'b1;
      s_i <= value_i[15:0];
      s_q <= value_q[15:0];
      s_tag <= value_tag[31:0];
      sent = sent + 1;
      @(posedge clk);
      s_valid <= 1'b0;
      for (cycle = 1; cycle < spacing; cycle = cycle + 1) @(posedge clk);
    end
    $fclose(fd);
    repeat (200) @(posedge clk);
    $fclose(dump);

    // One symbol for every four samples, within a few symbols
    expected = sent / 4;
    checks   = checks + 1;
    if (symbols < expected - 8 || symbols > expected + 2) begin
      errors = errors + 1;
      $error("%0d symbols for %0d samples", symbols, sent);
    end
    if (sent == 0) $fatal(1, "empty stimulus %s", stim_path);
    if (errors != 0) $error("tb_tim: %0d of %0d checks failed", errors, checks);
    else $display("tb_tim: %0d checks passed, %0d samples, %0d symbols", checks, sent, symbols);
    $finish;
  end

  initial begin
    #(64'd2 * 15 * 16 * MAX_SAMPLES);
    $fatal(1, "tb_tim: watchdog expired");
  end

endmodule

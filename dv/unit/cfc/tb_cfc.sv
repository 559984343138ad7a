`include "cvt_defs.vh"

// Coarse frequency unit driven from a stimulus file; dumps each block estimate
module tb_cfc;

  localparam SAMPLE_W = `CVT_SAMPLE_W;
  localparam TAG_W = `CVT_TAG_W;
  localparam MAX_SAMPLES = 1 << 20;

  reg clk = 1'b0;
  reg rst = 1'b1;
  reg enable = 1'b0;
  reg [`CVT_CFG_W-1:0] cfg;
  reg s_valid = 1'b0;
  reg [SAMPLE_W-1:0] s_i = '0;
  reg [SAMPLE_W-1:0] s_q = '0;
  reg [TAG_W-1:0] s_tag = '0;
  wire m_valid;
  wire [SAMPLE_W-1:0] m_i;
  wire [SAMPLE_W-1:0] m_q;
  wire [TAG_W-1:0] m_tag;
  wire acquire_start;
  wire acquired;
  wire acquiring;

  always #1 clk = ~clk;

  cvt_cfc dut (
      .clk    (clk),
      .rst    (rst),
      .enable (enable),
      .restart(1'b0),
      .cfg    (cfg),
      .s_valid(s_valid),
      .s_i    (s_i),
      .s_q    (s_q),
      .s_tag  (s_tag),
      .m_valid(m_valid),
      .m_i    (m_i),
      .m_q    (m_q),
      .m_tag  (m_tag),

      .acquire_start(acquire_start),
      .acquired     (acquired),
      .acquiring    (acquiring)
  );

  string outdir;
  string stim_path;
  integer mod_code;
  integer log2f;
  integer gain;
  integer spacing;
  integer checks = 0;
  integer errors = 0;
  integer sent = 0;
  integer received = 0;
  integer blocks = 0;
  integer dump;
  logic [TAG_W-1:0] tag_queue[$];

  // Output tags must be the input tags, in order
  always @(posedge clk) begin
    if (m_valid) begin
      checks   = checks + 1;
      received = received + 1;
      if (tag_queue.size() == 0) begin
        errors = errors + 1;
        $error("output without an input sample");
      end else begin
        logic [TAG_W-1:0] expected;
        expected = tag_queue.pop_front();
        if (m_tag !== expected) begin
          errors = errors + 1;
          $error("tag %h, expected %h", m_tag, expected);
        end
      end
      if ($isunknown({m_i, m_q})) begin
        errors = errors + 1;
        $error("unknown output sample");
      end
    end
  end

  // Block estimates and the frequency word they leave
  always @(posedge clk) begin
    if (dut.u_atan.done) begin
      blocks = blocks + 1;
      $fdisplay(dump, "%0d %0d", $signed(dut.u_atan.angle), $signed(dut.frequency_reg));
    end
  end

  initial begin
    integer fd;
    integer code;
    integer value_i;
    integer value_q;
    integer value_tag;
    integer cycle;

    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = {outdir, "/stim.hex"};
    if (!$value$plusargs("mod=%d", mod_code)) mod_code = 1;
    if (!$value$plusargs("log2f=%d", log2f)) log2f = 0;
    if (!$value$plusargs("cfc_gain=%h", gain)) gain = `CVT_DEF_CFC_GAIN;
    spacing = 15 << log2f;

    cfg = '0;
    cfg[`CVT_CFG_MOD] = mod_code[1:0];
    cfg[`CVT_CFG_LOG2F] = log2f[2:0];
    cfg[`CVT_CFG_CFC_GAIN] = gain[15:0];
    cfg[`CVT_CFG_FFC_KP] = `CVT_DEF_FFC_KP;
    cfg[`CVT_CFG_FFC_KI] = `CVT_DEF_FFC_KI;
    cfg[`CVT_CFG_TIM_KP] = `CVT_DEF_TIM_KP;
    cfg[`CVT_CFG_TIM_KI] = `CVT_DEF_TIM_KI;

    dump = $fopen({outdir, "/blocks.txt"}, "w");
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
      s_valid <= 1'b1;
      s_i <= value_i[15:0];
      s_q <= value_q[15:0];
      s_tag <= value_tag[31:0];
      tag_queue.push_back(value_tag[31:0]);
      sent = sent + 1;
      @(posedge clk);
      s_valid <= 1'b0;
      for (cycle = 1; cycle < spacing; cycle = cycle + 1) @(posedge clk);
    end
    $fclose(fd);
    repeat (100) @(posedge clk);

    checks = checks + 1;
    if (received != sent) begin
      errors = errors + 1;
      $error("%0d samples in, %0d out", sent, received);
    end
    checks = checks + 1;
    if (blocks != sent / 512) begin
      errors = errors + 1;
      $error("%0d block estimates for %0d samples", blocks, sent);
    end
    $fclose(dump);
    if (sent == 0) $fatal(1, "empty stimulus %s", stim_path);
    if (errors != 0) $error("tb_cfc: %0d of %0d checks failed", errors, checks);
    else $display("tb_cfc: %0d checks passed, %0d samples, %0d blocks", checks, sent, blocks);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd2 * 15 * 16 * MAX_SAMPLES);
    $fatal(1, "tb_cfc: watchdog expired");
  end

endmodule

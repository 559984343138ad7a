// Stimulus-file harness of the receive loop testbenches, included in the module body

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

always #1 clk = ~clk;

string  tb_name;
string  outdir;
string  stim_path;
integer stim_fd;
integer mod_code;
integer log2f;
integer spacing;
integer checks = 0;
integer errors = 0;
integer sent = 0;
integer dump;
integer next_i;
integer next_q;
integer next_tag;

// Plusargs, configuration word and files
task automatic stim_open(input string name, input string dump_name);
  logic [15:0] cfc_gain;
  logic [15:0] ffc_kp;
  logic [15:0] ffc_ki;
  logic [15:0] tim_kp;
  logic [15:0] tim_ki;

  tb_name = name;
  if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
  if (!$value$plusargs("stim=%s", stim_path)) stim_path = {outdir, "/stim.hex"};
  if (!$value$plusargs("mod=%d", mod_code)) mod_code = 1;
  if (!$value$plusargs("log2f=%d", log2f)) log2f = 0;
  if (!$value$plusargs("cfc_gain=%h", cfc_gain)) cfc_gain = `CVT_DEF_CFC_GAIN;
  if (!$value$plusargs("ffc_kp=%h", ffc_kp)) ffc_kp = `CVT_DEF_FFC_KP;
  if (!$value$plusargs("ffc_ki=%h", ffc_ki)) ffc_ki = `CVT_DEF_FFC_KI;
  if (!$value$plusargs("tim_kp=%h", tim_kp)) tim_kp = `CVT_DEF_TIM_KP;
  if (!$value$plusargs("tim_ki=%h", tim_ki)) tim_ki = `CVT_DEF_TIM_KI;
  spacing = 15 << log2f;

  cfg = '0;
  cfg[`CVT_CFG_MOD] = mod_code[1:0];
  cfg[`CVT_CFG_LOG2F] = log2f[2:0];
  cfg[`CVT_CFG_CFC_GAIN] = cfc_gain;
  cfg[`CVT_CFG_FFC_KP] = ffc_kp;
  cfg[`CVT_CFG_FFC_KI] = ffc_ki;
  cfg[`CVT_CFG_TIM_KP] = tim_kp;
  cfg[`CVT_CFG_TIM_KI] = tim_ki;

  dump = $fopen({outdir, "/", dump_name}, "w");
  stim_fd = $fopen(stim_path, "r");
  if (stim_fd == 0) $fatal(1, "cannot open %s", stim_path);
endtask

// Reset released and receive enabled
task automatic stim_reset();
  repeat (5) @(posedge clk);
  rst <= 1'b0;
  enable <= 1'b1;
  repeat (3) @(posedge clk);
endtask

// Next line of the stimulus into next_i, next_q and next_tag; 0 at its end
function automatic bit stim_read();
  integer code;
  if ($feof(stim_fd) || sent >= MAX_SAMPLES) return 1'b0;
  code = $fscanf(stim_fd, "%h %h %h\n", next_i, next_q, next_tag);
  return code == 3;
endfunction

// One sample for a cycle, then idle to the next sample time
task automatic stim_send();
  s_valid <= 1'b1;
  s_i <= next_i[15:0];
  s_q <= next_q[15:0];
  s_tag <= next_tag[31:0];
  sent = sent + 1;
  @(posedge clk);
  s_valid <= 1'b0;
  repeat (spacing - 1) @(posedge clk);
endtask

// Stimulus closed, then the given cycles for the pipeline to drain
task automatic stim_drain(input integer cycles);
  $fclose(stim_fd);
  repeat (cycles) @(posedge clk);
endtask

// Tally line; the details follow the sample count on a pass
task automatic stim_report(input string details);
  $fclose(dump);
  if (sent == 0) $fatal(1, "empty stimulus %s", stim_path);
  if (errors != 0) $error("%s: %0d of %0d checks failed", tb_name, errors, checks);
  else $display("%s: %0d checks passed, %0d samples%s", tb_name, checks, sent, details);
  $finish;
endtask

// Watchdog
initial begin
  #(64'd2 * 15 * 16 * MAX_SAMPLES);
  $fatal(1, "%s: watchdog expired", tb_name);
end

// Demapper: random frames of every modulation, aborts and enable drops, dumped for the model

`include "cvt_defs.vh"

module tb_demap;

  localparam WATCHDOG = 4000000;
  localparam HEADER_SYMBOLS = 13;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                        enable = 1'b0;
  logic [      `CVT_CFG_W-1:0] cfg = '0;
  logic                        sym_valid = 1'b0;
  logic [   `CVT_SAMPLE_W-1:0] sym_i = '0;
  logic [   `CVT_SAMPLE_W-1:0] sym_q = '0;
  logic [`CVT_LLR_INDEX_W-1:0] sym_index = '0;
  logic                        frame_start = 1'b0;
  logic [    `CVT_STAMP_W-1:0] frame_stamp = '0;
  logic                        frame_tset = 1'b0;
  logic                        frame_end = 1'b0;
  logic [      `CVT_EVM_W-1:0] frame_evm_err = '0;
  logic [      `CVT_EVM_W-1:0] frame_evm_ref = '0;
  logic                        frame_abort = 1'b0;

  wire                         llr_start;
  wire  [    `CVT_STAMP_W-1:0] llr_stamp;
  wire                         llr_tset;
  wire  [      `CVT_MOD_W-1:0] llr_mod;
  wire  [     `CVT_ITER_W-1:0] llr_max_iter;
  wire                         llr_et;
  wire                         llr_valid;
  wire  [`CVT_LLR_INDEX_W-1:0] llr_index;
  wire  [      `CVT_LLR_W-1:0] llr_value;
  wire                         llr_done;
  wire  [      `CVT_EVM_W-1:0] llr_evm_err;
  wire  [      `CVT_EVM_W-1:0] llr_evm_ref;
  wire                         llr_abort;

  cvt_demap u_dut (
      .clk          (clk),
      .rst          (rst),
      .enable       (enable),
      .cfg          (cfg),
      .sym_valid    (sym_valid),
      .sym_i        (sym_i),
      .sym_q        (sym_q),
      .sym_index    (sym_index),
      .frame_start  (frame_start),
      .frame_stamp  (frame_stamp),
      .frame_tset   (frame_tset),
      .frame_end    (frame_end),
      .frame_evm_err(frame_evm_err),
      .frame_evm_ref(frame_evm_ref),
      .frame_abort  (frame_abort),
      .llr_start    (llr_start),
      .llr_stamp    (llr_stamp),
      .llr_tset     (llr_tset),
      .llr_mod      (llr_mod),
      .llr_max_iter (llr_max_iter),
      .llr_et       (llr_et),
      .llr_valid    (llr_valid),
      .llr_index    (llr_index),
      .llr_value    (llr_value),
      .llr_done     (llr_done),
      .llr_evm_err  (llr_evm_err),
      .llr_evm_ref  (llr_evm_ref),
      .llr_abort    (llr_abort)
  );

  `include "tb_check.svh"

  int symbols_file;
  int llrs_file;

  // Expected outcome of the frame being driven
  typedef enum {
    FRAME_DONE,
    FRAME_ABORT,
    FRAME_DISABLE
  } frame_kind_t;

  logic        [`CVT_STAMP_W-1:0] expect_stamp;
  logic                           expect_tset;
  logic        [  `CVT_MOD_W-1:0] expect_mod;
  logic        [ `CVT_ITER_W-1:0] expect_max_iter;
  logic                           expect_et;
  logic        [  `CVT_EVM_W-1:0] expect_evm_err;
  logic        [  `CVT_EVM_W-1:0] expect_evm_ref;
  frame_kind_t                    expect_kind;
  int                             starts_seen = 0;
  int                             dones_seen = 0;
  int                             aborts_seen = 0;
  int                             llr_count = 0;
  int                             saturated_seen = 0;
  int                             zero_seen = 0;

  // Output monitor
  always @(posedge clk) begin
    if (!rst) begin
      if (llr_start) begin
        starts_seen++;
        llr_count = 0;
        check(llr_stamp == expect_stamp && llr_tset == expect_tset, $sformatf(
              "llr_start stamp %h tset %0b, driven %h %0b",
              llr_stamp,
              llr_tset,
              expect_stamp,
              expect_tset
              ));
        check(llr_mod == expect_mod && llr_max_iter == expect_max_iter && llr_et == expect_et,
              $sformatf(
              "llr_start mod %0d max_iter %0d et %0b, cfg %0d %0d %0b",
              llr_mod,
              llr_max_iter,
              llr_et,
              expect_mod,
              expect_max_iter,
              expect_et
              ));
        $fdisplay(llrs_file, "S %0d %0d %0d", u_dut.amp_reg, u_dut.var_reg, llr_mod);
      end
      if (llr_valid) begin
        check(llr_index == llr_count[7:0] && llr_count < 256, $sformatf(
              "LLR index %0d, expected %0d", llr_index, llr_count));
        if ($signed(llr_value) == 63 || $signed(llr_value) == -63) saturated_seen++;
        if (llr_value == 0) zero_seen++;
        $fdisplay(llrs_file, "L %0d %0d", llr_index, $signed(llr_value));
        llr_count++;
      end
      if (llr_done) begin
        dones_seen++;
        check(expect_kind == FRAME_DONE, "llr_done for a frame that was abandoned");
        check(llr_count == 256, $sformatf("llr_done after %0d LLRs", llr_count));
        check(!llr_valid, "llr_done together with an LLR");
        check(llr_evm_err == expect_evm_err && llr_evm_ref == expect_evm_ref, $sformatf(
              "llr_done EVM %0d %0d, driven %0d %0d",
              llr_evm_err,
              llr_evm_ref,
              expect_evm_err,
              expect_evm_ref
              ));
        $fdisplay(llrs_file, "D");
      end
      if (llr_abort) begin
        aborts_seen++;
        check(expect_kind != FRAME_DONE, "llr_abort for a frame that completed");
        $fdisplay(llrs_file, "X");
      end
    end
  end

  // Approximately Gaussian integer noise of standard deviation sigma
  function automatic int gaussian(input int sigma);
    longint sum = 0;
    for (int n = 0; n < 12; n++) sum += longint'($urandom_range(65535));
    sum -= 6 * 65535;
    return int'((sum * sigma) / 65536);
  endfunction

  function automatic logic [15:0] rail(input int value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return 16'h8000;
    return 16'(value);
  endfunction

  task automatic gap(input int low, input int high);
    repeat ($urandom_range(high, low)) @(negedge clk);
  endtask

  // Symbol flavours: 0 noisy, 1 full-scale extremes, 2 silent, 3 tiny, 4 clean,
  // 5 noiseless
  task automatic drive_frame(input int number);
    int          mod;
    int          amplitude;
    int          sigma;
    int          flavour;
    int          symbols;
    int          cut;
    bit          bit_i;
    bit          bit_q;
    frame_kind_t kind;
    int          pick;

    mod = $urandom_range(2);
    pick = $urandom_range(99);
    flavour = (pick < 8) ? 1 : (pick < 14) ? 2 : (pick < 20) ? 3 : 0;
    // Every run has clean frames that saturate once the noise estimate has
    // settled, a silent frame, a tiny frame, an abort and a disable.
    if (number >= 3 && number <= 6) flavour = 4;
    if (number == 7) flavour = 2;
    if (number == 10) flavour = 3;
    // A long noiseless run drives the variance estimate to a few LSB, where
    // the scale needs a negative shift.
    if (number >= 12 && number <= 31) flavour = 5;
    amplitude = $urandom_range(20000, 1500);
    sigma = amplitude * $urandom_range(100, 8) / 100;
    if (flavour == 4) begin
      amplitude = 12288;
      sigma = amplitude / 64;
    end
    if (flavour == 5) begin
      amplitude = 30000;
      sigma = 0;
    end
    pick = $urandom_range(99);
    kind = (pick < 10) ? FRAME_ABORT : (pick < 14) ? FRAME_DISABLE : FRAME_DONE;
    if ((number >= 3 && number <= 7) || (number >= 12 && number <= 31)) kind = FRAME_DONE;
    if (number == 8) kind = FRAME_ABORT;
    if (number == 11) kind = FRAME_DISABLE;
    symbols = (mod == 0) ? 256 : 128;
    cut = (kind == FRAME_DONE) ? symbols : $urandom_range(symbols - 1);

    @(negedge clk);
    cfg = '0;
    cfg[`CVT_CFG_MOD] = 2'(mod);
    cfg[`CVT_CFG_MAX_ITER] = 5'($urandom_range(16, 1));
    cfg[`CVT_CFG_ET] = 1'($urandom);
    cfg[`CVT_CFG_AGC_GAIN] = 16'($urandom);
    frame_stamp = {16'($urandom), 32'($urandom), 32'($urandom)};
    frame_tset = 1'($urandom);
    expect_stamp = frame_stamp;
    expect_tset = frame_tset;
    expect_mod = 2'(mod);
    expect_max_iter = cfg[`CVT_CFG_MAX_ITER];
    expect_et = cfg[`CVT_CFG_ET];
    expect_kind = kind;
    frame_start = 1'b1;
    $fdisplay(symbols_file, "F %0d", mod);
    @(negedge clk);
    frame_start = 1'b0;

    // Header time, then the payload
    gap(HEADER_SYMBOLS * 8, HEADER_SYMBOLS * 70);
    for (int m = 0; m < cut; m++) begin
      bit_i = 1'($urandom);
      bit_q = 1'($urandom);
      case (flavour)
        1: begin
          sym_i = rail(bit_i ? -32768 : 32767);
          sym_q = rail(bit_q ? 32767 : -32768);
          if ($urandom_range(3) == 0) sym_i = 16'sd0;
        end
        2: begin
          sym_i = '0;
          sym_q = '0;
        end
        3: begin
          sym_i = rail((bit_i ? -1 : 1) * $urandom_range(3));
          sym_q = rail((bit_q ? -1 : 1) * $urandom_range(3));
        end
        default: begin
          sym_i = rail((bit_i ? -amplitude : amplitude) + gaussian(sigma));
          sym_q = (mod == 0) ? rail(gaussian(sigma)) :
              rail((bit_q ? -amplitude : amplitude) + gaussian(sigma));
        end
      endcase
      sym_index = 8'(m);
      sym_valid = 1'b1;
      $fdisplay(symbols_file, "Y %0d %0d", $signed(sym_i), $signed(sym_q));
      @(negedge clk);
      sym_valid = 1'b0;
      gap(7, 70);
    end

    case (kind)
      FRAME_DONE: begin
        frame_evm_err = $urandom;
        frame_evm_ref = $urandom;
        expect_evm_err = frame_evm_err;
        expect_evm_ref = frame_evm_ref;
        frame_end = 1'b1;
        $fdisplay(symbols_file, "E");
        @(negedge clk);
        frame_end = 1'b0;
        frame_evm_err = '0;
        frame_evm_ref = '0;
      end
      FRAME_ABORT: begin
        gap(0, 8);
        frame_abort = 1'b1;
        $fdisplay(symbols_file, "A");
        @(negedge clk);
        frame_abort = 1'b0;
      end
      default: begin
        gap(0, 8);
        enable = 1'b0;
        $fdisplay(symbols_file, "R");
        gap(1, 5);
        enable = 1'b1;
      end
    endcase
    gap(20, 40);
  endtask

  initial begin
    int seed;
    int frames;
    string outdir;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("frames=%d", frames)) frames = 60;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    symbols_file = $fopen({outdir, "/demap_symbols.txt"}, "w");
    llrs_file = $fopen({outdir, "/demap_llrs.txt"}, "w");
    if (symbols_file == 0 || llrs_file == 0) $fatal(1, "tb_demap: cannot open dumps in %s", outdir);

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    enable = 1'b1;

    for (int f = 0; f < frames; f++) drive_frame(f);
    repeat (50) @(negedge clk);

    check(starts_seen == frames, $sformatf(
          "%0d llr_start pulses for %0d frames", starts_seen, frames));
    check(dones_seen + aborts_seen == frames, $sformatf(
          "%0d done and %0d abort for %0d frames", dones_seen, aborts_seen, frames));
    check(saturated_seen > 0, "no saturated LLR seen");
    check(zero_seen > 0, "no zero LLR seen");
    $fclose(symbols_file);
    $fclose(llrs_file);
    if (errors != 0) $fatal(1, "tb_demap: %0d of %0d checks failed", errors, checks);
    $display("tb_demap: PASS, %0d checks, %0d frames (%0d complete)", checks, frames, dones_seen);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_demap: watchdog expired");
  end

endmodule

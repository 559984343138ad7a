// Multiplier and synchronizer wrappers against direct arithmetic

module tb_common_mul;

  localparam CYCLES = 20000;
  localparam WATCHDOG = 100000;
  localparam SYNC_W = 4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic               en = 1'b0;
  logic signed [11:0] a = '0;
  logic signed [15:0] b = '0;
  logic signed [27:0] p;

  cvt_mul12x16 u_mul (
      .clk(clk),
      .en (en),
      .a  (a),
      .b  (b),
      .p  (p)
  );

  logic [SYNC_W-1:0] d = '0;
  logic [SYNC_W-1:0] q;

  cvt_sync #(
      .WIDTH (SYNC_W),
      .STAGES(2)
  ) u_sync (
      .clk(clk),
      .rst(rst),
      .d  (d),
      .q  (q)
  );

  `include "tb_check.svh"

  logic signed [27:0] stage1;
  logic signed [27:0] stage2;
  logic [SYNC_W-1:0] d_history[$];

  function automatic logic signed [11:0] pick_a();
    case ($urandom_range(
        5
    ))
      0: return -12'sd2048;
      1: return 12'sd2047;
      default: return 12'($urandom);
    endcase
  endfunction

  function automatic logic signed [15:0] pick_b();
    case ($urandom_range(
        5
    ))
      0: return -16'sd32768;
      1: return 16'sd32767;
      default: return 16'($urandom);
    endcase
  endfunction

  initial begin
    int seed;
    int enabled;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    enabled = 0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      // Outputs of the previous edge
      if (enabled >= 2) begin
        check(p == stage2, $sformatf("p %0d, expected %0d", p, stage2));
      end
      if (d_history.size() > 2) begin
        check(q == d_history[d_history.size()-2], "synchronizer delay is not two cycles");
        void'(d_history.pop_front());
      end

      en = ($urandom_range(99) < 75);
      a  = pick_a();
      b  = pick_b();
      d  = SYNC_W'($urandom);

      // The product of the operands given two enabled edges earlier
      @(posedge clk);
      if (en) begin
        stage2 = stage1;
        stage1 = 28'(a) * 28'(b);
        enabled++;
      end
      d_history.push_back(d);
    end

    if (errors != 0) $fatal(1, "tb_common_mul: %0d of %0d checks failed", errors, checks);
    $display("tb_common_mul: PASS, %0d checks", checks);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_common_mul: watchdog expired");
  end

endmodule

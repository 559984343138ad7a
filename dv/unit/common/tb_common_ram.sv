// RAM wrappers: random reads and writes against an array model

module tb_common_ram;

  localparam WIDTH = 12;
  localparam DEPTH = 40;
  localparam ADDR_W = $clog2(DEPTH);
  localparam CYCLES = 20000;
  localparam WATCHDOG = 100000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Single port
  logic              sp_en = 1'b0;
  logic              sp_we = 1'b0;
  logic [ADDR_W-1:0] sp_addr = '0;
  logic [ WIDTH-1:0] sp_wdata = '0;
  logic [ WIDTH-1:0] sp_rdata;

  cvt_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  // One read, one write port
  logic              tp_we = 1'b0;
  logic [ADDR_W-1:0] tp_waddr = '0;
  logic [ WIDTH-1:0] tp_wdata = '0;
  logic              tp_re = 1'b0;
  logic [ADDR_W-1:0] tp_raddr = '0;
  logic [ WIDTH-1:0] tp_rdata;

  cvt_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_1r1w (
      .clk  (clk),
      .we   (tp_we),
      .waddr(tp_waddr),
      .wdata(tp_wdata),
      .re   (tp_re),
      .raddr(tp_raddr),
      .rdata(tp_rdata)
  );

  // Models and expected read data
  logic [WIDTH-1:0] sp_model[DEPTH];
  logic [WIDTH-1:0] tp_model[DEPTH];
  logic [WIDTH-1:0] sp_expected;
  logic [WIDTH-1:0] tp_expected;
  bit sp_known = 1'b0;
  bit tp_known = 1'b0;
  `include "tb_check.svh"

  int collisions = 0;

  task automatic fill();
    // Write every word once so that reads compare known data
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      sp_en    = 1'b1;
      sp_we    = 1'b1;
      sp_addr  = ADDR_W'(a);
      sp_wdata = WIDTH'($urandom);
      tp_we    = 1'b1;
      tp_waddr = ADDR_W'(a);
      tp_wdata = WIDTH'($urandom);
      tp_re    = 1'b0;
      @(posedge clk);
      sp_model[a] = sp_wdata;
      tp_model[a] = tp_wdata;
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    fill();

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      // Read data of the previous edge
      if (sp_known)
        check(sp_rdata == sp_expected, $sformatf(
              "ram_sp read %h, expected %h", sp_rdata, sp_expected));
      if (tp_known)
        check(tp_rdata == tp_expected, $sformatf(
              "ram_1r1w read %h, expected %h", tp_rdata, tp_expected));

      sp_en    = ($urandom_range(99) < 70);
      sp_we    = $urandom_range(1);
      sp_addr  = ADDR_W'($urandom_range(DEPTH - 1));
      sp_wdata = WIDTH'($urandom);
      tp_we    = $urandom_range(1);
      tp_waddr = ADDR_W'($urandom_range(DEPTH - 1));
      tp_wdata = WIDTH'($urandom);
      tp_re    = ($urandom_range(99) < 70);
      tp_raddr = ($urandom_range(3) == 0) ? tp_waddr : ADDR_W'($urandom_range(DEPTH - 1));

      @(posedge clk);
      // Single port: a read updates rdata, a write leaves it alone
      if (sp_en && !sp_we) begin
        sp_expected = sp_model[sp_addr];
        sp_known = 1'b1;
      end
      if (sp_en && sp_we) sp_model[sp_addr] = sp_wdata;

      // Two port: a read of the word being written returns the old word
      if (tp_re) begin
        tp_expected = tp_model[tp_raddr];
        tp_known = 1'b1;
        if (tp_we && tp_waddr == tp_raddr) collisions++;
      end
      if (tp_we) tp_model[tp_waddr] = tp_wdata;
    end

    check(collisions > 100, $sformatf("only %0d read-write collisions", collisions));
    if (errors != 0) $fatal(1, "tb_common_ram: %0d of %0d checks failed", errors, checks);
    $display("tb_common_ram: PASS, %0d checks", checks);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "tb_common_ram: watchdog expired");
  end

endmodule

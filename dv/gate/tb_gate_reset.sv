// Synthesized small build from unknown state: control outputs known after reset
`timescale 1ns / 1ps
`include "cvt_defs.vh"

module tb_gate_reset;

  localparam NUM_PORTS = 1;
  localparam RESET_CYCLES = 8;
  localparam WATCH_CYCLES = 200;
  localparam WATCHDOG = 1000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #0.833 clk = ~clk;

  // Inputs idle and known, every register starts unknown
  logic                            adc_strobe = 1'b0;
  logic [NUM_PORTS*`CVT_ADC_W-1:0] adc_i = '0;
  logic [NUM_PORTS*`CVT_ADC_W-1:0] adc_q = '0;
  logic                            pps_async = 1'b0;
  logic [   `CVT_AXIL_ADDR_W-1:0]  s_axil_awaddr = '0;
  logic [                   2:0]   s_axil_awprot = '0;
  logic                            s_axil_awvalid = 1'b0;
  logic [                  31:0]   s_axil_wdata = '0;
  logic [                   3:0]   s_axil_wstrb = '0;
  logic                            s_axil_wvalid = 1'b0;
  logic                            s_axil_bready = 1'b1;
  logic [   `CVT_AXIL_ADDR_W-1:0]  s_axil_araddr = '0;
  logic [                   2:0]   s_axil_arprot = '0;
  logic                            s_axil_arvalid = 1'b0;
  logic                            s_axil_rready = 1'b1;
  logic [        NUM_PORTS*32-1:0] s_axis_tx_tdata = '0;
  logic [           NUM_PORTS-1:0] s_axis_tx_tvalid = '0;
  logic [           NUM_PORTS-1:0] s_axis_tx_tlast = '0;
  logic                            m_axis_rx_tready = 1'b1;

  wire  [NUM_PORTS*`CVT_DAC_W-1:0] dac_i;
  wire  [NUM_PORTS*`CVT_DAC_W-1:0] dac_q;
  wire                             s_axil_awready;
  wire                             s_axil_wready;
  wire  [                   1:0]   s_axil_bresp;
  wire                             s_axil_bvalid;
  wire                             s_axil_arready;
  wire  [                  31:0]   s_axil_rdata;
  wire  [                   1:0]   s_axil_rresp;
  wire                             s_axil_rvalid;
  wire  [           NUM_PORTS-1:0] s_axis_tx_tready;
  wire  [                  31:0]   m_axis_rx_tdata;
  wire                             m_axis_rx_tvalid;
  wire                             m_axis_rx_tlast;
  wire  [        `CVT_PORT_W-1:0]  m_axis_rx_tid;
  wire                             irq;

  cvt_top u_dut (.*);

  // Handshake and interrupt outputs
  wire [7:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axis_tx_tready[0],
    m_axis_rx_tvalid,
    irq
  };

  localparam string CONTROL_NAMES[8] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "s_axis_tx_tready",
      "m_axis_rx_tvalid",
      "irq"
  };

  int checks = 0;
  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  task automatic check_controls(input string when);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      checks++;
      if ($isunknown(controls[7-bit_index])) begin
        errors++;
        if (errors <= 20) $error("%s: %s is unknown", when, CONTROL_NAMES[bit_index]);
      end
    end
  endtask

  `include "tb_reset.svh"

  initial begin
    hold_reset(RESET_CYCLES);
    #0.2 check_controls("last reset cycle");
    release_reset();

    for (int count = 0; count < WATCH_CYCLES; count++) begin
      #0.2 check_controls($sformatf("cycle %0d after reset", count));
      @(posedge clk);
    end

    // Data outputs are only reported, since datapath registers carry no reset
    $display("data outputs after reset: dac_i %0s, dac_q %0s, rdata %0s, rx tdata %0s",
             $isunknown(dac_i) ? "unknown" : "known", $isunknown(dac_q) ? "unknown" : "known",
             $isunknown(s_axil_rdata) ? "unknown" : "known",
             $isunknown(m_axis_rx_tdata) ? "unknown" : "known");

    if (errors != 0) $error("gate reset: %0d of %0d checks failed", errors, checks);
    $display("gate reset: %0d checks, %0d errors", checks, errors);
    $finish;
  end

endmodule

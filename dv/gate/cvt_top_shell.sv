// Synthesized cvt_top under the RTL's name, for tb_top at gate level
`include "cvt_defs.vh"

module cvt_top #(
    parameter NUM_PORTS = 1,
    parameter NUM_LANES = 4
) (
    input wire clk,
    input wire rst,

    input  wire                            adc_strobe,
    input  wire [NUM_PORTS*`CVT_ADC_W-1:0] adc_i,
    input  wire [NUM_PORTS*`CVT_ADC_W-1:0] adc_q,
    output wire [NUM_PORTS*`CVT_DAC_W-1:0] dac_i,
    output wire [NUM_PORTS*`CVT_DAC_W-1:0] dac_q,
    input  wire                            pps_async,

    input  wire [`CVT_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`CVT_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    input  wire [NUM_PORTS*32-1:0] s_axis_tx_tdata,
    input  wire [   NUM_PORTS-1:0] s_axis_tx_tvalid,
    output wire [   NUM_PORTS-1:0] s_axis_tx_tready,
    input  wire [   NUM_PORTS-1:0] s_axis_tx_tlast,

    output wire [           31:0] m_axis_rx_tdata,
    output wire                   m_axis_rx_tvalid,
    input  wire                   m_axis_rx_tready,
    output wire                   m_axis_rx_tlast,
    output wire [`CVT_PORT_W-1:0] m_axis_rx_tid,

    output wire irq
);

  // The netlist is built for one set of parameters
  initial begin
    if (NUM_PORTS != `GATE_NUM_PORTS || NUM_LANES != `GATE_NUM_LANES)
      $fatal(1, "netlist built for %0d ports and %0d lanes, testbench asks for %0d and %0d",
             `GATE_NUM_PORTS, `GATE_NUM_LANES, NUM_PORTS, NUM_LANES);
  end

  cvt_top_netlist u_netlist (.*);

  // Decoder input taps that tb_top reads for its LLR dump. The netlist keeps no
  // inner names, so they are held idle and a gate-level run dumps no LLR frames.
  wire [                 NUM_PORTS-1:0] llr_start = '0;
  wire [    NUM_PORTS*`CVT_STAMP_W-1:0] llr_stamp = '0;
  wire [      NUM_PORTS*`CVT_MOD_W-1:0] llr_mod = '0;
  wire [     NUM_PORTS*`CVT_ITER_W-1:0] llr_max_iter = '0;
  wire [                 NUM_PORTS-1:0] llr_et = '0;
  wire [                 NUM_PORTS-1:0] llr_valid = '0;
  wire [NUM_PORTS*`CVT_LLR_INDEX_W-1:0] llr_index = '0;
  wire [      NUM_PORTS*`CVT_LLR_W-1:0] llr_value = '0;
  wire [                 NUM_PORTS-1:0] llr_done = '0;
  wire [                 NUM_PORTS-1:0] llr_abort = '0;

endmodule

`include "cvt_defs.vh"

// AXI4-Lite handshake rules at the register file's slave port

module cvt_regs_checker #(
    parameter ADDR_W = 12
) (
    input logic              clk,
    input logic              rst,
    input logic [ADDR_W-1:0] s_axil_awaddr,
    input logic              s_axil_awvalid,
    input logic              s_axil_awready,
    input logic [      31:0] s_axil_wdata,
    input logic [       3:0] s_axil_wstrb,
    input logic              s_axil_wvalid,
    input logic              s_axil_wready,
    input logic [       1:0] s_axil_bresp,
    input logic              s_axil_bvalid,
    input logic              s_axil_bready,
    input logic [ADDR_W-1:0] s_axil_araddr,
    input logic              s_axil_arvalid,
    input logic              s_axil_arready,
    input logic [      31:0] s_axil_rdata,
    input logic [       1:0] s_axil_rresp,
    input logic              s_axil_rvalid,
    input logic              s_axil_rready
);

  // Handshakes completed before the current cycle
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + (s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + (s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + (s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + (s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + (s_axil_rvalid && s_axil_rready);
    end
  end

  // Nothing accepted or offered in reset
  assert property (@(posedge clk)
      rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("cvt_regs: handshake open in reset");

  // Valid held until ready, payload stable while waiting
  assert property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("cvt_regs: AW dropped or changed before awready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else $error("cvt_regs: W dropped or changed before wready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("cvt_regs: AR dropped or changed before arready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("cvt_regs: B dropped or changed before bready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("cvt_regs: R dropped or changed before rready");

  // No response without a request
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid |-> (aw_count > b_count) && (w_count > b_count))
  else $error("cvt_regs: B without a completed AW and W");

  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> ar_count > r_count)
  else $error("cvt_regs: R without an AR");

  // One write and one read in flight
  assert property (@(posedge clk) disable iff (rst)
      (aw_count - b_count <= 1) && (w_count - b_count <= 1) && (ar_count - r_count <= 1))
  else $error("cvt_regs: more than one access in flight");

  // Known control out of reset
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}
  ))
  else $error("cvt_regs: unknown ready or valid");

  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("cvt_regs: unknown read response");

  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> !$isunknown(s_axil_bresp))
  else $error("cvt_regs: unknown write response");

endmodule

bind cvt_regs cvt_regs_checker #(
    .ADDR_W(`CVT_AXIL_ADDR_W)
) u_cvt_regs_checker (
    .clk           (clk),
    .rst           (rst),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready)
);

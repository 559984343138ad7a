// Coarse word of every port at the end of each acquisition, for the relock tests

module cvt_acquire_record #(
    parameter int NUM_PORTS = 1
) (
    input logic clk
);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_ff @(posedge clk) begin
      if (cvt_top.g_port[p].u_rx.u_cfc.acquired) begin
        tb_top.relock_acquired_index[p].push_back(tb_top.strobe_index);
        tb_top.relock_acquired_word[p].push_back(longint'($signed(cvt_top.g_port[p].u_rx.u_cfc.frequency_reg)));
      end
    end
  end

endmodule

bind cvt_top cvt_acquire_record #(.NUM_PORTS(NUM_PORTS)) u_acquire_record (.clk(clk));

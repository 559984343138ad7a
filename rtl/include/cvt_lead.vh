// Launch lead and filter flush per transmit mode, in converter samples
// Included inside a module body, so it carries no include guard

// LEAD = 22F - 4: two samples of start-up, 16F to the shaping filter's
// centre tap and 6 samples at each halfband stage's own output rate.
function automatic [15:0] cvt_lead;
  // LEAD does not depend on the modulation; the argument keeps both calls alike
  // verilator lint_off UNUSEDSIGNAL
  input [`CVT_MOD_W-1:0] modulation;
  // verilator lint_on UNUSEDSIGNAL
  input [`CVT_LOG2F_W-1:0] log2f;
  begin
    cvt_lead = (16'd22 << log2f) - 16'd4;
  end
endfunction

// FLUSH = 69F - 5, and 71F - 5 for OQPSK, whose quadrature rail ends 2F later.
// The closing header's last symbol peaks 48F samples after the end of the
// last frame, and its pulse reaches 16F + 5(F - 1) samples past the peak.
function automatic [15:0] cvt_flush;
  input [`CVT_MOD_W-1:0] modulation;
  input [`CVT_LOG2F_W-1:0] log2f;
  begin
    if (modulation == `CVT_MOD_OQPSK) begin
      cvt_flush = (16'd71 << log2f) - 16'd5;
    end else begin
      cvt_flush = (16'd69 << log2f) - 16'd5;
    end
  end
endfunction

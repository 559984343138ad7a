// Launch lead and filter flush per transmit mode, in converter samples
// Included inside a module body, so it carries no include guard

function automatic [15:0] cvt_lead;
  input [`CVT_MOD_W-1:0] modulation;
  input [`CVT_LOG2F_W-1:0] log2f;
  begin
    cvt_lead = 16'd0;
  end
endfunction

function automatic [15:0] cvt_flush;
  input [`CVT_MOD_W-1:0] modulation;
  input [`CVT_LOG2F_W-1:0] log2f;
  begin
    cvt_flush = 16'd0;
  end
endfunction

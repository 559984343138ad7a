// Header code and decoder stand-in of the frame synchronization testbenches,
// included in the module body after the cycle count

// Header symbol k of the data or idle code, first symbol first
localparam bit [12:0] BARKER = `CVT_BARKER;

function automatic int header_symbol(input int k, input bit idle);
  int value = BARKER[12-k] ? 1 : -1;
  return (idle && (k % 2 == 1)) ? -value : value;
endfunction

// Decoder stand-in
// The testbench pushes each result with its due cycle at the frame end, and
// the results are handed back in frame order.
int result_due[$];
bit result_good[$];
bit queue_pending = 1'b0;
int first_good_cycle = -1;

always @(negedge clk) begin
  result_queued = queue_pending;
  queue_pending = 1'b0;
  result_valid  = 1'b0;
  result_ok     = 1'b0;
  if (result_due.size() != 0 && result_due[0] <= cycle) begin
    void'(result_due.pop_front());
    result_valid = 1'b1;
    result_ok    = result_good.pop_front();
    if (result_ok && first_good_cycle < 0) first_good_cycle = cycle;
  end
end

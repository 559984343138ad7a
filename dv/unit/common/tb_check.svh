// Check tally of the unit testbenches, included in the module body

int checks = 0;
int errors = 0;

// Failures are reported as they happen and counted for the closing line
task automatic check(input bit ok, input string what);
  checks++;
  if (!ok) begin
    errors++;
    $error("%s", what);
  end
endtask

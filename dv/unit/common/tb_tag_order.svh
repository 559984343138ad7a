// Output tags of a one-in one-out unit against its input tags, included after tb_sync_stim.svh

integer received = 0;
logic [TAG_W-1:0] tag_queue[$];

// Output tags must be the input tags, in order
always @(posedge clk) begin
  if (s_valid) tag_queue.push_back(s_tag);
  if (m_valid) begin
    checks   = checks + 1;
    received = received + 1;
    if (tag_queue.size() == 0) begin
      errors = errors + 1;
      $error("output without an input sample");
    end else begin
      logic [TAG_W-1:0] expected;
      expected = tag_queue.pop_front();
      if (m_tag !== expected) begin
        errors = errors + 1;
        $error("tag %h, expected %h", m_tag, expected);
      end
    end
    if ($isunknown({m_i, m_q})) begin
      errors = errors + 1;
      $error("unknown output sample");
    end
  end
end

// Every input sample came out
task automatic check_tag_count();
  checks = checks + 1;
  if (received != sent) begin
    errors = errors + 1;
    $error("%0d samples in, %0d out", sent, received);
  end
endtask

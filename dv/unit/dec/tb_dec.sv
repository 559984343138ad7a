// Decoder unit testbench: frames through the LLR slots, job queue, core and output

`timescale 1ns / 1ps
`include "cvt_defs.vh"

module tb_dec #(
    parameter NUM_PORTS = 1,
    parameter NUM_LANES = 4
);

  localparam MAX_FRAMES = 4096;
  localparam CODE_BITS = `CVT_CODE_BITS;
  localparam INFO_BITS = `CVT_INFO_BITS;
  localparam ROWS = `CVT_PARITY_BITS;

  // Frame kinds
  localparam KIND_AWGN = 0;
  localparam KIND_SATURATED = 1;
  localparam KIND_ERASED = 2;
  localparam KIND_NOISE = 3;

  // Abandon kinds
  localparam ABANDON_NONE = 0;
  localparam ABANDON_ABORT = 1;
  localparam ABANDON_DISABLE = 2;

  // Budgets of the requirements, cycles
  localparam ITER_BUDGET = (NUM_LANES == 16) ? 100 : 340;
  localparam FRAME_BUDGET = (NUM_LANES == 16) ? 2115 : 8460;

  `include "cvt_code_tables.vh"

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #0.833 clk = ~clk;

  // Per-port drive, packed below
  logic                                  start_p       [NUM_PORTS];
  logic [              `CVT_STAMP_W-1:0] stamp_p       [NUM_PORTS];
  logic                                  tset_p        [NUM_PORTS];
  logic                                  drift_p       [NUM_PORTS];
  logic [                `CVT_MOD_W-1:0] mod_p         [NUM_PORTS];
  logic [               `CVT_ITER_W-1:0] iter_p        [NUM_PORTS];
  logic                                  et_p          [NUM_PORTS];
  logic                                  valid_p       [NUM_PORTS];
  logic [          `CVT_LLR_INDEX_W-1:0] index_p       [NUM_PORTS];
  logic [                `CVT_LLR_W-1:0] value_p       [NUM_PORTS];
  logic                                  done_p        [NUM_PORTS];
  logic                                  unconf_p      [NUM_PORTS];
  logic [                `CVT_EVM_W-1:0] evm_err_p     [NUM_PORTS];
  logic [                `CVT_EVM_W-1:0] evm_ref_p     [NUM_PORTS];
  logic                                  abort_p       [NUM_PORTS];
  logic                                  rx_en_p       [NUM_PORTS];

  logic [                 NUM_PORTS-1:0] rx_enable;
  logic [                 NUM_PORTS-1:0] llr_start;
  logic [    NUM_PORTS*`CVT_STAMP_W-1:0] llr_stamp;
  logic [                 NUM_PORTS-1:0] llr_tset;
  logic [                 NUM_PORTS-1:0] llr_drift;
  logic [      NUM_PORTS*`CVT_MOD_W-1:0] llr_mod;
  logic [     NUM_PORTS*`CVT_ITER_W-1:0] llr_max_iter;
  logic [                 NUM_PORTS-1:0] llr_et;
  logic [                 NUM_PORTS-1:0] llr_valid;
  logic [NUM_PORTS*`CVT_LLR_INDEX_W-1:0] llr_index;
  logic [      NUM_PORTS*`CVT_LLR_W-1:0] llr_value;
  logic [                 NUM_PORTS-1:0] llr_done;
  logic [                 NUM_PORTS-1:0] llr_unconf;
  logic [      NUM_PORTS*`CVT_EVM_W-1:0] llr_evm_err;
  logic [      NUM_PORTS*`CVT_EVM_W-1:0] llr_evm_ref;
  logic [                 NUM_PORTS-1:0] llr_abort;

  logic [                          31:0] m_axis_tdata;
  logic                                  m_axis_tvalid;
  logic                                  m_axis_tready;
  logic                                  m_axis_tlast;
  logic [               `CVT_PORT_W-1:0] m_axis_tid;
  logic [                 NUM_PORTS-1:0] ev_overflow;
  logic [                 NUM_PORTS-1:0] ev_decoded;
  logic [                 NUM_PORTS-1:0] ev_synfail;
  logic [                 NUM_PORTS-1:0] ev_hostdrop;
  logic [                 NUM_PORTS-1:0] ev_unconf;

  genvar gp;
  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_pack
      assign rx_enable[gp] = rx_en_p[gp];
      assign llr_start[gp] = start_p[gp];
      assign llr_stamp[gp*`CVT_STAMP_W+:`CVT_STAMP_W] = stamp_p[gp];
      assign llr_tset[gp] = tset_p[gp];
      assign llr_drift[gp] = drift_p[gp];
      assign llr_mod[gp*`CVT_MOD_W+:`CVT_MOD_W] = mod_p[gp];
      assign llr_max_iter[gp*`CVT_ITER_W+:`CVT_ITER_W] = iter_p[gp];
      assign llr_et[gp] = et_p[gp];
      assign llr_valid[gp] = valid_p[gp];
      assign llr_index[gp*`CVT_LLR_INDEX_W+:`CVT_LLR_INDEX_W] = index_p[gp];
      assign llr_value[gp*`CVT_LLR_W+:`CVT_LLR_W] = value_p[gp];
      assign llr_done[gp] = done_p[gp];
      assign llr_unconf[gp] = unconf_p[gp];
      assign llr_evm_err[gp*`CVT_EVM_W+:`CVT_EVM_W] = evm_err_p[gp];
      assign llr_evm_ref[gp*`CVT_EVM_W+:`CVT_EVM_W] = evm_ref_p[gp];
      assign llr_abort[gp] = abort_p[gp];
    end
  endgenerate

  cvt_dec #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .rx_enable    (rx_enable),
      .llr_start    (llr_start),
      .llr_stamp    (llr_stamp),
      .llr_tset     (llr_tset),
      .llr_drift    (llr_drift),
      .llr_mod      (llr_mod),
      .llr_max_iter (llr_max_iter),
      .llr_et       (llr_et),
      .llr_valid    (llr_valid),
      .llr_index    (llr_index),
      .llr_value    (llr_value),
      .llr_done     (llr_done),
      .llr_unconf   (llr_unconf),
      .llr_evm_err  (llr_evm_err),
      .llr_evm_ref  (llr_evm_ref),
      .llr_abort    (llr_abort),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .ev_overflow  (ev_overflow),
      .ev_decoded   (ev_decoded),
      .ev_synfail   (ev_synfail),
      .ev_hostdrop  (ev_hostdrop),
      .ev_unconf    (ev_unconf)
  );

  // Bookkeeping
  `include "tb_check.svh"

  longint cycle = 0;
  longint max_cycles = 20000000;
  string test_name = "random";
  string outdir = ".";
  int dump_fd = 0;
  int jobs_dumped = 0;

  // Frames, indexed by id
  logic signed [6:0] frame_llr[MAX_FRAMES][256];
  bit frame_info[MAX_FRAMES][INFO_BITS];
  int frame_port[MAX_FRAMES];
  int frame_kind[MAX_FRAMES];
  int frame_max_iter[MAX_FRAMES];
  bit frame_et[MAX_FRAMES];
  bit frame_tset[MAX_FRAMES];
  bit frame_drift[MAX_FRAMES];
  // The drift flags come from their own seed, so the other draws stay as they were
  int drift_seed = 11;
  bit frame_unconf[MAX_FRAMES];
  int frame_mod[MAX_FRAMES];
  logic [`CVT_STAMP_W-1:0] frame_stamp[MAX_FRAMES];
  logic [31:0] frame_evm_err[MAX_FRAMES];
  logic [31:0] frame_evm_ref[MAX_FRAMES];
  int frame_seq[MAX_FRAMES];
  int frame_gap[MAX_FRAMES];
  int frame_spacing[MAX_FRAMES];
  int frame_abandon[MAX_FRAMES];
  int frame_abandon_at[MAX_FRAMES];
  bit frame_sync[MAX_FRAMES];
  bit frame_after_reset[MAX_FRAMES];
  int frame_epoch[MAX_FRAMES];
  real frame_ebn0[MAX_FRAMES];
  int frames_made = 0;

  // Per-port queues of frame ids
  int send_q[NUM_PORTS][$];
  int expect_q[NUM_PORTS][$];
  int output_q[NUM_PORTS][$];
  int inflight[NUM_PORTS];
  int seq_next[NUM_PORTS];
  bit driver_idle[NUM_PORTS];
  bit pace = 1'b1;
  bit allow_overflow = 1'b0;

  // Counts
  int sent = 0;
  int reset_lost = 0;
  int decoded_lost = 0;
  int epoch = 0;
  bit release_now = 1'b0;
  int open_id[NUM_PORTS];
  bit waiting_release[NUM_PORTS];
  int aborted = 0;
  int overflowed = 0;
  int delivered = 0;
  int hostdropped = 0;
  int decoded_events = 0;
  int synfail_events = 0;
  int unconf_queued = 0;
  int unconf_events = 0;
  int bit_errors = 0;
  int frame_errors = 0;

  // Host
  int host_mode = 0;
  always @(posedge clk) begin
    case (host_mode)
      0: m_axis_tready <= 1'b1;
      1: m_axis_tready <= ($urandom_range(99) < 70);
      default: m_axis_tready <= 1'b0;
    endcase
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "tb_dec: watchdog expired after %0d cycles", cycle);
    end
  end

  // Codewords from the dual-diagonal encoder masks
  task automatic encode(input int id, output bit code[CODE_BITS]);
    logic [INFO_BITS-1:0] info;
    bit parity;
    for (int i = 0; i < INFO_BITS; i++) info[i] = frame_info[id][i];
    parity = 1'b0;
    for (int i = 0; i < INFO_BITS; i++) code[i] = info[i];
    for (int j = 0; j < ROWS; j++) begin
      parity = parity ^ (^(info & cvt_enc_mask(j[6:0])));
      code[INFO_BITS+j] = parity;
    end
  endtask

  function automatic bit syndrome_zero(input bit code[CODE_BITS]);
    bit s;
    for (int r = 0; r < ROWS; r++) begin
      s = 1'b0;
      for (int j = 0; j < 16; j++) s ^= code[(int'(cvt_code_column(j[3:0]))+r)%CODE_BITS];
      if (s) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // LLR codes have one fractional bit: code = round(2 * LLR), saturated to 63
  function automatic int quantize(input real llr);
    int code;
    code = $rtoi((llr * 2.0 >= 0.0) ? llr * 2.0 + 0.5 : llr * 2.0 - 0.5);
    if (code > 63) code = 63;
    if (code < -63) code = -63;
    return code;
  endfunction

  function automatic int new_frame(input int port, input int kind, input real ebn0,
                                   input int max_iter, input bit et);
    int id;
    id = frames_made++;
    if (frames_made > MAX_FRAMES) $fatal(1, "tb_dec: more than %0d frames", MAX_FRAMES);
    frame_port[id] = port;
    frame_kind[id] = kind;
    frame_ebn0[id] = ebn0;
    frame_max_iter[id] = max_iter;
    frame_et[id] = et;
    frame_tset[id] = $urandom_range(1);
    frame_drift[id] = 1'($random(drift_seed));
    frame_unconf[id] = $urandom_range(1);
    frame_mod[id] = $urandom_range(2);
    frame_stamp[id] = {$urandom, $urandom, $urandom};
    frame_evm_err[id] = $urandom;
    frame_evm_ref[id] = $urandom;
    frame_gap[id] = 0;
    frame_spacing[id] = 0;
    frame_abandon[id] = ABANDON_NONE;
    frame_abandon_at[id] = 0;
    frame_sync[id] = 1'b0;
    frame_after_reset[id] = 1'b0;
    for (int i = 0; i < INFO_BITS; i++) frame_info[id][i] = $urandom_range(1);
    return id;
  endfunction

  task automatic make_llr(input int id);
    bit code[CODE_BITS];
    real rate, sigma, y, llr;
    int flips;
    encode(id, code);
    check(syndrome_zero(code), $sformatf("frame %0d: encoded word fails the syndrome", id));
    rate  = real'(INFO_BITS) / 256.0;
    sigma = $sqrt(1.0 / (2.0 * rate * (10.0 ** (frame_ebn0[id] / 10.0))));
    flips = $urandom_range(24);
    for (int v = 0; v < 256; v++) begin
      case (frame_kind[id])
        KIND_AWGN: begin
          if (v < CODE_BITS) begin
            y = (code[v] ? -1.0 : 1.0) + sigma * gauss();
            llr = 2.0 * y / (sigma * sigma);
            frame_llr[id][v] = 7'(quantize(llr));
          end else begin
            frame_llr[id][v] = 7'(quantize(2.0 / (sigma * sigma)));
          end
        end
        KIND_SATURATED: begin
          frame_llr[id][v] = (v < CODE_BITS && code[v]) ? -7'sd63 : 7'sd63;
        end
        KIND_ERASED: begin
          frame_llr[id][v] = 7'sd0;
        end
        default: begin
          frame_llr[id][v] = 7'($urandom_range(126) - 63);
        end
      endcase
    end
    // A saturated frame gets wrong-sign positions at full strength
    if (frame_kind[id] == KIND_SATURATED) begin
      for (int f = 0; f < flips; f++) begin
        int v;
        v = $urandom_range(CODE_BITS - 1);
        frame_llr[id][v] = -frame_llr[id][v];
      end
    end
  endtask

  // Port drivers, one process per port
  bit sync_ready[NUM_PORTS];
  bit sync_go;

  always @(posedge clk) begin
    bit all;
    all = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) all &= sync_ready[p];
    sync_go <= all && !sync_go;
  end

  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_driver
      initial begin
        int id;
        bit dropped;
        start_p[gp] = 1'b0;
        valid_p[gp] = 1'b0;
        done_p[gp] = 1'b0;
        unconf_p[gp] = 1'b0;
        abort_p[gp] = 1'b0;
        rx_en_p[gp] = 1'b1;
        index_p[gp] = '0;
        value_p[gp] = '0;
        stamp_p[gp] = '0;
        tset_p[gp] = 1'b0;
        drift_p[gp] = 1'b0;
        mod_p[gp] = '0;
        iter_p[gp] = '0;
        et_p[gp] = 1'b0;
        evm_err_p[gp] = '0;
        evm_ref_p[gp] = '0;
        sync_ready[gp] = 1'b0;
        driver_idle[gp] = 1'b1;
        @(negedge rst);
        forever begin
          @(posedge clk);
          if (send_q[gp].size() == 0) begin
            driver_idle[gp] = 1'b1;
            continue;
          end
          driver_idle[gp] = 1'b0;
          id = send_q[gp].pop_front();
          repeat (frame_gap[id]) @(posedge clk);

          // At most two frames of a port in the decoder, so none is dropped
          while (pace && inflight[gp] >= 2) @(posedge clk);

          // A frame after a reset starts in the first cycle that samples rst low,
          // ahead of a frame that was waiting for the reset to end
          while (rst && !frame_after_reset[id]) begin
            if (send_q[gp].size() != 0 && frame_after_reset[send_q[gp][0]]) begin
              int waiting;
              waiting = id;
              id = send_q[gp].pop_front();
              send_q[gp].push_front(waiting);
            end else begin
              @(posedge clk);
            end
          end
          if (frame_after_reset[id]) begin
            waiting_release[gp] = 1'b1;
            @(posedge clk iff release_now);
            waiting_release[gp] = 1'b0;
          end else begin
            while (rst) @(posedge clk);
          end

          // Header
          frame_epoch[id] = epoch;
          start_p[gp] <= 1'b1;
          stamp_p[gp] <= frame_stamp[id];
          tset_p[gp] <= frame_tset[id];
          drift_p[gp] <= frame_drift[id];
          mod_p[gp] <= frame_mod[id][1:0];
          iter_p[gp] <= frame_max_iter[id][4:0];
          et_p[gp] <= frame_et[id];
          frame_seq[id] = seq_next[gp];
          seq_next[gp]  = (seq_next[gp] + 1) % 65536;
          @(posedge clk);
          start_p[gp] <= 1'b0;
          stamp_p[gp] <= {$urandom, $urandom, $urandom};
          @(posedge clk);
          dropped = ev_overflow[gp];
          sent++;
          if (frame_epoch[id] != epoch) begin
            // Reset since the header, so the frame is gone and counted as such
            reset_lost++;
            dropped = 1'b1;
          end else if (dropped) begin
            overflowed++;
            check(allow_overflow, $sformatf("port %0d frame %0d dropped for want of a slot", gp, id
                  ));
          end else begin
            inflight[gp]++;
            open_id[gp] = id;
          end

          // LLRs, with index 255 written too
          for (int v = 0; v < 256; v++) begin
            if (frame_abandon[id] != ABANDON_NONE && v == frame_abandon_at[id]) break;
            if (frame_epoch[id] != epoch) break;
            valid_p[gp] <= 1'b1;
            index_p[gp] <= v[7:0];
            value_p[gp] <= frame_llr[id][v];
            @(posedge clk);
            valid_p[gp] <= 1'b0;
            repeat (frame_spacing[id]) @(posedge clk);
          end

          // A reset ends the frame where it stands
          if (frame_epoch[id] != epoch) continue;
          open_id[gp] = -1;

          if (frame_abandon[id] == ABANDON_ABORT) begin
            abort_p[gp] <= 1'b1;
            @(posedge clk);
            abort_p[gp] <= 1'b0;
            if (!dropped) begin
              inflight[gp]--;
              aborted++;
            end
          end else if (frame_abandon[id] == ABANDON_DISABLE) begin
            rx_en_p[gp] <= 1'b0;
            repeat (1 + $urandom_range(5)) @(posedge clk);
            rx_en_p[gp] <= 1'b1;
            @(posedge clk);
            if (!dropped) begin
              inflight[gp]--;
              aborted++;
            end
          end else begin
            if (frame_sync[id]) begin
              sync_ready[gp] = 1'b1;
              @(posedge clk iff sync_go);
              sync_ready[gp] = 1'b0;
            end
            done_p[gp] <= 1'b1;
            unconf_p[gp] <= frame_unconf[id];
            evm_err_p[gp] <= frame_evm_err[id];
            evm_ref_p[gp] <= frame_evm_ref[id];
            if (!dropped) begin
              expect_q[gp].push_back(id);
              unconf_queued += frame_unconf[id];
            end
            @(posedge clk);
            done_p[gp] <= 1'b0;
            unconf_p[gp] <= $urandom_range(1);
            evm_err_p[gp] <= $urandom;
            evm_ref_p[gp] <= $urandom;
          end
        end
      end
    end
  endgenerate

  // Finished jobs, in finish order per port
  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ev_decoded[p]) begin
          decoded_events++;
          if (expect_q[p].size() == 0) begin
            check(1'b0, $sformatf("port %0d: decoded event with no frame outstanding", p));
          end else begin
            int id;
            id = expect_q[p].pop_front();
            inflight[p]--;
            if (ev_hostdrop[p]) begin
              hostdropped++;
            end else begin
              output_q[p].push_back(id);
            end
          end
          if (ev_synfail[p]) synfail_events++;
        end else begin
          check(!ev_hostdrop[p] && !ev_synfail[p], $sformatf(
                "port %0d: event without a decoded frame", p));
        end
        if (ev_unconf[p]) unconf_events++;
      end
    end
  end

  // Packets
  logic [31:0] words[12];
  int word_count = 0;
  int packet_tid = 0;

  task automatic take_packet();
    int port, id, iterations;
    bit syn_ok;
    logic [191:0] payload;
    logic [`CVT_STAMP_W-1:0] stamp;
    port = int'(words[0][1:0]);
    check(port == packet_tid, $sformatf("packet tid %0d but status port %0d", packet_tid, port));
    check(port < NUM_PORTS, $sformatf("packet of absent port %0d", port));
    if (port >= NUM_PORTS) return;
    if (output_q[port].size() == 0) begin
      check(1'b0, $sformatf("port %0d: packet with no decoded frame", port));
      return;
    end
    id = output_q[port].pop_front();
    delivered++;
    iterations = int'(words[0][8:4]);
    syn_ok = words[0][9];
    stamp = {words[3], words[2], words[1][15:0]};
    check(words[0][3:2] == frame_mod[id][1:0], $sformatf("frame %0d: MOD", id));
    check(words[0][10] == frame_tset[id], $sformatf("frame %0d: TSET", id));
    check(words[0][11] == frame_unconf[id], $sformatf("frame %0d: UNCONF", id));
    check(words[0][12] == frame_drift[id], $sformatf("frame %0d: TDRIFT", id));
    check(words[0][15:13] == 3'd0, $sformatf("frame %0d: reserved status bits", id));
    check(int'(words[0][31:16]) == frame_seq[id], $sformatf(
          "frame %0d: sequence %0d, expected %0d", id, words[0][31:16], frame_seq[id]));
    check(words[1][31:16] == 16'd0, $sformatf("frame %0d: fraction word", id));
    check(stamp == frame_stamp[id], $sformatf("frame %0d: arrival time", id));
    check(words[4] == frame_evm_err[id], $sformatf("frame %0d: EVM error sum", id));
    check(words[5] == frame_evm_ref[id], $sformatf("frame %0d: EVM reference sum", id));
    payload = {words[11], words[10], words[9], words[8], words[7], words[6]};
    check(payload[191:INFO_BITS] == '0, $sformatf("frame %0d: payload padding", id));

    // Rules of the schedule that hold whatever the arithmetic
    check(iterations <= frame_max_iter[id], $sformatf(
          "frame %0d: %0d iterations over MAX_ITER %0d", id, iterations, frame_max_iter[id]));
    if (!frame_et[id]) begin
      check(iterations == frame_max_iter[id], $sformatf(
            "frame %0d: ET off but %0d iterations", id, iterations));
    end else if (iterations < frame_max_iter[id]) begin
      check(syn_ok, $sformatf("frame %0d: stopped early without a zero syndrome", id));
    end
    if (frame_kind[id] == KIND_ERASED && frame_et[id]) begin
      check(iterations == 0 && syn_ok, $sformatf("frame %0d: erased frame not ended at once", id));
    end

    begin
      int errs;
      errs = 0;
      for (int i = 0; i < INFO_BITS; i++) errs += (payload[i] != frame_info[id][i]);
      if (frame_kind[id] == KIND_AWGN) begin
        bit_errors += errs;
        frame_errors += (errs != 0);
      end
    end

    // Record for the model comparison
    $fwrite(dump_fd, "J %0d %0d %0d %0d %0d %0d %0d %0d %h\nL", id, port, frame_kind[id],
            frame_max_iter[id], frame_et[id], iterations, syn_ok, frame_seq[id], payload);
    for (int v = 0; v < 256; v++) $fwrite(dump_fd, " %0d", frame_llr[id][v]);
    $fwrite(dump_fd, "\n");
    jobs_dumped++;
  endtask

  always @(posedge clk) begin
    if (!rst && m_axis_tvalid && m_axis_tready) begin
      if (word_count == 0) packet_tid = int'(m_axis_tid);
      check(int'(m_axis_tid) == packet_tid, "tid changed inside a packet");
      words[word_count] = m_axis_tdata;
      check(m_axis_tlast == (word_count == 11), $sformatf("tlast on word %0d", word_count));
      if (m_axis_tlast || word_count == 11) begin
        take_packet();
        word_count = 0;
      end else begin
        word_count++;
      end
    end
  end

  // Cycles per iteration and per frame
  longint take_cycle = 0;
  longint timed_take_cycle = 0;
  longint last_jump = -1;
  int last_iterations = 0;
  int iter_cycles_max = 0;
  int iter_cycles_min = 1 << 30;
  int frame_cycles_max = 0;
  int frames_timed = 0;
  bit timing_job = 1'b0;

  always @(posedge clk) begin
    if (!rst) begin
      if (dut.u_core.job_take) begin
        take_cycle <= cycle;
        last_jump  <= -1;
      end
      if (dut.u_core.jump) begin
        if (last_jump >= 0) begin
          if (cycle - last_jump > iter_cycles_max) iter_cycles_max <= int'(cycle - last_jump);
          if (cycle - last_jump < iter_cycles_min) iter_cycles_min <= int'(cycle - last_jump);
        end
        last_jump <= cycle;
      end
      if (dut.u_core.fin_valid) begin
        last_iterations <= int'(dut.u_core.fin_iter);
        timing_job <= (dut.u_core.fin_iter == 5'd16) && dut.u_out.accept;
        timed_take_cycle <= take_cycle;
      end
      // Frame time runs from the take to the last packet word entering the FIFO
      if (timing_job && dut.u_out.writing_reg && dut.u_out.fifo_ready && dut.u_out.word_reg == 4'd11) begin
        frames_timed <= frames_timed + 1;
        if (int'(cycle - timed_take_cycle) + 1 > frame_cycles_max) begin
          frame_cycles_max <= int'(cycle - timed_take_cycle) + 1;
        end
        timing_job <= 1'b0;
      end
    end
  end

  // Decoder state at the end of the load and of every iteration, for the model comparison.
  // The posterior is read at store offset zero in the CHECK cycle, where position p holds
  // column p, and the message RAM holds every row's compressed message by then.
  localparam [2:0] CORE_CHECK = 3'd3;
  localparam POST_W = 9;
  localparam MSG_W = 32;

  logic [POST_W-1:0] post_state[CODE_BITS];
  int core_job = -1;
  bit take_seen = 1'b0;
  int states_dumped = 0;

  generate
    for (gp = 0; gp < CODE_BITS; gp = gp + 1) begin : g_post_state
      assign post_state[gp] = dut.u_core.u_post.g_position[gp].value_reg;
    end
  endgenerate

  task automatic dump_take();
    int port, seq, id;
    port = int'(dut.u_core.port_reg);
    seq = int'(dut.u_core.seq_reg);
    id = -1;
    if (port < NUM_PORTS) begin
      foreach (expect_q[port][n]) begin
        if (frame_seq[expect_q[port][n]] == seq) begin
          id = expect_q[port][n];
          break;
        end
      end
    end
    check(id >= 0, $sformatf("port %0d: core took sequence %0d, which no queued frame has", port, seq));
    core_job = id;
    if (id < 0) return;
    check(int'(dut.u_core.max_iter_reg) == frame_max_iter[id] && dut.u_core.et_reg == frame_et[id],
          $sformatf("frame %0d: MAX_ITER or ET taken wrongly", id));
    $fwrite(dump_fd, "T %0d %0d %0d %0d %0d\nL", id, port, frame_kind[id], frame_max_iter[id],
            frame_et[id]);
    for (int v = 0; v < 256; v++) $fwrite(dump_fd, " %0d", frame_llr[id][v]);
    $fwrite(dump_fd, "\n");
  endtask

  task automatic dump_state();
    $fwrite(dump_fd, "S %0d %0d\nP", core_job, dut.u_core.iter_reg);
    for (int v = 0; v < CODE_BITS; v++) $fwrite(dump_fd, " %0d", $signed(post_state[v]));
    $fwrite(dump_fd, "\nM");
    for (int r = 0; r < ROWS; r++) $fwrite(dump_fd, " %h", dut.u_core.u_msg_ram.mem_reg[r]);
    $fwrite(dump_fd, "\n");
    states_dumped++;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      take_seen <= 1'b0;
      core_job = -1;
    end else begin
      take_seen <= dut.u_core.job_take;
      if (take_seen) dump_take();
      if (dut.u_core.state_reg == CORE_CHECK && core_job >= 0) dump_state();
      if (dut.u_core.fin_valid && core_job >= 0) begin
        $fwrite(dump_fd, "F %0d %0d %0d\n", core_job, dut.u_core.fin_iter, dut.u_core.fin_syn_ok);
      end
    end
  end

  // Coverage of the cases the slot and queue tests are for
  int reuse_count = 0;
  int all_push_count = 0;

  always @(posedge clk) begin
    if (!rst && (dut.u_slots.job_push == {NUM_PORTS{1'b1}})) all_push_count <= all_push_count + 1;
  end

  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_reuse
      // A header takes the slot whose frame the core is still iterating
      always @(posedge clk) begin
        if (!rst && dut.u_slots.g_port[gp].grant && (dut.u_slots.load_port_reg == gp) &&
            (dut.u_slots.g_port[gp].grant_slot == dut.u_slots.load_slot_reg) &&
            (dut.u_core.state_reg >= 3'd3) && (dut.u_core.state_reg <= 3'd6)) begin
          reuse_count <= reuse_count + 1;
        end
      end
    end
  endgenerate

  // Stimulus
  function automatic real pick_ebn0();
    real points[7] = '{1.0, 2.0, 2.5, 3.0, 3.5, 4.0, 5.0};
    return points[$urandom_range(6)];
  endfunction

  task automatic queue_random(input int count);
    int id, p, kind, roll;
    for (int n = 0; n < count; n++) begin
      p = n % NUM_PORTS;
      roll = $urandom_range(99);
      kind = (roll < 72) ? KIND_AWGN : (roll < 82) ? KIND_SATURATED : (roll < 88) ? KIND_ERASED : KIND_NOISE;
      id = new_frame(p, kind, pick_ebn0(), 1 + $urandom_range(15), $urandom_range(1));
      // Every eighth frame runs the full 16 iterations for the budget measurement
      if (n % 8 == 3) begin
        frame_max_iter[id] = 16;
        frame_et[id] = 1'b0;
      end
      if (n % 8 == 5) frame_ebn0[id] = 6.0;
      frame_gap[id] = $urandom_range(40);
      frame_spacing[id] = (n % 4 == 0) ? $urandom_range(3) : 0;
      make_llr(id);
      send_q[p].push_back(id);
    end
  endtask

  task automatic wait_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        busy |= !driver_idle[p] || (send_q[p].size() != 0) || (expect_q[p].size() != 0) ||
            (output_q[p].size() != 0);
      end
      busy |= m_axis_tvalid;
    end while (busy);
    repeat (20) @(posedge clk);
  endtask

  // Job queue stress: every port finishes in one cycle while the host stalls,
  // with the host stalling and resuming at random
  bit host_toggle = 1'b0;

  always begin
    @(posedge clk);
    if (host_toggle) begin
      host_mode = 2;
      repeat (500 + $urandom_range(4000)) @(posedge clk);
      if (host_toggle) host_mode = 1;
      repeat (200 + $urandom_range(2000)) @(posedge clk);
    end
  end

  task automatic run_jobq(input int rounds);
    int id;
    host_toggle = 1'b1;
    for (int n = 0; n < rounds; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        id = new_frame(p, (n % 3 == 2) ? KIND_AWGN : KIND_ERASED, 6.0, 1 + $urandom_range(3), 1'b1);
        frame_sync[id] = 1'b1;
        make_llr(id);
        send_q[p].push_back(id);
      end
    end
    wait_drivers();
    host_toggle = 1'b0;
    host_mode   = 1;
    wait_idle();
    check(hostdropped > 0, "host stall dropped no packet");
  endtask

  task automatic wait_drivers();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) busy |= !driver_idle[p] || (send_q[p].size() != 0);
    end while (busy);
  endtask

  // Slots: abandoned frames, then traffic that must find both slots of every port
  task automatic run_slots(input int storms, input int frames);
    int id;
    for (int n = 0; n < storms; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        id = new_frame(p, KIND_AWGN, 4.0, 4, 1'b1);
        frame_abandon[id] = (($urandom_range(1)) != 0) ? ABANDON_ABORT : ABANDON_DISABLE;
        frame_abandon_at[id] = $urandom_range(255);
        frame_gap[id] = $urandom_range(3);
        make_llr(id);
        send_q[p].push_back(id);
        // A complete frame now and then between the abandoned ones
        if (n % 5 == 4) begin
          id = new_frame(p, KIND_AWGN, 3.0, 16, 1'b0);
          make_llr(id);
          send_q[p].push_back(id);
        end
      end
    end
    wait_idle();

    // Both slots of every port must be free again: two frames back to back, none dropped
    pace = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 2; k++) begin
        id = new_frame(p, KIND_AWGN, 3.5, 16, 1'b0);
        make_llr(id);
        send_q[p].push_back(id);
      end
    end
    wait_idle();

    // Back-to-back frames faster than the decoder, so slots are reused while
    // their previous frame decodes and some frames overflow
    allow_overflow = 1'b1;
    for (int n = 0; n < frames; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        id = new_frame(p, (n % 2 != 0) ? KIND_AWGN : KIND_NOISE, 3.0, 8 + $urandom_range(8),
                       $urandom_range(1));
        frame_gap[id] = $urandom_range(2);
        if (n % 7 == 6) begin
          frame_abandon[id] = ABANDON_ABORT;
          frame_abandon_at[id] = $urandom_range(255);
        end
        make_llr(id);
        send_q[p].push_back(id);
      end
    end
    wait_idle();
    pace = 1'b1;
    allow_overflow = 1'b0;
  endtask

  // Reset in mid-traffic. Everything in the decoder is lost, and the first
  // header after the reset comes in the first cycle that samples rst low.
  task automatic apply_reset();
    int id;
    bit all;
    @(negedge clk);
    rst = 1'b1;
    epoch++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      reset_lost += expect_q[p].size() + output_q[p].size() + ((open_id[p] >= 0) ? 1 : 0);
      decoded_lost += output_q[p].size();
      open_id[p] = -1;
      expect_q[p].delete();
      output_q[p].delete();
      inflight[p] = 0;
      seq_next[p] = 0;
    end
    word_count = 0;
    repeat (10 + $urandom_range(10)) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      id = new_frame(p, KIND_AWGN, 4.0, 1 + $urandom_range(15), $urandom_range(1));
      frame_after_reset[id] = 1'b1;
      make_llr(id);
      send_q[p].push_front(id);
    end
    do begin
      @(posedge clk);
      all = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) all &= waiting_release[p];
    end while (!all);
    @(negedge clk);
    release_now = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    release_now = 1'b0;
  endtask

  // Headers taken in the first cycle after a reset
  bit rst_seen_reg = 1'b1;
  int first_cycle_headers = 0;

  always @(posedge clk) begin
    if (rst_seen_reg && !rst && (llr_start == {NUM_PORTS{1'b1}})) begin
      first_cycle_headers <= first_cycle_headers + 1;
    end
    rst_seen_reg <= rst;
  end

  task automatic run_reset(input int resets, input int frames);
    host_mode = 1;
    for (int r = 0; r < resets; r++) begin
      queue_random(frames);
      repeat (1000 + $urandom_range(12000)) @(posedge clk);
      apply_reset();
    end
    wait_idle();
    check(reset_lost > 0, "no frame was in flight at a reset");
    check(first_cycle_headers == resets, $sformatf(
          "%0d of %0d resets followed by a header at once", first_cycle_headers, resets));
  endtask

  // Every port at the full frame rate, 16 iterations each, all ports in step:
  // a frame every 8,460 cycles must never find both slots taken
  task automatic run_rate(input int frames);
    int id;
    pace = 1'b0;
    host_mode = 1;
    for (int n = 0; n < frames; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        id = new_frame(p, KIND_AWGN, pick_ebn0(), 16, 1'b0);
        frame_spacing[id] = 32;
        make_llr(id);
        send_q[p].push_back(id);
      end
    end
    wait_idle();
    pace = 1'b1;
    check(frames_timed > 0, "no job ran 16 iterations");
  endtask

  initial begin
    int frames;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    dump_fd = $fopen({outdir, "/dec_jobs.txt"}, "w");
    if (dump_fd == 0) $fatal(1, "tb_dec: cannot open %s/dec_jobs.txt", outdir);
    $fwrite(dump_fd, "H %0d %0d %s\n", NUM_PORTS, NUM_LANES, test_name);
    for (int p = 0; p < NUM_PORTS; p++) begin
      inflight[p] = 0;
      seq_next[p] = 0;
      open_id[p] = -1;
      waiting_release[p] = 1'b0;
    end
    host_mode = 0;
    // Reset is released between edges, where the checkers' disable conditions read it settled
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    repeat (5) @(posedge clk);

    case (test_name)
      "random": begin
        host_mode = 1;
        queue_random(frames);
        wait_idle();
      end
      "jobq": begin
        run_jobq(frames);
        check(all_push_count > 0, "no cycle with a job from every port");
      end
      "rate": begin
        run_rate(frames);
      end
      "reset": begin
        run_reset(4, frames);
      end
      "slots": begin
        run_slots(frames, frames / 2);
        check(reuse_count > 0, "no slot reused while its previous frame decoded");
      end
      default: $fatal(1, "tb_dec: unknown test %s", test_name);
    endcase

    // Nothing lost or duplicated except counted drops
    check(sent == delivered + hostdropped + overflowed + aborted + reset_lost, $sformatf(
          "frames: %0d sent, %0d delivered, %0d host drops, %0d overflows, %0d abandoned, %0d reset",
          sent,
          delivered,
          hostdropped,
          overflowed,
          aborted,
          reset_lost
          ));
    check(decoded_events == delivered + hostdropped + decoded_lost,
          "decoded events and delivered packets differ");

    // Every job queued with the flag counts once, a reset aside
    if (test_name == "reset") begin
      check(unconf_events <= unconf_queued, $sformatf(
            "%0d unconfirmed events for %0d unconfirmed jobs", unconf_events, unconf_queued));
    end else begin
      check(unconf_events == unconf_queued, $sformatf(
            "%0d unconfirmed events for %0d unconfirmed jobs", unconf_events, unconf_queued));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(expect_q[p].size() == 0 && output_q[p].size() == 0, $sformatf(
            "port %0d: frames left over", p));
      check(inflight[p] == 0, $sformatf("port %0d: %0d frames in flight at the end", p, inflight[p]
            ));
    end

    if (test_name == "random") begin
      check(frames_timed > 0, "no job ran 16 iterations");
      check(iter_cycles_max <= ITER_BUDGET, $sformatf(
            "%0d cycles per iteration, budget %0d", iter_cycles_max, ITER_BUDGET));
      check(frame_cycles_max <= FRAME_BUDGET, $sformatf(
            "%0d cycles per frame, budget %0d", frame_cycles_max, FRAME_BUDGET));
    end
    if (iter_cycles_max > 0) begin
      $display("tb_dec: cycles per iteration %0d to %0d (budget %0d)", iter_cycles_min,
               iter_cycles_max, ITER_BUDGET);
    end
    if (frames_timed > 0) begin
      $display(
          "tb_dec: cycles per frame at 16 iterations, take to last packet word, %0d (budget %0d)",
          frame_cycles_max, FRAME_BUDGET);
    end
    $display(
        "tb_dec: %0d sent, %0d delivered, %0d host drops, %0d overflows, %0d abandoned, %0d lost to reset, %0d syndrome failures",
        sent, delivered, hostdropped, overflowed, aborted, reset_lost, synfail_events);
    $display("tb_dec: unconfirmed jobs %0d, events %0d", unconf_queued, unconf_events);
    $display("tb_dec: AWGN frames with payload errors %0d, bit errors %0d", frame_errors,
             bit_errors);
    $display("tb_dec: cycles with a job from every port %0d, slots reused while decoding %0d",
             all_push_count, reuse_count);
    check(states_dumped > 0, "no decoder state was dumped");
    $fwrite(dump_fd, "E %0d\n", jobs_dumped);
    $fclose(dump_fd);
    if (errors != 0) begin
      $error("tb_dec: %0s FAILED, %0d of %0d checks", test_name, errors, checks);
    end else begin
      $display("tb_dec: %0s PASSED, %0d checks", test_name, checks);
    end
    $finish;
  end

endmodule

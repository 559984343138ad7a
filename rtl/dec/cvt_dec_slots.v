`include "cvt_defs.vh"

// LLR slots of the decoder, two per port, each free, filling, queued or
// decoding. A header takes a free slot (or is dropped and counted), a finished
// frame queues its slot as a job, and an abandoned frame frees it. The decoder
// copies a slot's metadata when it takes the job and frees the slot once the
// LLRs are read, so the next frame can reuse it while the previous one decodes.

module cvt_dec_slots #(
    parameter NUM_PORTS = 1
) (
    input wire clk,
    input wire rst,
    input wire [NUM_PORTS-1:0] rx_enable,

    input wire [                 NUM_PORTS-1:0] llr_start,
    input wire [    NUM_PORTS*`CVT_STAMP_W-1:0] llr_stamp,
    input wire [                 NUM_PORTS-1:0] llr_tset,
    input wire [                 NUM_PORTS-1:0] llr_drift,
    input wire [      NUM_PORTS*`CVT_MOD_W-1:0] llr_mod,
    input wire [     NUM_PORTS*`CVT_ITER_W-1:0] llr_max_iter,
    input wire [                 NUM_PORTS-1:0] llr_et,
    input wire [                 NUM_PORTS-1:0] llr_valid,
    input wire [NUM_PORTS*`CVT_LLR_INDEX_W-1:0] llr_index,
    input wire [      NUM_PORTS*`CVT_LLR_W-1:0] llr_value,
    input wire [                 NUM_PORTS-1:0] llr_done,
    input wire [                 NUM_PORTS-1:0] llr_unconf,
    input wire [      NUM_PORTS*`CVT_EVM_W-1:0] llr_evm_err,
    input wire [      NUM_PORTS*`CVT_EVM_W-1:0] llr_evm_ref,
    input wire [                 NUM_PORTS-1:0] llr_abort,

    output wire [NUM_PORTS-1:0] job_push,
    output wire [NUM_PORTS-1:0] job_slot,

    input wire                   take_valid,
    input wire [`CVT_PORT_W-1:0] take_port,
    input wire                   take_slot,

    output wire [`CVT_STAMP_W-1:0] take_stamp,
    output wire                    take_tset,
    output wire                    take_drift,
    output wire                    take_unconf,
    output wire [  `CVT_MOD_W-1:0] take_mod,
    output wire [ `CVT_ITER_W-1:0] take_max_iter,
    output wire                    take_et,
    output wire [  `CVT_EVM_W-1:0] take_evm_err,
    output wire [  `CVT_EVM_W-1:0] take_evm_ref,
    output wire [  `CVT_SEQ_W-1:0] take_seq,

    input  wire                        read_enable,
    input  wire [`CVT_LLR_INDEX_W-1:0] read_index,
    output wire [      `CVT_LLR_W-1:0] read_value,

    input wire release_valid,

    output wire [NUM_PORTS-1:0] ev_overflow,
    output wire [NUM_PORTS-1:0] ev_unconf
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [STATE_W-1:0] SLOT_FILLING = 2'd1;
  localparam [STATE_W-1:0] SLOT_QUEUED = 2'd2;
  localparam [STATE_W-1:0] SLOT_DECODING = 2'd3;

  localparam SLOTS = 2;
  localparam RAM_DEPTH = SLOTS * `CVT_FRAME_BITS;
  localparam RAM_ADDR_W = $clog2(RAM_DEPTH);

  // Job being loaded, kept from the take until its slot is released
  reg [`CVT_PORT_W-1:0] load_port_reg;
  reg                   load_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      load_port_reg <= {`CVT_PORT_W{1'b0}};
      load_slot_reg <= 1'b0;
    end else if (take_valid) begin
      load_port_reg <= take_port;
      load_slot_reg <= take_slot;
    end
  end

  // Per-port metadata, flattened for the take multiplexer
  wire [NUM_PORTS*SLOTS*`CVT_STAMP_W-1:0] meta_stamp;
  wire [             NUM_PORTS*SLOTS-1:0] meta_tset;
  wire [             NUM_PORTS*SLOTS-1:0] meta_drift;
  wire [             NUM_PORTS*SLOTS-1:0] meta_unconf;
  wire [  NUM_PORTS*SLOTS*`CVT_MOD_W-1:0] meta_mod;
  wire [ NUM_PORTS*SLOTS*`CVT_ITER_W-1:0] meta_max_iter;
  wire [             NUM_PORTS*SLOTS-1:0] meta_et;
  wire [  NUM_PORTS*SLOTS*`CVT_EVM_W-1:0] meta_evm_err;
  wire [  NUM_PORTS*SLOTS*`CVT_EVM_W-1:0] meta_evm_ref;
  wire [  NUM_PORTS*SLOTS*`CVT_SEQ_W-1:0] meta_seq;
  wire [        NUM_PORTS*`CVT_LLR_W-1:0] ram_rdata;

  // Slot states, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     NUM_PORTS*SLOTS*STATE_W-1:0] slot_state;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar p;
  genvar m;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      reg [STATE_W-1:0] state_reg[0:SLOTS-1];
      reg [STATE_W-1:0] state_next[0:SLOTS-1];
      reg [`CVT_SEQ_W-1:0] seq_reg;
      reg overflow_reg;
      reg unconf_event_reg;

      reg [`CVT_STAMP_W-1:0] stamp_reg[0:SLOTS-1];
      reg tset_reg[0:SLOTS-1];
      reg drift_reg[0:SLOTS-1];
      reg unconf_reg[0:SLOTS-1];
      reg [`CVT_MOD_W-1:0] mod_reg[0:SLOTS-1];
      reg [`CVT_ITER_W-1:0] max_iter_reg[0:SLOTS-1];
      reg et_reg[0:SLOTS-1];
      reg [`CVT_EVM_W-1:0] evm_err_reg[0:SLOTS-1];
      reg [`CVT_EVM_W-1:0] evm_ref_reg[0:SLOTS-1];
      reg [`CVT_SEQ_W-1:0] seq_slot_reg[0:SLOTS-1];

      wire start = llr_start[p] && rx_enable[p];
      wire filling_valid = (state_reg[0] == SLOT_FILLING) || (state_reg[1] == SLOT_FILLING);
      wire filling_slot = (state_reg[1] == SLOT_FILLING);

      // A new header also abandons a frame still filling, unless that frame ends in the same cycle
      wire abandon = filling_valid && (llr_abort[p] || !rx_enable[p] || (start && !llr_done[p]));
      wire finish = filling_valid && llr_done[p] && !llr_abort[p] && rx_enable[p];
      wire take_here = take_valid && (take_port == p);
      wire release_here = release_valid && (load_port_reg == p);

      // Slot for a new header, lowest free first. Freeness is decoded from the
      // releases alone, because a take never frees a slot and would lengthen the path.
      wire free0 = (state_reg[0] == SLOT_FREE) || ((state_reg[0] == SLOT_FILLING) && abandon) ||
          ((state_reg[0] == SLOT_DECODING) && release_here && !load_slot_reg);
      wire free1 = (state_reg[1] == SLOT_FREE) || ((state_reg[1] == SLOT_FILLING) && abandon) ||
          ((state_reg[1] == SLOT_DECODING) && release_here && load_slot_reg);
      wire grant = start && (free0 || free1);
      wire grant_slot = !free0;

      integer s;
      always @(*) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
          state_next[s] = state_reg[s];
          if ((state_reg[s] == SLOT_FILLING) && abandon) begin
            state_next[s] = SLOT_FREE;
          end
          if ((state_reg[s] == SLOT_FILLING) && finish) begin
            state_next[s] = SLOT_QUEUED;
          end
          if ((state_reg[s] == SLOT_QUEUED) && take_here && (take_slot == s[0])) begin
            state_next[s] = SLOT_DECODING;
          end
          if ((state_reg[s] == SLOT_DECODING) && release_here && (load_slot_reg == s[0])) begin
            state_next[s] = SLOT_FREE;
          end
        end
      end

      // Slot states and sequence numbers
      always @(posedge clk) begin
        if (rst) begin
          state_reg[0] <= SLOT_FREE;
          state_reg[1] <= SLOT_FREE;
          seq_reg <= {`CVT_SEQ_W{1'b0}};
          overflow_reg <= 1'b0;
          unconf_event_reg <= 1'b0;
        end else begin
          state_reg[0] <= state_next[0];
          state_reg[1] <= state_next[1];
          if (grant) begin
            state_reg[grant_slot] <= SLOT_FILLING;
          end
          if (start) begin
            seq_reg <= seq_reg + 1'b1;
          end
          overflow_reg <= start && !grant;
          unconf_event_reg <= finish && llr_unconf[p];
        end
      end

      // Metadata, taken at the header and the frame end
      always @(posedge clk) begin
        if (grant) begin
          stamp_reg[grant_slot] <= llr_stamp[p*`CVT_STAMP_W+:`CVT_STAMP_W];
          tset_reg[grant_slot] <= llr_tset[p];
          mod_reg[grant_slot] <= llr_mod[p*`CVT_MOD_W+:`CVT_MOD_W];
          max_iter_reg[grant_slot] <= llr_max_iter[p*`CVT_ITER_W+:`CVT_ITER_W];
          et_reg[grant_slot] <= llr_et[p];
          seq_slot_reg[grant_slot] <= seq_reg;
        end
        if (finish) begin
          unconf_reg[filling_slot]  <= llr_unconf[p];
          drift_reg[filling_slot]   <= llr_drift[p];
          evm_err_reg[filling_slot] <= llr_evm_err[p*`CVT_EVM_W+:`CVT_EVM_W];
          evm_ref_reg[filling_slot] <= llr_evm_ref[p*`CVT_EVM_W+:`CVT_EVM_W];
        end
      end

      // LLR storage, both slots in one array
      wire write_enable = llr_valid[p] && filling_valid && !abandon;
      wire [RAM_ADDR_W-1:0] write_addr = {
        filling_slot, llr_index[p*`CVT_LLR_INDEX_W+:`CVT_LLR_INDEX_W]
      };
      wire [RAM_ADDR_W-1:0] read_addr = {load_slot_reg, read_index};

      cvt_ram_1r1w #(
          .WIDTH(`CVT_LLR_W),
          .DEPTH(RAM_DEPTH)
      ) u_llr_ram (
          .clk  (clk),
          .we   (write_enable),
          .waddr(write_addr),
          .wdata(llr_value[p*`CVT_LLR_W+:`CVT_LLR_W]),
          .re   (read_enable && (load_port_reg == p)),
          .raddr(read_addr),
          .rdata(ram_rdata[p*`CVT_LLR_W+:`CVT_LLR_W])
      );

      assign job_push[p] = finish;
      assign job_slot[p] = filling_slot;
      assign ev_overflow[p] = overflow_reg;
      assign ev_unconf[p] = unconf_event_reg;

      for (m = 0; m < SLOTS; m = m + 1) begin : g_meta
        localparam integer I = p * SLOTS + m;
        assign meta_stamp[I*`CVT_STAMP_W+:`CVT_STAMP_W] = stamp_reg[m];
        assign meta_tset[I] = tset_reg[m];
        assign meta_drift[I] = drift_reg[m];
        assign meta_unconf[I] = unconf_reg[m];
        assign meta_mod[I*`CVT_MOD_W+:`CVT_MOD_W] = mod_reg[m];
        assign meta_max_iter[I*`CVT_ITER_W+:`CVT_ITER_W] = max_iter_reg[m];
        assign meta_et[I] = et_reg[m];
        assign meta_evm_err[I*`CVT_EVM_W+:`CVT_EVM_W] = evm_err_reg[m];
        assign meta_evm_ref[I*`CVT_EVM_W+:`CVT_EVM_W] = evm_ref_reg[m];
        assign meta_seq[I*`CVT_SEQ_W+:`CVT_SEQ_W] = seq_slot_reg[m];
        assign slot_state[I*STATE_W+:STATE_W] = state_reg[m];
      end
    end
  endgenerate

  // Metadata of the job being taken
  wire [`CVT_PORT_W:0] take_index = {take_port, take_slot};
  reg [`CVT_STAMP_W-1:0] take_stamp_mux;
  reg take_tset_mux;
  reg take_drift_mux;
  reg take_unconf_mux;
  reg [`CVT_MOD_W-1:0] take_mod_mux;
  reg [`CVT_ITER_W-1:0] take_max_iter_mux;
  reg take_et_mux;
  reg [`CVT_EVM_W-1:0] take_evm_err_mux;
  reg [`CVT_EVM_W-1:0] take_evm_ref_mux;
  reg [`CVT_SEQ_W-1:0] take_seq_mux;
  integer i;

  always @(*) begin
    take_stamp_mux = meta_stamp[0+:`CVT_STAMP_W];
    take_tset_mux = meta_tset[0];
    take_drift_mux = meta_drift[0];
    take_unconf_mux = meta_unconf[0];
    take_mod_mux = meta_mod[0+:`CVT_MOD_W];
    take_max_iter_mux = meta_max_iter[0+:`CVT_ITER_W];
    take_et_mux = meta_et[0];
    take_evm_err_mux = meta_evm_err[0+:`CVT_EVM_W];
    take_evm_ref_mux = meta_evm_ref[0+:`CVT_EVM_W];
    take_seq_mux = meta_seq[0+:`CVT_SEQ_W];
    for (i = 1; i < NUM_PORTS * SLOTS; i = i + 1) begin
      if (take_index == i[`CVT_PORT_W:0]) begin
        take_stamp_mux = meta_stamp[i*`CVT_STAMP_W+:`CVT_STAMP_W];
        take_tset_mux = meta_tset[i];
        take_drift_mux = meta_drift[i];
        take_unconf_mux = meta_unconf[i];
        take_mod_mux = meta_mod[i*`CVT_MOD_W+:`CVT_MOD_W];
        take_max_iter_mux = meta_max_iter[i*`CVT_ITER_W+:`CVT_ITER_W];
        take_et_mux = meta_et[i];
        take_evm_err_mux = meta_evm_err[i*`CVT_EVM_W+:`CVT_EVM_W];
        take_evm_ref_mux = meta_evm_ref[i*`CVT_EVM_W+:`CVT_EVM_W];
        take_seq_mux = meta_seq[i*`CVT_SEQ_W+:`CVT_SEQ_W];
      end
    end
  end

  assign take_stamp = take_stamp_mux;
  assign take_tset = take_tset_mux;
  assign take_drift = take_drift_mux;
  assign take_unconf = take_unconf_mux;
  assign take_mod = take_mod_mux;
  assign take_max_iter = take_max_iter_mux;
  assign take_et = take_et_mux;
  assign take_evm_err = take_evm_err_mux;
  assign take_evm_ref = take_evm_ref_mux;
  assign take_seq = take_seq_mux;

  // LLRs of the job being loaded
  reg [`CVT_LLR_W-1:0] read_value_mux;
  integer k;

  always @(*) begin
    read_value_mux = ram_rdata[0+:`CVT_LLR_W];
    for (k = 1; k < NUM_PORTS; k = k + 1) begin
      if (load_port_reg == k[`CVT_PORT_W-1:0]) begin
        read_value_mux = ram_rdata[k*`CVT_LLR_W+:`CVT_LLR_W];
      end
    end
  end

  assign read_value = read_value_mux;

endmodule

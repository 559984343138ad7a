// Decoder invariants across units, every slot accounted for

`include "cvt_defs.vh"

module cvt_dec_checker #(
    parameter NUM_PORTS = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic [NUM_PORTS*4-1:0] slot_state,
    input logic [            3:0] queue_level,
    input logic [            2:0] core_state,
    // Unconfirmed flag from the slot to the packet
    input logic [  NUM_PORTS-1:0] job_push,
    input logic [  NUM_PORTS-1:0] job_slot,
    input logic [  NUM_PORTS-1:0] llr_unconf,
    input logic [  NUM_PORTS-1:0] ev_unconf,
    input logic                   job_take,
    input logic [`CVT_PORT_W-1:0] job_port,
    input logic                   job_head_slot,
    input logic                   fin_valid,
    input logic [`CVT_PORT_W-1:0] fin_port,
    input logic [ `CVT_SEQ_W-1:0] fin_seq,
    input logic                   fin_unconf,
    input logic [           31:0] m_axis_tdata,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic                   m_axis_tlast,
    input logic [`CVT_PORT_W-1:0] m_axis_tid
);

  localparam logic [1:0] SLOT_QUEUED = 2'd2;
  localparam logic [1:0] SLOT_DECODING = 2'd3;
  localparam logic [2:0] ST_LOAD = 3'd1;
  localparam logic [2:0] ST_TAIL = 3'd2;

  int queued;
  int decoding;

  always_comb begin
    queued   = 0;
    decoding = 0;
    for (int i = 0; i < 2 * NUM_PORTS; i++) begin
      queued += (slot_state[i*2+:2] == SLOT_QUEUED);
      decoding += (slot_state[i*2+:2] == SLOT_DECODING);
    end
  end

  // A queued slot has exactly one job in the queue
  assert property (@(posedge clk) disable iff (rst) queued == int'(queue_level))
  else $error("cvt_dec: %0d slots queued but %0d jobs in the queue", queued, queue_level);

  // A decoding slot belongs to the job being loaded
  assert property (@(posedge clk) disable iff (rst)
      decoding == int'((core_state == ST_LOAD) || (core_state == ST_TAIL)))
  else $error("cvt_dec: %0d slots decoding, core state %0d", decoding, core_state);

  // Unconfirmed flag
  // The flag is kept for each port and slot when the frame becomes a job, and
  // jobs finish in the order they are taken, so each finished job must carry
  // the flag of its slot, and its packet the flag of the job.
  bit slot_unconf[NUM_PORTS][2];
  bit taken_unconf[$];
  bit packet_unconf[int];
  bit first_beat = 1'b1;
  bit expected_fin;

  always @(posedge clk) begin
    if (rst) begin
      taken_unconf.delete();
      packet_unconf.delete();
      first_beat <= 1'b1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++)
      if (job_push[p]) slot_unconf[p][job_slot[p]] = llr_unconf[p];
      if (job_take) taken_unconf.push_back(slot_unconf[job_port][job_head_slot]);
      if (fin_valid) begin
        if (taken_unconf.size() == 0) begin
          $error("cvt_dec: a job finished that was never taken");
        end else begin
          expected_fin = taken_unconf.pop_front();
          assert (fin_unconf == expected_fin)
          else
            $error(
                "cvt_dec: port %0d seq %0d finished with UNCONF %0b, its slot holds %0b",
                fin_port,
                fin_seq,
                fin_unconf,
                expected_fin
            );
          packet_unconf[{fin_port, fin_seq}] = expected_fin;
        end
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (first_beat) begin
          if (!packet_unconf.exists({m_axis_tid, m_axis_tdata[31:16]})) begin
            $error("cvt_dec: packet port %0d seq %0d out without a finished job", m_axis_tid,
                   m_axis_tdata[31:16]);
          end else begin
            assert (m_axis_tdata[`CVT_ST_UNCONF] == packet_unconf[{m_axis_tid, m_axis_tdata[31:16]}])
            else
              $error(
                  "cvt_dec: packet port %0d seq %0d carries UNCONF %0b against its slot's flag",
                  m_axis_tid,
                  m_axis_tdata[31:16],
                  m_axis_tdata[`CVT_ST_UNCONF]
              );
            packet_unconf.delete({m_axis_tid, m_axis_tdata[31:16]});
          end
        end
        first_beat <= m_axis_tlast;
      end
    end
  end

  // RX_UNCONFIRMED counts a frame with the flag when it becomes a job
  assert property (@(posedge clk) disable iff (rst) ev_unconf == $past(job_push & llr_unconf))
  else
    $error(
        "cvt_dec: RX_UNCONFIRMED event %b for queued flags %b",
        ev_unconf,
        $past(
            job_push & llr_unconf
        )
    );

endmodule

bind cvt_dec cvt_dec_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_cvt_dec_checker (
    .clk          (clk),
    .rst          (rst),
    .slot_state   (u_slots.slot_state),
    .queue_level  (4'(queue_level)),
    .core_state   (u_core.state_reg),
    .job_push     (job_push),
    .job_slot     (job_slot),
    .llr_unconf   (llr_unconf),
    .ev_unconf    (ev_unconf),
    .job_take     (job_take),
    .job_port     (job_port),
    .job_head_slot(job_head_slot),
    .fin_valid    (fin_valid),
    .fin_port     (fin_port),
    .fin_seq      (fin_seq),
    .fin_unconf   (fin_unconf),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid)
);

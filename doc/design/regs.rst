Register file and shared primitives
===================================

The register file (``cvt_regs``) is an AXI4-Lite slave on ``clk`` that holds
the global page and one page per port. It is split in three modules. The top
module handles the five bus channels, decodes addresses, keeps the global page
and the interrupt logic, and muxes read data. ``cvt_regs_port`` holds one
port's page: the pending and committed configuration, CTRL, STATUS and the
ten event counters. ``cvt_regs_counter`` is the saturating counter.

Every register is a flop that is updated at one clock edge. A read samples the
registers in the cycle of its AR handshake, and a write takes effect at the end
of the cycle that completes the later of its AW and W handshakes. Because both
happen at the same edge as the events from the rest of the block, a read never
sees half of a cycle's updates.

Bus timing
----------

All readies are registered, so there is no combinational path from a valid to
its ready. They are also gated with ``rst``, which keeps them low in the cycle
that samples reset, and their registers reset to one, so the first edge that
samples ``rst`` low can already accept a transfer.

=================================== ==========================================================
event                               effect
=================================== ==========================================================
AR handshake in cycle t             registers and inputs sampled in t, ``rvalid`` from t+1
AW and W handshakes, later one in t write applied at the end of t, ``bvalid`` from t+1
AW alone                            address held in ``aw_addr_reg``, ``awready`` low until B
W alone                             data held in ``w_data_reg``, ``wready`` low until B
``rvalid`` or ``bvalid`` pending    ``arready`` or both write readies held low
=================================== ==========================================================

We keep one write and one read in flight, each direction on its own, so a read
and a write can complete in the same cycle. With the ready inputs held high a
host gets one read and one write every two cycles. The response registers are
only loaded at a handshake, so ``rdata``, ``rresp`` and ``bresp`` hold while the
host stalls.

Address bits 1:0 are ignored, so an unaligned address reaches the word that
holds it. An address is mapped when it is one of the twelve global registers,
or an offset from 0x00 to 0x44 in the page of a present port. Anything else
returns SLVERR, reads as zero and changes nothing. A write to a read-only
register returns OKAY and is ignored, and COMMIT reads as zero. Bits outside
the fields of a register are not writable and read as zero. For example, a
write of 0xFFFFFFFF to MODE reads back as 0x00011F73.

Configuration and commit
------------------------

MODE, AGC, CFC, FFC and TIM are pending registers. A write of one to bit 0 of
COMMIT (with ``wstrb[0]`` set) checks the pending MODE and, if it is valid,
copies all five into the committed bundle ``cfg`` in the same edge. The bundle
is a register, and ``cfg_commit`` is a register set by the same edge, so the
pulse comes in exactly the cycle in which ``cfg`` first shows the new value.
A MODE with MOD = 3, LOG2F above 4 or MAX_ITER outside 1 to 16 fails the
check. The commit is then dropped, ``cfg`` and ``cfg_commit`` do not move, and
ERROR bit MODE is set.

================ ============== ====================================
``cfg`` bits     field          source
================ ============== ====================================
1:0              MOD            MODE 1:0
6:4              LOG2F          MODE 6:4
12:8             MAX_ITER       MODE 12:8
16               ET             MODE 16
47:32            AGC gain       AGC 15:0
63:48            CFC gain       CFC 15:0
79:64, 95:80     FFC kp, ki     FFC 15:0, 31:16
111:96, 127:112  TIM kp, ki     TIM 15:0, 31:16
================ ============== ====================================

All other bits of ``cfg`` are zero. Reset loads both the pending registers and
``cfg`` from the ``CVT_DEF_*`` values in the shared definitions. CTRL drives
``tx_enable`` and ``rx_enable`` straight from its register, so an enable acts
from the cycle after the write.

Time set and 64-bit reads
-------------------------

TSET_LO and TSET_HI are plain registers. A write to TSET_HI, whatever its
strobes, loads ``time_set_value`` with the new TSET_HI and the current TSET_LO
and pulses ``time_set_request`` for one cycle, both from the same edge.
``time_set_value`` is its own register, so a later write to TSET_LO does not
move it before the next TSET_HI write. ``time_set_event`` is not used here.

A read of TIME_LO returns ``time_now[31:0]`` and copies ``time_now[63:32]``
into the TIME_HI register in the same cycle, so TIME_LO followed by TIME_HI
gives one value of the count even when the count crosses a multiple of 2^32
between the two reads. PPS_LO and PPS_HI work the same way on ``pps_time``.

Counters
--------

Each counter adds its step every cycle and stops at 0xFFFFFFFF. TX_REFUSED
takes ``ev_tx_refused_count + ev_tx_refused_launch`` (0 to 16) in one cycle,
every other counter takes its one-bit event. RX_UNCONFIRMED takes
``ev_rx_unconfirmed[p]``, which the decoder's slot logic pulses when a frame
handed on with an unconfirmed rotation becomes a decoder job. A frame dropped
for want of an LLR slot therefore does not count, and one dropped later for
want of output room does. Nothing is delayed or dropped: a
read returns the count before the increments of its own cycle and after all
earlier ones.

A full 32-bit add is close to a whole cycle at the slow corner, so the counter
adds the step to the low byte only and uses the carry to choose between the
upper 24 bits and their increment. The increment is kept in a register and
formed a cycle ahead, byte by byte, from registered flags that say which upper
bytes are all ones, so it is up to two cycles old when a carry picks it. No
carry can come in those two cycles, because the low byte has just wrapped to
less than the largest step and every step is below 64. Saturation is a
low-byte carry while the registered flags say that the upper bits are all
ones. The flags and the increment take no reset, which keeps them off the reset
tree, and they settle within two cycles of a cleared count. The register
testbench's counter deposit sets them with the count.

Interrupts and errors
---------------------

IRQ_STATUS and ERROR are write-one-to-clear. Each cycle the clear is applied
first and the events are ORed in afterwards, so an event in the cycle of a
clear of the same bit leaves it set.

=================== =======================================================
IRQ_STATUS bit      set by
=================== =======================================================
4p + 0 REFUSED      ``ev_tx_refused_count[p] != 0`` or ``ev_tx_refused_launch[p]``
4p + 1 OVERFLOW     ``ev_rx_overflow[p]``
4p + 2 HOSTDROP     ``ev_dec_hostdrop[p]``
4p + 3 LOSS         ``ev_rx_loss[p]``
16 PPS              ``pps_event``
17 ERROR            an ERROR bit going from zero to one in this cycle
=================== =======================================================

"Newly set" compares the event with the ERROR bit as it was before the cycle.
A strobe error while STROBE is already set, even in the cycle of its clear,
therefore leaves IRQ_STATUS bit ERROR alone. Bits of absent ports do not exist
in IRQ_STATUS or IRQ_ENABLE and read as zero. ``irq`` is a register loaded
with ``|(IRQ_STATUS & IRQ_ENABLE)``, so it follows both registers one cycle
later.

Accesses that meet
------------------

================================================ =============================================
case                                             how the design gives the outcome
================================================ =============================================
W1C write and event on one bit in one cycle      clear before set in one expression
counter read in the cycle of an increment        read mux and increment sample the same flops
read and write of one register in one cycle      the read is registered from the old value
AW and W in either order or together             each side is buffered until the other arrives
several events of one counter in one cycle       TX_REFUSED adds the whole step
TSET_HI write while a set is pending             the new request replaces the value at once
reset during a transfer                          the half-accepted write is dropped with the rest
================================================ =============================================

Shared primitives
-----------------

Every unit reaches storage, multipliers and asynchronous inputs through the
wrappers in ``rtl/common``. Their ports are fixed.

=============== ============================================================================
module          behavior
=============== ============================================================================
cvt_fifo        show-ahead FIFO of any DEPTH from 1 up, head entry in the output register
cvt_ram_sp      single port, ``rdata`` one cycle after a read (``en`` and not ``we``)
cvt_ram_1r1w    one write and one read port, a read of the word being written gets the old word
cvt_mul12x16    signed 12 by 16, ``p`` two enabled edges after ``a`` and ``b``
cvt_sync        STAGES flops per bit, reset to zero
=============== ============================================================================

The FIFO keeps its head in the output register and the other DEPTH - 1 entries
in a small ring. ``s_ready``, ``m_valid`` and ``level`` are registered, and
the two handshake outputs are also held low while ``rst`` is high. A full FIFO
takes its next push in the cycle after a pop, so a FIFO of depth one moves a
word every other cycle and depth two is needed for full rate. The ring is read
through a plain mux, so a ring that is not a power of two has no read past its
end.

In the single-port RAM a write leaves ``rdata`` unchanged. Both RAMs keep
arrays of up to 4,096 bits in flops. A larger array must be replaced by the
PDK's memory macro at the marked point in the wrapper, because synthesis refuses
larger flop arrays. The bound checker flags such an instance at the start of
simulation. The RAM contents and the multiplier stages have no reset.

The multiplier forms two 12 by 8 partial products in its first stage (the low
byte of ``b`` zero-extended, the high byte signed) and adds them, shifted, in
the second. Synthesis at the slow corner put it at about 0.33 ns inside the
600 MHz budget with a third of the period spent outside the block.

Verification
------------

Each wrapper and the register file have a bound checker in ``dv/checkers``.
The register file checker holds the AXI4-Lite rules on all five channels:
valid held until ready with a stable payload, no B before both AW and W, no R
before its AR, at most one access in flight per direction, and nothing
accepted or offered in reset. A second checker, bound to every event counter,
asserts that each step is below 64 and that no carry below the top comes within
two cycles of the one before.

=============== ===================================================================================
test            content
=============== ===================================================================================
common_fifo     six depths (1, 2, 3, 4, 5, 12) under random push and pop against a queue, reset in traffic
common_ram      both RAMs against an array, with reads of the word being written
common_mul      the multiplier at the corner values, the synchronizer's delay
regs_random     reset values, a sweep of the whole address space (reads, all-ones and all-zero
                writes, read back), byte strobes, random traffic with random delays on all five
                channels and random events, reset during traffic
regs_races      W1C and counter reads aimed at same-cycle events, multi-word commit, invalid
                commits, time set, TIME_LO and TIME_HI across a 2^32 boundary, saturation, reset
                with AW accepted and W pending followed by an access in the first cycle after it
regs_carry      every counter deposited one step below a carry into each upper byte and over the
                top, with its step at the first, second or third edge after the deposit and again
                at the next; TIME_LO and TIME_HI read while the low half carries one to three
                cycles after the time is written, with TIME_LO accepted at the first to fourth
                edge
=============== ===================================================================================

The register tests run on both builds. Their expected values come from a model
of the register map in the testbench, written from the interface specification,
that is stepped every cycle with the bus handshakes and the event inputs. It
checks every response, ``cfg``, ``cfg_commit``, the enables, the time set
outputs and ``irq`` in every cycle. The saturation test reaches the top of the
counters by writing their registers from the testbench through hierarchical
references. This is a test hook of the testbench alone, and the RTL has no port
or switch for it.

We ran the five tests on both builds in the simulator at seeds 7, 11, 12 and
13, and once on both builds in Verilator 5.052 with assertions on.

=============== ============ ============ =================
test            small build  large build  Verilator 5.052
=============== ============ ============ =================
common_fifo     pass         pass         pass
common_ram      pass         pass         pass
common_mul      pass         pass         pass
regs_random     pass         pass         pass (both builds)
regs_races      pass         pass         pass (both builds)
=============== ============ ============ =================

We also ran both register tests from a random start state of ``cvt_regs`` and
the FIFO test from a random start state of ``cvt_fifo``, with the same result.
A few faults planted by hand in copies of the RTL (the clear winning over the
event, TIME_HI not captured, ready not gated by reset, no saturation, a
MAX_ITER limit of 17, strobes ignored, the FIFO head not refilled from the
ring) were each caught. Line and toggle coverage, measured once in Verilator
on the large build, hit every line of the three register file modules, and the
only points missed were toggles of the ignored protection inputs. No formal
proof was run on these modules.

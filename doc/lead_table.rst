LEAD is the number of samples from the compared sample, whose strobe fires
the compare channel, to the frame's reference point, so a stream that starts
with a frame launched at L loads the compare value ``L - LEAD``. FLUSH
is counted from the end of a frame's slot (its launch plus one slot length)
to the last DAC sample that carries any of the frame's energy. Both are the
same for BPSK and QPSK, and LEAD is the same for OQPSK too.

======= ======= ============ ===================== =================
LOG2F   F       LEAD         FLUSH (BPSK, QPSK)    FLUSH (OQPSK)
======= ======= ============ ===================== =================
0       1       18           12                    14
1       2       40           29                    33
2       4       84           63                    71
3       8       172          131                   147
4       16      348          267                   299
======= ======= ============ ===================== =================

For example, a QPSK stream at F = 1 whose last frame is launched at 10,000
ends at 10,564, and a frame at F = 16 that follows it must be launched at
10,564 + 12 + 348 = 10,924 or later.

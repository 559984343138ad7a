LEAD is the number of samples from the compared sample, whose strobe fires
the compare channel, to the frame's reference point, so a stream that starts
with a frame launched at L loads the compare value ``L - LEAD``. FLUSH is
counted from the end of a stream's last frame, data or idle (its launch plus
one slot length), to the last DAC sample that carries any energy of the
closing header after it. It holds the closing header's 13 symbols (52F
samples) and the filter's tail. Both are the same for BPSK and QPSK, and LEAD is the same for
OQPSK too.

======= ======= ============ ===================== =================
LOG2F   F       LEAD         FLUSH (BPSK, QPSK)    FLUSH (OQPSK)
======= ======= ============ ===================== =================
0       1       18           64                    66
1       2       40           133                   137
2       4       84           271                   279
3       8       172          547                   563
4       16      348          1099                  1131
======= ======= ============ ===================== =================

For example, a QPSK stream at F = 1 whose last frame is launched at 10,000
ends at E = 10,564, its closing header has left the DAC after sample 10,628,
and a frame at F = 16 that follows it must be launched at
10,564 + 64 + 348 = 10,976 or later.

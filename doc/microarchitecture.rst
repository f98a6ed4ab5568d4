===============================
Holywood-DCOH Microarchitecture
===============================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Units
=====

The block is split into seven units that meet only at the top level,
``hwd_dcoh``, which instantiates and connects them. Lines move between units
in registers, and every unit output that crosses to another unit comes from a
register except the lookups named in the section on internal boundaries. The
units are listed below.

=====================  =========  ============================================
Module                 Instances  Function
=====================  =========  ============================================
``hwd_axi_port``       4          AXI4 slave, line splitting, read and write
                                  buffers, per-ID order, retry lists, resend
``hwd_bank_pipe``      4          arbiter, tag and state arrays, hit and miss
                                  decision, victim choice, forwards, init
``hwd_data_array``     4          32 data macros, fill queue, commit buffer
``hwd_trk_slice``      4          64 trackers, GO and data matching, chains
``hwd_snoop_eng``      1          32 snoop slots, bank queues, responses
``hwd_victim_buf``     1          16 victim lines, write flow, snoop hits
``hwd_chan_ctrl``      1          credits, H2D FIFOs, D2H arbiters, APB,
                                  flush engine, error log
=====================  =========  ============================================

Bank Pipeline
=============

Stages
------

Each bank starts at most one op per cycle. The stages are listed below.

=======  ===================================================================
Stage    Work
=======  ===================================================================
A        arbitration and interlocks. Tag SRAM and state regfile read issued
T1       tag and state out, 16-way compare, victim buffer search on the
         registered address, forwards applied
T2       decision, tracker and victim allocation, state row write, tag write
         queued, data op issued, tracker and snoop engine handshakes
D1       data macro access in ``hwd_data_array``
D2       line out of ``hwd_data_array`` to a port, the snoop data buffer or
         the victim buffer
=======  ===================================================================

An idle read hit takes the cycles below, counted from AR acceptance.

=====  =============================================================
Cycle  Event
=====  =============================================================
0      AR accepted
1      port splits the burst and registers the line request
2      A
3      T1
4      T2
5      D1
6      D2, line enters the R output register through the bypass
7      first R beat valid
=====  =============================================================

Seven cycles meet the limit of 8. The bypass is taken when the line is the
next one owed on its ID and the R output register is free, and otherwise the
line goes through the read buffer.

Arbitration
-----------

The arbiter grants one op per cycle in the priority order below.

========  ================================================================
Priority  Op
========  ================================================================
1         tracker op marked urgent (a snoop waits on it, or it holds a
          commit buffer line)
2         snoop from the bank's snoop queue
3         completion op. Also one grant in four while snoops wait, but none
          while the bank's snoop queue holds more than 8 snoops
4         chain replay
5         port requests of the four ports and flush ops, round robin
========  ================================================================

A read request or read replay also needs a landing credit for its port. Each
bank keeps two credits per port, takes one at A, gives it back at T2 when the
op will deliver no line (miss, refusal, chain, RdCurr) and gets one back
when the port drains the landing register.

Interlocks and forwards
-----------------------

The pipeline has exactly the interlocks below, all applied at A.

* One bubble for each tag write, because the tag SRAM is single-port and the
  write takes it for one cycle.
* One bubble after a partial merge, because the merge holds its way's macros
  for two cycles.
* One bubble when the oldest fill half has waited 4 cycles for its macro.
* An op waits while an op to the same set with a data write is in flight,
  until the write is done.

It has exactly these forwards into T1:

* every state or tag row written at T2 and in the cycle after, to a same-set
  op
* every victim allocated at T2 but not yet visible in the victim buffer, by
  address, to the victim search

When T2 refuses a port request, younger requests of the same port to the
same line in A or T1 are refused too, so they reach the retry list behind it
in order.

A victim entry found by the T1 search can be released before T2. The T2
decision therefore uses the release pulses of the T1 and T2 cycles, and a
request whose entry has gone is issued at once instead of waiting on an entry
that no longer exists.

Arrays and Macros
=================

Each bank holds the arrays below.

======  =================================================  ======================
Array   Organization                                       Implementation
======  =================================================  ======================
Tag     256 sets of 16 x (36-bit tag, 6-bit tracker        3 single-port
        pointer), 672 bits                                 256x256 macros
State   256 sets of 16 x (MESI, busy) and 15 pLRU bits,    2 1R1W 128x64
        63 bits                                            regfiles
Data    one macro per way and half, addressed by set       32 single-port
                                                           256x256 macros
======  =================================================  ======================

A line read or full write uses both macros of its way for one cycle. A
partial merge reads the way, merges in the next cycle and writes back, so it
holds the way for two cycles. Fill halves wait in a per-bank queue and are
written in cycles when their macro is not used by a pipeline op.

After reset every bank writes all 256 sets of tag and state to invalid, which
takes 256 cycles, before it grants any op.

Buffers
=======

The buffer sizes are listed below.

==============================  ==========  =================================
Buffer                          Size        Implementation
==============================  ==========  =================================
read buffer, per port           64 lines    8 1R1W 64x64 regfiles
write buffer, per port          64 lines    8 1R1W 64x64 regfiles, strobes in
                                            flops
landing registers, per port     2 per bank  flops in front of the read
                                            buffer, plus one set per H2D lane
retry list, per port and bank   4 requests  flops
commit buffer, per bank         4 lines     flops
snoop data buffer               8 lines     flops
victim buffer                   16 lines    flops
H2D Request FIFO                32          ``hwd_fifo``
H2D Response FIFO               32          ``hwd_fifo``
H2D Data FIFO                   2 x 32      ``hwd_fifo`` per lane
==============================  ==========  =================================

Internal Boundaries
===================

Every internal channel is a valid and ready handshake. The producer holds
valid and payload until ready, and the payload is don't-care while valid is
low. A pulse signal has no ready and is always taken.

Port and bank
-------------

A port sends one ``port_req_t`` per line to the bank of the line. At T2 the
bank answers every port request with an ack pulse carrying ``refused``. A
refused request joins the port's retry list for that bank, and the list is
issued again, in order and ahead of new requests, after the bank's
``retry_kick`` pulse. The bank pulses ``retry_kick`` when a tracker retires, a
victim entry frees, a busy way frees or a flush ends. A done pulse marks the
end of a request, and a read is returned only when its done and all its data
are in. Lines come from the data array at D2 and halves come from the tracker
slice, and each consumer takes only the lines addressed to it.

Write resend
------------

A write that takes a tracker needs its line again at completion. The slice
asks the port for it once the tracker has GO and all expected halves are
written, or at once for a chained write replay that found the line in E or M.
The port reads the line from its write buffer ahead of its own issue and
sends it to the bank's data array, which loads the next line of its
four-line commit buffer and pulses ``commit_loaded``. Up to four resends per
slice are outstanding, trackers with a parked snoop first, and a completion
op names its commit line in ``commit_idx``. The slice and the data array
each keep their own ring pointer over the buffer. They stay in step because
every port returns a resent line exactly two cycles after its handshake, so
lines arrive in request order. A line is freed when its completion retires.

Pipeline and tracker slice
--------------------------

The slice offers a free index from registers and takes an allocation at T2.
Chained trackers join the tail of their head's chain, and trackers allocated
behind a victim entry wait for its release (a release in the allocation cycle
counts). A non-allocating read takes a tracker without a way. It marks nothing
busy when its line is idle, but it joins the chain when its line is busy, so
that it cannot return data older than a write committed ahead of it. The slice issues its D2H requests with CQID ``{bank, index}``
through the shared arbiter and matches GO and halves by index. It offers one
op at a time, urgent first, then completions, then replays. At T2 the pipeline
installs the state, queries the slice for a successor, hands the tag pointer
over or clears busy, and pulses retire. Snoops query the head's status
(``live``, ``owned``, ``succ_valid``, ``succ``) combinationally at T2 and park
on an owned head.

Pipeline and snoop engine
-------------------------

The engine presents the head of each bank's queue with a reserved snoop data
buffer line. At T2 the pipeline returns the result: the response, whether
data follows from the cache or from a victim entry, or a park. A parked snoop
gives its buffer line back and is presented again, first in its bank, after
its tracker retires. The engine sends the response and then the data, and
frees the slot, which returns an H2D Request credit.

Pipeline and victim buffer
--------------------------

Each bank searches the victim buffer combinationally with its registered T1
address. The buffer offers four distinct free entries, one per bank, and a
bank allocates its entry at T2. The line follows from the data array two
cycles later. The entry sends CleanEvict or DirtyEvict, answers WritePull with
the line and frees on Cmp with a release pulse.

Budgets
=======

Streaming reads
---------------

Use case 4 asks for 0.9 lines per cycle on H2D Data with a host round trip
of 192 cycles. The figures below follow from it.

===================================  =========================================
Quantity                             Value
===================================  =========================================
misses per bank per cycle            0.9 / 4 = 0.225
pipeline slots per miss              3 (lookup, tag write bubble, completion)
bank occupancy                       0.225 x 3 = 0.675
tracker lifetime                     192 + about 26 in the block = 218 cycles
trackers in flight per bank          0.225 x 218 = 49 of 64
read buffer lines per port           49 of 64 (one port per bank stream)
H2D Data lanes                       1.8 of 2 halves per cycle
===================================  =========================================

Snoop bound
-----------

A snoop that meets no queue takes about 12 cycles from acceptance to its
D2H Response. The path is listed below.

==============================================  ======
Step                                            Cycles
==============================================  ======
H2D Request FIFO in and out                     2
slot allocation and bank queue entry            2
presentation register                           1
A, T1, T2                                       3
response register in the engine                 1
D2H Response arbitration and output register    1
margin for unit registers                       2
total                                           12
==============================================  ======

Under load the wait in the bank queue is added. The service rate of a bank
for snoops depends on how many snoops it holds, because of the backlog rule.

While the queue holds 8 snoops or fewer, completions take one grant in four.
A completion can cost three cycles (its own slot, a tag write bubble for the
handover and a merge bubble). A fill stall adds at most one bubble in five
cycles, because a stall needs a half that has waited 4 cycles and the bubble
frees every macro for the halves that wait. Three snoops then take at most
3 + 3 + 1.5 = 7.5 cycles, a rate of 0.4 per cycle, and the queue of 8 drains
in 20 cycles. The snoop is answered within 12 + 20 = 32 cycles.

While the queue holds more than 8 snoops, only urgent completions take
grants, and each of those belongs to a parked snoop, whose budget is counted
separately from its last GO or half. The snoops themselves write only the
state regfile, so they add no tag write bubble and no merge bubble. Only fill
stalls remain, and the rate is at least 1 - 1/5 = 0.8 snoops per cycle.

The worst case puts all 32 slots on one bank and refills each slot as soon
as it frees. With every slot occupied and a service rate of 0.8, a snoop
spends on average 32 / 0.8 = 40 cycles in the block, which includes the fixed
path. A snoop arriving behind a full queue sees at most 31 snoops ahead,
minus those already past T2 or still in the ingress stages, which at 0.8 per
cycle is at least 0.8 x 9 = 7. It waits 24 / 0.8 = 30 cycles in the queue and
is answered after about 30 + 9 = 39 cycles.

The bound therefore holds with one cycle of margin in the worst case, and
only if a fill stall bubble drains every half that is due. A fill path that
needs more than one bubble per five cycles breaks it. Forwarded data leaves
D2 two cycles after T2 and is sent within 3 cycles of its response, inside
the limit of 8. Data from a victim entry is read from the buffer registers
directly and takes the same time.

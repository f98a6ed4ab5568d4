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
D2       line out of ``hwd_data_array`` to a port, the snoop data buffer,
         the victim buffer or the host half array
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
1         tracker op marked urgent (a snoop is parked on it)
2         snoop from the bank's snoop queue
3         completion op, including a write holding a commit buffer line.
          Also one grant in four while snoops wait, but none while the
          bank's snoop queue holds more than 8 snoops
4         chain replay
5         port requests of the four ports and flush ops, round robin,
          none while the fill hold is set
========  ================================================================

A completion takes its turn ahead of snoops after 3 snoop grants made while
a completion was offered. The count is cleared by a completion grant and
while no completion is offered, but it is held while an urgent completion is
offered, so a completion displaced by urgent completions keeps the turns it
has already waited for.

A completion that a parked snoop waits on also answers that snoop in the
same pass, so a parked snoop never enters the pipeline a second time. The
snoop's slot and opcode are recorded in the tracker when it parks, and T2
reads them from the slice with the rest of the completing tracker's status.

A snoop usually parks without a pipeline pass at all. The slice compares the
address of the snoop presented to the bank with every tracker that owns its
line (live, GO received, installing, no snoop parked, no op between A and
T2). On a match the arbiter takes the snoop from the engine with a park flag
in the same cycle, grants its slot to another op, and the tracker records the
snoop directly. A snoop that meets a tracker whose op is between A and T2
takes the pipeline and is decided at T2 as before, so each parked snoop costs
the bank one grant, its tracker's completion.

Snoops take strict priority over device requests, so the host sets how long
a bank's port requests, replays and flush ops can wait. They are granted in
every cycle without a bubble in which the bank's snoop queue is empty and no
tracker op is offered, so a host that keeps the queue of one bank from
emptying holds that bank's device requests back for as long as it does so,
while the other three banks go on. Once the queue empties, the wait is that
of an idle bank: the tracker ops already offered, which are bounded by the
bank's 64 trackers, and the round robin over four ports and the flush engine.
A share of grants for device requests while snoops wait was considered and
not taken, because it breaks both the strict priority and the 40-cycle snoop
bound of a full queue.

A read request or read replay also needs a landing credit for its port. Each
bank keeps two credits per port, takes one at A, gives it back at T2 when the
op will deliver no line (miss, refusal, chain, RdCurr) and gets one back
when the port drains the landing register.

Interlocks and forwards
-----------------------

The pipeline has exactly the interlocks below, all applied at A.

* One bubble for each tag write, because the tag SRAM is single-port and the
  write takes it for one cycle. Only a miss that installs a new line writes
  a tag. Chain handovers and completions write the state row alone, because
  the tracker pointer is held there.
* One bubble after a port write without all 64 strobes. Such a write
  merges over its way when it hits a line in E or M, and a merge holds the
  way's macros for two cycles. The hit is known only at T2, so the bubble is
  taken in the cycle after the write leaves A. A write hit is the only op
  that merges. Every write completion writes a whole line (see the section
  on the host half array).
* A pair of bubbles, in two consecutive cycles, when a fill half has waited
  4 cycles for its macro. A new pair starts no earlier than 12 cycles after
  the previous one (see the section on the fill queue).

There is no wait for same-set data writes. Every data op reads or writes its
way's macros at T2, in grant order, so a younger op already sees an older
write. A partial merge writes back one cycle later, and its bubble covers
that cycle.

It has exactly these forwards into T1:

* every state or tag row written at T2 and in the cycle after, to a same-set
  op
* every victim allocated at T2 but not yet visible in the victim buffer, by
  address, to the victim search
* every RdCurr tracker without a way allocated at T2, by line, to a port
  request in T1 (see the section on non-allocating reads)

When T2 refuses a port request, younger requests of the same port to the
same line in A or T1 are refused too, so they reach the retry list behind it
in order.

A victim entry found by the T1 search can be released before T2. The T2
decision therefore uses the release pulses of the T1 and T2 cycles, and a
request whose entry has gone is issued at once instead of waiting on an entry
that no longer exists.

Decide stage
------------

Stage T2 is built from two modules. ``hwd_bank_decide`` takes the decision
from the T1 view: the hit, victim and flush ways, the tracker, victim buffer
and snoop handshakes, the state row and tag writes and the data op. It
passes the outcome (``t2_outcome_t``) to ``hwd_bank_answer``, which gives the
ports their acks and landing credits at T2 and their done pulses at D2,
sends the snoop result to the engine and raises the retry kick.

Non-allocating reads
--------------------

A non-allocating read that misses an idle line takes a tracker without a
way and sends RdCurr. It marks nothing in the state row. A non-allocating
read that finds its line busy joins the chain like any other request, so that
it cannot return data older than a write committed ahead of it. A RdCurr
decided while its line sits in the victim buffer waits for the release of
that entry.

A port request that misses a line on which a RdCurr tracker without a way
is live is decided as a miss that takes a way, whatever its cache
attribute. It writes the tag in state I, marks the way busy with its own
tracker as the head of the line's chain, and may evict a victim like any
other miss. Its tracker is held, as a tracker behind a victim entry is,
until the RdCurr tracker retires, and only then sends its request. It
waits in ``TrkVbWait`` with its ``rdcurr_wait`` flag set, and the retire of
the tracker named by its ``rdcurr_idx`` releases it instead of a victim
release. A non-allocating read decided this way sends RdCurr and installs
nothing, so its way is left I at completion, as for a chained RdCurr. Every
later request to the line finds it busy and joins the chain.

The host therefore answers the RdCurr before any other device request of
the line is sent, and the line stays out of the cache until then. It is
never evicted while the RdCurr is outstanding, and a younger request of the
same port is served after the RdCurr, across IDs and across AR and AW, so it
cannot return older data. A chain head held for a RdCurr owns nothing. A
snoop to the line is answered from the stable state I, or from the victim
buffer, and never waits on a RdCurr.

The slice compares the T1 address with the line of every live RdCurr
tracker without a way and registers the hit and the tracker index for T2
(``rdcurr_hit``, ``rdcurr_idx``). At most one such tracker is live for a
line, because a later request finds the line busy. The compare runs from
registers to a register and is separate from the snoop presentation
compare. A tracker that retires at T2 in the T1 cycle of the op is still
live for the compare, so the pipeline registers the retire and clears the
hit at T2 when the index matches. No retire can fall in the T2 cycle of the
op, which is also its allocation cycle, because T2 holds the op itself. A
RdCurr tracker allocated at T2 shows in the slice from the next cycle, so
the same-line op in T1 in that cycle takes the hit and the index from the
allocation itself (a forward of the T2 line and the free index). An op in A
in that cycle reaches T1 when the slice already holds the tracker.

An op that finds both a live RdCurr tracker and a victim entry of its line
waits only for the RdCurr tracker, which waits for the entry itself. A
release of the entry in the T1 or T2 cycle therefore does not let it send
its request at once.

Assertions check that a tracker allocated for a line with a live RdCurr
tracker without a way holds a way and waits for that tracker, that no
tracker of such a line sends its request while the RdCurr tracker is live,
and that such a RdCurr tracker is allocated only for a line with no live
tracker.

Arrays and Macros
=================

Each bank holds the arrays below.

==========  =============================================  ======================
Array       Organization                                   Implementation
==========  =============================================  ======================
Tag         256 sets of 16 x 36-bit tag, 576 bits          3 single-port
                                                           256x256 macros
State       256 sets of 16 x (MESI, busy, 6-bit tracker    6 1R1W 128x64
            pointer) and 15 pLRU bits, 159 bits            regfiles
Data        one macro per way and half, addressed by set   32 single-port
                                                           256x256 macros
Host half   64 trackers x 512 bits, one copy per H2D Data  16 1R1W 64x64
            lane, and a 64 x 2 lane select                 regfiles, select in
                                                           flops
==========  =============================================  ======================

The tracker pointer of a busy way names the head of the line's chain. It is
part of the state row, so a completion that hands the line to its successor
rewrites the pointer with the row it writes anyway and costs no bubble.

A line read or full write uses both macros of its way for one cycle. A
partial merge reads the way, merges in the next cycle and writes back, so it
holds the way for two cycles. Fill halves wait in a per-bank queue and are
written in cycles when their macro is not used by a pipeline op.

After reset every bank writes all 256 sets of tag and state to invalid, which
takes 256 cycles, before it grants any op. The host half array needs no
initialization, because an entry is read only after both halves of its
tracker have been written or its replay has loaded the line.

Host half array
---------------

The H2D Data halves of a write tracker (RdOwn) are written into the bank's
host half array at the tracker's index, not into the data macros. Halves of
read trackers go to the data macros as before. Both kinds reach the array
through the bank's fill queue (see the section on the fill queue). A half
counts as written, for the slice and for the resend request, only when the
fill queue's done pulse for it arrives, which is the cycle after the half is
written into the array.

A chained write that replays on a line in E or M gets no halves from the
host. Its replay reads the way at T2 instead, like a read hit, with the host
half array as the data op's destination (``DstHost``) and the tracker index
in the op. The line is written into the tracker's entry from the D2
register. The entry then holds the line where another write holds the host's
halves, and the line cannot change before the completion, because the
tracker owns the line's chain from its replay on. The replay of a write with
all 64 byte enables loads nothing.

The replay's result reaches the slice at T2, and the tracker holds GO and
counts as owning the line from the next cycle. A snoop decided at T2 one
cycle behind the replay therefore parks on it, and a snoop decided at T2
before the replay finds a head without ownership and is answered from the
stable state, which the replay then sees through the state forward. An
assertion checks that a snoop to the line decided in the cycle after the
replay's T2 parks.

A write completion reads the host half array at T1 with its tracker index and
the commit buffer line at T2. The line it writes is the resent bytes where
their byte enables are set and the entry's bytes elsewhere, so it is a whole
line write (``DataWrite``) with no read of the macros and no merge bubble.
This holds for every write completion. A completion with all 64 byte enables
(RdOwnNoData, or a full line that replayed on E or M) ignores the array.

The array has one 1R1W regfile per half of the line and per H2D Data lane,
four in all, so each lane has a write port for each half of its own. The two
lanes can therefore write halves of the same position in the same cycle, and
a bank takes two host halves per cycle whatever their positions. A select
bit per tracker and half, held in flops, names the lane whose regfile holds
the half. Every host half write loads the bit with the number of its lane,
and a load clears both bits of its tracker. The ports are used as listed
below.

=========================  ======================================  ========
Port                       User                                    Cycle
=========================  ======================================  ========
write, lane 0, each half   H2D Data lane 0, through the fill       any
                           queue, and loads
write, lane 1, each half   H2D Data lane 1, through the fill       any
                           queue
read, all four regfiles    write completion                        T1
=========================  ======================================  ========

A load writes both halves into the lane 0 regfiles for one cycle and goes
ahead of lane 0, so a host half of lane 0 that wants a port in that cycle
waits one cycle in the fill queue. Lane 1 is never held by a load. A loaded
tracker gets no halves from the host, so a load and a lane 1 write never
name the same entry.

The completion reads all four regfiles at its tracker index at T1 and
registers the tracker's two select bits in the same cycle. At T2 each half
of the line is taken from the regfile its select bit names, before the
byte merge with the commit line. The select adds one 2:1 mux after the
regfile output, whose clock to output is about 0.22 ns of the 2.6 ns cycle,
and the select itself comes from a register. The second copy adds 8 macros
of 234 um2 to each bank, under 2% of the bank's data and tag macros.

The load needs no forward. The completion reads the entry at its T1, at least
five cycles after the load, because the replay result, the resend request,
the port's read of the line, the commit line load and the op register lie
between. Assertions check that no completion reads an entry whose load is
still in D1 or D2 or whose halves have not both been written or loaded since
it was last read, and that the completion of every write that replayed on E
or M finds its entry loaded.

Write replay loads
------------------

Every chained write replay is treated as a possible load, because whether
it finds the line in E or M is known only at T2. The slice applies the
rules below to write replays only. Read replays and every other op are
never held by them.

* Spacing. A write replay is not picked while a write replay is offered,
  nor in the two cycles after one is granted. It is therefore offered no
  earlier than four cycles after the previous grant, and loads are at least
  four cycles apart.
* Host hold. A write replay is not picked while any write tracker of the
  bank has a half taken from H2D Data and not yet counted as written,
  unless the hold has run out.
* Hold limit. The slice counts the cycles in which a write tracker waits to
  replay, no write replay is offered, and host halves or the spacing hold it.
  After 16 such cycles the host hold runs out, and write replays are picked
  again whatever the host halves. The count restarts when a write replay is
  offered or no write tracker waits to replay.

Bound W1, the write replay hold, follows from the limit. It is measured
from the first cycle in which a write tracker waiting to replay (state
``TrkReplay``, not in the op register) is left out of the slice's pick with
no write replay offered, to the first cycle in which it is in the pick
again. It is at most 16 cycles. A tracker in the pick is then chosen after
the slice's completions, in round-robin order with the other replays, which
the bound does not cover.

The host hold keeps loads away from host halves in the usual case. A write
replay already offered when host halves arrive can still be granted and
load, and a replay whose hold ran out loads while halves wait. Either way
the load delays a host half at the head of lane 0 by one cycle, which bound
F1 below allows for, and no host half waits long enough to cause a fill
stall. While host halves keep the hold up, a write replay runs out its limit
at most once after each grant, so loads then take at most one write cycle of
lane 0 in 18.

Spacing and hold look at the offered op, not at its grant (``op_ready``),
because the grant arrives late in the cycle, from the snoop presented to the
bank through the slice's address compare and the bank arbiter. The grant
therefore enters only the op register's load enable and the start of the
two-cycle count, never the pick. A rule on the grant would hold write
replays in the cycle of a grant and the two cycles after it. A write replay
is loaded into the op register only when the register is empty or its op is
granted (an urgent completion that replaces an offered op is never a
replay), and an offered write replay is then the one just granted, so both
rules pick the same replays in the same cycles and the rule on the offered
op costs no replay throughput.

Assertions check that write replays are granted at least four cycles apart
and that a waiting write replay is left out of the pick for no more than 16
cycles in a row while no write replay is offered.

Fill queue
----------

Each bank has a fill queue of two lanes, one per H2D Data lane, each a FIFO
of 4 halves. A lane writes its head half in the cycle the head's target is
free. The targets are listed below.

=============  ==========================  ===================================
Half           Target                      Busy when
=============  ==========================  ===================================
read tracker   data macro of its way and   a pipeline op at T2 or a merge
               half                        write-back uses the way
write tracker  host half array regfile     lane 0 only, a write replay loads
               of its lane and half        the array
=============  ==========================  ===================================

Host halves of the two lanes never share a target. When both heads are read
halves, both are free and they name the same macro, the older head is written
and the other waits. Each lane keeps the age of its head, the number of
cycles it has waited, and on equal ages lane 0 goes first. The loser is then
older than the next head of the other lane, so it goes first at the next
free cycle of the macro.

Bound F1, the host half wait, is measured from the first cycle in which a
host half is the head of its lane to the cycle in which it is written into
the host half array. It is at most 1 cycle on lane 0, for a load, and 0 on
lane 1. A lane that carries only host halves therefore writes one half per
cycle, apart from one cycle per load on lane 0, and frees an entry of its
H2D Data FIFO at the same rate whatever the bank and position of its
halves. Because a lane is in order, a host half also waits for the halves
ahead of it. In a lane that holds only host halves it is written at most 5
cycles after its first cycle in the queue, because loads are at least four
cycles apart and so at most two of them fall in the 6 cycles that the half
and the 3 halves ahead of it can take.

A read half waits while a pipeline op uses its macro. After a head has
waited 4 cycles the queue asks the pipeline for a pair of bubbles at A (see
the section on interlocks and forwards), in two consecutive cycles, and the
next pair starts no earlier than 12 cycles after the start of the last. A
bank therefore takes at most 2 fill stalls in any 12 consecutive cycles, and
in any L consecutive cycles at most 2 x floor(L / 12) + min(2, L mod 12).
Only a read half can reach the age of 4, because of bound F1.

A pair taken at A in cycles c and c+1 leaves T2 without an op in cycles c+2
and c+3. A partial merge granted at A in cycle c-1 still writes its way back
in cycle c+2, because the first bubble of the pair is also that merge's own
bubble. The second bubble makes c+3 a cycle in which every macro is free. In
that cycle each head is written, except that of two heads on the same macro
only the older is.

Bound F2, the read half wait, is measured from the first cycle in which a
read half is the head of its lane to the cycle in which it is written into
its macro. It is at most 23 cycles. While the half waits, a pair starts
every 12 cycles, so a cycle with every macro free comes at most 11 cycles
after the half's first cycle as head. There only an older head of the other
lane on the same macro can take its place, and at the next such cycle, 12
cycles later, no older head is left. The worst case is a pair taken at A 4
and 3 cycles before the half becomes the head, whose free cycle falls one
cycle too early and which holds the next pair back to cycles 8 and 9. A
half that waits alone, with no pair in the 12 cycles before it, is written at
most 7 cycles after it becomes the head.

A read half at the head of a fill queue lane holds that lane. Each H2D Data
lane is a single FIFO for all four banks, so when the fill queue lane is full
the H2D Data lane waits as well, whatever the bank of its next half. The
pairs alone free a macro that pipeline ops use in every cycle only twice in
12 cycles, which would leave a queue of read halves on one macro draining at
one or two halves per pair. The fill queue therefore also holds back the ops
that no snoop budget counts.

The hold register of the fill queue (``fill_hold``) is set in the cycle after
a read half at the head of either fill queue lane was not written because a
port op took its macro. The data array marks those cycles from the op at T2.
A port read hit, an eviction or flush read, a port write and the write-back
of a merge count as port ops, and so does a read replay, which looks like a
port read at T2. The register stays set for at least 2 cycles, and for as
long as a read half at the head of either fill queue lane has another half
behind it. While it is set, the bank arbiter grants no port request and no
flush op. Snoops, completions and replays are granted as before, so the hold
is not a fill stall and takes no grant that a snoop budget counts.

A run of the hold lasts at most 12 cycles, and every run is followed by at
least 4 cycles without the hold, so the hold is clear in at least 4 of any 16
consecutive cycles. A bank whose hold runs at that rate grants at most 4 port
requests in 16 cycles, below the 0.225 misses per cycle of streaming reads.
The hold runs only while read halves wait for macros that port ops take, and
streaming reads rarely do that.

A read half that a port op keeps from its macro in cycle t sets the hold for
the grant at A in cycle t+1, so no port op reaches T2 from cycle t+3 on. A port write
granted at A in cycle t can still merge and write its way back in cycle t+3.

Bound F3, the read half drain, holds while no snoop, completion or replay
uses the half's macro at T2. A read half is then written at most 5 cycles
after it becomes the head of its lane, and at most 6 if an older head of the
other lane names the same macro. Because a run lasts at least 2 cycles, the
port ops granted before it reach T2 by its end, apart from the write-back of
a merge, so a head that waits when a run ends is written within 2 cycles. The
worst case is a half that becomes the head as the first port op granted in
the 4 clear cycles after a run reaches T2. Those ops take the macro for 4
cycles, and a merge granted in the last of them takes a fifth. While the hold
stays set, the macro takes one half in every cycle, so a read half with k
halves of its macro ahead of it in the two fill queue lanes is written at
most 5 + k cycles after the first of them became a head. The lanes hold 8
halves, so a read half waits at most 12 cycles from its entry into the fill
queue. A half of another bank behind read halves of a busy macro in an H2D
Data lane waits about one cycle for each of them, or two when both lanes
carry halves of that macro. The hold costs the ports one grant in every cycle
in which it is set.

The bounds that apply to a read half depend on the ops that use its macro,
as listed below.

==============================  ======================================  =====
Ops using the macro at T2       Read half written                       Bound
==============================  ======================================  =====
port requests and flush ops     within 5 + k cycles of the first of     F3
                                the k halves ahead becoming a head
snoops, completions, replays    at the head within 23 cycles, and 12    F2
in every cycle                  cycles later for each one or two
                                halves ahead on the same macro
==============================  ======================================  =====

Two cases are not covered by the snoop budgets and are open. In the first, a
host keeps one way of a bank busy with snoops that forward M lines, one per
cycle, while read halves of 8 fills and the last half of an ownership read
queue on one macro of that way. The ownership read's half is written only by
the fifth pair, and a snoop parked on that read is answered about 55 cycles
after the last half. In the second, both H2D Data lanes carry a long run of
halves of one bank, way and position, about 31 on each, while port hits take
that macro, and the last half of an ownership read of another bank follows
them. A macro takes at most one half per cycle, and with the clear cycles of
the hold about 12 in 16, so that half enters its fill queue about 80 cycles
after its arrival, and a snoop parked on the read is answered about 90
cycles after the last half.

Assertions check bounds F1 and F2 on each lane, that a bank never takes more
than 2 fill stalls in 12 cycles, that the hold is set in at most 12 of any
16 cycles, that no port request or flush op reaches T2 two cycles after the
hold is set, that a read head loses its macro to port ops in at most 4
cycles before the hold acts, and that no host half of lane 0 is written in
the cycle of a load.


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
commit buffer, per bank         16 lines    flops
snoop data buffer               32 lines    flops, one per snoop slot
victim buffer                   16 lines    flops
H2D Request FIFO                32          ``hwd_fifo``
H2D Response FIFO               32          ``hwd_fifo``
H2D Data FIFO                   2 x 32      ``hwd_fifo`` per lane
==============================  ==========  =================================

Size Configuration
==================

The product sizes above are the default. Defining ``HWD_SMALL`` when the
sources are read selects a small configuration of the same RTL for block
proofs and quick layout runs. It shrinks the counts of trackers, slots,
entries, sets, ways and buffer lines and keeps every line, port and message
width, so the top-level ports are the same in both builds. The sizes are
listed below.

===============================  ==========  =======
Parameter                        Product     Small
===============================  ==========  =======
``NumSets``, sets per bank       256         4
``NumWays``                      16          4
``TrkPerBank``                   64          4
``NumSnpSlots``, snoop lines     32          4
``SnpBacklog``, snoop backlog    8           1
``NumVictims``                   16          4
``RdBufLines``                   64          8
``WrBufLines``                   64          8
``CommitDepth``                  16          4
``H2dReqDepth``                  32          8
``H2dRspDepth``                  32          8
``H2dLaneDepth``                 32          8
===============================  ==========  =======

Index widths follow the counts. The CQID stays 9 bits wide, and victim
entries take the CQIDs from 256 up in both builds, because the H2D routing
tells them from tracker CQIDs by the top bit. A tracker CQID is the bank
number above the tracker index, so in the small build trackers use CQIDs 0
to 15.

In the small build every array holds at most 4,096 bits and is built from
flops by its wrapper, so the small build has no macros. An H2D Data lane of
16 halves or fewer keeps its halves in flops, and a port holds at most as
many write bursts as its write buffer has lines.

The tests take their counts from the package, and tests that name sets above
the small count wrap them onto real sets with distinct tags. The tests that
are meaningful in the small build are listed in their own test list, with the
reason for each one left out.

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
victim entry frees, a busy way frees, a flush ends or, after a refusal for
want of a victim entry, an entry is first offered to it. A done pulse marks the
end of a request, and a read is returned only when its done and all its data
are in. Lines come from the data array at D2 and halves come from the tracker
slice, and each consumer takes only the lines addressed to it.

A port holds a request back while an older request of the port to the same
line is in its output register or waits for its ack, so the requests of one
port to one line reach T2 in the order the port issued them, across IDs and
across reads and writes.

The order of a bank is the order in which lines enter its queue. The read
and write queues are picked alternately, so each queued line counts the
lines of the other queue that entered before it, and a queue head is held
while one of those is to its line. A read and a write that enter in the
same cycle count the read as older, and a read taken straight from the
split is younger than every queued write. The older of the two heads is
never held. A line that waits in a bank wait list has not yet been issued
and is ordered from the cycle it enters the queue.

Inside the port each bank has a queue of four reads and four writes in front
of its retry list. A line whose bank queue is full is linked into a wait list
for that bank, and the list drains into the queue in order ahead of newer
lines of the bank. The lists are indexed by read or write buffer line, so
they hold every line the port can have and never fill. The line split and the
W beats therefore never wait for a bank, and a bank that refuses for a long
time holds back only its own lines and the buffer lines they occupy.

Write resend
------------

A write that takes a tracker needs its line again at completion. The slice
asks the port for it once the tracker has GO and all expected halves are
written, or at once for a chained write replay that found the line in E or M.
A tracker with a parked snoop asks as soon as its GO and every half have
arrived, without waiting for the halves to be written, so that the fill write
runs alongside the resend. A write that got GO-I or an illegal GO state never
asks. The slice picks any free line of the bank's 16-line commit buffer and
names it in the request (``resend_req_t``). Trackers without a parked snoop
hold at most 4 lines, so a tracker with a parked snoop always finds a free
line, and its request carries ``urgent``, which the port serves ahead of
other banks' resends and its own issue. The port reads the line from its
write buffer ahead of its own issue and returns it, with the commit line
index, to the bank's data array, which loads that line and pulses
``commit_loaded`` with the index. The slice counts the line as loaded from
the cycle of the pulse. Trackers with a parked snoop are asked for first,
oldest first (see the section on the order of parked trackers). A request
that still waits at the port when a snoop parks on its tracker is raised to
urgent in place, and so is an offered completion, so a write that replayed on
E or M and asked for its line before the snoop arrived is served like any
other parked tracker. A line is freed when its completion retires, in any
order.

The slice has one request towards the ports at a time. A plain request that
waits at a port busy with other banks' urgent resends would otherwise hold
back a tracker of the same slice whose snoop has parked, with no bound. While
any tracker of the slice with a parked snoop waits for its request (state
``TrkCommit``, no commit line held), the offered request therefore carries
``urgent`` too. A plain request already offered is raised in place in the
cycle after such a tracker appears in the slice's table, and ``urgent`` never
falls before the request is taken. The ``urgent`` bit of a resend request
and of a tracker op is therefore not part of the payload that is held until
ready. It may rise while the request waits and never falls before the
grant, and the held-payload checks leave it out and check it on its own.
The raised request keeps the rest of its payload and its commit line. It is
not replaced by the parked tracker's request, because an internal request
must be held until ready, its commit line is already reserved, and the port
may take it in the very cycle of a replacement. The raised request costs
other banks nothing beyond the bound below, which counts one request per
bank whatever its class, and after it is taken the slice picks its parked
trackers first.

The port grants a resend in every cycle in which one is requested, urgent
requests ahead of plain ones, round robin over the four banks starting after
the bank granted last. Each bank has at most one request at a port and its
``urgent`` never falls while it waits, so an urgent request is granted no
later than its fourth urgent cycle at the port, after at most three grants to
other banks. The worst case for a tracker with a parked snoop, when its slice
offers a plain request to a busy port, is listed below. Cycle c is the first
cycle in which the slice's table shows the tracker waiting for its request
with its snoop parked, which is the later of the cycle it starts to wait
and the cycle after its snoop parks.

=====  ======================================================================
Cycle  Event
=====  ======================================================================
c      tracker waits with its snoop parked, the offered request is plain
c+1    offered request raised to urgent
c+4    latest grant of the raised request, the tracker's own request loaded
c+5    tracker's own request offered as urgent
c+8    latest grant of the tracker's request
=====  ======================================================================

A tracker's resend request is therefore taken at most 8 cycles after c, and
at most 4 cycles after c when the slice offers no other request. The figures
hold for a tracker that finds a free commit line and has no other tracker of
its slice with a parked snoop ahead of it in round robin, and each such
tracker ahead adds at most 4 cycles.

The slice starts at most one resend per cycle and the round trip from the
request to the retire of the completion is about 10 cycles (request
register, port handshake, two cycles in the port, load, op register, A, T1,
T2). The 12 or more lines left to trackers with parked snoops carry more
than the one completion per cycle that the bank can grant, so the grants,
not the lines, limit them. The 4 lines of trackers without a parked snoop
carry 0.4 completions per cycle in a bank, which is above the rate at which
misses of a bank complete with the host round trip of the streaming use case
(64 trackers over about 218 cycles). A port reads one resent line per cycle
for all four banks, so the rate for writes of one port is one per cycle in
total.

A tracker completes only after every half that its opcode carries has
arrived, whatever GO state it got, so no late half can meet a reused index.
A write that replays on a line in E or M takes the line's state as its GO,
which is never illegal, so a full-line write that replays on M commits. A
write that got GO-I or an illegal GO state asks for no resend. Its
completion writes no data, sets the line to I and returns SLVERR.

Pipeline and tracker slice
--------------------------

The slice offers a free index from registers and takes an allocation at T2.
Chained trackers join the tail of their head's chain, and trackers allocated
behind a victim entry wait for its release (a release in the allocation cycle
counts). A non-allocating read that misses an idle line takes a tracker
without a way (see the section on non-allocating reads). The slice issues its
D2H requests with CQID ``{bank, index}`` through the shared arbiter and
matches GO and halves by index. It offers one op at a time, in the order
given in the section on the tracker op register. At T2 the pipeline
installs the state, queries the slice for a successor and for a parked snoop,
hands the pointer in the state row over or clears busy, answers the parked
snoop and pulses retire. Snoops query the head's status (``live``,
``owned``, ``succ_valid``, ``succ``) combinationally at T2 and park on an
owned head, and the park (``trk_park_t``) records the snoop's slot and
opcode in the head tracker. A tracker holds at most one parked snoop, because
the engine presents one snoop per line at a time.

Tracker op register
-------------------

The slice offers its op from the registers below. None of them has a load
enable from the arbiter's grant, because the grant arrives late in the cycle,
from the snoop presented to the bank through the slice's address compare and
the arbiter.

=============  ==============================================================
Register       Loaded in every cycle with
=============  ==============================================================
``held_q``     the offered op, raised or displaced as described below, or the
               pick when no op is offered
``next_q``     the pick, which leaves out the tracker of the offered op
``taken_q``    the grant of the offered op
=============  ==============================================================

The offered op is ``next_q`` in the cycle after a grant and ``held_q``
otherwise. A pick is offered in the cycle after it is made, whether the
stage was empty or its op was granted, so ops can be granted in every cycle
and no op is offered later than from a single op register. A pick made in a
cycle in which the offered op is not granted is dropped and made again. The
grant reaches only ``taken_q``, the tracker table, which marks the granted
tracker ``TrkComplete`` at the next edge, and the count of the write replay
rule. A round-robin pointer moves when its pick is offered. The op stage is
not on the path of a read hit, so an idle hit still takes the 7 cycles of the
section on stages.

The slice picks in the order below.

=====  ===================================================================
Order  Candidate
=====  ===================================================================
1      displaced completion, until it is granted
2      completion with a parked snoop, oldest first
3      other completion, round robin
4      replay, round robin
=====  ===================================================================

Displaced completions
---------------------

An offered op that is not urgent can wait for a long time, because snoops
take every grant ahead of replays and, while the bank's snoop queue holds
more than 8 snoops, ahead of completions, and a read replay also waits for a
landing credit of its port. An urgent completion of another tracker must not
wait behind it. When an urgent completion is pending in the slice and the
offered op is neither urgent nor granted, ``held_q`` takes the urgent
completion in place of the offered op. The displaced op goes back to its
tracker, whose state the op stage never changes. This is the one exception
to the rule that an internal request is held until ready. Its payload changes
only to an urgent completion, and the arbiter and the pipeline take an op
only in the cycle of its grant, so neither can see the change. An urgent
completion therefore waits at most one cycle for the op stage, and then only
for a bubble at A, because it has the highest priority at the arbiter and
needs no credit.

The displacing completion always belongs to another tracker, because the
pick skips the tracker of the offered op. An offered completion whose own
tracker gets a parked snoop is raised to urgent in place instead. The park
shows in the slice's table in the cycle after the snoop parks, and the raised
op is offered from the cycle after that. The raise goes ahead of a
displacement. A completion displaced in the cycle its own snoop parks, before
the park shows in the table, goes back to its tracker and is picked again as
urgent.

A displaced completion is owed 10 turns, one for each of the 9 offers that
the loss budget below can take from it (3 snoops, 2 tag writes and 4 fill
stalls) and one for the offer that is granted. While it is owed a turn it is
picked ahead of every other candidate, so it is offered again in the cycle
after the grant of each urgent completion that displaces it. It ranks as a
completion at the arbiter, and each further displacement uses one turn.
While the bank's snoop queue holds 8 snoops or fewer the turns do not run
out, so the completion keeps its turn until it is granted. After its last
turn it is an ordinary candidate. A displaced replay is owed no turn.

A displaced completion is granted at most 19 cycles after the cycle in which
it is first displaced (the first cycle in which another op is offered in its
place), provided the bank's snoop queue holds no more than 8 snoops in any of
those cycles. While it waits, only it and urgent completions are offered, so
no port request, flush op or replay is granted. The cycles of the wait are
counted below.

* Each urgent completion is granted in the first cycle without a bubble.
* At each of its own offers the completion is granted unless a snoop or a
  bubble takes the cycle. The snoop count of the arbiter is held across
  urgent grants, so at most 3 snoops take its offers before it gets the slot.
* Its bubbles are at most two tag writes of ops granted before the
  displacement and one fill stall in every five cycles.

A loss at one of its offers costs two cycles, the lost offer and the grant of
the urgent completion that displaces it again. A bubble at an urgent offer
costs one. The worst case puts every loss at its own offers, so with the
first urgent grant, 3 snoops, 2 tag writes and F fill stalls the completion
is granted 1 + 2 x (3 + 2 + F) = 11 + 2F cycles after its displacement. Its
offers lie between the first cycle, an urgent offer, and the cycle of its
grant, so a wait of W cycles leaves W - 1 cycles for its fill stalls and at
most one in five of them. F = 4 is the largest count that fits, and it gives
a wait of 19 cycles. While the
queue holds more than 8 snoops, no completion without a parked snoop is
granted, displaced or not, and each offer of the displaced completion that
is owed a turn goes to a snoop. A concurrent assertion in the arbiter checks
the bound.

The turns cost the bank's completions with a parked snoop the completion's
own grant and at most 3 snoop grants while the queue holds 8 snoops or
fewer. An offer that is not granted goes to a snoop or is a bubble, and a
bubble would have held an urgent completion as well. While the queue holds
more than 8 snoops, each turn gives a queued snoop a grant ahead of the
urgent completions, so the turns cost them at most 10 grants. A completion is
offered in place of urgent completions only when none is pending, so a run
of urgent completions meets at most one displaced completion at its start,
and it costs one cycle when no snoop waits in the bank's queue.

Order of parked trackers
------------------------

Trackers with a parked snoop are served oldest first, both at the resend
pick and at the op pick, so that the snoop whose budget started first is
answered first. A tracker's age starts in the first cycle in which the
slice's table shows both a parked snoop and every GO and half the tracker
waits for as arrived: its GO and every half taken from H2D Data for a
request, or its replay result for a write that replayed on E or M. A half
counts from the cycle after it is taken from its lane, before it is written,
and a park counts from the cycle after it is recorded. The age ends when the
tracker's op is granted. Trackers whose ages start in the same cycle are
served in index order.

A snoop's budget starts at the later of its acceptance and the last GO or
half its tracker waits on, and the age follows the later of its park and
that last GO or half. The two orders therefore agree except for a snoop that
parks after its tracker's data is in. Its age starts one cycle after its park
and so 6 cycles after its acceptance when it meets an empty bank queue (the
presentation path of the section on the snoop bound). It can then be served
after a tracker whose budget started up to 6 cycles after its own, and it
never passes a tracker whose budget started before its acceptance. A tracker
without a parked snoop has no age, so a stream of snoops on trackers whose
data came in long before cannot pass a younger tracker whose snoop is
already parked.

The lag costs the late snoop itself. It can be answered up to 6 cycles
later, counted from its acceptance, than a snoop whose budget starts with
its tracker's age, and later still when it waits in the bank's queue before
it parks. Among budgets that start three per cycle this comes to 41 to 43
cycles, above the limit of 40 like the three-per-cycle row of the snoop
bound. Carrying each snoop's acceptance order from the snoop engine with
the park would remove the lag.

The ages are kept in a 64 x 64 matrix of flops. In every cycle in which a
tracker has no age, its row is loaded with the set of trackers that have
one, and its column is cleared in every row. The oldest candidate is the one
that no other candidate precedes, which takes one AND-OR level of 64 inputs
per tracker and no compare of counters.

Flush range flag
----------------

Each slice gives the flush engine one flag, ``inrange_live``, that must be
high in every cycle in which a live tracker of the slice will install a line
inside the active flush range. The flag may also be high when no such
tracker exists, because the slice refreshes its per-tracker range bits one
entry per cycle. For the first 64 cycles of a flush it is held high, and it
may stay high for up to 2 cycles after the last such tracker retires. It is
low from the cycle after a flush ends. The flag is registered, so it is
still low in the first cycle of a flush, and the flush engine does not read
it before its set walk has finished. An allocation inside the range raises
it from the cycle after the allocation.

Pipeline and snoop engine
-------------------------

The engine presents the head of each bank's queue. Every slot owns one line
of the snoop data buffer, so presentation never waits for a buffer line. At
T2 the pipeline returns the result: the response, whether data follows from
the cache or from a victim entry, or a park. A parked snoop stays in its slot
until the completion of its tracker reaches T2. That completion returns the
snoop's result for the parked slot, taken from the state it has just
installed, by the snoop table. When the result carries data the completion's
data op sends the written line (or, for an ownership read installed in M,
the line read from its way) to the slot's buffer line at D2. The engine then
sends the response and the data and frees the slot, which returns an H2D
Request credit.

Pipeline and victim buffer
--------------------------

Each bank searches the victim buffer combinationally with its registered T1
address. The buffer offers four distinct free entries, one per bank. A bank
keeps its offered entry until it allocates it at T2, and then gets another
from the free entries offered to nobody. The line follows from the data
array two cycles later. The entry sends CleanEvict (E) or DirtyEvict (M),
answers WritePull with the line and all 64 byte enables, and frees on Cmp
with a release pulse. A snoop answered from an entry with data has the line
copied from the entry into its slot's buffer line in the cycle after its T2,
so a later release of the entry cannot change the data it sends. On D2H
Data, snoop data has strict priority over pull data.

A bank that refuses a port request or a flush op for want of a victim entry
pulses ``vb_want``. The buffer keeps a want flag per bank, which lasts until
the bank allocates an entry or 64 cycles pass with no further refusal from
it. Free entries go to wanting banks without an offer first, in round-robin
order. When none is left, a wanting bank takes the entry offered to a bank
that does not want one. A held entry is offered only to its bank. The bank
kicks its retry lists when an entry is offered to it after a refusal,
so the refused request finds its entry held. An entry can be offered in the
cycle after the want pulse, so a bank may hold it unused for all 64 cycles of
its want. A concurrent assertion checks that a bank never holds an unused
entry with its want flag set for more than 64 cycles.

Ownership Reads
===============

Each port has a bit in ``PORT_CTRL``, reset to 0. An allocating read burst
accepted while its port's bit is set carries ``own`` in every line request,
and a miss then sends RdOwn instead of RdShared. The bit is sampled at AR
acceptance, so a change affects only bursts accepted afterwards. GO-E
installs E, GO-M installs M, and GO-I completes the read with SLVERR and
installs nothing. GO-S is illegal for RdOwn and is logged and completed as
GO-I. A read that hits S, E or M is served as a hit and keeps the line's
state, and a chained ownership read that replays on a valid line is served
the same way. A non-allocating read is unaffected. Like every read, an
ownership read that got GO-I or the illegal GO-S completes only after both
halves have arrived.

The halves of an ownership read go to the data macros and the read buffer
like those of RdShared, and the completion waits only for them to be written
and taken into the port's landing registers, never for the AXI master to
take R beats. A snoop that meets an ownership read after its GO and before
its completion parks on it, as on a write, and the completion answers it from
the installed state: RspSHitSE or RspIHitSE for E, and for M the forwarded
line read from the way. A later write hit on the E line commits at once and
sets M with no message. E lines leave by CleanEvict, through eviction or a
flush, and snoops on E victim entries are answered by the victim table.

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

Under load the wait in the bank queue is added. The pipeline costs that
remain while snoops wait are listed below.

=============================================  ===============================
Op                                             Cost in bank cycles
=============================================  ===============================
snoop answered from the state or a victim      1 (state row only)
snoop parked at presentation                   0
snoop parked at T2 (its tracker's op was       1
between A and T2 when it was presented)
completion answering a parked snoop            1 (state row, whole line write
                                               or read, no tag write)
ordinary completion, commit line holder        1, one grant in four, none
                                               while more than 8 snoops wait
fill stall                                     at most 2 in any 12 cycles,
                                               as one pair
port request, flush op, replay                 none granted while snoops
                                               wait, but one granted just
                                               before can leave a tag write
                                               or merge bubble
=============================================  ===============================

No completion merges, so every completion costs one cycle. While the queue
holds 8 snoops or fewer, completions take one grant in four, and fill stalls
take at most 2 cycles in 12. The queue of 8 needs 11 grants, 8 snoops and up
to 3 completions (one may take its turn as the wait begins), which 15 cycles
give even with 4 fill stalls among them, so it drains in 15 cycles and the
snoop is answered within 12 + 15 = 27 cycles.
Loads of writes that replayed on E or M delay a host half of lane 0 by at most
one cycle and cause no fill stall (see the section on the fill queue).

While the queue holds more than 8 snoops, only urgent completions take grants
besides snoops, and each of them answers a parked snoop that took no grant of
its own. With all 32 slots occupied, at most 31 other slots lie ahead of any
snoop. At least 7 of them are already past T2 or still in the ingress stages
(0.8 x 9 cycles), so at most 24 grants lie ahead. With only fill stalls left
the bank serves at least 24 grants in any 30 cycles, which hold at most 6 fill
stalls, so a snoop waits at most 30 cycles in the queue, is answered after
about 30 + 9 = 39 cycles, and one tag write or merge bubble granted just
before the queue formed brings it to 40. The bound holds with no margin. The
rare snoop that parks at T2 because its tracker's op was in flight adds one
grant.

A partial port write that misses leaves two bubbles, its merge bubble in the
cycle after A and its tag write at T2. One such write granted just before
the queue formed leaves both inside the wait, so the full queue misses the
bound by one to two cycles.

A parked snoop's budget starts at the last GO or half its tracker waits on,
or at the snoop's acceptance if that is later. The path of a write tracker
from its last half to the response, with the port idle, is listed below.

=====  ==================================================================
Cycle  Event
=====  ==================================================================
0      last half taken from H2D Data
1      table shows every half arrived, resend picked
2      resend request offered and taken by the port
3, 4   port reads the line from its write buffer
5      commit line loaded and halves written, completion picked
6      completion offered and granted, A
8      T2, result to the snoop engine
10     D2H Response
=====  ==================================================================

The completion is picked only once the fill queue's done pulses show every
half written, so L is the later of the resend path and the fill write, which
is the resend path while the fill queue keeps up. An ownership read needs the
fill write and its port's landing instead of the resend and takes no longer
while its macros are free, so the figure for a single parked snoop (L) is 10
cycles. A last half of an ownership read that waits for its macro adds its
wait in the fill queue. While port ops keep that macro busy, the fill hold
stops them and the wait is bound F3, at most 5 + k cycles with k halves of
the macro ahead (three halves ahead give under 30 cycles in all). While
snoops, completions or replays keep it busy in every cycle, only the fill
stall pairs free it, at one or two halves per pair, and the snoop bound does
not hold (the open cases of the fill queue section). A busy
port and a plain request of the slice offered ahead delay the resend handshake
by at most 7 cycles more (see the section on write resend), so a single
waiting snoop is answered within about 17 cycles of its budget start, plus at
most 4 for fill stalls and tag write bubbles.

Completions with a parked snoop are served oldest first and take every grant
of the bank except fill stalls, and the commit lines do not limit them. The
youngest of n parked trackers of one bank whose budgets start within w cycles
is therefore answered about L + (n - 1) + B + X - w cycles after its budget
starts. B is the number of fill stalls in the run. X covers two costs at
the start of a run of parked completions: a plain resend request that the
slice offers ahead of the first parked tracker is raised and taken in the next
cycle (1), and a displaced completion takes one grant (1, because no snoop
waits in the queue when every slot is parked). A snoop accepted after its
tracker's data is in starts its tracker's age 6 cycles after its budget, so it
is counted among the n of every tracker whose budget starts up to 6 cycles
after its own.

Budgets in one bank start at most three per cycle (a GO and a last half on
each lane). The figures for 32 snoops parked in one bank are listed below.

=========================================  ==  =  =  ======
Budgets start                              w   B  X  Cycles
=========================================  ==  =  =  ======
one per cycle, last halves back to back    31  8  2  20
two per cycle, a GO and a last half on     15  8  2  36
the other lane, or last halves on both
lanes
three per cycle                            10  8  2  41
=========================================  ==  =  =  ======

The completions run back to back from the first grant, so B counts the fill
stalls of the whole run, n - 1 + B cycles long, at most 2 in any 12 cycles.
The bound is missed by 1 cycle when three budgets start in every cycle for 10
cycles and the run holds four pairs of fill stalls.

Snoops accepted after their trackers' data is in are ordered by their parks.
When they are accepted one per cycle on 31 trackers of one bank whose data
came in before the budget of a 32nd tracker started, the first of them
parks 5 cycles after its acceptance and its age starts a cycle later, so
every one of them is younger than the 32nd tracker. The figures of this case
are listed below, with the port idle and the fill stalls at one in five
cycles.

=============================================  ================  ======
Snoop                                          Counted from      Cycles
=============================================  ================  ======
on the 32nd tracker, served first              its last half     15
                                               (L + X + B,
                                               10 + 2 + 3)
last of the 31, served in acceptance order     its acceptance    25
at one completion per cycle                    (6 + 9 + X + B,
                                               6 + 9 + 2 + 8)
=============================================  ================  ======

The 9 cycles of the second row are the path of the cycle table from the
resend pick to the response, which starts in the cycle the age starts. Its B
counts the fill stalls in the 36 cycles from the first park to the grant of
the last completion.

A chained write that replayed on a line in E or M waits on no GO or half, so
the budget of a snoop parked on it starts at the snoop's acceptance. The snoop
is presented 5 cycles after acceptance (FIFO, slot and queue entry,
presentation register), and it parks only on a tracker that already owns the
line, which is the case from the cycle after the replay's T2. From that cycle
the tracker needs the resend round trip, about 10 cycles to its completion's
T2, and the response leaves 2 cycles later. Its completion costs one cycle
like every other, so 32 snoops accepted back to back and parked on such
trackers in one bank fall behind only by fill stalls, about 6 cycles. The
last is answered about 5 + 1 + 10 + 2 + 6 = 24 cycles after its
acceptance. The resend of such a tracker can also wait behind a plain
request of its slice, and a single such snoop is then answered about
5 + 1 + 10 + 2 + 7 = 25 cycles after its acceptance, plus at most 5 for fill
stalls. A snoop that meets the line after its predecessor retired but before
the replay's T2 finds a head without ownership and is answered from the
stable state, so it never waits on the replay, which is a device request.

Forwarded data leaves D2 two cycles after T2 and is sent within 3 cycles of
its response, inside the limit of 8. Data from a victim entry is read from
the buffer registers directly and takes the same time.

Block Proofs
============

The block proofs check small blocks against reference models with
SymbiYosys. Each proof has a checker that drives the block from free inputs,
constrains them by the rules of the block's neighbors and holds the
reference state. A proof in prove mode holds for every cycle after reset. A
bounded check holds only for the stated number of cycles after reset and is
marked as such. A proof that ends undecided or runs past its time limit
counts as failed. The proofs are listed below.

===================  ==========================================  ==================  ================
Block                Property                                    Sizes               Engine, depth
===================  ==========================================  ==================  ================
``hwd_fifo``         matches a reference queue in count, ready,  depths 3 and 4      abc pdr,
                     valid and head                                                  unbounded
``hwd_rr_arb``       one-hot grant to a requester, a held        4 requesters        abc pdr,
                     request is granted after at most three                          unbounded
                     grants to others
``hwd_credit_tx``    credit count matches a reference count      widths 8 and 3      abc pdr,
                     and never wraps                                                 unbounded
``hwd_credit_rx``    credits out never exceed the entries, no    depths 16 and 3     abc pdr,
                     returned credit is lost                                         unbounded
``hwd_trk_ffs``,     pick matches a bit scan                     widths 64 and 8     abc pdr,
``hwd_trk_rr``                                                                       unbounded
``hwd_axi_bank_q``   requests at the bank never exceed the       4 retry slots,      smtbmc yices,
                     retry slots, every refusal finds a slot     2 address bits,     bounded to 12
                                                                 16 buffer indices   cycles
``hwd_victim_buf``   with its offers, every allocated line gets  small size,         abc pdr,
                     one eviction request, one pull line with    3 address bits      unbounded
                     the enables the snoop rule gives and one
                     release, offers name free entries, each
                     to one bank, and the live count matches a
                     reference count
``hwd_axi_port``     per ID, R bursts follow AR order with       small size, 2 IDs,  abc bmc3,
                     contiguous beats and last on the final      bursts of 1 or 2    bounded to 12
                     beat, and B follows AW order once all W     beats, lines        cycles
                     beats are in                                starting in bank 0
``hwd_snoop_eng``    no response without an accepted snoop and   4 slots,            smtbmc yices,
                     none twice, a slot keeps its snoop until    3 address bits      k-induction at
                     the response and is returned as a credit                        depth 4,
                     only after it                                                   unbounded
``hwd_snoop_eng``    with D2H Response ready in every cycle, a   4 slots,            smtbmc yices,
                     snoop's response is sent at most 5 cycles   3 address bits      k-induction at
                     after its result, which for a parked snoop                      depth 4,
                     is its tracker's completion                                     unbounded
``hwd_trk_slice``    a tracker is live from its allocation to    4 trackers,         smtbmc yices,
                     its retire, a free entry is offered only    2 lines             k-induction at
                     while free, and no op is granted after                          depth 4,
                     its completion                                                  unbounded
``hwd_trk_slice``    no two live trackers of one line both own   4 trackers,         smtbmc yices,
                     it, and a chained tracker is granted an op  2 lines             k-induction at
                     only after every tracker allocated ahead                        depth 4,
                     of it on the line has retired                                   unbounded
===================  ==========================================  ==================  ================

The bank queue check is bounded because induction starts from list states
that reset never reaches, and the checker does not yet carry the invariants
that exclude them. Twelve cycles are enough for every retry list to fill and
drain once.

The port check watches one ID, chosen freely at reset, and gives every line
of a burst one tag bit taken from its address above the 4 KiB page. The banks
return that bit in every data bit of the line and as the error bit of a
write, so a burst returned or answered out of turn shows a wrong tag in R
data or in the B response. The check is bounded because its invariant would
have to tie the reference queues to the per-ID lists inside the port, and
abc pdr does not find one within the time limit. Twelve cycles are enough
for a line of the second burst of an ID to reach the port ahead of the line
of the first, and for two R bursts or two B responses of one ID to return.
Payload registers without reset start at zero in this check, so that the
address bits held at zero drop out of the model. Resend requests are not
driven, because they read the write buffer only and change no order.

The snoop engine and the tracker slice are read in the small configuration
of the product RTL. Their checkers hold invariants that tie the checker's
reference state to the block's registers (slot counts, the op stage, chain
links and allocation order). These are proved along with the properties and
make them inductive at depth 4, which abc pdr does not reach within the time
limit. The snoop engine checker marks one accepted snoop, chosen freely, with
its own UQID, and the other snoops share a second UQID. The engine only
echoes the UQID, so no behavior is lost. Data payloads are constant in both
checkers because no property depends on them.

The neighbors are modeled as follows. The bank returns a result only for a
slot whose op it has taken or whose snoop is parked, and sends snoop lines
only to slots that wait for cache data. The pipeline allocates only the
offered tracker, chains a request to a line whose trackers hold a way on the
head of that line, and gives a chained request a way. It sends a retire or
replay result only for a tracker whose op it has taken, and parks snoops only
on trackers that have GO. The flush range is inactive, and commit lines are
loaded only once they are reserved. Every other input, including the grants,
the H2D Response and Data messages and the ready signals, is free.

The response time proof covers the engine's part of a waiting snoop's
budget, from the completion's result at T2 to the response, and assumes that
D2H Response is ready in every cycle. Every cycle that passes over a waiting
response loads an older one, so the bound is one cycle per slot and one for
the output register, which is 33 cycles at the full size. An assertion in
the engine checks the bound at the full size in every simulation, counting
only the cycles in which the output register could take a response.

Every block proof was made to fail by one wrong line planted in a copy of
the block, never in the product sources.

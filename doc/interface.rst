=====================================
Holywood-DCOH Interface Specification
=====================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

Holywood-DCOH is the device coherency engine of a CXL Type 2 accelerator.
It keeps a 1 MiB cache of host memory in MESI state, serves four AXI4 slave
ports from it, and exchanges coherence traffic with the host over the six
CXL.cache channels (D2H and H2D Request, Response and Data). The link layer,
flit packing and PHY are outside the block. Every channel is seen here as a
valid strobe with a payload and a link-layer credit signal.

The block implements a subset of the CXL.cache transaction layer. Device
requests are RdCurr, RdShared, RdOwn and RdOwnNoData, evictions use
CleanEvict and DirtyEvict with the WritePull and Cmp write flow, and the host
may snoop with SnpData, SnpInv and SnpCur. Message fields and opcode values are
the block's own packed encodings. Mapping them onto the encodings of the
Compute Express Link Specification is a job of the link layer.

The fixed figures of the block are listed below.

===========================  ==============================================
Item                         Value
===========================  ==============================================
Clock                        one clock, 384 MHz
Host byte address            52 bits
Line                         64 bytes, two 32-byte halves
Capacity                     16,384 lines (4 banks, 256 sets, 16 ways)
AXI4 slave ports             4, 256-bit data, 4-bit ID, 52-bit address
Device request trackers      256 (64 per bank)
Snoop slots                  32
Victim buffer                16 lines
Read and write buffers       64 lines each, per port
H2D ingress FIFOs            Request 32, Response 32, Data 2 lanes of 32
APB register port            APB3, 12-bit address, 32-bit data
===========================  ==============================================

These are the product sizes. The small build defined by ``HWD_SMALL`` has 4
sets, 4 ways, 4 trackers per bank, 4 snoop slots, 4 victim entries and 8
buffer lines per port, with the same line, port and message widths. Its
snoop figures are given where they differ (section on H2D channels).

Addressing
----------

Inside the block every address is a line address (byte address bits 51:6).
The line address selects bank, set and tag as shown below.

=========  ====================  ==================
Field      Line address bits     Byte address bits
=========  ====================  ==================
Bank       1:0                   7:6
Set        9:2                   15:8
Tag        45:10                 51:16
=========  ====================  ==================

Consecutive lines therefore rotate over the four banks. Every line of host
memory may be cached. There is no address decoding and no DECERR response.

Byte order
----------

Byte ``i`` of a line is ``data[8*i+7:8*i]`` of any 512-bit line field, and
``be[i]`` is its byte enable. Half 0 holds bytes 0 to 31 and half 1 holds
bytes 32 to 63, each with byte ``j`` of the half at ``data[8*j+7:8*j]``. On
AXI the 256-bit beat carries the byte at address ``A`` on lane ``A[4:0]``, so
half 0 of a line is the beat at the line's first 32 bytes.

Clock and Reset
===============

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. Every port, the APB port included, is synchronous to ``clk_i``.
Assertion of ``rst_ni`` takes effect at once. Its release passes through a
two-stage synchronizer. The first rising edge of ``clk_i`` that samples
``rst_ni`` high is the synchronizer's first, the logic leaves reset on the
second, and the cycle after that edge is the first cycle out of reset. Inputs
presented before the first cycle out of reset have no effect.

Effect of a reset
-----------------

A reset of the block is a reset of its CXL.cache interface and of its four
AXI4 ports. The link layer and every AXI master must be reset with it.
The reset has these effects:

* Every tracker, snoop slot, victim entry and retry list entry is dropped, and
  no message is sent for any of them afterwards.
* The cache contents are lost, dirty lines included, and no eviction is sent
  for them.
* Outstanding AXI bursts get no R or B response.
* The D2H credit counters return to zero and the host's H2D credits are
  considered spent, so the link layer restarts credits in both directions.
* Every register returns to its reset value (section on the register map),
  which clears the error log and any flush in progress.

A reset with all 256 trackers live is legal and leaves no trace other than
the above. A message that the host sends afterwards for a transaction of
the old session is an error of the current one (section on errors).

Array initialization
--------------------

After reset every bank writes every set of its tag and state arrays to
invalid, one set per cycle. ``STATUS.init_done`` is set when all four banks
have finished. The port behaviour during and after initialization is listed
below.

=========================  ==================================================
Port                       While in reset or array initialization
=========================  ==================================================
AXI AR, AW, W              ready low, no transfer accepted
AXI R, B                   valid low
D2H Request, Response,     valid low. Credit pulses are counted from the
Data                       first cycle out of reset
H2D credit outputs         low. The first credit pulses follow init done
H2D message inputs         the host holds no credit, so any message is a
                           credit error (and is ignored while in reset)
APB                        ``pready`` low while in reset, so an access
                           phase waits. Transfers complete from the first
                           cycle out of reset
``irq_o``                  low
=========================  ==================================================

The first cycle after initialization comes 257 cycles after the first cycle
out of reset (the number of sets plus one, so 5 cycles in the small build
defined by ``HWD_SMALL``). In that cycle ``STATUS.init_done`` reads 1, the AXI
ready signals may rise, and the H2D credit return starts. The block
then returns the full depth of each H2D FIFO as credit pulses, one pulse per
cycle on each credit output: 32 on ``h2d_req_credit_o``, 32 on
``h2d_rsp_credit_o`` and 32 on each bit of ``h2d_data_credit_o``. An AXI
address or data beat presented in that first cycle is accepted normally once
its ready is high. A flush started by software during initialization begins
its walk when initialization ends.

Ports
=====

All ports are synchronous to ``clk_i``. Struct types are those of the
package ``hwd_pkg`` and are defined in the section on message formats.

Clock, reset and interrupt
--------------------------

The clock, reset and interrupt pins are listed below.

============  =====  =====  ==============================================
Port          Dir    Width  Description
============  =====  =====  ==============================================
``clk_i``     in     1      block clock, 384 MHz
``rst_ni``    in     1      asynchronous reset, active low
``irq_o``     out    1      interrupt, active high, level, registered
============  =====  =====  ==============================================

AXI4 slave ports
----------------

Each of the four AXI4 slave ports is given as bit ``p`` (or element ``p``)
of the vectors below.

====================  =====  ============  =================================
Port                  Dir    Type          Description
====================  =====  ============  =================================
``axi_ar_valid_i``    in     ``[3:0]``     AR valid
``axi_ar_ready_o``    out    ``[3:0]``     AR ready
``axi_ar_i``          in     ``axi_ax_t``  AR payload
``axi_aw_valid_i``    in     ``[3:0]``     AW valid
``axi_aw_ready_o``    out    ``[3:0]``     AW ready
``axi_aw_i``          in     ``axi_ax_t``  AW payload
``axi_w_valid_i``     in     ``[3:0]``     W valid
``axi_w_ready_o``     out    ``[3:0]``     W ready
``axi_w_i``           in     ``axi_w_t``   W payload
``axi_r_valid_o``     out    ``[3:0]``     R valid
``axi_r_ready_i``     in     ``[3:0]``     R ready
``axi_r_o``           out    ``axi_r_t``   R payload
``axi_b_valid_o``     out    ``[3:0]``     B valid
``axi_b_ready_i``     in     ``[3:0]``     B ready
``axi_b_o``           out    ``axi_b_t``   B payload
====================  =====  ============  =================================

D2H channels
------------

The three device-to-host channels are listed below. A message is sent as a
one-cycle valid pulse and is never held or repeated.

======================  =====  ===============  ===========================
Port                    Dir    Type             Description
======================  =====  ===============  ===========================
``d2h_req_valid_o``     out    1                request sent this cycle
``d2h_req_o``           out    ``d2h_req_t``    request message
``d2h_req_credit_i``    in     1                one credit returned
``d2h_rsp_valid_o``     out    1                snoop response sent
``d2h_rsp_o``           out    ``d2h_rsp_t``    response message
``d2h_rsp_credit_i``    in     1                one credit returned
``d2h_data_valid_o``    out    1                data line sent
``d2h_data_o``          out    ``d2h_data_t``   data message
``d2h_data_credit_i``   in     1                one credit returned
======================  =====  ===============  ===========================

H2D channels
------------

The three host-to-device channels are listed below. H2D Data has two lanes,
each with its own valid and credit.

======================  =====  =====================  ======================
Port                    Dir    Type                   Description
======================  =====  =====================  ======================
``h2d_req_valid_i``     in     1                      snoop arrives
``h2d_req_i``           in     ``h2d_req_t``          snoop message
``h2d_req_credit_o``    out    1                      one credit returned
``h2d_rsp_valid_i``     in     1                      response arrives
``h2d_rsp_i``           in     ``h2d_rsp_t``          response message
``h2d_rsp_credit_o``    out    1                      one credit returned
``h2d_data_valid_i``    in     ``[1:0]``              half arrives on lane
``h2d_data_i``          in     ``h2d_data_t [1:0]``   half per lane
``h2d_data_credit_o``   out    ``[1:0]``              one credit per lane
======================  =====  =====================  ======================

APB
---

The register port is APB3 on ``clk_i``. The signals are listed below.

=====================  =====  =====  ======================================
Port                   Dir    Width  Description
=====================  =====  =====  ======================================
``apb_psel_i``         in     1      select
``apb_penable_i``      in     1      access phase
``apb_pwrite_i``       in     1      write
``apb_paddr_i``        in     12     byte address
``apb_pwdata_i``       in     32     write data
``apb_prdata_o``       out    32     read data
``apb_pready_o``       out    1      low while in reset, else high
``apb_pslverr_o``      out    1      unmapped address
=====================  =====  =====  ======================================

Out of reset a transfer completes in its access phase, with no wait state,
and its read data and ``apb_pslverr_o`` are those of that cycle.
``apb_paddr_i[1:0]`` is ignored.
An access to an address that is not in the register map completes with
``apb_pslverr_o`` high, reads 0 and has no effect.

Message Formats
===============

Every message is a packed struct of ``hwd_pkg``. Fields are listed from the
most significant bit down, with their bit positions in the packed vector.

D2H Request
-----------

``d2h_req_t`` is 58 bits wide and has the fields below.

===========  =======  ========  ============================================
Field        Bits     Type      Meaning
===========  =======  ========  ============================================
``opcode``   57:55    3 bits    ``d2h_req_op_e``
``cqid``     54:46    9 bits    device request identifier
``addr``     45:0     46 bits   line address
===========  =======  ========  ============================================

The request opcodes are listed below with the CQID they carry.

==================  =====  ==========================================
Opcode              Value  CQID
==================  =====  ==========================================
``D2hRdCurr``       1      tracker, 0 to 255
``D2hRdShared``     2      tracker, 0 to 255
``D2hRdOwn``        3      tracker, 0 to 255
``D2hRdOwnNoData``  4      tracker, 0 to 255
``D2hCleanEvict``   5      victim entry, 256 to 271
``D2hDirtyEvict``   6      victim entry, 256 to 271
==================  =====  ==========================================

A tracker CQID is ``{bank, index}`` with the bank in bits 7:6 and the tracker
index in bits 5:0 (bit 8 is 0). The bank is always the bank of the request's
line address. A victim CQID is 256 plus the entry index. Value 0 is not used
as an opcode.

D2H Response
------------

``d2h_rsp_t`` is 15 bits wide and has the fields below.

===========  =======  ========  ============================================
Field        Bits     Type      Meaning
===========  =======  ========  ============================================
``opcode``   14:12    3 bits    ``d2h_rsp_op_e``
``uqid``     11:0     12 bits   UQID of the snoop, echoed
===========  =======  ========  ============================================

The response opcodes are listed below.

==============  =====  =================================================
Opcode          Value  Meaning
==============  =====  =================================================
``RspIHitI``    0      line not held, state I
``RspVHitV``    1      line held, state unchanged
``RspIHitSE``   2      line was S or E, now I
``RspSHitSE``   3      line was S or E, now S
``RspSFwdM``    4      line was M, data follows, now S
``RspIFwdM``    5      line was M, data follows, now I
``RspVFwdV``    6      line is M, data follows, state unchanged
==============  =====  =================================================

D2H Data
--------

``d2h_data_t`` is 588 bits wide and carries a whole line. Its fields are
listed below.

===========  ========  ========  ==========================================
Field        Bits      Type      Meaning
===========  ========  ========  ==========================================
``uqid``     587:576   12 bits   UQID of the snoop or of the WritePull
``be``       575:512   64 bits   byte enables
``data``     511:0     512 bits  line data
===========  ========  ========  ==========================================

Forwarded snoop data always has all 64 byte enables set. Write pull data has
all 64 set, or none when a snoop took the victim entry first.

H2D Request
-----------

``h2d_req_t`` is 60 bits wide and has the fields below.

===========  =======  ========  ============================================
Field        Bits     Type      Meaning
===========  =======  ========  ============================================
``opcode``   59:58    2 bits    ``h2d_req_op_e``
``uqid``     57:46    12 bits   host identifier, echoed in the response
``addr``     45:0     46 bits   line address
===========  =======  ========  ============================================

The snoop opcodes are ``SnpData`` (0), ``SnpInv`` (1) and ``SnpCur`` (2).
Value 3 is reserved and must not be sent. The response to it is not
specified.

H2D Response
------------

``h2d_rsp_t`` is 25 bits wide and has the fields below.

===========  =======  ========  ============================================
Field        Bits     Type      Meaning
===========  =======  ========  ============================================
``opcode``   24:23    2 bits    ``h2d_rsp_op_e``
``state``    22:21    2 bits    ``mesi_e``, GO state
``cqid``     20:12    9 bits    CQID of the device request or eviction
``uqid``     11:0     12 bits   host identifier (WritePull)
===========  =======  ========  ============================================

The response opcodes are ``H2dGo`` (0), ``H2dWritePull`` (1) and ``H2dCmp``
(2). The GO states are ``MesiI`` (0), ``MesiS`` (1), ``MesiE`` (2) and
``MesiM`` (3). The ``state`` field is ignored for WritePull and Cmp. Opcode 3
is not used and is logged as ``ErrRspCqid``.

H2D Data
--------

``h2d_data_t`` is 266 bits wide and carries one half line. Its fields are
listed below.

===========  ========  ========  ==========================================
Field        Bits      Type      Meaning
===========  ========  ========  ==========================================
``cqid``     265:257   9 bits    tracker CQID of the read
``half``     256       1 bit     0 for bytes 0 to 31, 1 for bytes 32 to 63
``data``     255:0     256 bits  half line data
===========  ========  ========  ==========================================

AXI payloads
------------

The AXI payload structs are listed below. ``axi_ax_t`` is used for both AR
and AW.

=============  ====  =========================================================
Struct         Bits  Fields, most significant first
=============  ====  =========================================================
``axi_ax_t``   77    ``id`` 4, ``addr`` 52, ``len`` 8, ``size`` 3, ``burst``
                     2, ``lock`` 1, ``cache`` 4, ``prot`` 3
``axi_w_t``    289   ``data`` 256, ``strb`` 32, ``last`` 1
``axi_r_t``    263   ``id`` 4, ``data`` 256, ``resp`` 2, ``last`` 1
``axi_b_t``    6     ``id`` 4, ``resp`` 2
=============  ====  =========================================================

The burst types are ``AxiBurstFixed`` (0), ``AxiBurstIncr`` (1) and
``AxiBurstWrap`` (2). The responses are ``AxiRespOkay`` (0),
``AxiRespExOkay`` (1), ``AxiRespSlvErr`` (2) and ``AxiRespDecErr`` (3). The
block returns only OKAY and SLVERR.

Link Channels and Credits
=========================

D2H channels
------------

Each D2H channel has an 8-bit credit counter that is zero after reset. Each
cycle with the credit input high adds one credit, and each message sent uses
one. A message is sent only when a credit is held, so a channel with no
credit simply holds its messages inside the block. The link layer must not
hold more than 255 credits of one channel outstanding at the block. A credit
pulse and a message in the same cycle are both counted. The credit of a pulse
in cycle ``t`` can be used by a message in cycle ``t+2`` or later.

The channels differ in what they may wait on. D2H Request may be held back
by the host for any length of time. The block keeps serving hits and snoops
while it waits. D2H Response and D2H Data wait on their own credits only and
never on another transaction. On D2H Data, snoop data is sent ahead of write
pull data when both are ready.

The D2H channels are not ordered with each other. A request for a line can
reach the host before the response of a snoop that took the line, and the
host must accept it.

H2D channels
------------

The block returns one credit per cycle at most on each H2D credit output.
After initialization it returns the full FIFO depth, and then one credit for
each FIFO entry it frees. An H2D Request credit is returned only when a snoop
slot frees (its response and any data have been sent), so the host never has
more than 32 snoops outstanding. The small build returns 8 H2D Request
credits for its 4 snoop slots, so a snoop can wait in the FIFO for a slot,
and its snoop targets count from the cycle in which it takes one. H2D
Response and H2D Data entries are freed without waiting on any D2H channel,
on AXI backpressure or on a snoop. Each H2D Data lane has its own credits.
A half may be sent on either lane.

Each H2D credit output is driven from a register and is high for one cycle
per credit. The credit of a pulse that is high in cycle ``t`` can be used by a
message in cycle ``t+1`` or later, never by a message in cycle ``t`` itself.
The block counts the credits the host holds on every H2D channel and lane,
each from the cycle after its pulse. A message that arrives while the host
holds no such credit is dropped without entering a FIFO, no credit is returned
for it, and it is logged (``ErrReqCredit``, ``ErrRspCredit`` or
``ErrDataCredit``). This includes a message in the cycle of the pulse that
would have covered it.

Transaction Flows
=================

Line requests
-------------

Each AXI port splits every burst into line requests, one for each 64-byte
line that the burst touches. INCR, WRAP and FIXED bursts, narrow transfers
(size below 5) and unaligned start addresses are supported. A line request
goes to the bank of its line. Requests to different banks proceed
independently, and a port may have requests in all four banks at once.

Each port holds at most 64 read lines, 64 write lines and 32 write bursts in
flight, with no limit per ID. An INCR burst must stay inside its 4 KiB page,
as AXI4 requires, and a size above 5 or burst type 3 is not supported. A WRAP
burst that starts in the middle of a line can touch that line twice, as two
ordered line requests, and a FIXED burst is one line request in which later
beats overwrite earlier ones.

Every line request is answered exactly once, by a hit in the bank or by the
completion of the tracker it allocated. The D2H request that a line request
sends depends on the request and the line state, as listed below.

=======================  ======================  ============================
AXI request              Line state              Outcome
=======================  ======================  ============================
read                     S, E or M               hit, no message
read, allocating         I (miss)                way allocated, RdShared
read, allocating, owned  I (miss)                way allocated, RdOwn
read, non-allocating     I (miss)                no way, RdCurr (see below)
write, partial line      E or M                  merge at once, line to M
write, partial line      S or I                  RdOwn
write, all 64 strobes    E or M                  write at once, line to M
write, all 64 strobes    S or I                  RdOwnNoData
=======================  ======================  ============================

A read allocates when ``cache[1]`` is 1 and ``cache[3:2]`` is not 0. An
allocating read is owned when its port's bit of ``PORT_CTRL.own_read`` was
set in the cycle its AR was accepted. The bit applies to the whole burst, and
a change of the bit affects only bursts accepted after the register write
completes.
Every write allocates. A line request to a busy line (one with a live
tracker chain), allocating or not, is placed behind that chain and is decided
by the table above when the chain reaches it. A line request to a line held
in the victim buffer waits for the eviction's Cmp before it sends its request.

Reads
-----

A read hit returns the line from the data array. A read miss allocates a way
and a tracker. The way is the lowest invalid way of the set when there is
one, so a miss into a set with an invalid way evicts nothing. Otherwise it is
chosen by tree pseudo-LRU among the ways that are not busy. The
tracker sends RdShared. The host answers with GO (state S or I) and two data
halves, in any order. Each half is written into the way and into the port's
read buffer as it arrives. When GO and both halves are in and written, the
completion installs the line in S. GO-I installs nothing, leaves the line I
and returns the read with SLVERR.

An owned read miss sends RdOwn instead. GO-E installs the line in E and
GO-M in M, GO-I returns the read with SLVERR and leaves no copy, and GO-S is
an illegal GO state (section on errors). An owned read that hits S, E or M is
served as a hit and leaves the state unchanged. Its completion waits only
for the halves to be written and taken by the port, never for the AXI master
to take R beats. A later write hit on the E line sets M with no message to
the host.

A non-allocating read that misses an idle line sends RdCurr. It takes no way
and marks no line busy. The host returns two halves and no GO. The read
completes when both halves have reached the port, and the cache is not
changed.

A request of any port that misses a line while a RdCurr of that line is
outstanding takes a way and marks the line busy, but sends its request only
after both halves of the RdCurr have arrived. A non-allocating read decided
this way also sends RdCurr and installs nothing. Later requests to the line
wait behind it in the chain. The block therefore sends no request or
eviction of a line while a RdCurr of that line is outstanding, and sends a
RdCurr only while no other request or eviction of its line is outstanding.

If the way chosen for a miss holds a valid line, that line is evicted in the
same step. An S line is dropped silently, and an E or M line moves to the
victim buffer (section on evictions). A miss that needs a victim entry when
none is free is refused and retried later.

Read data is returned in AR order per ID, and each beat carries the data of
one point in time for its whole line. Beats of different IDs may interleave at
any beat.

Writes
------

The port collects the W beats of each line with their strobes in its write
buffer, and issues the line once all its beats are in. A write to a line in E
or M merges the strobed bytes into the line at once and sets M. Any other
write allocates a tracker, and for a miss also a way. A line with all 64
strobes set sends RdOwnNoData, and any other line sends RdOwn. A write that
hits S keeps the line in S (busy) until its completion.

The host answers RdOwn with GO-E, GO-M or GO-I and two halves, and
RdOwnNoData with GO-E or GO-I and no halves. When GO has arrived and every
expected half has been written into the way, the tracker asks the port to
resend the write line into the bank's commit buffer. The completion then
installs the state, merges the resent bytes over the line (which holds the
host's halves, if any) and sets M, all in one step. GO-I ends the write with
SLVERR, sets the line to I whatever its state was before, and changes no data
that any later read can see.

B is returned per burst in AW order per ID, after every line of the burst has
completed. B is SLVERR when any line of the burst got GO-I (or an illegal GO
state) and OKAY otherwise. A write becomes visible to reads and snoops at its
completion, which lies between the acceptance of its last W beat and its B.

Evictions
---------

An E line leaves by CleanEvict and an M line by DirtyEvict, from a victim
entry whose CQID is 256 plus its index. The host answers with WritePull
(carrying the host's UQID), the block sends the line on D2H Data with that
UQID, and the host completes with Cmp, which frees the entry. The pull data
has all 64 byte enables set, or none when a snoop took the line from the entry
first. A CleanEvict is pulled the same way as a DirtyEvict. Lines reach E
only through owned reads. An eviction request needs a D2H Request credit like any other request and takes its turn
in round robin with the trackers' requests.

A line request to a line that sits in the victim buffer allocates a way and a
tracker and sends its request only after the Cmp of that eviction. The host
therefore never sees a device request and an eviction of one line
outstanding together.

Snoops
------

An accepted snoop takes a slot and is answered exactly once, with one
D2H Response and, for the forwarding responses, one D2H Data line after it.
The response depends on the stable state of the line, as listed below.

===========  ==========  =========================  =========================
Snoop        I           S or E                     M
===========  ==========  =========================  =========================
SnpData      RspIHitI    RspSHitSE, line to S       RspSFwdM and data, to S
SnpInv       RspIHitI    RspIHitSE, line to I       RspIFwdM and data, to I
SnpCur       RspIHitI    RspVHitV, unchanged        RspVFwdV and data, stays M
===========  ==========  =========================  =========================

When the line is I in the cache but sits in the victim buffer, the snoop is
answered from the victim entry, as listed below. "Taken" means that the pull
data will carry no byte enables because the snoop carried the line away.

=========  ==================  ========================  ===================
Snoop      Entry E, not        Entry M, not pulled       Entry pulled
           pulled
=========  ==================  ========================  ===================
SnpData    RspIHitSE, taken    RspIFwdM and data, taken  RspIHitI
SnpInv     RspIHitSE, taken    RspIFwdM and data, taken  RspIHitI
SnpCur     RspVHitV            RspVFwdV and data         RspIHitI
=========  ==================  ========================  ===================

The host may snoop a victim entry again once it has received the response and
any data of the earlier snoop, up to the WritePull (host rules 1 and 3). An S
line is dropped at eviction and never enters the victim buffer, so only E and
M entries are snooped. SnpData and SnpInv take the line from the entry, and
SnpCur leaves it in place. A taken entry answers every later snoop with
RspIHitI, and an entry not taken answers by the victim table above. The
second snoop's response and the byte enables of the pull data that follows
the WritePull are listed below. Forwarded data is the line as it was
evicted. In every row the host's Cmp after the pull data frees the entry. A
third or later snoop before the WritePull is answered in the same way, from
whether any earlier snoop took the line.

=====  ===========  ============  ==========================  ===============
Entry  First snoop  Second snoop  Second response             Pull byte
                                                              enables
=====  ===========  ============  ==========================  ===============
E      SnpData      any           RspIHitI                    none
E      SnpInv       any           RspIHitI                    none
E      SnpCur       SnpData       RspIHitSE, taken            none
E      SnpCur       SnpInv        RspIHitSE, taken            none
E      SnpCur       SnpCur        RspVHitV                    all 64
M      SnpData      any           RspIHitI                    none
M      SnpInv       any           RspIHitI                    none
M      SnpCur       SnpData       RspIFwdM and data, taken    none
M      SnpCur       SnpInv        RspIFwdM and data, taken    none
M      SnpCur       SnpCur        RspVFwdV and data           all 64
=====  ===========  ============  ==========================  ===============

A snoop to a line with a live tracker is answered from the line's stable
state unless the head tracker of that line owns it (section on concurrency),
in which case the snoop waits for the head to complete and is then answered
from the new state. Forwarded data is the line as it stands when the response
is decided. Snoops never wait on D2H Request credits, on trackers without GO,
or on AXI traffic.

Concurrency and Ordering
========================

This section gives the outcome wherever two requests meet on one address or
one resource. Where the order is free, verification must accept either order.

Requests of the AXI ports
-------------------------

The rules for AXI requests meeting on one line are listed below.

=======================================  ====================================
Case                                     Outcome
=======================================  ====================================
Two requests of one port to one line     served in the order the port issued
                                         them, across IDs and across AR and
                                         AW
Read and write bursts of one port,       the order in which the port issues
different channels                       their lines is free. A master that
                                         needs it waits for B
Requests of two ports to one line        served in the order they reach the
                                         bank, which is free. Each sees the
                                         line entirely before or entirely
                                         after the other
Read of a busy line, allocating or not   never hits. Waits in the chain and
                                         sees every write ahead of it, then
                                         hits or sends its request
A refused request and younger requests   younger requests to the same line
of its port                              wait behind it, also those already
                                         in the pipeline. Requests to other
                                         lines pass it
Hit behind a pending miss                not delayed by the miss
=======================================  ====================================

A request is refused inside the bank when no tracker is free in the bank, all
16 ways of the set are busy, the victim is E or M and no victim entry is free,
or a flush is active and the line is in its range. A refused request is
retried in order once a tracker retires, a victim entry frees, a busy way
frees or a flush ends. Refusals are not visible at the AXI ports other than as
latency. Each port keeps four refused requests per bank. While that list is
full the port issues no new request to that bank, and later lines for the
bank wait inside the port (section on AXI port acceptance).

AXI port acceptance
-------------------

Each port queues up to two AR bursts and two AW bursts. The burst at the head
of the AR queue is split into one line request per cycle, and each line takes
a read buffer line as it is split. W beats are taken in AW order for the burst
at the head of the AW queue, and each line takes a write buffer line at its
first beat. A line request then goes to its bank. When the bank cannot take
it, because the bank's retry list is full or its queue in the port is not yet
drained, the line waits inside the port behind the earlier lines of that bank.
Lines of other banks pass it, and the split and the W beats never wait for a
bank. The conditions for the AXI ready signals after initialization are listed
below.

=============  ==============================================================
Signal         High when
=============  ==============================================================
AR ready       fewer than two bursts are in the AR queue
AW ready       fewer than two bursts are in the AW queue and fewer than 32
               write bursts are held
W ready        an AW burst is queued, and a write buffer line is free when
               the beat is the first of a line
=============  ==============================================================

The head AR burst leaves the queue in the cycle its last line is split, and a
line is split only while a read buffer line is free. AR ready therefore falls
only while the split works through the bursts ahead, or while all 64 read
lines are held, and it rises again in the cycle after the head burst's last
line is split. A read line is held from its split until the line's request is
done and its last beat has entered the port's R output queue of three beats.
A write line is held from its first W beat until its request is done, and a
write burst from its AW handshake to its B handshake.

Requests refused by one bank, however many, stop the port only through the
lines they hold. The port keeps accepting AR, AW and W for every bank until
the read lines, write lines or write bursts above run out. Once the bank takes
the waiting lines and they complete, the port resumes by itself, and the
master needs to do nothing other than take R and B as usual.

Snoops against trackers
-----------------------

A tracker that holds a way marks its line busy. The tracker at the head of a
line's chain owns the line from its GO (or from a replay that found the line
in E or M) until its completion. The outcome of a snoop to a busy line in
each state of the head tracker is listed below. The rules are the same for
reads, owned reads and writes. A waiting snoop is answered from the state
that the completion installs (for a write, M with the written line).

================================  ==========================================
Head tracker                      Snoop outcome
================================  ==========================================
issued, no GO, no data            answered from the stable state
issued, data without GO           answered from the stable state. Halves
                                  already written are not visible
GO without data                   waits, answered after the completion
GO and data, completion pending   waits, answered after the completion
write waiting for its resend      waits, answered after the completion
completing                        waits, answered after the completion
chained write replayed on E or M  waits, answered after the completion
RdCurr tracker                    never owns the line. Answered from the
                                  stable state
================================  ==========================================

The stable state of a missing line is I, so a snoop before GO gets RspIHitI.
The stable state of an upgrade from S is S, so SnpData gets RspSHitSE and
SnpInv gets RspIHitSE and takes the line to I. The later completion of that
upgrade uses the host's halves (RdOwn) or the full resent line (RdOwnNoData),
never the copy the snoop removed.

A waiting snoop keeps its slot. Its 40-cycle response budget counts from the
arrival of the last GO or half that its tracker waits on, or from the
snoop's acceptance when the tracker already holds them. A GO and a snoop to
the same line that arrive in the same cycle are handled GO first.

When the head completes with a successor in its chain, the line stays busy
and ownership passes to the successor only from the successor's own GO. A
snoop that waited on the head is then answered from the state the head
installed. Whether it is answered before or after the successor's replay is
free.

Named races
-----------

The outcomes of the races that the coherence checks rely on are listed below.

=============================================  ==============================
Race                                           Outcome
=============================================  ==============================
GO before both halves                          completion after the last half
                                               is written
GO after both halves                           completion after GO
Halves in either order, on either lane,        matched by CQID. No effect on
interleaved with other trackers                the outcome
RdOwnNoData (miss) and SnpData before GO       RspIHitI. GO-E later, line M
RdOwnNoData (S upgrade) and SnpData            RspSHitSE, stays S. GO-E
before GO                                      later, line M
RdOwnNoData and SnpData after GO, before       snoop waits. RspSFwdM with the
commit                                         written line, line to S
RdOwnNoData and SnpData after commit           RspSFwdM with the written
                                               line, line to S
GO-I on an upgrade from S                      line to I, write SLVERR, no
                                               eviction sent
GO-I on RdShared                               line stays I, read SLVERR
GO-I with a chained successor                  successor replays on I and
                                               sends its own request
Snoop to a victim entry before WritePull       answered from the entry
                                               (victim table)
Second snoop to a victim entry before          answered from the entry as
WritePull                                      the first snoop left it
                                               (second victim table)
Snoop to a victim entry after WritePull        RspIHitI
Eviction and snoop in the same cycle           the snoop finds the victim
                                               entry, never a bare I
Eviction and device request to the victim      the request waits for the Cmp
Chained write replayed on E or M               owns the line at once.
                                               Snoops wait for its commit
Same-ID writes to one line                     committed in AW order
=============================================  ==============================

The write resend is requested only after GO and every expected half has been
written into the way, so a write waiting for host data never holds a line of
its bank's commit buffer. A write whose replay finds the line in E or M requests the
resend at once.

Shared resources
----------------

When several requests compete for one resource, the order listed below
applies. All other choices among competing requests are free.

================================  ==========================================
Resource                          Order
================================  ==========================================
bank lookup                       completion with a waiting snoop, snoops,
                                  other completions, chain replays, port
                                  requests and flush ops round robin
completions while snoops wait     one lookup in four, none while the bank
                                  holds more than 8 queued snoops
D2H Request                       round robin over the 4 banks' trackers and
                                  the victim buffer
D2H Data                          snoop data before write pull data
snoops of one bank                arrival order. A snoop that waits on a
                                  tracker is answered by that tracker's
                                  completion
snoop data buffer                 one line per snoop slot, never waited for
================================  ==========================================

Because snoops take strict priority at the bank lookup, a host that keeps
snoops queued for one bank in every cycle holds back that bank's port
requests, chain replays and flush ops until the queue empties. The other
banks go on, and a port's requests to them are delayed only once the
requests waiting for the held bank take all of the port's read or write
lines.

Host and Link Ordering Rules
============================

The host and link layer must keep the rules below. The table after them gives
what the block does when a rule is broken.

1. At most one snoop per line is outstanding until its response and any data
   have been received.
2. A snoop to a line that is sent before the GO of a device request to that
   line (before its first half for RdCurr) is answered before that GO and any
   data of the request are sent. Halves that follow a GO can be sent while a
   snoop sent after that GO is outstanding.
3. No WritePull is sent for a line before the response and data of every
   snoop to that line.
4. A snoop sent after a GO for the same line arrives no earlier than that GO.
5. RdShared gets GO-S or GO-I, RdOwn gets GO-E, GO-M or GO-I, RdOwnNoData gets
   GO-E or GO-I, and RdCurr gets no GO.
6. RdCurr, RdShared and RdOwn get exactly two halves, one of each half
   number, and RdOwnNoData gets none, whatever the GO state.
7. Every eviction gets one WritePull and then, after its data, one Cmp.
8. No H2D message is sent without a credit.
9. Both halves of one read carry the same version of the line.
10. The host does not write a line between sending its WritePull and
    receiving the pull data.

The host must accept a RdShared, RdOwn or RdOwnNoData for a line that its
directory shows in S for the device, because the block drops S lines without
a message.
The block's response to a broken rule is listed below.

==========  ===================================================================
Rule        Block behaviour
==========  ===================================================================
1           second snoop logged as ``ErrSnpDup``. Both answered in arrival
            order
2           a GO for a line with a live snoop is applied. The snoop answers
            from the state it finds
3, 7        WritePull for a free or already pulled entry is ``ErrPullOrder``.
            Cmp for a free entry or before the pull data is ``ErrCmpOrder``.
            Both dropped
4           the snoop may be answered from the state before the GO
5           ``ErrGoState``, completes as GO-I. GO for RdCurr is ``ErrRspCqid``
6           extra half ``ErrDupHalf``, half for RdOwnNoData ``ErrDataNone``.
            A missing half leaves the tracker live until reset
8           dropped, ``Err*Credit``, no credit returned
9, 10       not detected, the data written to the cache or to memory is
            whatever was sent
==========  ===================================================================

Errors
======

Every protocol violation is logged in the error registers and the offending
message is dropped. A dropped message that consumed a credit has its credit
returned. The classes are listed below with their detection, the identifiers
recorded in ``ERR_FIRST_ID`` (0 where the message has none) and the state
left behind.

=================  =====  =======================================  ==========  =============================
Class              Value  Detected when                            ID fields   State left
=================  =====  =======================================  ==========  =============================
``ErrRspCqid``     0      GO for a CQID of a free, unissued or     cqid, uqid  unchanged
                          RdCurr tracker, GO with CQID 256 or
                          more, WritePull or Cmp with CQID below
                          256 or above 255 plus the number of
                          victim entries (271, and 259 in the
                          small build), opcode 3
``ErrDataCqid``    1      half for a free or unissued tracker,     cqid        unchanged
                          CQID 256 or more
``ErrDupGo``       2      second GO for one tracker                cqid, uqid  first GO kept
``ErrDupHalf``     3      second half with the same half number    cqid        first half kept
``ErrDataNone``    4      half for an RdOwnNoData tracker          cqid        unchanged
``ErrGoState``     5      GO state not allowed for the opcode      cqid, uqid  completes as GO-I
``ErrPullOrder``   6      WritePull for a free or pulled entry     cqid, uqid  unchanged
``ErrCmpOrder``    7      Cmp for a free entry or before the       cqid, uqid  unchanged
                          pull data was sent
``ErrSnpDup``      8      snoop to a line that has a live snoop    uqid        answered normally
``ErrReqCredit``   9      snoop without an H2D Request credit      uqid        not entered, no credit
``ErrRspCredit``   10     response without an H2D Response credit  cqid, uqid  not entered, no credit
``ErrDataCredit``  11     half without a credit on its lane        cqid        not entered, no credit
=================  =====  =======================================  ==========  =============================

Only ``ErrGoState`` changes the outcome of a transaction: the request ends as
if GO-I had arrived, so a read or write returns SLVERR. Every other class
leaves the transaction it names as it was, and its correct messages are still
expected.

AXI responses
-------------

The AXI responses are listed below.

===========================================  ===============================
Case                                         Response
===========================================  ===============================
line completed with GO-I or an illegal GO    SLVERR on every beat of that
state (read)                                 line. Beat data undefined
any line of a write burst completed with     SLVERR on the burst's B
GO-I or an illegal GO state
exclusive access (``lock`` = 1)              served as a normal access, OKAY
every other access                           OKAY
===========================================  ===============================

Flush
=====

Software starts a flush by writing ``FLUSH_CTRL``. A flush-all covers every
line, and a flush by range covers the lines from ``FLUSH_BASE`` to
``FLUSH_LIMIT`` inclusive, compared as line addresses (byte address bits
51:6). A range with base above limit is empty and completes at once.

While the flush is busy, line requests inside the range are refused and wait
in their port's retry list until it ends. Requests outside the range and
snoops proceed normally. Every set of every bank is walked, and each valid
line in range is evicted: S is dropped, E leaves by CleanEvict and M by
DirtyEvict. A set whose in-range line is busy is walked again until its chain
has retired.

The flush is done when every set has been walked with no in-range line left,
no tracker that installs a line in range is live, and no victim entry in range
is live (every such eviction has received its Cmp). ``FLUSH_STATUS.busy`` then
falls and ``FLUSH_STATUS.done`` and ``IRQ_STATUS`` bit 1 are set. At that
point the cache holds no line in range, every line in range that was dirty
when the flush started has been written back exactly once (or forwarded to a
snoop), and no line in range is owned by the device.

Register Map
============

The registers are 32 bits wide at the byte offsets of ``hwd_pkg``. Reserved
bits read 0 and ignore writes. Register reset values apply after every reset
of the block. The map is listed below.

==========  ===================  ======  ===========  ========================
Offset      Register             Access  Reset        Description
==========  ===================  ======  ===========  ========================
``0x000``   ``ID``               RO      0x4844434F   block identifier
``0x004``   ``VERSION``          RO      0x00010100   version
``0x008``   ``STATUS``           RO      0x00000000   init, flush, error
``0x00C``   ``OCC_TRK``          RO      0x00000000   live trackers
``0x010``   ``OCC_SNP_VB``       RO      0x00000000   live slots and victims
``0x020``   ``FLUSH_BASE_LO``    RW      0x00000000   range base, low
``0x024``   ``FLUSH_BASE_HI``    RW      0x00000000   range base, high
``0x028``   ``FLUSH_LIMIT_LO``   RW      0x00000000   range limit, low
``0x02C``   ``FLUSH_LIMIT_HI``   RW      0x00000000   range limit, high
``0x030``   ``FLUSH_CTRL``       WO      0x00000000   flush start and mode
``0x034``   ``FLUSH_STATUS``     RO/W1C  0x00000000   flush busy and done
``0x040``   ``ERR_STATUS``       W1C     0x00000000   sticky error classes
``0x044``   ``ERR_FIRST``        RO      0x00000000   first error class
``0x048``   ``ERR_FIRST_ID``     RO      0x00000000   first error identifiers
``0x04C``   ``ERR_COUNT``        RO/WC   0x00000000   error count
``0x050``   ``IRQ_ENABLE``       RW      0x00000000   interrupt enables
``0x054``   ``IRQ_STATUS``       W1C     0x00000000   interrupt status
``0x060``   ``PORT_CTRL``        RW      0x00000000   per-port read mode
==========  ===================  ======  ===========  ========================

Every other offset from 0x000 to 0xFFC answers with ``pslverr``.

Register fields
---------------

The fields of each register are listed below.

====================  ======  ======  ====================================================
Register              Bits    Access  Field
====================  ======  ======  ====================================================
``STATUS``            0       RO      ``init_done``, array initialization finished
``STATUS``            1       RO      ``flush_busy``, same as ``FLUSH_STATUS.busy``
``STATUS``            2       RO      ``error``, some ``ERR_STATUS`` bit is set
``OCC_TRK``           8:0     RO      ``trackers``, live trackers of all banks (0 to 256)
``OCC_SNP_VB``        5:0     RO      ``snoops``, live snoop slots (0 to 32)
``OCC_SNP_VB``        20:16   RO      ``victims``, live victim entries (0 to 16)
``FLUSH_BASE_LO``     31:0    RW      byte address bits 31:0 (bits 5:0 read 0)
``FLUSH_BASE_HI``     19:0    RW      byte address bits 51:32
``FLUSH_LIMIT_LO``    31:0    RW      byte address bits 31:0 (bits 5:0 read 0)
``FLUSH_LIMIT_HI``    19:0    RW      byte address bits 51:32
``FLUSH_CTRL``        0       WO      ``start``, write 1 to start. Ignored while busy
``FLUSH_CTRL``        1       WO      ``all``, 1 flush-all, 0 flush by range
``FLUSH_STATUS``      0       RO      ``busy``, a flush is in progress
``FLUSH_STATUS``      1       W1C     ``done``, a flush has completed
``ERR_STATUS``        11:0    W1C     bit ``n`` set by an error of class value ``n``
``ERR_FIRST``         3:0     RO      ``class`` of the first error
``ERR_FIRST``         31      RO      ``valid``
``ERR_FIRST_ID``      8:0     RO      ``cqid`` of the first error
``ERR_FIRST_ID``      27:16   RO      ``uqid`` of the first error
``ERR_COUNT``         31:0    RO/WC   errors counted, saturating at 0xFFFFFFFF
``IRQ_ENABLE``        0       RW      ``error`` interrupt enable
``IRQ_ENABLE``        1       RW      ``flush`` interrupt enable
``IRQ_STATUS``        0       W1C     ``error``, set by every error event
``IRQ_STATUS``        1       W1C     ``flush``, set when a flush completes
``PORT_CTRL``         3:0     RW      ``own_read``, bit ``p`` makes port ``p``'s allocating reads owned
====================  ======  ======  ====================================================

``FLUSH_CTRL`` reads 0. The flush registers may be written at any time, but
they are sampled when a flush starts, so a write while busy has no effect on
the running flush.

``ERR_FIRST`` and ``ERR_FIRST_ID`` record the first error logged since
``ERR_STATUS`` was last all clear, and they are cleared when ``ERR_STATUS``
becomes all clear. When several errors are logged in one cycle, every one
sets its status bit and is counted, and one of them is recorded as the first.
The first error logged need not come from the first offending message. A
credit error is logged in the cycle after its message arrives, but every
other class is logged only after its message leaves its H2D FIFO, which can
be any number of cycles later.

An error shows in ``ERR_STATUS`` and ``IRQ_STATUS`` in the cycle after it is
logged, and ``ERR_COUNT`` counts it one cycle after that. A write that
clears an ``ERR_STATUS`` bit in the cycle in which an error of its class is
logged leaves the bit set, and ``ERR_FIRST`` and ``STATUS.error`` follow the
bit. A write of any value to ``ERR_COUNT`` clears it. A clearing write in
any cycle up to the first in which ``ERR_STATUS`` shows an error leaves that
error counted, and a clearing write one cycle later removes it from the
count.

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, from a register, so it
follows a change of either register one cycle later.

Performance
===========

The targets below are requirements on the ports. Each is measured by the
top-level tests, which print the measured value.

==================================  =========================================
Target                              Requirement
==================================  =========================================
Idle read hit                       first R beat valid within 8 cycles of
                                    AR acceptance (design value 7)
Hit behind a miss                   a read hit is not delayed by a pending
                                    miss of the same port to another line
Snoop response                      D2H Response within 40 cycles of the
                                    snoop's acceptance, under full load, with
                                    D2H Response and Data credits available
Forwarded data                      RspIFwdM data within 8 cycles of its
                                    response
Waiting snoop                       40 cycles counted from the last GO or
                                    half that its tracker waits on
Streaming reads                     H2D Data at 90% of one line per cycle,
                                    four ports reading sequentially, host
                                    round trip of 192 cycles
Write-back and snoop data           one line per cycle on D2H Data
==================================  =========================================

The snoop targets hold while the host withholds D2H Request credits for any
time and all 256 trackers are live.

Directed Tests
==============

The races and limits of this specification are each covered by a directed
test at the block's ports. The tests from the write of a committed line
onward repeat the counterexamples of the protocol models, each of which broke
a rule of this specification before the rule was added. The required tests
are listed below with what each checks.

===================================  ==========================================
Test                                 Check
===================================  ==========================================
snoop after GO-E, before the halves  snoop waits, then RspIFwdM or RspSFwdM
                                     with the merged line
SnpInv on a victim entry awaiting    RspIFwdM (M) or RspIHitSE (E), pull data
its WritePull                        without byte enables
GO before and after the halves       same outcome in both orders
RdOwnNoData racing SnpData           snoop before GO, after GO before the
                                     commit, and after the commit
GO-I on an upgrade from S            write SLVERR, line I, no eviction, a
                                     later read misses
eviction and snoop back to back      snoop answered from the victim entry
same-set snoop and hit at            no line in M after RspIHitSE or RspIFwdM
distances 1, 2 and 3
full tracker slice, then a hit       hit not delayed
from the same port
same-ID writes to one line           committed in AW order
flush by range with misses in        every dirty line written once, none left
flight and GO delayed                owned, done only after the last Cmp
one message without a credit on      dropped, logged, no credit returned,
each H2D channel                     traffic continues
reset with all 256 trackers live     no message for an old transaction, and
                                     the credit return restarts
reset in mid-traffic, then an        AR and AW accepted only after
access in the first cycle after it   initialization, read data correct
write committed, second write        non-allocating read of the busy line
chained, then a non-allocating read  returns the committed data
dirty line evicted, then a flush by  done only after the Cmp of the eviction
range over it
write waiting for its halves, and a  the parked snoop is answered without
snoop parked on another write of     waiting for the first write's halves
the same bank
two writes chained, the second       SnpInv waits for the second commit, no
replays on M, then SnpInv            line with two owners
refused request (no victim entry)    the younger request is served second
and a younger request of the same
port and line
two reads of one line back to back   served in order
miss evicts M line X while SnpInv    RspIFwdM from the victim entry
to X is in the lookup
victim entry released between the    the request is sent, no hang
lookup and the decision of a
request to its line
===================================  ==========================================

=============
Design review
=============

1. Scope
========

The plan was reviewed before design work started, by working concrete cases
through it: operations that meet on one line or one resource, full queues,
errors and resets in mid-operation, and a recomputation of every budget. A
second reading of the plan against the requirements found six more cases.
Each finding below was shown with a failing case, and the plan was changed
before the affected RTL was written. The protocol model added one more case
(M1), and it later reproduced two faults of non-allocating reads that
simulation had found (M2). No requirement was eased.

A later change of the architecture (snoops answered by their completion, the
tracker pointer in the state row, the host half array, commit lines by
index, ownership reads and held victim entries) was reviewed the same way,
from the requirements and the changed plan only, before its RTL was written.
Its findings are rows N1 to N8. The change that loads the line of a chained
write replaying on an owned line into the host half array, so that no
completion merges, was reviewed in the same way, and its findings are rows
N9 to N12. The change that takes the bank grant off the write replay pick and
raises a slice's plain resend request while a tracker with a parked snoop
waits was reviewed in the same way, and its findings are rows N13 to N18.
Two later changes were reviewed together in the same way: the split tracker
op stage with parked trackers served oldest first and turns for displaced
completions, and the bounded host half hold of write replays with the bounded
host half wait in the fill queue. Their findings are rows N19 to N25. Two
further changes were then reviewed together in the same way, each from the
requirements and its changed plan only: parked tracker ages that start with
the park and a capped turn for displaced completions, and a copy of the host
half array per H2D Data lane with paired fill stalls. Their findings are rows
P1 to P9.

The fill hold, which stops port requests and flush ops while a read half
waits for a macro that port ops take, was reviewed twice in the same way,
the second time after the first findings were worked in. Its findings are
rows Q1 to Q9. A change that serves each bank's snoops in the order of their
budget starts, with acceptance stamps carried from the snoop engine, was
also reviewed from the requirements and its plan. Its RTL fired the order
assertions of the tracker scheduler (``a_sched_urgent_oldest``,
``a_sched_resend_oldest``) in ``wait_three_budgets`` and was not taken into
the design. Its findings concern that change only, except the two about the
current design, rows Q10 and Q11.

A limit on runs of snoop grants, which gave a bank's device requests one
grant after 48 snoop grants, was reviewed from the requirements and its
changed plan only, before its RTL was written. Its findings are rows Q12 to
Q18. The change was not taken, because the requirements give snoops strict
priority over device requests and the review showed that the turn breaks
the 40-cycle bound of a full snoop queue. Rows Q15 and Q16 apply to the
current design as well.

The ordering of a non-allocating read against later requests of its line
was reviewed twice in the same way, from the requirements and the changed
plan only, before its RTL was taken. The first plan refused every port
request to a line with a live RdCurr tracker without a way. Its findings are
rows S1 to S5, and the refusal was dropped for a chain head that takes a way
and waits for the RdCurr tracker. The second review, of that plan, gave rows
S6 to S9.

2. Findings
===========

The table below lists every finding with its severity, the fix taken, and the
test or run that covers it. Tests are top-level tests of ``make test``
unless named as unit tests, and models are those of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 12 30 14

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A full-line write misses and sends RdOwnNoData. GO-E arrives and a
       SnpData follows. If the completion installed E before the write
       committed, the snoop would see stale data, and the later commit would
       write into a line the host now shares. A same-ID write behind it could
       also commit first.
     - Corruption, two owners
     - The completion and the commit of a write are one op. The line is
       resent from the write buffer, and a single op installs the state,
       merges the line and sets M. The line stays busy until that op
       retires.
     - ``rdown_nodata_snpdata``, ``race_nodata_snp``, ``race_chain`` (same-ID pair); message model
   * - R2
     - A miss evicts dirty line X at T2 while a snoop to X is in T1. The tags
       already show the new line and the victim buffer does not yet hold X,
       so the snoop answers RspIHitI. A device read of X in the same slot
       would issue ahead of the DirtyEvict.
     - Corruption
     - Victims allocated at T2 are forwarded by address to the T1 victim
       search. A tracker that starts waiting on an entry in the cycle the
       entry frees is not left waiting.
     - ``race_t2_victim``; pipeline model
   * - R3
     - Completions ranked above snoops. With 64 trackers of one bank
       completing at one line per cycle, a snoop to a clean line waits about
       64 cycles.
     - Misses snoop bound
     - Snoops rank above completions, except a completion that a parked snoop
       waits on. Other completions get one slot in four while snoops wait.
     - ``race_snoop_load`` (seeds 1 and 4)
   * - R4
     - All snoop slots are live and the host sends a snoop without a credit.
       A credit returned for the dropped message leaves the host one credit
       ahead for good, and a later credited H2D Data half meets a full FIFO.
     - Lost message, hang
     - A credit is returned only for a message that consumed one. The block
       counts the host's credits and never writes a FIFO entry for an
       uncredited message.
     - ``err_req_credit``, ``err_rsp_credit``, ``err_data_credit``
   * - R5
     - A write to X in range is waiting for its GO when a flush by range
       starts. The walk finds X busy, evicts nothing and reports done, and X
       is then installed in M.
     - Line left owned
     - A set whose in-range line is busy is walked again until its chain
       retires. Done also needs no live tracker that installs a line in
       range.
     - ``flush_range``
   * - R6
     - Two accesses reach a single-port macro in one cycle: a merge writing
       way w while the next op reads way w, four banks and two fill lanes
       writing one read buffer, four banks evicting into a one-port victim
       buffer. D2 cannot stall.
     - Corruption, hang
     - A bubble follows a partial merge and a fill half that has waited four
       cycles. Read buffers are 1R1W register files behind per-source
       landing registers with room reserved at admission. The victim buffer
       and snoop data buffer are flops.
     - ``coh_random``, ``race_go_halves``, ``uc4_stream``, ``flush_all``
   * - R7
     - A read hit written into a single-port read buffer and read back gives
       its first R beat in cycle 9 or 10.
     - Misses hit latency
     - A hit that is next on its ID goes from D2 straight to the R output
       register, for seven cycles.
     - ``read_miss_hit``, ``uc3_hit_latency`` (7 cycles)
   * - R8
     - A miss refused for a full tracker slice stays at the head of its port
       queue, and a hit behind it waits for a tracker to free.
     - Misses hit latency
     - A refused request moves to a four-entry retry list per port and bank.
       Younger requests to other lines pass it.
     - ``read_miss_hit``, ``uc3_hit_latency``
   * - R9
     - A snoop writes set s at T2 while a hit to set s is in A. The hit reads
       the old state row and writes it back with the snooped line still in M.
     - Two owners
     - State and tag rows written at T2 and in the cycle after are forwarded
       to a same-set op in T1.
     - ``race_same_set``; pipeline model
   * - R10
     - Eight snoops park on trackers whose data the host delays and hold all
       eight snoop data buffer lines. Every other snoop then waits on host
       data for unrelated lines.
     - Snoop progress
     - A parked snoop gives its data buffer line back and takes one again
       when it is presented.
     - snoop engine unit tests ``park8`` and ``park_answer``; ``race_park8``
   * - R11
     - H2D FIFOs of 16 responses and 32 halves hold the full data rate only
       for a credit loop of 17 cycles.
     - Misses streaming
     - FIFOs of 32 responses and 64 halves, for a credit loop of up to 32
       cycles.
     - ``uc4_stream`` (0.999 lines per cycle)
   * - S1
     - A dirty line in the flush range was evicted before the flush started
       and its DirtyEvict still waits for a D2H Request credit. The walk,
       the tracker check and the flush's own evictions all report nothing
       left, so done is reported while the device still owns the line.
     - Line left owned
     - Done also needs no live victim entry whose line is in range,
       whichever operation evicted it.
     - ``flush_victim_credit``; message model
   * - S2
     - An upgrade from S gets GO-I. The two halves that RdOwn still carries
       overwrite the way, and the plan left the line in S, so later reads
       return that data. Even with good data the host has granted I and may
       write the line without a snoop.
     - Corruption
     - A completion with GO-I sets the line to I whatever its earlier state.
       An S copy is dropped without an eviction.
     - ``go_i``, ``race_go_i_upgrade``; message model
   * - S3
     - Two writes in one bank wait for RdOwn. The first gets its GO, its
       line is resent into the bank's only commit register, and its halves
       are late. The second write gets GO and data and a snoop parks on it,
       but its completion cannot run until the first write's data arrives.
     - Snoop progress
     - The resend is requested only when GO and all expected halves have
       arrived and been written. A completion that holds the commit register
       ranks with those that parked snoops wait on.
     - ``race_wait_no_block``; message model
   * - S4
     - A chained write replays and hits M, but its data is still in the
       write buffer and no GO will come to trigger the resend. A snoop
       arriving before the commit takes the line, and the commit then sets M
       again: two owners.
     - Two owners
     - A write replay that hits E or M counts as having its GO. It requests
       its resend at once, and snoops to the line park on it until its
       completion retires.
     - ``race_chain_replay_m``, ``race_owned_replay_stream``; message model
   * - S5
     - Two same-ID writes to one line: the older is refused at T2 while the
       younger is in T1, and the younger is accepted a cycle later when a
       tracker frees. The older then commits last.
     - Order lost
     - When T2 refuses a port request, younger requests from that port to
       the same line in A or T1 are refused too and join the retry list
       behind it.
     - ``race_refused_same_id``; pipeline model
   * - S6
     - The snoop budget counted growth of the queue but not its final depth.
       With a completion bubble in every five cycles a bank serves 0.6
       snoops per cycle, 32 slots fill, and a snoop spends about 48 cycles
       in the block.
     - Misses snoop bound
     - Ordinary completions get no slot while the bank's snoop queue holds
       more than eight snoops. The bound is recomputed in the
       microarchitecture document.
     - ``race_bound_bubbles``
   * - M1
     - A non-allocating read finds its line busy after an earlier write to
       the line has committed and been acknowledged. RdCurr marks no line,
       so it was issued at once and returned host memory, which is older
       than the committed write.
     - Stale data
     - A RdCurr that finds its line busy joins the chain like any other
       read and is served when it replays.
     - ``race_rdcurr_busy``, ``coh_random`` seed 2; message model
   * - M2
     - A RdCurr without a way is outstanding for an idle line when a
       full-line write to the line misses. The write took a way beside the
       RdCurr, committed in M and was evicted, so the host held the RdCurr
       and the DirtyEvict of the line together. In a second case a younger
       RdCurr of the line was also sent at once and answered first, the
       host CPU then wrote the line, and the older RdCurr returned the newer
       value.
     - Stale data, host ordering
     - A miss beside a live RdCurr without a way takes a way and heads the
       chain in state I, and its request is held until the RdCurr retires.
       Later requests chain behind it.
     - message model, scope rdcurr
   * - N1
     - Write completions that hold a commit line ranked as urgent. With write
       GOs arriving one per cycle in one bank, the slice refills freed lines
       and these completions take every grant, so a snoop to a clean line
       waits about 75 cycles.
     - Misses snoop bound
     - Only a parked snoop makes a tracker urgent. Commit line holders rank
       with other completions, and trackers without a parked snoop hold at
       most 8 of the 16 lines.
     - ``race_snoop_load``, ``race_bound_bubbles``
   * - N2
     - Every parked snoop cost two grants, its own pass and the completion.
       Thirty-two snoops that park on trackers already holding GO and data,
       arriving one per cycle in one bank, need 64 grants, and the last is
       answered 43 to 59 cycles after acceptance.
     - Misses snoop bound
     - A snoop presented to a bank is compared with the trackers that own
       their lines and parks at once without a pipeline pass. Only a snoop
       meeting a tracker whose op is between A and T2 takes the pipeline.
     - ``race_park8``, ``race_bound_bubbles``; snoop engine unit test ``park_answer``; pipeline model
   * - N3
     - The wait for same-set data writes made each same-set write
       completion cost three or four cycles, so 16 parked writes in one set
       were answered 46 cycles after their last halves.
     - Misses snoop bound, write rate
     - The wait is removed. Data ops reach the macros at T2 in grant order,
       and only the merge write-back needs its existing bubble.
     - ``race_same_set``, ``coh_random``; pipeline model
   * - N4
     - One port's write buffer serves resends for four banks in round
       robin, so a bank whose parked writes came from a busy port gets one
       resend in four cycles.
     - Misses snoop bound
     - A resend for a tracker with a parked snoop is marked urgent and the
       port serves it first. The write rate is stated per port.
     - ``race_bound_bubbles``
   * - N5
     - An ownership read that gets the illegal GO-S was completed at once.
       Its index was reused and the late halves were taken as the new
       tracker's data. A write given GO-I had no stated outcome.
     - Corruption
     - A tracker completes only after every half its opcode carries,
       whatever its GO state. A write with GO-I or an illegal GO asks for
       no resend, writes no data, sets the line to I and returns SLVERR.
     - ``own_go_s``, ``own_go_i``, ``err_go_state``, ``go_i``; message model
   * - N6
     - Only refused port requests raised the victim want flag, so a flush
       in a bank without port traffic never got an entry while three other
       banks kept wanting.
     - Flush hang
     - A flush op refused for want of a victim entry raises the flag too.
     - ``race_victim_fill_set``, ``uc5_flush_traffic``
   * - N7
     - Snoop data from a victim entry was read from the entry when sent. A
       release and reuse of the entry in between would send another line.
       Snoop data also had no stated priority over pull data.
     - Corruption, misses data bound
     - The entry's line is copied into the slot's own buffer line after T2.
       Snoop data has strict priority on D2H Data.
     - ``race_victim_snoop``, ``own_snoop_e_victim``
   * - N8
     - A snoop that waits on an owned line is answered only after the
       tracker's data arrives, which can be any time after acceptance.
     - Target reading
     - No change. The specification counts a waiting snoop's budget from
       its tracker's last GO or half. In the acceptance case of the first
       use case the host holds D2H Request back, so no snoop waits on a
       tracker there.
     - ``race_snoop_load``
   * - N9
     - Eight chained partial writes replay on M lines back to back and
       their loads take both host half array write ports in eight
       consecutive cycles, while lines of 32 other write trackers of the
       bank arrive. The oldest half passes the fill stall age, but a bubble
       at A frees the ports only four cycles later, so the bank grants
       nothing for nine cycles and a queued snoop misses the bound.
     - Misses snoop bound
     - The slice offers no write replay while any write tracker of the bank
       has a half not yet written, and offers write replays at least four
       cycles apart. A host half then waits at most one cycle for a load,
       and a load never causes a fill stall. Assertions check the spacing.
     - ``race_chain_replay_m``, ``race_snoop_queue_bank``
   * - N10
     - The resend of an owned replay is requested before any snoop can
       park on it, so without more it would be served behind 31 urgent
       resends of other banks at the same port and answered 44 cycles
       after acceptance.
     - Misses snoop bound
     - A pending resend request is raised to urgent in place when a snoop
       parks on its tracker. This was already the design's behaviour and
       is now stated in the plan.
     - tracker unit testbench monitor, in every unit test
   * - N11
     - Question: if the replay's ownership became visible only after a
       separate slice update, a snoop decided one cycle behind the replay
       would be answered from the stable M state while the tracker commits
       M, giving two owners.
     - Two owners (if so)
     - The tracker owns the line from the cycle after the replay's T2, so a
       snoop decided in that cycle parks on it. An assertion checks it.
     - assertion in every test
   * - N12
     - Question: a host half that waits behind a load could be counted as
       written on arrival, and the completion could read the entry before
       the half lands.
     - Stale data (if so)
     - A half counts as written at the fill queue's done pulse, the cycle
       after it is written. An assertion checks that both halves are written
       or loaded before every read of an entry.
     - assertion in every test
   * - N13
     - A read replay or a plain completion offered in the op register gets
       no grant while snoops arrive every cycle, and a read replay also
       waits for a read buffer credit. An urgent completion of another
       tracker of the slice is picked only when the register frees, so the
       snoop parked on it waits for as long as the snoops keep coming.
     - Misses snoop bound
     - An urgent completion replaces an offered op that is neither urgent
       nor granted. The displaced op goes back to its tracker. An urgent
       completion then waits at most one cycle for the op register.
     - ``race_snoop_write_load``, unit test ``op_displace``, assertion in
       every test
   * - N14
     - The ``urgent`` bit of a resend request or an offered op rises while
       it waits, which a check that the whole payload is held until ready
       would report.
     - Plan ambiguity
     - ``urgent`` is stated to be outside the held payload. It may rise
       while a request waits and never falls before the grant, and it has
       a check of its own.
     - assertion in every test
   * - N15
     - The resend bound counted from the first cycle a tracker waits for
       its request fails for a tracker whose snoop parks much later.
     - Plan ambiguity
     - The bound is counted from the later of the cycle the tracker starts
       to wait and the cycle after its snoop parks.
     - ``race_snoop_write_load``, unit test ``resend_raise``
   * - N16
     - The spacing of write replays was stated as three cycles after the
       previous grant, which allows loads three cycles apart against the
       four the host half array needs. The rule on the offered op was also
       compared with a grant rule that was not stated.
     - Plan ambiguity
     - The plan states four cycles and the grant rule it matches.
     - ``a_sched_write_replay_spaced``
   * - N17
     - The plan did not say which tracker a displacing completion belongs
       to, nor in which cycle an offered completion whose own snoop parks
       is raised. A completion can also be displaced in the cycle its own
       snoop parks, before its raise.
     - Plan ambiguity
     - The displacing completion is always of another tracker, because the
       pick skips the tracker held in the op register. The raised op is
       offered from the cycle after the park shows in the slice's table,
       and the raise goes ahead of a displacement. A
       completion displaced in its own park cycle is picked again as urgent
       after the grant of the completion that displaced it.
     - unit test ``op_displace``, assertion in every test
   * - N18
     - The single-snoop budgets counted one cycle for a displaced op,
       although the urgent completion is loaded at the same edge as into an
       empty op register. A sentence compared the replay spacing with a
       rule stated on grants that does not hold for a rule stated on picks,
       and the credit a read replay waits for was named differently from
       the section on arbitration.
     - Plan wording
     - The budgets are 27 and 25 cycles again and a displacement costs no
       cycle. The comparison is removed and the credit is called the
       landing credit.
     - none needed
   * - N19
     - A completion displaced by an urgent one was owed six turns, but the
       losses the plan allows (three snoop grants, two tag write bubbles and
       one fill stall in five cycles) can use up all seven offers. The
       completion then waits as an ordinary candidate behind the rest of the
       urgent run, about 30 cycles against the stated 16.
     - Missed bound
     - A displaced completion is owed ten turns, which the loss budget
       cannot use up, and the bound is restated from that budget as 19
       cycles and asserted (``a_displaced_granted``). Keeping the turn until
       the grant was dropped after P2.
     - unit test ``displace_bound`` (16 cycles, 8 offers lost);
       ``wait_displaced`` (5 cycles, 24 displacements per seed, losses to
       snoops only)
   * - N20
     - Parked trackers are served in the order of their last GO or half, not
       of the start of their snoop's budget. Snoops accepted one per cycle on
       31 older trackers whose data is in, while the plain completions hold
       the commit lines, pass a younger tracker whose budget has started, and
       its snoop is answered about 46 cycles after that start.
     - Missed bound
     - A tracker's age starts when it holds both its last GO or half and a
       parked snoop. A snoop that parks after the data lags its budget, see
       P1.
     - ``wait_park_age`` (29 cycles)
   * - N21
     - A parked write asks for its resend before its halves are written, so
       with a backed-up fill lane its completion could read the host half
       array before the last half lands and forward stale bytes.
     - Data corruption (claimed)
     - Not a fault. The early resend only claims a commit line, and the
       completion is picked only after the fill queue's done pulse of every
       half. The plan's cycle table now gives the fill wait.
     - ``wait_park_pairs``, ``wait_park_groups``, ``race_park8``
   * - N22
     - The row of three budgets per cycle for 32 parked snoops counts seven
       fill stalls in a 40-cycle wait, where one stall in five cycles gives
       eight, so the worst case is 41 to 42 cycles.
     - Missed bound
     - Open. With fill stalls paired at most once in 12 cycles the figure is
       41 cycles. The bank grants one op per cycle, so no order of service
       recovers it. Listed in the known issues.
     - ``wait_three_budgets`` (41 and 42 cycles, known issue), ``wait_park_groups``
   * - N23
     - An H2D Data lane is one FIFO for all four banks. While one bank takes
       a stream of host halves of one position, its lane writes one half in
       two cycles and holds back the halves of other banks, so a snoop parked
       in another bank is answered past 40 cycles.
     - Missed bound
     - Each lane writes its own copy of the host half array, and a per
       tracker and half select picks the copy at the completion, so a write
       half waits at most 1 cycle and only on lane 0.
     - ``wait_lane_position`` (29 cycles)
   * - N24
     - The host half bound started at the head of a lane, although a half can
       first wait behind three others, and the snoop budget counted the fill
       write as one cycle.
     - Plan wording
     - The wait is stated from entry into the fill queue, at most 11 cycles
       in a lane of host halves, and the head bound is asserted.
     - ``wait_lane_position``
   * - N25
     - A fill half that waits for a busy macro asks for a bubble in every
       cycle, up to three in a row and more when the halves of both lanes
       want the same macro, so the snoop budget's one fill stall in five
       cycles does not hold.
     - Missed bound
     - Fill stalls come as a pair of bubbles, at most one pair in any 12
       cycles, and a read half's wait at the head of its lane is bounded
       (F2, 23 cycles). Both are asserted. The longer read half wait is
       found in P4 and P5.
     - ``wait_fill_macro`` (2 stalls in 12 cycles, snoop 15 cycles)
   * - P1
     - A snoop accepted after its tracker's data is in starts the tracker's
       age only at its park, about 6 cycles later, so it can be served after
       younger budgets. With budgets starting three per cycle it is answered
       41 cycles after acceptance, 43 with the start-up cost X.
     - Missed bound
     - Open. The plan states the lag. The change that carries acceptance
       stamps was not taken (see the scope). Listed in the known issues.
     - ``wait_late_park`` (39 and 41 cycles after acceptance, known issue)
   * - P2
     - A displaced completion that keeps its turn until granted gives every
       other grant to queued snoops while more than 8 wait, so the youngest
       parked snoop is answered 43 cycles after its budget start.
     - Missed bound
     - The turn is capped at ten, which bounds what the displaced completion
       hands to queued snoops. About 34 cycles by estimate, not simulated.
     - none (found by reading)
   * - P3
     - The plan still states 42 cycles for budgets starting three per cycle.
     - Missed bound
     - Same as N22.
     - ``wait_park_groups``
   * - P4
     - With fill stalls spaced 12 cycles apart, read halves queued on one
       busy macro drain at one or two per pair, so a snoop parked on an
       ownership read behind three of them is answered about 49 cycles after
       its budget start.
     - Missed bound
     - Fixed where port ops keep the macro busy. The fill hold stops port
       requests and flush ops, and the half is written within F3 (5 + k
       cycles). Open where snoops keep it busy (Q1).
     - ``wait_read_drain`` (21 cycles), ``wait_fill_macro``
   * - P5
     - The same drain holds the shared lane head, so a half of another bank
       behind read halves of a busy macro waits about 12 cycles per half
       ahead of it, and a snoop parked in that bank is answered about 57
       cycles after acceptance. The lane rate under such hits falls below
       the streaming figure.
     - Missed bound
     - Fixed where port ops keep the macro busy, as P4. A long run of halves
       of one macro in both lanes stays open (Q6).
     - ``wait_lane_drain`` (17 cycles), ``uc4_stream``, ``fill_stall_hits``
   * - P6
     - The lane select was described as set by a lane 1 write and cleared by
       a load, so a reused tracker index would read a stale lane 1 half.
     - Data corruption (claimed)
     - Not a fault. The select is written on every half write. The plan text
       is corrected, and an assertion checks the merged host line against
       the halves last written.
     - the assertion, in every test
   * - P7
     - The fill plan states 41 cycles for budgets starting three per cycle.
     - Missed bound
     - Same as N22.
     - ``wait_park_groups``
   * - P8
     - The parked snoop table counted too few fill stalls for one and two
       budgets per cycle.
     - Plan wording
     - The table reads 20 and 36 cycles.
     - ``wait_park_pairs`` (29 cycles)
   * - P9
     - The drain of a queue of 8 snoops ignores completions with a parked
       snoop, which rank above queued snoops, so a queued snoop is answered
       42 cycles after acceptance against the stated 26.
     - Missed bound
     - Open. The test's queue of 8 behind 24 parked completions is answered
       within 40 cycles, but not within the plan's 26. Listed in the known
       issues.
     - ``wait_queue_parked`` (39 cycles)

   * - Q1
     - Snoops that forward M lines of one way, one per cycle, keep a macro
       busy, which the hold cannot free. The read halves queued on it drain
       only in the fill stall pairs, and a snoop parked on an ownership read
       behind 8 of them is answered about 55 cycles after its last half.
     - Missed bound
     - Open. The plan states the case. Listed in the known issues.
     - ``wait_snoop_macro`` (known issue: 62 cycles behind 8 halves, 51
       behind 6)
   * - Q2
     - The snoop bound section still gave the old drain for every busy
       macro.
     - Plan wording
     - The section gives F3 for macros that port ops keep busy and points to
       the open cases.
     - none (wording)
   * - Q3
     - A hold that stays set while a fill queue lane holds two halves keeps
       port requests and flush ops of the bank back for about 127 cycles
       under a stream of host halves, and without limit if it watched the
       shared H2D Data lanes.
     - Hang
     - The hold watches the fill queue lanes only, a run lasts at most 12
       cycles, and every run is followed by 4 clear cycles (asserted,
       ``a_hold_window``).
     - unit tests ``storm``, ``random`` (longest run 12); ``uc3_hit_latency``,
       ``uc4_stream``
   * - Q4
     - The assertions did not check port reads or the drain bound.
     - Plan wording
     - ``a_fill_hold_no_port`` covers every port request and flush op, and
       ``a_drain_port_wait`` checks F3.
     - the assertions, in every test
   * - Q5
     - A half that becomes the head in the clear cycles after a run waits
       one cycle longer than F3 stated, because a merge granted in the last
       clear cycle writes its way back later.
     - Missed bound
     - F3 is restated as 5 + k cycles, at most 12 from entry into the fill
       queue.
     - unit tests ``drain_one`` (4), ``drain_two`` (5), ``random`` (11)
   * - Q6
     - A half behind a long run of halves of one macro of another bank in
       both H2D Data lanes waits about 80 cycles in the lane, because a
       macro takes one half per cycle, and the first draft had dropped the
       sentence that left this wait outside the budgets.
     - Missed bound
     - Open. The plan states the case, about 90 cycles. A test could not set
       up more than about 37 halves ahead across both lanes, because a bank
       has 64 trackers and a port 64 read lines, and it measured 39 cycles.
       Listed in the known issues, because port ops that take the macro at
       the hold's full limit would give about 60.
     - ``wait_lane_run`` (39 cycles)
   * - Q7
     - The hold also rose on a conflict between two read halves or with a
       snoop, completion or replay, which holding ports cannot clear, and
       delayed read hits by 2 to 5 cycles.
     - Missed bound
     - The hold starts only when a port op took the half's macro.
     - ``uc3_hit_latency`` (7 cycles), ``fill_stall_hits`` (18 cycles)
   * - Q8
     - Four clear cycles in any 16 did not follow from the rule, since a run
       that ended early could be followed by a new run at once.
     - Hang
     - Every run is followed by 4 clear cycles, and the window is asserted.
     - ``a_hold_window``, unit test ``storm``
   * - Q9
     - The streaming limit under the hold was not stated.
     - Plan wording
     - The plan gives at most 4 port grants in 16 cycles while the hold runs
       at its limit.
     - none (wording)
   * - Q10
     - A host that sends one snoop per cycle to one bank holds back its port
       requests, replays and flush ops without limit, because they are
       granted only when no snoop waits.
     - Hang (wait set by the host)
     - Kept, because the requirements give snoops strict priority over device
       requests. The plan now states that the wait is set by the host and
       ends once the bank's snoop queue empties, and that the other banks go
       on. A limit on snoop runs was reviewed and not taken (rows Q12 to
       Q18). Listed in the known issues.
     - ``stream_snoop_read``, ``stream_snoop_write``, ``stream_snoop_fwd``,
       ``stream_snoop_flush`` (known issues: each access waits for the whole
       stream and is answered 1 to 2 cycles after it)
   * - Q11
     - A snoop accepted on a tracker whose data is in starts a budget too, so
       budgets start up to four per cycle, and the plan's own figure for
       that row is 44 cycles.
     - Missed bound
     - Open, as N22. Listed in the known issues.
     - none (found by reading)
   * - Q12
     - The turn after 48 snoop grants grants a plain completion while more
       than 8 snoops wait, which the completion rule forbids, so under one
       reading the bank grants nothing and hangs, and under another the
       completion blocks the slice's replays.
     - Hang
     - Change not taken.
     - none (review of the change)
   * - Q13
     - A flush op kept back by the fill hold, or a read without a landing
       credit, counted as waiting and took the turn without being granted,
       so snoops lost up to 12 cycles.
     - Missed bound
     - Change not taken.
     - none (review of the change)
   * - Q14
     - A turn inside the wait of a full snoop queue takes a grant and can
       leave a bubble, which gives 41 to 42 cycles against 40.
     - Missed bound
     - Change not taken.
     - none (review of the change)
   * - Q15
     - A partial port write that misses leaves two bubbles, a merge bubble
       after A and a tag write at T2, so two such writes granted just before
       a full snoop queue forms bring its worst case to 41 cycles.
     - Missed bound
     - Open. The plan gives 41 for the full queue. A test with 30 parked
       completions and 2 queued snoops behind one or two such writes
       measured 42, and one write is enough. Listed in the known issues.
     - ``race_queue_partial_miss`` (known issue: 42 cycles)
   * - Q16
     - The drain of a queue of 8 snoops can hold three completions, not two,
       so it gives 27 cycles rather than 26.
     - Plan wording
     - The plan gives 27 cycles.
     - none (wording)
   * - Q17
     - A write replay granted by the turn can take a queued snoop's line, so
       the snoop parks behind the replay's resend round trip, about 50
       cycles after acceptance in a full queue.
     - Missed bound
     - Change not taken.
     - none (review of the change)
   * - Q18
     - Completions and replays, first in the turn's order, clear the count,
       so a port request behind a steady flow of them waits far longer than
       48 snoop grants.
     - Missed bound
     - Change not taken.
     - none (review of the change)
   * - S1
     - A port polls a line with non-allocating reads on two IDs while
       another port writes the line once. Every retire kicks both retry
       lists, and when the round robin reaches the polling port first its
       next RdCurr is allocated ahead of the write, so the write is refused
       again on every round.
     - Hang
     - The refusal was dropped. A request that meets a live RdCurr tracker
       takes a way and waits for it, and later requests chain behind it.
     - none (the refusal was not taken)
   * - S2
     - Four reads of a port to the line of a live RdCurr fill its retry
       list for the bank, so a hit of that port to another line of the bank
       waits a host round trip.
     - Missed bound
     - As S1. No request is refused for a RdCurr.
     - none (the refusal was not taken)
   * - S3
     - A RdCurr tracker that retires at T2 while a same-line op is in T1 is
       still seen by that op, which is refused after the retire kick.
     - Hang
     - A retire of the matching index in the T1 or T2 cycle clears the hit,
       and the held tracker counts a retire in its allocation cycle.
     - cover point ``c_rdcurr_retire_masked``
   * - S4
     - A new same-line request of a port could pass an older one waiting
       in its retry list.
     - Plan wording
     - None needed. A new request that matches a waiting retry entry is
       placed behind it in the list.
     - none (wording)
   * - S5
     - The plan does not say what a chained RdCurr that replays on an
       invalid line does.
     - Plan wording
     - None needed. It sends RdCurr on its way, takes its halves to the port
       and installs nothing, as the interface states for a chained request.
     - ``race_rdcurr_busy``, ``nonalloc_chain_go_i``
   * - S6
     - A RdCurr allocated at T2 was to refuse same-line requests in A and
       T1 of that cycle. They wait for the kick of that tracker's retire, a
       host round trip, and hold back the port's hits in the bank meanwhile.
     - Missed bound
     - The op in T1 takes the hit and index from the allocation itself (a
       forward), and an op in A meets the tracker in the slice.
     - cover point ``c_rdcurr_fwd_held``
   * - S7
     - An op meets both a live RdCurr tracker and a victim entry of its line
       whose release falls in its T1 or T2 cycle. If the release let it send
       at once, its request would be outstanding beside the RdCurr.
     - Data corruption
     - The RdCurr wait takes precedence. The op waits only for the RdCurr
       tracker, which waits for the entry.
     - cover point ``c_rdcurr_held_on_victim``
   * - S8
     - The plan does not say that the requests of one port to one line reach
       T2 in issue order across reads and writes. Checked against the RTL,
       the bank queue picked its read and write queues in turn, so a younger
       write of a line could reach the bank ahead of an older read of it that
       was still queued, or the reverse.
     - Data order
     - Each queued line counts the older lines of the other queue, and a
       head waits while one of them is to its line. The older head never
       waits.
     - assertion ``a_order_pick_free``, the port's bounded order check
   * - S9
     - The tracker slice proof never allocates a held chain head, so the
       new wait is checked only in simulation.
     - Minor
     - The proof's neighbour model allocates held heads, and the proof
       shows that no tracker of a line sends while a RdCurr tracker without
       a way of that line is live.
     - ``make formal`` (tracker slice)

3. Protocol models
==================

The two models of ``make model`` are written in Murphi and checked by rumur.
The message model follows the messages between the cache and the host home
agent as atomic steps, and the pipeline model follows one bank cycle by
cycle with its arrays, forwards and interlocks. Both check single ownership,
the data seen by every read and snoop, the order of same-line requests, and
that every snoop is answered and every request retires. A message that a
state does not expect stops the check as an error. A run that does not finish
within five minutes counts as failed. The size of each model and what it
leaves out are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Model
     - Size
     - Left out
   * - message
     - 1 port, 2 lines, 2 trackers, 1 snoop slot, 1 victim entry, 2 commit
       lines (at most 1 held by trackers without a parked snoop), 2 writes
       in total by the device and the host CPU
     - banks, pipeline timing, credits, reset, and broken host ordering
       rules other than illegal GO states
   * - pipeline
     - 1 set with one way, 2 lines, 2 trackers, 2 requests of one port,
       1 snoop slot sending SnpInv, 1 victim entry, 2 writes
     - fill queue and fill stalls, landing credits, other snoop opcodes,
       RdCurr, ownership reads and flush. GO arrives with both halves, a
       victim entry is pulled and freed in one step, and a snoop parks at
       presentation only in a cycle in which the arbiter grants

The message model is checked in four scopes, because any two of its optional
flows together run past the time limit. Every scope holds RdShared, partial
and full writes, write hits, chains, evictions and all three snoop opcodes,
and adds the flow listed below.

=========  ======================================================
Scope      Added flow
=========  ======================================================
rdcurr     non-allocating reads (RdCurr), and misses held behind a RdCurr
           without a way
flush      flush by range
own        ownership reads, E lines, CleanEvict, snoops on E, with 1 write
           instead of 2
bad_go     an illegal GO state for every opcode that takes a GO
=========  ======================================================

The message model takes all its requests from one port, in the order in
which it allocates them. No request may be served data newer than a
younger request of its line was served, so an older read never sees a
younger write. A RdCurr must also not return data older than its line held
when it was issued or than an older request of the line was served, and
every other read that installs its line must return the latest value. The
host of the model checks that it never holds a device request and an
eviction of one line at the same time.

The models fix three points that the plan leaves open. The host of the
message model records an illegal GO state in its directory as GO-I, which is
the outcome the block gives it, so any copy that the block keeps after an
illegal GO is caught as a second owner. A write that replays on an E or M
line takes that state as its GO, which is never illegal, so a full-line
write that replays on M commits. The pipeline model takes the merge bubble
after every op that may merge, that is every port write without all 64
strobes (every port write of the model) and every completion of a write that
replayed on an owned line, because a merge is known only at T2 and the bubble
must be taken at A. The design no longer merges on such a completion, since
the replay loads the line into the host half array, so the model takes one
bubble more than the design. The load itself is not modelled.

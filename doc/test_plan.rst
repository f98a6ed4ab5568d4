=======================
Holywood-DCOH Test Plan
=======================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Verification Environment
========================

The block is verified at its ports by the top-level testbench. Four AXI
masters and a host agent drive the ports, and every read, snoop response,
forwarded line and write-back is checked against the reference model, which
keeps the value of every line over time and the host's directory. The
concurrent assertions of the RTL are on in every test, so a broken unit
handshake or a port rule fails the test where it happens. Each test runs on
a fixed seed from the test list, and a test that fails is listed as a known
issue, never dropped. The list gives the test, the seed and the text of every
error the run reports, and the run is excused only when its log holds exactly
those errors.

The tracker slice and the snoop engine also have unit testbenches, which
reach their limits and orderings more directly than the ports can. The
mutant runner plants faults in copies of the RTL and checks that the named
test catches each one. Neither is part of the coverage figures below.

Coverage is measured on the top-level tests only. The model that the test
run builds is instrumented for Verilator line, branch and user coverage, and
every test writes its own data file. The measures are listed below.

==================  ==========================================================
Measure             Definition and goal
==================  ==========================================================
line                every Verilator line point of the RTL outside the macro
                    models (statement blocks and case items), counted once
                    per source position and hit when any instance hits it.
                    At least 90%
branch              every Verilator branch point of the same RTL (both arms
                    of every if and of every conditional operator). At
                    least 90%
cover point         every concurrent cover property of the RTL and of the
                    bound cover modules of the testbench. Each must be hit
==================  ==========================================================

The cover points of the testbench sit in bound modules, one for each unit
they observe, and name the unit's own signals. The units are listed below.

=====================  =====================================================
Bound to               Points on
=====================  =====================================================
``hwd_bank_decide``    snoop decisions, write hits, refusals, flush walk
``hwd_trk_slice``      GO and halves, parked snoops, chains, a full slice
``hwd_d2h_tx``         D2H channels held without credit
``hwd_err_log``        every error class
``hwd_dcoh``           AXI bursts and backpressure, H2D credits, occupancy,
                       reset with every tracker live
=====================  =====================================================

Verilator adds the counts of all instances of a module, so a point that must
be seen on each lane is written once for each lane. A point that no test can
reach is excluded only with its reason, which is given in the coverage
script next to the exclusion, and it is still reported with its count.

The points of this plan are the cover names of the bound modules, and the
RTL's own cover properties are named where they show a case of the plan. A
test named for a point is one that hits it, and the list is not exhaustive.

Line Requests
=============

The AXI requests and the line states they meet are exercised by the tests
below.

========================================  ==============================  ========================================
Case                                      Tests                           Cover points
========================================  ==============================  ========================================
read hit and miss, RdShared, GO-S         ``read_miss_hit``,              line and branch coverage
                                          ``uc3_hit_latency``
non-allocating read, RdCurr               ``rdcurr``,                     line and branch coverage
                                          ``race_rdcurr_busy``
write hit on M, partial and full          ``write_hit``                   line and branch coverage
silent write hit on E, line to M          ``own_read_write_hit``          ``c_write_hit_e_partial``,
                                                                          ``c_write_hit_e_full``
write miss, RdOwn and RdOwnNoData         ``write_miss_partial``,         line and branch coverage
                                          ``write_miss_full``
write to an S line                        ``upgrade_s``                   line and branch coverage
ownership read, GO-E, GO-M, GO-I, GO-S    ``own_port_ctrl``,              line and branch coverage
                                          ``own_go_i``, ``own_go_s``
========================================  ==============================  ========================================

Evictions
=========

S lines are dropped, E lines leave by CleanEvict and M lines by DirtyEvict.
The cases are listed below.

========================================  ==============================  ========================================
Case                                      Tests                           Cover points
========================================  ==============================  ========================================
M victim, WritePull, Cmp                  ``evict_dirty``                 line and branch coverage
S victim dropped                          ``evict_silent_s``              line and branch coverage
E victim, CleanEvict                      ``own_clean_evict``             line and branch coverage
request to a line in the victim buffer    ``race_t2_victim``,             ``c_trk_vb_same_cycle`` (RTL)
                                          ``race_victim_fill_set``
a bank refused for want of an entry       ``race_victim_fill_set``        ``c_refuse_vb_full``, ``c_steal``
                                                                          and ``c_all_want`` (RTL)
snoop copying a victim line that has not  ``cover_victim_sweep``          ``c_vb_copy_wait`` (RTL)
reached its entry
snoop copies of two banks pending         ``cover_victim_copy``           ``c_vb_copy_two`` (RTL)
together
========================================  ==============================  ========================================

Snoops
======

Stable line state
-----------------

Each snoop type is sent to a line in each state. The points count the
snoops decided from the stable state, parked snoops excluded.

=========  ==================  ==================  ==================  ==================
Snoop      I                   S                   E                   M
=========  ==================  ==================  ==================  ==================
SnpData    ``c_snp_data_i``    ``c_snp_data_s``    ``c_snp_data_e``    ``c_snp_data_m``
SnpInv     ``c_snp_inv_i``     ``c_snp_inv_s``     ``c_snp_inv_e``     ``c_snp_inv_m``
SnpCur     ``c_snp_cur_i``     ``c_snp_cur_s``     ``c_snp_cur_e``     ``c_snp_cur_m``
=========  ==================  ==================  ==================  ==================

The directed tests are ``snoop_data``, ``snoop_inv`` and ``snoop_cur`` for
I, S and M, and ``own_snoop_e`` for E. ``coh_random`` and ``coh_random_own``
send every type at random.

Victim entries
--------------

A snoop to a line held in the victim buffer is answered from the entry. The
points are listed below by the entry's state and whether its WritePull has
arrived.

=========  =======================  =======================  ===========================
Snoop      E, before WritePull      M, before WritePull      after WritePull
=========  =======================  =======================  ===========================
SnpData    ``c_snp_data_vic_e``     ``c_snp_data_vic_m``     ``c_snp_data_vic_pulled``
SnpInv     ``c_snp_inv_vic_e``      ``c_snp_inv_vic_m``      ``c_snp_inv_vic_pulled``
SnpCur     ``c_snp_cur_vic_e``      ``c_snp_cur_vic_m``      ``c_snp_cur_vic_pulled``
=========  =======================  =======================  ===========================

The directed tests are ``race_victim_snoop`` and ``snoop_victim_banks`` for
M entries, ``own_snoop_e_victim`` for E entries, and
``snoop_victim_pulled`` for snoops after the WritePull.

Tracker states
--------------

A snoop to a busy line meets the head tracker of its chain. Before GO it is
answered from the stable state, and after GO it parks until the head's
completion. The points below count the snoops against a head without GO
(at T2) and the parks by the halves the head had seen.

=========  ===========================  ========================  =========================  ========================
Snoop      before GO                    after GO, no half         after GO, one half         after GO, both halves
=========  ===========================  ========================  =========================  ========================
SnpData    ``c_snp_data_head_no_go``    ``c_park_data_no_half``   ``c_park_data_one_half``   ``c_park_data_halves``
SnpInv     ``c_snp_inv_head_no_go``     ``c_park_inv_no_half``    ``c_park_inv_one_half``    ``c_park_inv_halves``
SnpCur     ``c_snp_cur_head_no_go``     ``c_park_cur_no_half``    ``c_park_cur_one_half``    ``c_park_cur_halves``
=========  ===========================  ========================  =========================  ========================

The directed tests are ``race_park_go``, ``race_park8``,
``own_snoop_before_halves`` and ``snoop_park_halves``. A snoop that parks
at T2 because its head's op was in flight is ``c_snp_parked_at_t2``, one
that parks at presentation is ``c_park_at_presentation`` (RTL), and one
parked on a write that replayed on an owned line is ``c_park_owned_replay``.

GO and Data Order
=================

GO and the two halves of a request may arrive in any order and each half on
either lane. The points below count GO by the halves already seen and each
half by its lane, whether it is the first or the second half, and whether
GO has arrived.

======================================  ======================================
Case                                    Cover points
======================================  ======================================
GO before both halves                   ``c_go_before_halves``
GO between the halves                   ``c_go_between_halves``
GO after both halves                    ``c_go_after_halves``
GO for RdOwnNoData                      ``c_go_nodata``
lane 0, first half before GO            ``c_lane0_first_before_go``
lane 0, first half after GO             ``c_lane0_first_after_go``
lane 0, second half before GO           ``c_lane0_second_before_go``
lane 0, second half after GO            ``c_lane0_second_after_go``
lane 1, the same four cases             ``c_lane1_first_before_go`` and
                                        the three like it
both halves in one cycle                ``c_halves_both_lanes``
======================================  ======================================

The directed test is ``race_go_halves``, and ``coh_random`` varies the order
at random.

Named Races
===========

The races that the specification singles out are listed below with their
tests and points. In every test the host agent also fails a device request
and an eviction of one line that are open together. A request is open until
the host has sent its GO and every half it gets, and an eviction until the
host sends its Cmp.

========================================  ==============================  ========================================
Race                                      Tests                           Cover points
========================================  ==============================  ========================================
snoop after an exclusive GO, before       ``snoop_after_go``,             ``c_park_exclusive_go_before_halves``
both halves                               ``own_snoop_before_halves``
SnpInv on a victim entry awaiting its     ``race_victim_snoop``,          ``c_snp_inv_vic_e``, ``c_snp_inv_vic_m``
WritePull                                 ``own_snoop_e_victim``
GO before and after its data              ``race_go_halves``              ``c_go_before_halves``,
                                                                          ``c_go_after_halves``
RdOwnNoData for a full-line write and     ``rdown_nodata_snpdata``,       ``c_snp_data_nodata_no_go``,
SnpData, before GO, after GO before the   ``race_nodata_snp``             ``c_park_nodata_snp_data``,
commit, after the commit                                                  ``c_snp_data_m``
reset with all 256 trackers live          ``reset_all_trackers``          ``c_reset_all_live``
GO-I on an upgrade from S                 ``race_go_i_upgrade``           line and branch coverage
eviction and snoop back to back           ``race_victim_snoop``,          ``c_snp_inv_vic_m``
                                          ``race_t2_victim``
chained write replayed on an owned line   ``race_chain_replay_m``,        ``c_park_owned_replay``,
                                          ``race_owned_replay_stream``    ``c_snoop_behind_owned_replay`` (RTL)
older non-allocating read and a younger   ``order_read_same_id``,         line and branch coverage
read or write of its port to the line,    ``order_read_two_ids``,
the younger answered first by the host    ``order_write_after_read``
device request and eviction of one line,  ``order_rdcurr_evict``,           line and branch coverage
RdCurr included, in either order          ``order_evict_random``,
                                          ``race_t2_victim``
read and write of one port to one line    ``queue_order_read_write``,     line and branch coverage
queued in the port behind a full bank,    ``queue_order_write_read``
in either order
========================================  ==============================  ========================================

Resource Limits
===============

Each shared resource is filled to its limit by the tests below.

========================================  ==============================  ========================================
Resource                                  Tests                           Cover points
========================================  ==============================  ========================================
64 trackers of one slice                  ``uc3_hit_latency``,            ``c_slice_full``, ``c_trk_full`` (RTL),
                                          ``race_snoop_load``             ``c_refuse_trk_full``
all 256 trackers                          ``race_snoop_write_load``,      ``c_all_trackers_live``
                                          ``reset_all_trackers``
32 snoop slots                            ``race_snoop_queue_bank``,      ``c_snoop_slots_full``
                                          ``race_bound_bubbles``
16 victim entries                         ``race_victim_fill_set``        ``c_victims_full``, ``c_refuse_vb_full``
16 commit lines of a bank                 ``cover_commit_reads``          ``c_commit_all_full``,
                                                                          ``c_sched_commit_full``
16 busy ways of a set                     ``ways_busy_banks``             ``c_refuse_ways_busy``
chain of three or more trackers           ``race_chain``, ``coh_random``  ``c_chain_three``
========================================  ==============================  ========================================

Flush
=====

Flush-all and flush by range walk every set and evict each valid line in
range. The points count the flush ops that met a line in each state and
those that found an in-range line busy.

=========  ===================  ===================  ===================  ======================
Mode       S                    E                    M                    busy
=========  ===================  ===================  ===================  ======================
all        ``c_flush_all_s``    ``c_flush_all_e``    ``c_flush_all_m``    ``c_flush_all_busy``
range      ``c_flush_range_s``  ``c_flush_range_e``  ``c_flush_range_m``  ``c_flush_range_busy``
=========  ===================  ===================  ===================  ======================

The directed tests are ``flush_all``, ``flush_range``, ``own_flush``,
``flush_victim_credit`` and ``flush_retry_room``, and ``uc5_flush_traffic``
and ``uc5_flush_traffic_own`` flush under traffic. ``cover_flush_range_busy``
holds the upgrades of S lines in range at the host, so the walk meets them
busy. ``mixed_pages_flush`` flushes one of two pages under random bursts
on both, and checks that every line dirty at the start is written back once
and that no line in range is owned when the flush interrupt rises. A request
refused for a running flush is ``c_refuse_flush``.

Errors
======

Every error class of the error log is raised by its own test, which checks
the status, the first error and its identifiers, the count and the
interrupt. The classes are listed below.

==================  ==========================  ==========================
Class               Test                        Cover point
==================  ==========================  ==========================
``ErrRspCqid``      ``err_rsp_cqid``,           ``c_err_rsp_cqid``
                    ``err_rsp_idle``
``ErrDataCqid``     ``err_data_cqid``           ``c_err_data_cqid``
``ErrDupGo``        ``err_dup_go``              ``c_err_dup_go``
``ErrDupHalf``      ``err_dup_half``            ``c_err_dup_half``
``ErrDataNone``     ``err_data_none``           ``c_err_data_none``
``ErrGoState``      ``err_go_state``,           ``c_err_go_state``
                    ``own_go_s``
``ErrPullOrder``    ``err_pull_order``          ``c_err_pull_order``
``ErrCmpOrder``     ``err_cmp_order``           ``c_err_cmp_order``
``ErrSnpDup``       ``err_snp_dup``             ``c_err_snp_dup``
``ErrReqCredit``    ``err_req_credit``          ``c_err_req_credit``
``ErrRspCredit``    ``err_rsp_credit``          ``c_err_rsp_credit``
``ErrDataCredit``   ``err_data_credit``         ``c_err_data_credit``
==================  ==========================  ==========================

``err_banks_lanes`` raises errors from every bank and lane.
``cover_err_two_classes`` sends a GO and a half for free trackers at
distances from -6 to 6 cycles, and ``c_err_two_classes`` counts the cycles
in which two classes are logged together.

Flow Control
============

Every channel is held back by its receiver. The D2H channels wait for link
credits, and the AXI channels wait for ready. The block frees H2D Response
and Data entries as fast as they arrive, so with legal traffic only the H2D
Request channel can use up the host's credits (32 snoops outstanding). On
every H2D channel and lane a message sent without a credit is dropped and
logged. The cases are listed below.

========================================  ==============================  ========================================
Channel                                   Tests                           Cover points
========================================  ==============================  ========================================
D2H Request without credit                ``race_snoop_load``,            ``c_d2h_req_no_credit``
                                          ``flush_victim_credit``
D2H Response without credit               ``flush_victim_credit``         ``c_d2h_rsp_no_credit``
D2H Data without credit                   ``cover_d2h_data_credit``       ``c_d2h_data_no_credit``
snoop data and pull data together         ``coh_random``                  ``c_d2h_data_snoop_and_pull``
H2D Request, host credits used up         ``race_snoop_queue_bank``       ``c_h2d_req_used_up``
H2D Request without credit                ``err_req_credit``              ``c_h2d_req_no_credit``
H2D Response without credit               ``err_rsp_credit``              ``c_h2d_rsp_no_credit``
H2D Data without credit, each lane        ``err_data_credit``,            ``c_h2d_data0_no_credit``,
                                          ``err_banks_lanes``             ``c_h2d_data1_no_credit``
AR, AW and W without ready                ``reset_mid_traffic``,          ``c_ar_held``, ``c_aw_held``,
                                          ``axi_wbuf_limit``              ``c_w_held``
R and B held by the master                ``coh_random``                  ``c_r_held``, ``c_b_held``
========================================  ==============================  ========================================

AXI Bursts
==========

Every burst type is sent as a narrow transfer and from an unaligned start,
on reads and on writes. A WRAP burst must start aligned to its size, so its
unaligned case is a start inside its wrap span. The points are listed below.

=====  ===========================  ===========================  ===========================  ===========================
Type   read, narrow                 read, unaligned              write, narrow                write, unaligned
=====  ===========================  ===========================  ===========================  ===========================
INCR   ``c_ar_incr_narrow``         ``c_ar_incr_unaligned``      ``c_aw_incr_narrow``         ``c_aw_incr_unaligned``
WRAP   ``c_ar_wrap_narrow``         ``c_ar_wrap_unaligned``      ``c_aw_wrap_narrow``         ``c_aw_wrap_unaligned``
FIXED  ``c_ar_fixed_narrow``        ``c_ar_fixed_unaligned``     ``c_aw_fixed_narrow``        ``c_aw_fixed_unaligned``
=====  ===========================  ===========================  ===========================  ===========================

``coh_random`` draws the type, size and start of every burst at random, and
``axi_long_burst`` and ``axi_lock`` cover long and exclusive bursts.

Reset
=====

A reset in mid-traffic (``reset_mid_traffic``) and with all 256 trackers
live (``reset_all_trackers``) checks that no message of an old transaction
leaves the block, that the credit return restarts, and that AR and AW are
accepted only after initialization. ``c_reset_all_live`` shows the reset
taken while every tracker was live.

``reset_apb_stream`` runs an APB master that is not reset with the block
through twelve resets with back-to-back transfers, and through 21 more with
the first setup phase from three edges before the release to three after it.
No access phase may complete before the first cycle after the internal reset
release, every later one must complete at once, reads of ``ID``,
``VERSION`` and the written registers must give their specified or written
values, and writes that complete after the release are read back.

Bounded Waits
=============

Every wait with a stated bound has a test that drives its worst case the
plan knows and fails above the bound. The tests are listed below.

==========================================  ======================================================
Bound                                       Tests
==========================================  ======================================================
idle read hit, 8 cycles to the first R      ``uc3_hit_latency``, ``read_miss_hit``
beat
H2D Data rate, 0.9 lines per cycle          ``uc4_stream``
snoop answered within 40 cycles of its      ``race_snoop_load``, ``race_snoop_queue_bank``,
acceptance                                  ``race_snoop_write_load``, ``race_snoop_offset_sweep``
waiting snoop answered within 40 cycles     ``race_park8``, ``race_bound_bubbles``,
of its last GO or half                      ``race_owned_replay_stream``, ``wait_park_pairs``,
                                            ``wait_park_groups``, ``wait_lane_position``,
                                            ``wait_fill_macro``, ``wait_park_age``,
                                            ``cover_commit_full``, ``own_no_rbeat_wait``,
                                            ``victim_resnoop``
displaced completion granted within 19      unit test ``displace_bound``, ``wait_displaced``
cycles
write replay held by host halves at most    ``wait_replay_stream``
16 cycles
fill stalls, one pair in 12 cycles, and     ``wait_fill_macro``, ``fill_stall_hits``
the read half wait at the lane head
read half drain under the fill hold (F3),   ``wait_read_drain``, ``wait_lane_drain``, unit
and the hold window                         tests ``drain_one``, ``drain_two``, ``storm``,
                                            ``random``, ``host_only``
snoop waits of the open review rows         ``wait_late_park``, ``wait_three_budgets``
(P1, N22), listed as known issues
snoop parked behind read halves that        ``wait_snoop_macro`` (known issue), ``wait_lane_run``
snoops keep from their macro (Q1), or
behind a run of one macro in both lanes
(Q6)
queued snoops behind parked completions     ``wait_queue_parked``
(P9) and 32 results at once                 ``wait_results_burst``
a port's other banks not delayed by a       ``bank_block_port``, ``flush_retry_room``
blocked bank
port requests and flush ops of a bank held  ``stream_snoop_read``, ``stream_snoop_write``,
back by one snoop per cycle (Q10), listed   ``stream_snoop_fwd``, ``stream_snoop_flush``
as known issues, and the 40-cycle bound of
the snoops
full snoop queue after partial write        ``race_queue_partial_miss``
misses (Q15), listed as a known issue
read half written within 5 + k cycles       ``mixed_pages``, ``mixed_pages_flush``
under the fill hold, random INCR, WRAP and
FIXED bursts on two pages, with and
without a flush by range of one page
==========================================  ======================================================

``wait_lane_run`` queues at most about 37 halves of its run ahead of the
measured halves, against the 31 in each lane of review row Q6, because the
run drains while the host sends it and a bank has only 64 trackers.

``wait_displaced`` displaces its plain completion only through losses to
queued snoops. The whole loss budget of the bound, with tag writes and fill
stalls, is reached by the unit test alone.

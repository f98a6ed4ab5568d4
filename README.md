# Holywood-DCOH

Holywood-DCOH is the device coherency engine of a CXL Type 2 accelerator. It
keeps a 1 MiB, 16-way, four-bank MESI cache of host memory, serves four
256-bit AXI4 slave ports from it, and talks to the host home agent over the
six CXL.cache channels. The RTL is SystemVerilog, written for one 384 MHz
clock on ASAP7.

This revision is release 1.0 with its repairs. Every feature of the
requirements is built and tested at the top level, and no data corruption
is known. It is released short of its own criteria in the points that the
known issues below give in full: only the tracker slice has passed
`make pnr` with the current constraints, `make synth` and `make gls` were
last run on the revision before the repairs, and the 40-cycle snoop bound
is missed in a few corner cases (41 to 62 cycles). Because snoops take
strict priority over device requests, a host that keeps one bank's snoop
queue from emptying holds back that bank's device requests for as long as
it does so.

## Block diagram

```
            +-------------------------------- hwd_dcoh --------------------------------+
 AXI4 x4 -->| hwd_axi_port x4 --line req--> hwd_bank_pipe x4 --data op--> hwd_data_array x4 |
 (AR AW W)  |   read/write buffers  <--ack, done, lines, halves--+       32 macros per bank |
 <-- R, B   |   retry lists, resend  --resent line-------------->|  commit buffer, fills    |
            |                                  |  alloc, ops, status                         |
            |                           hwd_trk_slice x4 (64 trackers each)                  |
            |                                  |  GO, halves  ^ D2H Request                  |
 APB, irq <>| hwd_chan_ctrl: credits, H2D FIFOs, D2H arbiters, registers, flush, error log  |<> CXL.cache
            |                                  |  snoops      ^ responses, data              |   6 channels
            |                           hwd_snoop_eng (32 slots)   hwd_victim_buf (16 lines) |
            +-----------------------------------------------------------------------------+
```

## Features

- Four AXI4 slave ports, 256-bit data, 16 IDs, INCR, WRAP and FIXED bursts,
  narrow and unaligned transfers, per-ID R and B order, SLVERR for GO-I.
- A port stops taking AR or AW only when its read lines, write lines or
  write bursts run out. Requests that a bank refuses wait in per-bank lists
  of the port, so a bank whose trackers are all held does not stall the
  port's other banks, and the port resumes with no action of the master.
- Ownership reads: a per-port bit of `PORT_CTRL` makes allocating reads send
  RdOwn and install E or M. E lines leave by CleanEvict.
- Four address-interleaved banks, each with a five-stage lookup pipeline
  (A, T1, T2, D1, D2), 16-way tags and MESI state with the chain pointer in
  ASAP7 macros, tree pseudo-LRU, snoops ahead of device requests.
- Non-allocating reads that miss send RdCurr without taking a way. A
  request that misses the line while that RdCurr is outstanding takes a way
  and holds its own request until the RdCurr's halves are in, so a port's
  requests to one line are served in issue order and no request or eviction
  of the line is outstanding beside a RdCurr.
- 256 device request trackers with same-line chains, GO and data halves
  matched in any order on two data lanes, a host half array per bank with a
  copy for each data lane so that every write completion writes a whole
  line (a chained write that replays on an owned line loads the line there
  first, held back by host halves for at most 16 cycles), and 16 commit
  lines per bank, of which trackers without a parked snoop hold at most
  four.
- Fill writes that wait for a busy data macro take pipeline bubbles in
  pairs, at most one pair in any 12 cycles. A read half that a port op keeps
  from its macro sets the fill hold, which stops the bank's port requests and
  flush ops for 2 to 12 cycles at a time, with 4 clear cycles after each
  run, so the half is written within 5 + k cycles with k halves ahead of it.
- A tracker op stage of two always-loading registers, so the bank grant
  reaches no load enable. Trackers that have a parked snoop are served
  oldest first, by the cycle in which they hold both their last GO or half
  and the snoop, and a completion displaced by an urgent one is owed ten
  turns.
- 32 snoop slots, each with its own data line. A snoop to a line whose
  tracker owns it parks at presentation and is answered by that tracker's
  completion in the same pipeline pass.
- A 16-line victim buffer with the WritePull write flow, snoop hits (also a
  second snoop to an entry before its WritePull) and entries held for banks
  refused for want of one.
- Link credit counters on all six channels, H2D FIFOs of 32 requests, 32
  responses and two lanes of 32 data halves. An H2D credit can be used from
  the cycle after its return, and a message in the return cycle itself is
  logged as a credit error.
- APB registers with flush-all and flush-by-range, an error log per
  protocol violation class, and an interrupt. The APB port holds `pready`
  low while the block is in reset, so no transfer completes then.
- Concurrent assertions on every unit handshake and on the top-level ports
  (credits, AXI and APB handshakes), on in every test.
- A small size configuration of the same RTL (the define `HWD_SMALL`: 4
  sets, 4 ways, 4 trackers per bank, 4 snoop slots, 4 victim entries, 8
  buffer lines per port, no macros), with the product sizes as the default.

The interface is specified in `doc/interface.rst`, the internals in
`doc/microarchitecture.rst`, the test plan in `doc/test_plan.rst`, and the
review findings in `doc/design_review.rst`. `sw/hwd_dcoh_regs.h` is the
register header.

## Build and test

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, and for
synthesis the OpenROAD flow scripts with the ASAP7 platform (`$FLOW_HOME`).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design; waivers with reasons are in `lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop or a conflicting driver |
| `make test` | builds the top-level testbench with Verilator line and cover point instrumentation and the unit testbenches, and runs every test on its fixed seed; a run listed as a known issue is reported without failing the run only when it fails with exactly its listed errors |
| `make formal` | SymbiYosys proofs of the FIFO, the round-robin arbiter, the link credit counters, the tracker index pickers, the snoop engine, the tracker slice and the victim buffer, and bounded checks of the bank queue's retry room and the port's per-ID order, in `dv/formal` |
| `make mutants` | plants each mutant of `dv/mutants/mutants.tsv` (deliberate test bugs) in a copy of the RTL and runs the test named for it; fails on a survivor that is neither waived nor proved equivalent |
| `make coverage` | line, branch and cover point coverage of the RTL by every top-level test, read from the data of `make test` (or run anew); fails below 90% of line or branch points or on a cover point never hit |
| `make model` | the two rumur protocol models (outside CI) |
| `make synth` | ASAP7 synthesis of every unit copy side by side (`HWD_SYNTH_JOBS`, default 3), the top with the units as black boxes, and slow-corner timing of the whole design as one netlist (outside CI); `make synth DESIGN_NAME=<unit>` does one unit |
| `make pnr` | the OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/constraints.sdc`, one copy of each unit at the small size, both corners, and a report of cells, routing, DRC and setup and hold slack per corner that fails on a missing report (outside CI) |
| `make gls` | gate-level checks of the small size netlists, each taken from `syn/synth_unit.sh` and reused only while its sources are unchanged: each unit started from X in Icarus must leave reset with every control output known, and the top-level testbench runs with single-instance units replaced by their netlists (outside CI) |

The test command that CI runs is `make lint elab formal test coverage mutants` (through `.ci/run`).

## Results

The figures below were measured by the named targets. Every test named
ran in `make test` on this revision and met its limit or failed exactly as
its known-issue line gives. The figures of `uc4_stream`, `race_snoop_load`
(seed 1), `uc3_hit_latency`, `bank_block_port`, `wait_queue_parked` and the
known issues were read again from this revision's logs; the others were read
on earlier revisions and not read again. Targets are those of the
requirements.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| First R beat of an idle read hit after AR acceptance | 8 cycles | 7 cycles | `make test` (`uc3_hit_latency`, `read_miss_hit`) |
| Read hit behind a pending miss, miss's tracker slice full | not delayed | 7 cycles | `make test` (`uc3_hit_latency`) |
| Read hit to another bank of a port whose 40 refused reads wait on a bank with all trackers held, AR wait and first R beat | not delayed | 0 and 7 cycles (also as the port's 64th read line) | `make test` (`bank_block_port`) |
| H2D Data rate, sequential reads on four ports, 192-cycle host round trip, 8 D2H credits per channel | 0.9 lines per cycle | 0.999 lines per cycle | `make test` (`uc4_stream`) |
| Snoop response after acceptance under full load, D2H Request held 4,000 cycles | 40 cycles | 15 cycles (seed 1), 13 cycles (seed 4) | `make test` (`race_snoop_load`) |
| 32 queued snoops in one bank behind tag writes, merges and parked completions, response after acceptance | 40 cycles | 38 cycles (seed 1), 37 cycles (seed 3) | `make test` (`race_snoop_queue_bank`) |
| Snoops parked on 32 chained writes that replayed on owned lines of one bank, response after acceptance | 40 cycles | 17 cycles | `make test` (`race_owned_replay_stream`) |
| Eight snoops parked on writes of one bank, response after the last half | 40 cycles | 13 cycles | `make test` (`race_park8`) |
| 32 snoops parked on writes of one bank, response after the last half | 40 cycles | 14 cycles | `make test` (`race_bound_bubbles`) |
| 32 snoops parked in one bank on trackers that finish two per cycle (a GO and a last half, or two last halves), response after the last GO or half | 40 cycles | 29 cycles | `make test` (`wait_park_pairs`) |
| The same with three trackers finishing per cycle (a GO and two last halves) | 40 cycles | 33 cycles | `make test` (`wait_park_groups`) |
| 32 snoops parked in one bank whose last halves both lanes carry at one host half position, response after the last half | 40 cycles | 29 cycles | `make test` (`wait_lane_position`) |
| Snoops parked in the bank of a data macro that both lanes' read halves wait for under hits, response after the snoop or GO awaited; fill stall pairs in any 12 cycles; read half wait at the lane head | 40 cycles; 2; 23 cycles | 15 cycles; 2; 7 cycles | `make test` (`wait_fill_macro`) |
| 31 snoops accepted one per cycle on trackers whose data is in, and a younger tracker's snoop whose budget started first, response after its last half | 40 cycles | 13 cycles | `make test` (`wait_park_age`) |
| 32 snoops parked on writes of one bank whose halves all come late, with 4 plain writes holding commit lines, response after the last half | 40 cycles | 29 cycles | `make test` (`cover_commit_full`, seed 2) |
| 32 snoops parked on 20 reads and 12 writes of one bank while 4 plain writes hold commit lines, all 16 commit lines of the bank taken and loaded at once, response after the last half | 40 cycles | 28 cycles | `make test` (`cover_commit_reads`) |
| Plain completion displaced by urgent completions with the plan's whole loss budget, wait to its grant | 19 cycles | 16 cycles | `make test` (unit test `displace_bound`) |
| Plain completion displaced at the top level by a run of urgent completions, losses to queued snoops only, 24 displacements per seed | 19 cycles | 5 cycles (seeds 1 and 2) | `make test` (`wait_displaced`) |
| Snoop parked on an ownership read while R is held back, response after the last half | 40 cycles | 12 cycles | `make test` (`own_no_rbeat_wait`) |
| Snoops to lines with writes in flight under write load on four ports, all 256 trackers live at times, response after the last GO or half awaited | 40 cycles | 20 cycles (seeds 1 and 2) | `make test` (`race_snoop_write_load`) |
| Snoops at every offset from 4 cycles before to 6 after a GO or a last half, every bank, response after the last GO or half awaited | 40 cycles | 15 cycles | `make test` (`race_snoop_offset_sweep`) |
| Second snoop to a victim entry before its WritePull, 36 cases over E and M entries and every pair of snoop types | 40 cycles | 9 cycles | `make test` (`victim_resnoop`) |
| Forwarded data after its response, in every snoop bound test | 8 cycles | 2 cycles | `make test` (the snoop tests above) |
| Chained write replaying on an owned line under unbroken host write data into its bank, B after the B of the write ahead | 33 cycles (the test's limit from the write replay hold limit) | 28 cycles | `make test` (`wait_replay_stream`) |
| Read hit of a port that holds three refused reads of the same bank during a flush, first R beat after AR acceptance | 8 cycles | 7 cycles | `make test` (`flush_retry_room`) |
| Write bursts and write lines a port holds with GO withheld | 32 and 64 | 32 and 64 | `make test` (`axi_wburst_limit`, `axi_wbuf_limit`) |
| Read miss under a hit at the bank every cycle on the fill's way, first R beat after the last half | 20 cycles (the test's limit from the plan's fill stall rule) | 18 cycles | `make test` (`fill_stall_hits`) |
| Snoop parked on an ownership read whose last half waits behind 4 to 12 read halves of a macro that port hits keep busy, response after the last half | 40 cycles | 21 cycles | `make test` (`wait_read_drain`) |
| Snoop parked in a bank whose half waits in an H2D Data lane behind 9 to 16 read halves of another bank's busy macro, response after the last half | 40 cycles | 17 cycles | `make test` (`wait_lane_drain`) |
| Queue of 8 snoops behind 24 completions with parked snoops in one bank, response after acceptance | 40 cycles | 41 cycles, missed (known issue) | `make test` (`wait_queue_parked`) |
| 32 snoop results in one bank answered back to back, response after the budget start | 40 cycles | 35 cycles | `make test` (`wait_results_burst`) |
| Snoops accepted on trackers whose data is in, among budgets starting three per cycle with four fill stall pairs, response after acceptance | 40 cycles | 39 cycles (seed 1), 41 cycles (seed 2), missed (known issue) | `make test` (`wait_late_park`) |
| Three budgets starting per cycle for 10 cycles with four fill stall pairs in the run, response after the last GO or half | 40 cycles | 41 cycles (seed 1), 42 cycles (seed 2), missed (known issue) | `make test` (`wait_three_budgets`) |
| Snoop parked on an ownership read whose last half waits behind 8 (or 6) read halves of a macro that SnpCur to M lines keep busy behind a snoop backlog, response after the last half | 40 cycles | 62 cycles (51 behind 6), missed (known issue) | `make test` (`wait_snoop_macro`) |
| 32 snoops outstanding for one bank (30 parked, 2 queued) just after one or two partial write misses, response after acceptance | 40 cycles | 42 cycles (seeds 1 and 2), missed (known issue) | `make test` (`race_queue_partial_miss`) |
| Snoop parked on a tracker whose half waits in both H2D Data lanes behind a run of halves of another bank's busy macro (36 to 37 halves ahead), response after the last half | 40 cycles | 39 cycles | `make test` (`wait_lane_run`) |
| Port access to a bank that the host snoops once per cycle for 3,000 cycles, response after the stream's last snoop response; snoop response; read of another bank | none stated (strict snoop priority); 40 cycles; 8 cycles | read 1 cycle, write B 2 cycles, flush by range 1,024 cycles (as on an idle bank); 9 cycles; 7 cycles | `make test` (`stream_snoop_read`, `stream_snoop_write`, `stream_snoop_fwd`, `stream_snoop_flush`, known issues against the limits of a grant share that was not taken) |
| Flush by range under traffic: lines lost, left owned, written twice | 0 | 0, 0, 0 (15 owned lines written back or forwarded) | `make test` (`uc5_flush_traffic`) |
| An H2D message in the cycle of its credit's return, on each H2D channel | logged as a credit error | logged, and credited traffic after it completes | `make test` (`credit_early_req`, `credit_early_rsp`, `credit_early_data`) |
| Protocol models, states explored without error (model files unchanged since they were last run) | no error | 814,609, 910,636, 929,648 and 407,079 (message model, scopes rdcurr, flush, own and bad_go), 1,756,176 (pipeline) | `make model` |
| Tests of the small size list at `HWD_SMALL` | pass | 84 of 84 | `HWD_TEST_LIST=dv/tests/small_tests.txt HWD_TEST_DEFINES=+define+HWD_SMALL bash dv/run_tests.sh build/small` |
| `make test` wall time, 8 cores | 10 minutes | 597 s (top-level and unit suites in parallel, 198 test runs, with the line and cover point instrumentation) | `make test` through `.ci/run` |

`make formal` runs sixteen checks. It proves, in prove mode with abc pdr, that
the FIFO matches a reference queue (depths 3 and 4), that the round-robin
arbiter grants one requester at a time and a held request within three
grants to others, that the link credit counters match reference counts and
lose no returned credit (transmit widths 8 and 3, receive depths 16 and 3,
with a credit usable from the cycle after its return), that the tracker
index pickers match a bit scan (widths 64 and 8), and that the victim buffer
loses and duplicates no entry (small size). By k-induction at depth 4 it
proves, at the small size, that the snoop engine answers every accepted
snoop exactly once, that it sends a response within 5 cycles of the snoop's
result while D2H Response is ready, that a tracker is completed exactly once
per allocation, and that no two live trackers own one line and a chained
tracker waits for every tracker ahead of it on the line. Two checks are
bounded, because neither k-induction nor abc pdr closes them: the bank
queue's retry room (depth 12) and the port's per-ID order of R bursts and B
responses (depth 12, two IDs, bursts of one or two beats). Each property is
also a concurrent assertion in the RTL, on in every simulation. On this
revision all sixteen passed, run side by side, the longest in 26 s (the
port's per-ID order). The tracker slice proof also covers
chain heads held behind a RdCurr tracker without a way, and shows that no
tracker of a line sends while such a RdCurr tracker of the line is live. One wrong line planted in a copy of each
block made its check fail. The victim buffer proof found a fault that no
simulation showed: a signed cast used as an index gave two banks the same
victim entry after synthesis, and it is fixed.

`make mutants` plants each row of the mutant table, 30 deliberate test bugs
across the seven units, in a copy of the RTL and runs the test named for it,
at most three times as many cycles as the test takes on the product. Rows
whose lines moved keep their text and are found by it. On this revision 28
were killed, m015 was proved equivalent with eqy (it feeds only an
assertion), m010 survived under its written waiver (the victim buffer's pull
order, which the specification leaves free) and none survived otherwise, in
439 s at eight jobs. Row m043, drawn in place of a row whose
line was rewritten, was killed by `coh_random` through a bank queue
assertion. Since the fill hold, m039 (the fill queue's age count)
survives `fill_stall_hits`, whose read halves now drain without the age
count, so it is run by the fill queue unit test `storm`, where it hangs the
queue and the testbench's cycle watchdog ends the run.

`make coverage` reads the Verilator data that every top-level test of
`make test` writes (or builds and runs the tests itself when the data does
not match the sources). It counts line points (blocks and case items) and
branch points (both arms of every `if` and of every `?:`) of the RTL, and
every cover property of the RTL and of the testbench's bind modules
(`dv/tb/hwd_tb_cover.sv`); the test plan lists which test reaches each.
It runs in CI after `make test`. A failing test ends on the testbench's
`$fatal`, and Verilator writes no coverage data on that path, so the report
names each run that failed as a known issue, and the figures lack its data.
On this revision, from the data of
`make test` in `.ci/run` (135 passing top-level test runs; the 14 failing
runs of the known issues wrote no data), it counted 614 of 614 line points (100%), 1,036
of 1,042 branch points (99.4%) and 143 of 143 cover points, in 4 s. The two commit line points are hit only by
`cover_commit_reads`. No exclusion is taken.

`make synth` synthesizes the whole design (ASAP7, 2,604 ps, before
placement, ideal clock). Each of the 19 unit copies is synthesized once, the
top with the units as black boxes, and OpenSTA times the linked netlist with
input and output delays on every port: setup and recovery at the slow corner
(WC), and hold and removal at both corners. A unit netlist is reused while
the sources it elaborates and the flow settings are unchanged.

Its last full run was on the revision before the mends of this release
(commit 7aa7611), with the constraints of that revision (port delays of 30%
of the clock both ways) and without the hold report. It took 4,474 s of
synthesis with two unit runs at a time and 2,171 s of timing. The figures
below are from that run. `make synth` has not been run on this revision,
whose RTL changes the port, the bank pipeline, the tracker slice, the data
array and the channel controller, because a run takes about two hours here
and could not be placed beside the layouts. The hold report has been run on
one small-size unit netlist (`hwd_trk_slice`) only. The totals were
2,515,508 cells, 734,052 um2 and 300 macros (140 fakeram7_256x256, 24
fakeregfile_128x64, 136 fakeregfile_64x64).

The table below gives the units, one row for each set of identical copies.

| Unit | Copies | Cells each | Area each (um2) | Macros each |
|---|---|---|---|---|
| `hwd_data_array` | 4 | 149,157 | 109,092 | 32 fakeram7_256x256, 16 fakeregfile_64x64 |
| `hwd_axi_port` | 4 | 240,171 to 242,457 | 34,802 to 34,919 | 16 fakeregfile_64x64 |
| `hwd_trk_slice` | 4 | 105,811 to 107,789 | 13,263 to 13,435 | none |
| `hwd_bank_pipe` | 4 | 29,996 to 31,571 | 13,600 to 13,711 | 3 fakeram7_256x256, 6 fakeregfile_128x64 |
| `hwd_snoop_eng` | 1 | 247,962 | 29,399 | none |
| `hwd_victim_buf` | 1 | 120,462 | 14,138 | none |
| `hwd_chan_ctrl` | 1 | 36,664 | 6,888 | 8 fakeregfile_64x64 |

The worst slack of each path group in that run is listed below.

| Group | Violating endpoints | Worst slack |
|---|---|---|
| register to register | 0 | +177.4 ps |
| input to register | 0 | +624.7 ps |
| register to output | 0 | +1,455.4 ps |
| recovery of asynchronous resets | 48,124 | -288.1 ns (see known issues) |

The worst register path starts at the snoop engine's presented op and runs
through the bank pipeline, the tracker slice's address compare and the bank
arbiter's grant into the port's bank queue and on to the byte enable
register of the port's write buffer read. On the revision before the fill
hold the same path kept +125.6 ps. The grant no longer reaches a load
enable of the tracker op stage, which is two always-loading registers
selected by a registered copy of the grant; on the revision before that the
worst path ended there with +82 ps. The commit line input of the tracker
slice, which missed by 73 ps in the slice synthesized alone against an input
delay of 30% of the clock, meets timing in the whole design.

## Layout and gate-level checks

The whole design comes to about two million cells at the product sizes, and
its small size configuration still to 1,380,283 cells (synthesis by
`make gls`), both far past what routes on one machine in hours. `make pnr`
therefore lays out one copy of each unit at the small size, alone, with the
stock OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/constraints.sdc`
(`HWD_PNR_UNITS` names the units, all seven by default). The clock is
384 MHz with 50 ps of setup and 10 ps of hold uncertainty, at 30% core
utilization and the corners WC and BC.

The port delays of a unit come from one budget for a path between two
units. Inputs have a maximum delay of 35% of the clock and outputs 65%, so
the two units' shares of such a path add up to one cycle. A path from an
input to an output is held to 25% of the clock inside the unit, and
`make synth` times the whole path. The minimum delays are a flop's smallest
clock to output (32 ps) on inputs and minus its hold time (-15 ps) on
outputs, both from the BC library. Every port delay is taken from the clock
arrival at one register of the unit, which stands for the neighbouring
unit's flop on the same tree at each corner. At the top level `rst_ni` is
asynchronous and not timed, and in a unit it is the synchronizer's output
and is timed like a data input, so recovery and removal are checked at every
flop. `syn/pnr_report.py` reads the flow's reports and prints the figures
below, failing on a missing report or section.

The tracker slice and the channel controller were laid out on this
revision with these constraints (`make pnr`,
`HWD_PNR_UNITS="hwd_trk_slice hwd_chan_ctrl"`). The table below gives the
tracker slice's result.

| Unit | Cells | Core (um2) | Unrouted nets | DRC | WC setup | WC hold | BC setup | BC hold | Recovery WC / BC | Removal WC / BC | Time |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `hwd_trk_slice` | 9,511 | 3,766 | 0 of 10,798 | 0 | +167.8 ps | +27.0 ps | +425.3 ps | +22.1 ps | +1,107.8 / +1,392.8 ps | +34.9 / +28.4 ps | 1,831 s, passes |

The channel controller passed clock tree synthesis (495 hold buffers for
474 endpoints). Its detailed routing ran out of memory (12 GB) halfway
through the first pass, with 1,542 violations, beside the test runs. A
second routing run, at up to 13.7 GB, was stopped in its third pass with
388 violations (646 after the second) to leave memory to the CI run, so the unit has no result on
this revision.

The other five units have had two attempts each, on the RTL before the fill
hold and with the earlier constraints (port delays of 30% of the clock both
ways, a minimum input delay of 10%, and no timing of a unit's reset), and
none reached the end. In the first, every run was stopped to leave
memory and processors to the test runs. In the second:

| Unit | Furthest step | Reason it ended |
|---|---|---|
| `hwd_snoop_eng` | detailed routing, 24 minutes in | at a 20 ps hold margin clock tree synthesis stopped at the repair's buffer limit (5,942 buffers, 3,100 endpoints, worst -38 ps); at 10 ps, now set for this unit in `syn/config.mk`, it passed with 3,560 buffers, and routing then ran out of memory (8 GB) beside the whole-design timing |
| `hwd_bank_pipe` | detailed routing, first pass 80% done with 3,991 violations after 75 minutes | ran out of memory (7.5 GB) |
| `hwd_axi_port` | global placement | stopped to free memory |
| `hwd_data_array` | synthesis | stopped to free memory |
| `hwd_victim_buf`, `hwd_chan_ctrl` | not started | no time left |

Three units were then run again on the revision before the mends of this
release (commit 7aa7611), with the earlier port delays, each through
`syn/run_pnr.sh` with the unit list cut to it. Until then the hold checks
carried the 50 ps uncertainty of the setup checks, and the hold repair put a
buffer on nearly every short path. The hold uncertainty is now 10 ps,
because hold compares one clock edge with itself.

| Unit | Hold uncertainty | Furthest step | Reason it ended |
|---|---|---|---|
| `hwd_chan_ctrl` | 50 ps | clock tree synthesis | the hold repair reached its buffer limit (8,105 buffers, 7,067 endpoints, worst -118 ps) |
| `hwd_chan_ctrl` | 10 ps | the end, passes (44,010 cells, WC setup +506.3 ps, BC hold +24.4 ps) | clock tree synthesis passed (6,173 hold buffers, worst hold +20 ps); routing was stopped twice to leave memory to other work and then run alone, at up to 14.5 GB with four threads, from 8,682 violations after its first pass to none after its eighth |
| `hwd_victim_buf` | 50 ps | detailed routing, first pass 60% done with 3,943 violations | ran out of memory (10.3 GB) |
| `hwd_victim_buf` | 10 ps | detailed routing, second pass 90% done with 3,159 violations, 9,130 after the first | clock tree synthesis passed (560 hold buffers), and routing, alone at 12 GB with four threads, was stopped unfinished after 38 minutes |
| `hwd_snoop_eng` | 10 ps | detailed routing, second pass, 14,211 violations after the first | clock tree synthesis passed (49 hold buffers, 78 endpoints), and routing ran out of memory (10.8 GB) beside the whole-design timing |

A unit's detailed routing needs 8 to 15 GB and about an hour, so on this
24 GB machine one unit at a time can be routed, and only while no
whole-design timing or top-level build runs beside it.

`make gls` checks the small size netlists, which it takes from
`syn/synth_unit.sh` and reuses only while their sources are unchanged. Each
unit's netlist (copy 0 where the unit has several) is started from X in
Icarus and reset with its inputs at 0. Every control output bit must then be
known from the second reset cycle until 300 cycles after reset. Control
outputs are the single-bit outputs and the valid, ready, credit, grant, pop
and kick vectors of up to 16 bits. Data outputs are not checked, and most of
their bits are still unknown after reset because data registers have no
reset.

The last full run of `make gls` was on the revision before the mends of this
release (commit 7aa7611), and it has not been run on this revision. Its reset
checks gave the results below.

| Unit | Control output bits | Unknown before reset | Result |
|---|---|---|---|
| `hwd_trk_slice` | 16 | 15 | passes |
| `hwd_bank_pipe` | 30 | 18 | passes |
| `hwd_snoop_eng` | 8 | 8 | passes |
| `hwd_victim_buf` | 9 | 8 | passes |
| `hwd_chan_ctrl` | 36 | 30 | passes |
| `hwd_axi_port` | 23 | 19 | passes |
| `hwd_data_array` | 8 | 8 | passes |

The data array's eight include the fill hold output (`fill_hold_o`).

The top-level testbench is then built at the small size in Verilator with
the snoop engine and the victim buffer replaced by their netlists. Because
`coh_random` does not count evictions, three directed tests that evict lines
and snoop them in the victim buffer are run beside it. The same run gave the
test results below.

| Test | Seed | Cycles | Test figures | Result |
|---|---|---|---|---|
| `read_miss_hit` | 1 | 258 | read hit latency 7 cycles | passes |
| `coh_random` | 1 | 12,283 | 163 snoops, worst response 17 cycles | passes |
| `coh_random` | 2 | 12,114 | 136 snoops, worst response 13 cycles | passes |
| `evict_dirty` | 1 | 690 | | passes |
| `race_victim_snoop` | 1 | 2,251 | 9 snoops, worst response 9 cycles | passes |
| `race_t2_victim` | 1 | 4,016 | snooped line was the victim in 5 of 8 cases, worst response 10 cycles | passes |

With every unit synthesized again the run took 13 minutes, of which the
seven unit syntheses took 9 and the Verilator build 3. With every netlist
reused it takes about 4 minutes.

The Verilator build takes flops and latches from
`dv/gls/hwd_gls_seq_cells.v`, because the library's flop models, compiled by
Verilator, let a flop take its driver's new value at the same clock edge,
which made `coh_random` fail on the gates. Icarus keeps the library's
models, which carry X. The channel controller is not swapped, because
top-level assertions and cover points read signals inside it. The directed
Icarus test of the whole block (`dv/gls`, `HWD_GLS_TOP=1`) passes on the
RTL, but its netlist needs more memory than this machine has, so it was not
run on gates.

## Known issues

Each line below is a failing test, a missed target, an open review finding
or a part not yet built. Failing tests stay in the suite. Each failing run
is listed in `dv/tests/known_issues.txt` or `dv/unit/known_issues.txt` by
test, seed, the text of every error line its log gives and the reason, and
it is reported without failing CI only when its log holds exactly those
errors and the FAIL line that ends it. Any other failure of a listed run, a
listed run that passes and an entry that names no run of the product size
list fail the run. A run of the small size list or of selected tests uses
the entries of the runs it makes.

| Issue | Reason |
|---|---|
| Budgets starting three or four per cycle miss the snoop bound | when three budgets start in every cycle for 10 cycles and the run holds four pairs of fill stalls, `wait_three_budgets` measures 41 and 42 cycles against 40 (the plan's own budget gives 41); with a snoop accepted on a tracker whose data is in as a fourth budget per cycle the plan's figure is 44 (review rows N22, P3, P7, Q11). The bank grants one op per cycle, so no order of service recovers this; it needs fewer fill stalls in such runs or a second grant per cycle. Two attempts were made (paired fill stalls, and an order by budget start that was not taken) |
| A snoop parked after its tracker's data lags its budget | its tracker's age starts at the park, about 6 cycles after the budget, so among budgets starting three per cycle `wait_late_park` answers it 39 (seed 1) and 41 (seed 2) cycles after acceptance (review row P1). An order by acceptance stamps was built and reviewed, but fired the scheduler's order assertions in `wait_three_budgets` and was not taken |
| Read halves on a macro that snoops keep busy drain slowly | the fill hold frees a macro that port ops keep busy (`wait_read_drain` 21 cycles, `wait_lane_drain` 17), but not one that snoops to M lines of one way keep busy in every cycle behind a snoop backlog, where queued read halves are written only in fill stall pairs, and `wait_snoop_macro` answers a snoop parked on an ownership read behind 8 of them 62 cycles after its last half (review row Q1). A half behind a long run of halves of one macro of another bank in both H2D Data lanes gives 39 cycles in `wait_lane_run`, which could set up no more than about 37 halves ahead, but port ops taking the macro at the fill hold's full limit would give about 60 by reading (review row Q6) |
| A queue of 8 snoops behind parked completions | completions with a parked snoop rank above queued snoops, so by reading a queued snoop can be answered 42 cycles after acceptance against the plan's 27 (review rows P9, Q16). Since fill hold runs last at least 2 cycles, `wait_queue_parked` measures 41 cycles in its third alignment (seed 1, a known issue), where it measured 38 with one-cycle runs |
| A full snoop queue just after partial write misses | a partial port write that misses leaves two bubbles, a merge bubble and a tag write, so such a write granted just before 32 snoops queue for one bank (30 parked completions and 2 queued snoops) brings the worst response to 42 cycles after acceptance in `race_queue_partial_miss`, in 34 of its 252 alignments (seeds 1 and 2), against 40; without the writes the same alignments give at most 39 (review row Q15) |
| A stream of snoops holds back a bank's device requests | the requirements give snoops strict priority over device requests, so a host that keeps one bank's snoop queue from emptying holds back that bank's port requests, replays and flush ops for as long as it does so; the other banks go on (review row Q10). Under a 3,000-cycle stream, `stream_snoop_read` measures a read hit of the streamed bank at 3,012 cycles, 1 cycle after the stream ends, and the four stream tests are listed in `dv/tests/known_issues.txt`. A share of grants for device requests while snoops wait was reviewed and not taken, because it breaks the strict priority and the 40-cycle bound of a full snoop queue (rows Q12 to Q18) |
| 32 snoops answered at once | the snoop engine sends one response per cycle, so the proof's argument gives up to 33 cycles from a snoop's result to its response at the product size, and with the slice's path to the result about 8 cycles the 40-cycle bound of a waiting snoop may be missed when all 32 results come together (found by reasoning); `wait_results_burst` measures 35 |
| The port's per-ID order is checked to depth 12 only | abc pdr ran 20 minutes without closing it, and the check narrows its inputs to two IDs, bursts of one or two beats and lines of bank 0 |
| The bank queue's retry room is checked to depth 12 only | neither k-induction nor abc pdr closes the proof, so `make formal` runs it as a bounded check |
| The snoop response and tracker proofs cover part of their property | the response time proof covers the engine's part of a snoop's wait (result to response) with D2H Response always ready; the tracker proof shows a completion at most once, not that every allocated tracker is completed |
| The H2D credit counter is proved at depth 16, not 32 | the proof at the product's depth of 32 passes but takes 64 s to over 240 s on a loaded machine |
| The worst register path keeps only +177.4 ps before placement | in the last `make synth` (commit 7aa7611) the worst register path, from the snoop engine's presented op through the slice's address compare and the bank grant into the port's write buffer, kept +177.4 ps before placement with an ideal clock, which placement and clock skew across four units may use up, and it has not been laid out |
| Reset recovery fails before placement | in the last `make synth` (commit 7aa7611) the synchronized reset drives every asynchronous reset pin through one cell, because synthesis inserts no buffers, and the recovery checks failed by up to 288.1 ns on 48,124 pins. In the unit layouts of this revision the reset is buffered and meets recovery and removal at both corners |
| `make pnr` has passed for one unit only | the tracker slice passes on this revision with the current constraints. The channel controller's routing on this revision ran out of memory beside the test runs and a second run was stopped unfinished (388 violations in its third pass); it passed on the revision before the repairs with the earlier constraints. The snoop engine (three runs) and the bank pipeline ran out of memory in detailed routing, the victim buffer did too in its first run and was stopped unfinished in routing in its second, and the port and the data array did not get past placement in their two runs, all on the revision before the fill hold with the earlier constraints. The snoop engine's first routing pass left 14,211 violations, so its routing may not converge at 30% utilization either |
| `make synth` and `make gls` were not run on this revision | each takes hours or most of the machine's memory, and neither could run beside the layouts. Their figures are from commit 7aa7611, before the mends of this release and with the earlier constraints. The hold and removal report of `make synth` has run on one small-size unit netlist only, so no hold figure of the whole design is measured |
| The order of a device request sent while an eviction of its line is outstanding is tested only by reasoning | `order_rdcurr_evict` and `order_evict_random` show the other order, an eviction while a RdCurr is outstanding. Across 61 seeds `order_evict_random` never reached a RdCurr held for a D2H Request credit while its line was evicted, so that order has no test |
| The reference model rejects a request sent beside the response of a snoop that took its line | the D2H channels are not ordered with each other, so a request decided after a SnpData or SnpInv took the line from E or M can leave before or with that snoop's response, which the specification allows. The reference model checks the request against the line's state when it arrives, so under heavier host load (`mixed_pages` with `+MIX_CPU=30 +MIX_LEN=64`) it reports a request for a line the device holds in E or M on about 5 of 12 seeds. The listed seeds, at `+MIX_CPU=3`, do not reach it, and the model is not yet changed |
| `make elab` leaves bit-level undriven nets to Verilator | Yosys after `proc` shows placeholder bits for a struct written from two processes; Verilator's UNDRIVEN check in `make lint` covers them |

# Holywood-DCOH

Holywood-DCOH is the device coherency engine of a CXL Type 2 accelerator. It
keeps a 1 MiB, 16-way, four-bank MESI cache of host memory, serves four
256-bit AXI4 slave ports from it, and talks to the host home agent over the
six CXL.cache channels. The RTL is SystemVerilog, written for one 384 MHz
clock on ASAP7.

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
- Ownership reads: a per-port bit of `PORT_CTRL` makes allocating reads send
  RdOwn and install E or M. E lines leave by CleanEvict.
- Four address-interleaved banks, each with a five-stage lookup pipeline
  (A, T1, T2, D1, D2), 16-way tags and MESI state with the chain pointer in
  ASAP7 macros, tree pseudo-LRU, snoops ahead of device requests.
- 256 device request trackers with same-line chains, GO and data halves
  matched in any order on two data lanes, a host half array per bank so that
  every write completion writes a whole line (a chained write that replays
  on an owned line loads the line there first), and 16 commit lines per bank.
- 32 snoop slots, each with its own data line. A snoop to a line whose
  tracker owns it parks at presentation and is answered by that tracker's
  completion in the same pipeline pass.
- A 16-line victim buffer with the WritePull write flow, snoop hits and
  entries held for banks refused for want of one.
- Link credit counters on all six channels, H2D FIFOs of 32 requests, 32
  responses and two lanes of 32 data halves.
- APB registers with flush-all and flush-by-range, an error log per
  protocol violation class, and an interrupt.
- Concurrent assertions on every unit handshake and on the top-level ports
  (credits, AXI and APB handshakes), on in every test.

The interface is specified in `doc/interface.rst`, the internals in
`doc/microarchitecture.rst`, and the plan's review findings in
`doc/design_review.rst`. `sw/hwd_dcoh_regs.h` is the register header.

## Build and test

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, and for
synthesis the OpenROAD flow scripts with the ASAP7 platform (`$FLOW_HOME`).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design; waivers with reasons are in `lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop or a conflicting driver |
| `make test` | builds the top-level and unit testbenches and runs every test on its fixed seed; tests listed as known issues are reported and do not fail the run |
| `make formal` | SymbiYosys proofs of the FIFO, the round-robin arbiter, the link credit counters and the tracker index pickers against reference models in `dv/formal` |
| `make mutants` | plants each mutant of `dv/mutants/mutants.tsv` (deliberate test bugs) in a copy of the RTL and runs the test named for it; fails on a survivor that is neither waived nor proved equivalent |
| `make coverage` | line and toggle coverage of the RTL by every top-level test (outside CI) |
| `make model` | the two rumur protocol models (outside CI) |
| `make synth` | ASAP7 synthesis of every unit copy side by side (`HWD_SYNTH_JOBS`, default 3), the top with the units as black boxes, and slow-corner timing of the whole design as one netlist (outside CI); `make synth DESIGN_NAME=<unit>` does one unit |

The test command that CI runs is `make lint elab formal test mutants` (through `.ci/run`).

## Results

The figures below were measured by the named targets on this revision.
Targets are those of the requirements.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| First R beat of an idle read hit after AR acceptance | 8 cycles | 7 cycles | `make test` (`uc3_hit_latency`, `read_miss_hit`) |
| Read hit behind a pending miss, miss's tracker slice full | not delayed | 7 cycles | `make test` (`uc3_hit_latency`) |
| H2D Data rate, sequential reads on four ports, 192-cycle host round trip, 8 D2H credits per channel | 0.9 lines per cycle | 0.999 lines per cycle | `make test` (`uc4_stream`) |
| Snoop response after acceptance under full load, D2H Request held 4,000 cycles | 40 cycles | 13 cycles (seeds 1 and 4) | `make test` (`race_snoop_load`) |
| 32 queued snoops in one bank behind tag writes, merges and parked completions, response after acceptance | 40 cycles | 40 cycles (seed 1), 39 cycles (seed 3) | `make test` (`race_snoop_queue_bank`) |
| Snoops parked on 32 chained writes that replayed on owned lines of one bank, response after acceptance | 40 cycles | 16 cycles | `make test` (`race_owned_replay_stream`) |
| Eight snoops parked on writes of one bank, response after the last half | 40 cycles | 18 cycles | `make test` (`race_park8`) |
| 32 snoops parked on writes of one bank, response after the last half | 40 cycles | 26 cycles | `make test` (`race_bound_bubbles`) |
| Snoop parked on an ownership read while R is held back, response after the last half | 40 cycles | 12 cycles | `make test` (`own_no_rbeat_wait`) |
| Snoops to lines with writes in flight under write load on four ports, all 256 trackers live at times, response after the last GO or half awaited | 40 cycles | 25 cycles (seeds 1 and 2, over 700 parked snoops each) | `make test` (`race_snoop_write_load`) |
| Snoops at every offset from 4 cycles before to 6 after a GO or a last half, every bank, response after the last GO or half awaited | 40 cycles | 18 cycles (792 cases) | `make test` (`race_snoop_offset_sweep`) |
| Read hit of a port that holds three refused reads of the same bank during a flush, first R beat after AR acceptance | 8 cycles | 7 cycles | `make test` (`flush_retry_room`) |
| Write bursts and write lines a port holds with GO withheld | 32 and 64 | 32 and 64 | `make test` (`axi_wburst_limit`, `axi_wbuf_limit`) |
| Forwarded data after its response, in every snoop bound test | 8 cycles | 2 cycles | `make test` (`race_snoop_load`, `race_park8`, `race_bound_bubbles`, `race_snoop_queue_bank`, `race_owned_replay_stream`, `race_snoop_write_load`, `race_snoop_offset_sweep`) |
| Read miss under a hit at the bank every cycle on the fill's way, first R beat after the last half | 20 cycles (the test's limit from the plan's fill stall rule) | 20 cycles | `make test` (`fill_stall_hits`) |
| Flush by range under traffic: lines lost, left owned, written twice | 0 | 0, 0, 0 (15 owned lines written back or forwarded) | `make test` (`uc5_flush_traffic`) |
| Protocol models, states explored without error | no error | 1,629,711, 866,677, 916,852 and 385,566 (message model, scopes rdcurr, flush, own and bad_go), 1,756,176 (pipeline) | `make model` |
| `make test` wall time, 8 cores | 10 minutes | 469 s (top-level and unit suites in parallel, 128 tests, on a loaded machine) | `make test` through `.ci/run` |

`make formal` proves, in prove mode with abc pdr, that the FIFO matches a
reference queue (depths 3 and 4), that the round-robin arbiter grants one
requester at a time and a held request within three grants to others, that
the link credit counters match reference counts and lose no returned credit
(transmit widths 8 and 3, receive depths 16 and 3), and that the tracker
index pickers match a bit scan (widths 64 and 8). All nine proofs pass in
about 15 s. One wrong line planted in a copy of each block made its proof
fail.

`make mutants` plants each row of the mutant table, 30 deliberate test bugs
across the seven units, in a copy of the RTL and runs the test named for it,
at most three times as many cycles as the test takes on the product. On
this revision 28 were killed, m015 was proved equivalent with eqy (it feeds
only an assertion), m010 survived under its written waiver (the victim
buffer's pull order, which the specification leaves free) and none survived
otherwise, in 1,493 s at four jobs on a loaded machine.

`make coverage` rebuilds the top-level testbench with Verilator line and
toggle coverage and runs every top-level test. On the RTL before the
scheduler and write burst changes of this revision, with 77 tests, it hit
1,418 of 1,422 line points (99.7%) and 78,573 of 81,262 toggle points
(96.7%) in 2,774 s at two jobs. The four points not hit are the saturation
of `ERR_COUNT`, an impossible state encoding in the snoop engine and two
branches inside assertions. Toggle counts of nets that Verilator optimizes
away are not seen, so the toggle figure is a lower bound. The tests added
since (`race_snoop_write_load`, `race_snoop_offset_sweep`, `snoop_victim_banks`,
`err_banks_lanes`, `nonalloc_chain_go_i`, `axi_lock`, `axi_long_burst`,
`axi_wbuf_limit`, `axi_wburst_limit`, `ways_busy_banks`, `flush_retry_room`)
were written against the points that only one test or one bank reached and
against port fields that never toggled, and coverage has not been run again.

`make synth` synthesized the whole design on this revision's RTL (ASAP7, slow
corner, 2,604 ps, before placement, ideal clock). Each of the 19 unit copies
is synthesized once, the top with the units as black boxes, and OpenSTA
times the linked netlist with input and output delays on every port. A unit
netlist is reused while the sources it elaborates are unchanged. On the
full run of the previous revision synthesis took 45 minutes with five unit
runs at a time and timing 36 minutes. This revision's run resynthesized the
eight port and tracker slice copies in 26 minutes with five unit runs at a
time, reused the others, and wrote its complete timing report 15 minutes
later.
The totals are 2,061,362 cells, 671,673 um2 and 268 macros (140
fakeram7_256x256, 24 fakeregfile_128x64, 104 fakeregfile_64x64).

The table below gives the units, one row for each set of identical copies.

| Unit | Copies | Cells each | Area each (um2) | Macros each |
|---|---|---|---|---|
| `hwd_data_array` | 4 | 130,968 | 105,554 | 32 fakeram7_256x256, 8 fakeregfile_64x64 |
| `hwd_axi_port` | 4 | 164,463 to 168,971 | 25,935 to 26,244 | 16 fakeregfile_64x64 |
| `hwd_trk_slice` | 4 | 84,912 to 85,226 | 9,931 to 9,958 | none |
| `hwd_bank_pipe` | 4 | 30,121 to 31,202 | 13,646 to 13,711 | 3 fakeram7_256x256, 6 fakeregfile_128x64 |
| `hwd_snoop_eng` | 1 | 247,962 | 29,399 | none |
| `hwd_victim_buf` | 1 | 121,786 | 14,246 | none |
| `hwd_chan_ctrl` | 1 | 36,640 | 6,883 | 8 fakeregfile_64x64 |

The worst slack of each path group is listed below.

| Group | Violating endpoints | Worst slack |
|---|---|---|
| register to register | 0 | +82 ps |
| input to register | 0 | +542 ps |
| register to output | 0 | +778 ps |
| recovery of asynchronous resets | 30,408 | -181 ns (see known issues) |

The worst register path starts at the snoop engine's presented op and runs
through the bank pipeline, the tracker slice's address compare and the bank
arbiter's grant into the load enable of the tracker scheduler's op register.
Taking the grant off the scheduler's write replay pick left this path
unchanged, because the grant still enables the op register.

## Known issues

Each line below is a failing test, a missed target or a part not yet built.
Failing tests stay in the suite and are listed in `dv/tests/known_issues.txt`
and `dv/unit/known_issues.txt`, so they are reported without failing CI.

| Issue | Reason |
|---|---|
| The snoop bound for queued snoops holds with no margin | with all 32 slots in one bank the computed worst case is 40 cycles, and `race_snoop_queue_bank` measures exactly 40 on seed 1 |
| `fill_stall_hits` passes with no margin | its worst miss takes 20 cycles against its own limit of 20, so one more cycle on the fill path fails it |
| A write replay can wait on a stream of host write data | a chained write's replay is held while any write tracker of its bank has a half not yet written (so that its line load never delays a host half by more than a cycle); under unbroken write data into one bank it waits for the whole stream, with no stated bound and no test |
| Two halves for the same host half array position | when both data lanes carry halves of the same position, the wait of the second has no stated bound (found by reading, no test) |
| A blocked bank can stall a port's other banks | once a port holds a deep backlog of requests refused by one bank (for example a bank whose trackers are all held), it stops accepting AR for every bank; the interface specification makes no promise either way (seen in `race_owned_replay_stream` before its load was kept off the busy bank) |
| Reset recovery fails before placement | the synchronized reset drives every asynchronous reset pin through one cell, because synthesis inserts no buffers; their recovery checks fail by up to 181 ns on 30,408 pins (`make synth`) until a buffer tree is built at placement, which is not run here, so the design's reported WNS and TNS are these paths |
| The worst register path has 82 ps of slack before placement | from the snoop engine's presented op through the bank pipeline, the tracker slice's address compare and the bank arbiter's grant into the load enable of the tracker scheduler's op register (`make synth`); write replays are held on the offered op rather than its grant, which took the grant off the replay pick but left this path unchanged, because the grant still enables the op register; likely to fail after placement, and a register between the arbiter's grant and the op register's enable (or an op register that loads from a second, always-loading stage) would be the next remedy |
| `make elab` leaves bit-level undriven nets to Verilator | Yosys after `proc` shows placeholder bits for a struct written from two processes; Verilator's UNDRIVEN check in `make lint` covers them |
| The bank queue's retry room is not proved | the checker of the promise that a refusal always finds a retry slot (`dv/formal/hwd_axi_bank_q.sby`) is clean in a bounded check of 12 cycles, but neither k-induction nor abc pdr closes (pdr still open at frame 13 after 15 minutes), so it is left out of `make formal`; `flush_retry_room` and the bank queue's own assertions cover it in simulation |
| The H2D credit counter is proved at depth 16, not 32 | the proof at the product's depth of 32 passes but takes 64 s to over 240 s on a loaded machine, so `make formal` proves depths 16 and 3 |
| A message in the cycle of its credit's return is not flagged | the H2D credit check accepts a message that arrives in the same cycle as the credit pulse that would have allowed it, so a host that sends one message too early by exactly one cycle raises no credit error (found by the credit proof) |
| 32 snoops parked in one bank on trackers that finish two at a time | a GO and a last half can finish two trackers in one cycle, and for 32 parked snoops whose trackers finish that way the plan's budget of the last one comes to about 44 cycles against 40 (found by reading, no test; `race_bound_bubbles` and `race_snoop_write_load` measure at most 26) |
| A plain completion can be displaced many times | an urgent completion displaces an offered op that is not granted, so a plain completion can be displaced by up to about 64 urgent completions in a row; no stated bound covers the plain completion (found by review) |
| A second snoop to a victim entry before its WritePull | the victim table of the interface specification has no row for a snoop that arrives after an earlier snoop to the same victim entry was answered but before the WritePull, and no test sends one |
| Not built | `make pnr`, gate-level simulation |

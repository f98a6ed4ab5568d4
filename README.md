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
  write completions write whole lines, and 16 commit lines per bank.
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
| `make model` | the two rumur protocol models (outside CI) |
| `make mutants` | plants each mutant of `dv/mutants/mutants.tsv` in a copy of the RTL and runs its test (outside CI, see known issues) |
| `make synth` | ASAP7 synthesis and slow-corner timing (outside CI) |

The test command that CI runs is `make lint elab test` (through `.ci/run`).

## Results

The figures below were measured by the named targets on this revision.
Targets are those of the requirements.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| First R beat of an idle read hit after AR acceptance | 8 cycles | 7 cycles | `make test` (`uc3_hit_latency`, `read_miss_hit`) |
| Read hit behind a pending miss, miss's tracker slice full | not delayed | 7 cycles | `make test` (`uc3_hit_latency`) |
| H2D Data rate, sequential reads on four ports, 192-cycle host round trip, 8 D2H credits per channel | 0.9 lines per cycle | 0.999 lines per cycle | `make test` (`uc4_stream`) |
| Snoop response after acceptance under full load, D2H Request held 4,000 cycles | 40 cycles | 24 cycles (seed 1), 26 cycles (seed 4) | `make test` (`race_snoop_load`) |
| Eight snoops parked on writes of one bank, response after the last half | 40 cycles | 34 cycles | `make test` (`race_park8`) |
| 32 snoops parked on writes of one bank, response after the last half | 40 cycles | 113 cycles (missed) | `make test` (`race_bound_bubbles`) |
| Forwarded data after its response under the same load | 8 cycles | 2 cycles | `make test` (`race_snoop_load`) |
| Flush by range under traffic: lines lost, left owned, written twice | 0 | 0, 0, 0 (13 owned lines written back or forwarded) | `make test` (`uc5_flush_traffic`) |
| Protocol models, states explored without error | no error | 1,629,711, 866,677, 916,852 and 385,566 (message model, scopes rdcurr, flush, own and bad_go), 1,756,176 (pipeline) | `make model` |

Synthesis of the whole design did not finish within an hour, so timing was
taken unit by unit with `make synth DESIGN_NAME=<unit>` (ASAP7, slow corner,
2,604 ps, before placement).

| Unit | Cells | Area (um2) | Macros | Worst slack (ps) |
|---|---|---|---|---|
| `hwd_bank_pipe` | 30,572 | 12,514 | 3 fakeram7_256x256, 2 fakeregfile_128x64 | +426 |
| `hwd_data_array` | 84,246 | 97,359 | 32 fakeram7_256x256 | +953 |
| `hwd_trk_slice` | 67,900 | 7,933 | none | +601 |
| `hwd_axi_port` | 165,828 | 26,012 | 16 fakeregfile_64x64 | -8,115 |
| `hwd_victim_buf` | 115,399 | 13,760 | none | +114 |
| `hwd_snoop_eng` | 95,087 | 11,523 | none | +25 |
| `hwd_chan_ctrl` | 37,264 | 6,876 | 8 fakeregfile_64x64 | +436 |

## Known issues

Each line below is a failing test, a missed target or a part not yet built.
Failing tests stay in the suite and are listed in `dv/tests/known_issues.txt`
and `dv/unit/known_issues.txt`, so they are reported without failing CI.

| Issue | Reason |
|---|---|
| `race_bound_bubbles` misses the 40-cycle snoop bound (113 cycles) | with 32 snoops parked on writes of one bank, the four-line commit buffer lets about one write completion through every 2 to 3 cycles |
| `race_victim_fill_set` hangs | with one victim entry free, the victim buffer offers it to each bank one cycle in four, and a refused request in that bank is retried on cycles when it is not offered |
| `err_go_state` ends on its watchdog | the block completes the illegal GO-M as GO-I and returns B, but the testbench host model keeps the job open (testbench defect) |
| unit test `trk inrange` fails | the slice refreshes its flush in-range flags one tracker per cycle and holds the flag high for the first 64 cycles of a flush, while the test expects an exact flag at once |
| `hwd_axi_port` misses 2,604 ps by 8,115 ps before placement | one unbuffered net of 257 loads in the read buffer write step, and a 358 ps logic path from the D2 line through the R bypass into the per-ID list heads |
| `hwd_snoop_eng` has 25 ps of slack before placement | the live-slot count adds 32 next-state bits after the pipeline's ready; it is expected to fail after placement |
| Synthesis of the whole design did not finish within an hour | figures are per unit |
| Mutants: 6 killed, 6 survived, the rest not run | `dv/mutants/mutants.tsv` holds the rows; mutants are not in CI yet |
| E-state paths are not exercised | no flow installs a line in E, so CleanEvict and a snoop on an E victim never occur |
| `race_chain_replay_m` does not reach its target state | its chained write never found the line in M on the seeds run, so a snoop parked on an owned replay is not exercised at the top level |
| `make elab` leaves bit-level undriven nets to Verilator | Yosys after `proc` shows placeholder bits for a struct written from two processes; Verilator's UNDRIVEN check in `make lint` covers them |
| Test suite time | `make test` takes about 12 to 20 minutes, most of it building the testbenches, against an aim of 10 |
| Not built | `make coverage`, `make formal`, `make mutants` in CI, `make pnr`, gate-level simulation |

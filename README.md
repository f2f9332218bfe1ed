# Greipstad-IFU

Greipstad-IFU is the instruction fetch subsystem of a hearing-aid DSP. It is a decoupled front end
that hands one VLIW bundle of up to 128 bits a cycle to decode, from a 128 KiB two-bank instruction
TCM and, in the full design, from an encrypted execute-in-place cache. The design is hand-written
SystemVerilog, and the specification is in `doc/`.

```
                      execute port (resolve, redirect)         i_wake
                                  |                               |
            +---------------------v-----------------+             |
            |  in-flight queue (16)                 |             |
            +---------------------+-----------------+             |
                                  | restore, train                |
   APB4 --> registers             v                               v
            +--------------------------------------------------------------+
            |  FTG: T register, BTB 256 x 2-way, gshare 1,024, RAS 8,      |
            |       regions, static mode, park and wake                    |
            +------------------------------+-------------------------------+
                                           | 32-byte blocks
            +------------------------------v-------------------------------+
            |  FTQ (8 blocks) --> fetch issue (1 or 2 packets a cycle)     |
            +------------------------------+-------------------------------+
                                           | A
   AXI4 loader --> +-----------------------v---------------+   +----------------------------+
     (64-bit)      |  TCM: 2 banks x even/odd 128-bit rows |   | cache 8 KiB, prefetcher,   |
                   +-----------------------+---------------+   | AXI4 read master, PRESENT  |
                                           |                   | keystream, Q-Channel       |
                                           |  <----------------+----------------------------+
                                           | L
            +------------------------------v-------------------------------+
            |  fetch buffer (4 packets) and aligner, predecode             |
            +------------------------------+-------------------------------+
                                           | X
            +------------------------------v-------------------------------+
            |  decompressor (dictionary 256 x 32, four read ports)         |
            +------------------------------+-------------------------------+
                                           | D
            +------------------------------v-------------------------------+
            |  loop control: loop stack, loop buffer 64 bundles, replay    |
            +------------------------------+-------------------------------+
                                           v
                                 bundle port to decode (valid/ready)
```

## Features

Built and tested:

- Fetch target generator with a 256-entry two-way BTB banked by packet parity, a 1,024-entry gshare on
  a 10-bit history, an 8-entry return stack with pointer and top-entry checkpoints and a copy of the
  stack as resolved, region lookup per packet, static prediction per region by the bundle's first
  parcel, and park and wake on sleep and wait-for-frame bundles. A wake taken by a wait bundle that a
  redirect drops is given back.
- FTG loop predictor for loops that run from fetch, checkpointed in every FTQ and in-flight entry.
- Fetch target queue of eight 32-byte blocks with full and partial flush.
- TCM controller with two 64 KiB banks of even and odd 128-bit rows and a 64-bit AXI4 loader slave
  that stalls only when fetch reads the half of the bank it needs.
- Fetch buffer and aligner that cut one bundle a cycle at any parcel alignment, across blocks, with
  arrival and fetch faults kept per 8-byte beat.
- Dictionary decompressor with four read ports.
- Loop control with a three-level loop stack, loop faults, a 64-bundle loop buffer captured on the
  first iteration and replayed with zero overhead, loop-stack save and restore on interrupts, and
  `CTRL.LBUF_EN` read at each setup's cut and at redirects, so it can be written while loops run.
- Instruction cache of 8 KiB, two ways, 32-byte lines, with hit under miss, two demand fill buffers,
  critical word first, way lock, invalidate by line and all, and a key slot per line.
- External AXI4 read master with four reads in flight (two demand, two prefetch), WRAP bursts from
  the critical beat, `RREADY` always high and a ciphertext buffer per read.
- PRESENT-80 keystream engine in counter mode, eight stages of four rounds, one block a cycle, with
  two write-only key slots that lock until reset and can be zeroized.
- Next-two-line prefetcher that stops on sleep and wait-for-frame, on a Q-Channel request and on a
  zeroize of its key slot, drops every prefetch read not yet presented when it stops, and stays in
  its region. A prefetch read ID takes its next read while its line still waits to be installed.
- Q-Channel for the AXI master that accepts once no read is outstanding and never denies.
- In-flight queue of 16 bundles with a one-cycle restore on a redirect.
- APB4 register block with every register of the interface description, and a C register header
  (`sw/gsi_ifu_regs.h`).
- The four shipped builds (full, without keystream, without decompressor, TCM-only) lint, elaborate
  and pass their own tests, and the layout configuration with 8 KiB banks passes its top-level tests.

## Building and testing

The test command is `make lint test elab mutants formal coverage`, which `.ci/run` calls after
installing what is missing. `make synth`, `make gls`, `make pnr` and `make model` run outside CI.
The tools, their versions and the tool behind each step are listed in `tools/README.rst`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the four builds (waivers in `lint/verilator.vlt`) |
| `make test` | model self-test, unit testbenches and top-level tests from `dv/tests/tests.list`, and the smoke test on Verilator |
| `make elab` | synthesis lint of each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | every SymbiYosys job in `dv/formal`, each of which must pass |
| `make coverage` | the whole suite on Verilator with line, branch and cover-point coverage of `rtl/` (exclusions in `dv/coverage/exclusions.txt`) |
| `make synth` | synthesis of the full build at 400 MHz, ASAP7 slow corner (`SYNTH_BUILD=full8k` for the layout build) |
| `make gls` | the synthesized netlist from an unknown start through reset, and the smoke test on it |
| `make pnr` | layout of each unit of the 8 KiB-bank build at both corners, the report check and the equivalence of each routed netlist, then `make gls` |
| `make model` | protocol models of the external fetch path |

### Layout

`make pnr` takes the 8 KiB-bank build (`TCM_BANK_BYTES` = 8,192) through synthesis, place and route
on ASAP7 at 400 MHz at the slow (WC) and fast (BC) corners, and proves each routed netlist equal to
its RTL. The full build is about 245,000 cells, so each unit is laid out alone from one
configuration (`syn/pnr/config.mk`) and one constraint file (`syn/pnr/gsi_unit.sdc`). Every unit port
has a maximum delay of 750 ps and a minimum of 50 ps, the same budget as the top ports. The external
path is laid out as its four units. The FTG is laid out with 16 BTB sets a bank instead of 64, the
BTB alone with 32, and the decompressor with a 128-word dictionary instead of 256, to stay near
40,000 cells a unit. These sizes are layout parameters whose defaults are the full sizes. Full-size
timing is the `make synth` figure. The glue logic of the top level is not laid out.

## Measured results

Figures from `make test` come from the `MEASURE` lines of the named tests. The other targets
report their own figures.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Bundles a cycle from the TCM while decode is ready, random mixes, 18-byte bundles at every alignment, the bank boundary and the TCM end | 1 | 1.0000, never a gap | `make test` (`throughput`) |
| First bundle after a redirect into the TCM | exactly 4 cycles at every parcel offset | 4 cycles at offsets 0 to 7 in both banks | `make test` (`redirect_latency`) |
| First bundle after a redirect into a cache hit | exactly 4 cycles | 4 cycles, plaintext and encrypted | `make test` (`xip_cache_timing`) |
| Bubbles per BTB-predicted taken branch | exactly 1 for every alignment | 1 over 64 pairs of branch end and target offset, and 1 for taken transfers between the TCM and cache hits with the FTQ empty and full | `make test` (`btb_bubble`, `xip_cache_timing`) |
| Zero loop overhead, N bundles run M times | exactly N x M cycles at every nesting level | 0 extra cycles at depth 1, 2 and 3 for N from 1 to 64, 65,535 cycles for a one-bundle loop with count 65,535, also for loops in cached code | `make test` (`loop_zero_overhead`) |
| Loops run from fetch | 1 bubble at every loop-back | 1 bubble at every loop-back, the first included, plus the 2 bubbles of the setup that the specification gives | `make test` (`loop_from_fetch`, `loop_shared_end`) |
| Wake to first TCM bundle | exactly 3 cycles | 3 cycles, also with a latched wake, in replay, after a replay, with the Q-Channel stopped and with reads outstanding | `make test` (`wake`, `loop_wait`, `wake_after_replay`, `quiesce_wake`, `xip_quiesce_wake`) |
| Cycles that decryption adds to a sequential external miss whose first beat returns 8 or more cycles after the request | 0 | 0 for first-beat latencies of 8 to 28 cycles, prefetch off and on | `make test` (`xip_decrypt_latency`) |
| Cycle of every bundle in the TCM-only static mode | the timing model's cycle | every bundle on the model's cycle, with backpressure, redirects, wakes, loops of every kind and `CTRL.LBUF_EN` written in every cycle of a loop | `make test` (`static_timing`, `loop_static`, `lbuf_en_live`) |
| Returns mispredicted after interrupts with nothing unresolved | 0 | 0 of about 900 to 1,030 returns a seed | `make test` (`interrupt_returns`) |
| Fetch while the loader writes the other bank or the same bank, INCR and WRAP bursts | no fetch cycle lost | 1.0000 bundle a cycle in every case | `make test` (`loader_other_bank`, `loader_same_bank`, `loader_wrap`) |
| Prefetch handshakes on AR after a park, a Q-Channel request or a zeroize | none from the stopped cycle that the specification gives | none in 48 trials of each stop with the prefetch reads allocated, presented and issued | `make test` (`prefetch_stop_sleep`, `prefetch_stop_wait`, `prefetch_stop_qchannel`, `prefetch_stop_zeroize`) |
| Straight external code from a cold cache, first-beat latency 8 and 16 cycles, plaintext and encrypted | no target; the bus allows 0.769 bundles a cycle for this mix | 0.307 demand reads a line, 0.522 and 0.360 bundles a cycle (5.43 and 3.75 bytes a cycle) | `make test` (`prefetch_ahead`, `xip_straight_rate`) |
| Worst setup slack, full build, 400 MHz, ASAP7 slow corner | 0 ps or more | -10.3 ps, missed, on the path from `i_exe_valid` through the redirect restore into `u_ftg.t_ckpt_r`; the best run of the last two attempts gave +249.2 ps on the tree before the last merges (see the known issues) | `make synth` |
| Worst setup slack, 8 KiB-bank build | 0 ps or more | +47.5 ps, from `i_exe_redirect` into `u_ftg.t_second_r`, on the tree before the last merges | `make synth SYNTH_BUILD=full8k` |
| Cells, area and memories of the full build | | 248,400 cells, 85,750 um2, 32 x fakeram_256x128 for the TCM, 4 x fakeram_256x128 for the cache data and 1 x fakeram7_64x256 for the loop buffer; the in-flight queue, dictionary, cache tags and BTB stay in flops | `make synth` |
| Line and branch coverage of `rtl/`, every build together | 90% and 90% | 99.92% of lines and 99.76% of branches over 355 tests; by build, full 99.44% and 98.93%, nodecomp 98.79% and 97.49%, nokeystream 97.65% and 96.82%, tcmonly 98.26% and 98.02%, full8k 93.55% and 91.06%, unit testbenches 98.96% and 98.56%; 24 exclusions with reasons; 753 s on 8 cores | `make coverage` |
| Cover points of the test plan | every point hit | every cover point hit | `make coverage` |
| Formal proofs | every job passes | 14 of 14 pass in 104 s on 8 cores: 10 unbounded (k-induction or PDR), 4 bounded (aligner 8 and 7 cycles, `keystream_reuse` 24, `xip_defer` 40); the properties and sizes are in the test plan | `make formal` |
| Planted faults (64 rows of `dv/mutants/mutants.tsv`) | every row killed or proved equivalent, at most two waived | 59 killed, 3 proved equivalent (M24 and M57 with eqy, M47 with sby), 2 waived with their reasons (M20, M45) | `make mutants` |
| Synthesized netlist from an unknown start | every control output known from the first reset edge, and the smoke test passes | every control output known and idle from the first reset edge, and smoke passes against the reference model, on the netlist of the final RTL | `make gls` |
| Layout of each unit, 8 KiB banks, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack, each routed netlist equal to its RTL | all 13 units pass, worst setup +81.7 ps (cache, WC), worst hold +15.8 ps (prefetcher, WC), on the RTL before the last changes (see the known issues) | `make pnr` |
| Protocol models | each under 5 minutes | 902,907 and 15,284 states, no error, about 40 s in all (not run again here) | `make model` |

The layout figures of each unit:

| Unit | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| regs | 2,179 | 267.6 | +626.6 | +17.7 | +823.7 | +27.5 |
| ftg (BTB 16 sets a bank) | 42,345 | 5,577.4 | +204.5 | +45.7 | +621.1 | +16.7 |
| btb (32 sets a bank) | 30,855 | 4,381.8 | +264.5 | +46.1 | +646.2 | +28.5 |
| fetch | 35,348 | 4,380.4 | +132.6 | +48.5 | +573.9 | +27.9 |
| tcm | 7,304 | 6,459.8 | +546.3 | +71.5 | +787.9 | +29.2 |
| loop | 15,374 | 3,107.0 | +144.5 | +50.5 | +579.2 | +18.5 |
| decomp (128 words) | 32,639 | 4,248.8 | +140.1 | +69.3 | +566.9 | +41.4 |
| inflight | 43,853 | 5,907.1 | +454.5 | +55.5 | +875.9 | +29.1 |
| icache | 47,375 | 11,830.9 | +81.7 | +72.5 | +558.9 | +25.4 |
| prefetch | 1,718 | 205.9 | +791.6 | +15.8 | +897.3 | +25.6 |
| xfetch | 7,569 | 950.6 | +546.6 | +26.4 | +776.6 | +23.9 |
| keystream | 19,798 | 2,417.2 | +652.8 | +47.4 | +1208.9 | +19.3 |
| qchannel | 22 | 2.2 | +912.4 | +57.8 | +958.7 | +43.0 |

The one timing exception is the false path from `i_qreq_n`, the asynchronous Q-Channel request,
which enters only through its two-flop synchronizer.

## Release status

This is not release 1.0. Coverage, formal proofs and planted faults pass, but `make synth` misses its target by 10.3 ps, `make pnr`
has not been run again on the final RTL, and two ways to lose a wake that were found by reasoning
are open. The known issues below give each.

## Known issues

Each line is a feature not built yet, a check that is not run, a target that is missed, or a
weakness found by a test or by reasoning. `dv/tests/known_issues.txt` lists the tests that fail
and do not fail CI.

- `make synth` misses its target on the final tree by 10.3 ps (path from `i_exe_valid` through the
  redirect restore into the FTG's T checkpoint). Two attempts at timing closure were made. The
  first registered the BTB training write, kept the in-flight queue's oldest entry in registers,
  made the FTQ's candidate select one-hot and built the predecode target sums as carry-select
  adders. The second took the cache's second lookup address from the first candidate's own entry,
  which gave +249.2 ps and moved the FTQ-to-cache path from +202.5 to +415.8 ps. The merges after it
  include the wake given back, which changed the FTG's park record. The tool's results move by
  about 150 ps between runs of nearly the same text, so none of these figures is a margin, and all
  of them are estimates before layout.
- `make pnr` passed for all 13 units on the RTL as it stood before the prefetch stop and
  prefetch-ahead changes, the loop buffer enable rules, the wake latch changes, the added resets
  and the timing changes, and it was not run again on the final RTL.
  Its port budgets are the same 750 ps and 50 ps for every unit port, not arrival times taken from
  the full design, so a path that crosses two units is not checked as a whole. The FTG, in-flight
  queue and cache end above 40,000 cells after the flow's buffering, although each is under 40,000
  when synthesized. The glue logic of the top level is neither laid out nor proved equal. The
  equivalence runs pair no registers one to one (registers are left free). The smallest hold
  margins are 15.8 ps (prefetcher, WC), 16.7 ps (FTG, BC) and 17.7 ps (registers, WC). KLayout DRC,
  LVS and IR drop were not run.
- The strict single-bit Walsh check of the S-box (`model/strict_walsh`) fails, because the reference
  documents ask for a coefficient of plus or minus 4 for every single-bit mask pair and the paper's
  own S-box gives 0 for 8 of the 16 pairs. The bound of 4 holds and is checked.
- Two tests fail on Verilator only, in `make coverage`, and pass in the simulator.
  `unit/xfetch/zeroize.1` kills 32 beats by zeroize with Verilator's random stream, and the test
  asks for more than 40 to count its stimulus as enough. No wrong beat is reported.
  `prefetch_ahead` sees demand reads presented while a prefetch ID had been free for three cycles,
  where its rule allows two, with the same demand reads per line and bundles per cycle as in the
  simulator, where the closest margin is exactly two. The one-cycle difference was not diagnosed,
  so a design fault is not ruled out.
- In straight external code the two prefetch reads cannot stay far enough ahead of a fetch that
  runs at one bundle a cycle. The fetch reaches a line in the same cycle that a prefetch ID could
  take it, so about every third line is a demand miss, and at most three reads are in flight. This
  gives 5.4 bytes a cycle at a first-beat latency of 8 cycles and 3.75 at 16, against the bus
  limit of 8 (`prefetch_ahead`). The specification gives the rule.
- With prefetch on and a memory that answers the youngest read first, bundles after the first one
  of an encrypted run were seen up to 5 cycles later than in a plaintext run. The first bundle of the
  demand miss is never later (`xip_decrypt_latency`). This was not measured again after the
  prefetch changes.
- The second packet of a block waits about one cycle when the first packet takes the only free
  demand fill buffer.
- A demand read that a redirect leaves with nothing waiting for it, while the Q-Channel is stopped,
  keeps `o_qactive` high until the exit. The specification gives this.
- A cache line write has no time bound while the fetch reads both halves of the data macros in every
  cycle. The bundles that wait for the line are served from its line buffer, so nothing hangs, but
  the buffer stays busy as long as that lasts.
- A setup of a loop that runs from fetch with a count above one costs 2 bubbles (a correction to the
  loop start), and in dynamic mode a BTB-predicted transfer that leaves loop levels costs 2 bubbles
  instead of 1. Both are fixed costs given in the specification.
- Front-end corrections and loop restarts restore only the return stack's pointer and top entry. The
  resolved copy of the return stack is restored only on execute redirects.
- A capture dropped for overflow or for a transfer in the body marks its levels as run from fetch
  only until the next redirect, after which each pays one loop restart to try the capture again.
- The wake given back by a redirect is recorded on the youngest park record. Two cases were found by
  reasoning and are neither tested nor proved: a park of the FTG that has no record of its own (a
  loop restart that parks on the loop start) would mark an older wait bundle's record, and a release
  of the FTG's park in the same cycle as a replayed park is recorded could mark the wrong record.
  Either would lose a wake.
- The RTL assertion `a_next_wait_read` in the loop unit fails in every cycle of a run that starts
  from unknown values without the simulator's random two-state start. CI always uses the random
  start.
- In dynamic mode, a BTB false hit whose bundle runs past the predicted exit into the predicted
  target's packet is dropped and fetched again from its own address. It costs the four cycles of a
  redirect instead of the two bubbles of a correction.
- The loader slave keeps one read and one write burst open at a time, so back-to-back bursts leave
  a gap of about a cycle. Fetch has priority on a TCM half, so it can hold the loader off for as
  long as it reads the half the loader needs. The loader proof (`tcm_loader`) bounds the wait in
  free cycles of the half, not in clock cycles.
- The burst registers of the loader slave (`wb_r`, `ra_r`, `op_loc_r` in the TCM controller) have no
  reset, because one made synthesis miss. Each use is qualified by a valid that is reset.
- Formal proofs: the aligner proofs are bounded (8 and 7 cycles), and so are `keystream_reuse` (24)
  and `xip_defer` (40). No proof contains the PRESENT rounds, and the release of a held read's beats
  is checked only in simulation. `xip_install` needs about 2 minutes of CPU, close to its 300 s
  limit on a loaded machine. The harnesses read internal signals of the units, so a rename makes a
  job fail, never pass.
- `interrupt_returns` checks the return stack only, so a wrong restore of the global history would
  not show there. `static_timing` crosses only from static pages into dynamic ones, because the
  timing model has no rule for dynamic code.
- The external memory model can only check at the ports that a line is not read twice while its read
  is in flight, and any invalidate since the last redirect excuses a second read.
- Planted faults M20 and M45 are waived with their reasons in the table.
- The Verilator builds compile the design at `-O1` and the testbench code that waits at `-O0`. The
  full top-level testbench took 14 to 23 minutes to build with 2 jobs on a loaded machine here.
- The simulator's random two-state start of every design module is a trial feature of the tool.

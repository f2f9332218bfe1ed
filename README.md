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
  parcel, and park and wake on sleep and wait-for-frame bundles. Every park carries the record of
  its own wait bundle, and a wake taken by a wait bundle that a redirect drops is given back.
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
  Wait bundles replay with the same wake rules as fetched ones, with two parks open at a time.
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
installing what is missing. `make synth`, `make synth-lec`, `make gls`, `make pnr-budgets`,
`make pnr` and `make model` run outside CI. The tools, their versions and the tool behind each step
are listed in `tools/README.rst`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the four builds (waivers in `lint/verilator.vlt`) |
| `make test` | model self-test, unit testbenches and top-level tests from `dv/tests/tests.list`, and the smoke test on Verilator |
| `make elab` | synthesis lint of each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | every SymbiYosys job in `dv/formal`, each of which must pass |
| `make coverage` | the whole suite on Verilator with line, branch and cover-point coverage of `rtl/` (exclusions in `dv/coverage/exclusions.txt`) |
| `make synth` | synthesis of the full build at 400 MHz, ASAP7 slow corner (`SYNTH_BUILD=full8k` for the layout build) |
| `make synth-lec` | `make synth`, then the equivalence of its netlist with the RTL |
| `make gls` | the synthesized netlist from an unknown start through reset, and the smoke test on it |
| `make pnr-budgets` | the port budgets of each laid-out unit, from the timing at its pins in the synthesized 8 KiB-bank build (`syn/pnr/budgets/`) |
| `make pnr` | layout of each unit of the 8 KiB-bank build at both corners, the report check and the equivalence of each routed netlist, then `make gls` |
| `make model` | protocol models of the external fetch path |

### Layout

`make pnr` takes the 8 KiB-bank build (`TCM_BANK_BYTES` = 8,192) through synthesis, place and route
on ASAP7 at 400 MHz at the slow (WC) and fast (BC) corners, and proves each routed netlist equal to
its RTL. The full build is about 250,000 cells, so each unit is laid out alone from one
configuration (`syn/pnr/config.mk`) and one constraint file (`syn/pnr/gsi_unit.sdc`). The external
path is laid out as its four units. The FTG is laid out with 16 BTB sets a bank instead of 64, the
BTB alone with 32, and the decompressor with a 128-word dictionary instead of 256, to stay near
40,000 cells a unit. These sizes are layout parameters whose defaults are the full sizes. Full-size
timing is the `make synth` figure.

A unit laid out alone must meet the timing it has inside the whole design, so every port bit has
its own budget: the latest and earliest arrival at an input pin, and the longest and shortest path
beyond an output pin, taken from the synthesized 8 KiB-bank design with each laid-out unit kept as
its own module. Maximum delays come from the slow corner and minimum delays from the fast corner,
in 5 ps steps. `make pnr-budgets` writes them into `syn/pnr/budgets/`, and the SDC reads the unit's
file and fails on a port without a budget. A bit that the full design does not time (a constant
input, an output that nothing reads) has no path outside the unit and takes 0 ps. The glue logic of
the top level is in no unit layout. `make synth-lec` proves the whole synthesized netlist equal to
the RTL, which covers that logic before layout.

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
| Wake to first TCM bundle | exactly 3 cycles | 3 cycles, also with a latched wake, in replay, after a replay, with the Q-Channel stopped, with reads outstanding, and with wakes and redirects in any cycle around wait bundles at every place in loops of every kind | `make test` (`wake`, `loop_wait`, `wake_after_replay`, `quiesce_wake`, `xip_quiesce_wake`, `loop_restart_wake`, `wake_stress`, `wake_stress_body`, `wake_replay_pairs`, `wake_restart_fall_through`, `wake_limit_fall_through`) |
| Cycles that decryption adds to a sequential external miss whose first beat returns 8 or more cycles after the request | 0 | 0 for first-beat latencies of 8 to 28 cycles, prefetch off and on | `make test` (`xip_decrypt_latency`) |
| Cycle of every bundle in the TCM-only static mode | the timing model's cycle | every bundle on the model's cycle, with backpressure, redirects, wakes, loops of every kind and `CTRL.LBUF_EN` written in every cycle of a loop | `make test` (`static_timing`, `loop_static`, `lbuf_en_live`, `wake_stress`) |
| Returns mispredicted after interrupts with nothing unresolved | 0 | 0 wrong return addresses in 841 to 1,029 returns a seed (17 seeds). A return that runs on sequentially is accepted only where a replay of the trained transfers through the BTB's replacement rule has lost its entry: 10 of 900 in seed 75111, 4 of 928 in seed 95124, 0 in the rest, and 0 that the replay does not explain | `make test` (`interrupt_returns`) |
| Fetch while the loader writes the other bank or the same bank, INCR and WRAP bursts | no fetch cycle lost | 1.0000 bundle a cycle in every case | `make test` (`loader_other_bank`, `loader_same_bank`, `loader_wrap`) |
| Prefetch handshakes on AR after a park, a Q-Channel request or a zeroize | none from the stopped cycle that the specification gives | none in 48 trials of each stop with the prefetch reads allocated, presented and issued | `make test` (`prefetch_stop_sleep`, `prefetch_stop_wait`, `prefetch_stop_qchannel`, `prefetch_stop_zeroize`) |
| Straight external code from a cold cache, first-beat latency 8 and 16 cycles, plaintext and encrypted | no target; the bus allows 0.769 bundles a cycle for this mix | 0.307 demand reads a line, 0.522 and 0.360 bundles a cycle (5.43 and 3.75 bytes a cycle) | `make test` (`prefetch_ahead`, `xip_straight_rate`) |
| Worst setup slack, full build, 400 MHz, ASAP7 slow corner | 0 ps or more | +120.1 ps, from the aligner's raw register into the FTG loop predictor (`u_ftg.u_lpred.x_lpred_r`) | `make synth` |
| Worst setup slack, 8 KiB-bank build | 0 ps or more | +118.2 ps, from the cache's line ID into the aligner's occupancy (`u_fetch.u_aligner.occ_r`) | `make synth SYNTH_BUILD=full8k` |
| Cells, area and memories of the full build | | 249,570 cells, 85,939 um2, 32 x fakeram_256x128 for the TCM, 4 x fakeram_256x128 for the cache data and 1 x fakeram7_64x256 for the loop buffer; the in-flight queue, dictionary, cache tags and BTB stay in flops | `make synth` |
| Synthesized full design against its RTL | equal | equal, 249,570 cells with the 37 macros compared at their pins, on the netlist of the final RTL | `make synth-lec` |
| Line and branch coverage of `rtl/`, every build together | 90% and 90% | 99.93% of lines and 99.77% of branches over 392 tests; by build, full 99.55% and 98.96%, nodecomp 99.40% and 98.38%, nokeystream 97.35% and 96.32%, tcmonly 98.53% and 98.11%, full8k 93.00% and 90.08%, unit testbenches 98.81% and 98.26%; 24 exclusions with reasons; 1,047 s with 8 jobs | `make coverage` |
| Cover points of the test plan | every point hit | every cover point hit | `make coverage` |
| Formal proofs | every job passes | 15 of 15 pass in 113 s: 11 unbounded (k-induction or PDR), 4 bounded (aligner 8 and 7 cycles, `keystream_reuse` 24, `xip_defer` 40); the properties and sizes are in the test plan | `make formal` |
| Planted faults (64 rows of `dv/mutants/mutants.tsv`) | every row killed or proved equivalent, at most two waived | 59 killed, 3 proved equivalent (M24 and M57 with eqy, M47 with sby), 2 waived with their reasons (M20, M45) | `make mutants` |
| Synthesized netlist from an unknown start | every control output known from the first reset edge, and the smoke test passes | every control output known and idle from the first reset edge, and smoke passes against the reference model, on the netlist of the final RTL | `make gls` |
| Layout of each unit, 8 KiB banks, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack, each routed netlist equal to its RTL | all 13 units pass on the final RTL, worst setup +56.0 ps (cache, WC), worst hold +12.2 ps (loop control, BC), 30 minutes with `make -j3 pnr` | `make pnr` |
| Protocol models | each under 5 minutes | 902,907 and 15,284 states, no error, 36 s and 12 s | `make model` |

The layout figures of each unit (`make pnr`, with the budgets of `make pnr-budgets`):

| Unit | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| regs | 2,186 | 267.2 | +347.9 | +41.0 | +452.8 | +37.9 |
| ftg (BTB 16 sets a bank) | 41,178 | 5,512.1 | +118.5 | +39.8 | +256.3 | +20.6 |
| btb (32 sets a bank) | 30,460 | 4,366.7 | +1109.8 | +90.9 | +1252.6 | +42.1 |
| fetch | 35,297 | 4,423.7 | +138.3 | +35.8 | +301.5 | +31.2 |
| tcm | 6,947 | 6,423.1 | +443.0 | +52.8 | +626.2 | +35.6 |
| loop | 15,818 | 3,197.7 | +285.8 | +52.4 | +487.9 | +12.2 |
| decomp (128 words) | 31,633 | 4,124.8 | +365.8 | +34.1 | +402.9 | +24.6 |
| inflight | 43,418 | 6,065.5 | +267.3 | +43.5 | +402.4 | +26.4 |
| icache | 49,154 | 12,056.4 | +56.0 | +78.7 | +408.7 | +38.6 |
| prefetch | 1,709 | 204.1 | +566.4 | +14.8 | +594.1 | +27.2 |
| xfetch | 7,540 | 945.0 | +98.3 | +22.6 | +200.3 | +20.9 |
| keystream | 19,451 | 2,390.5 | +578.7 | +43.7 | +846.7 | +19.3 |
| qchannel | 22 | 2.2 | +748.3 | +67.1 | +794.5 | +42.4 |

Every unit has all nets routed and no router DRC violation, and each routed netlist is proved equal
to its RTL. Cells are counted after the flow's buffering, so the FTG, in-flight queue and cache end
above 40,000 although each is under 40,000 when synthesized.

The one timing exception is the false path from `i_qreq_n`, the asynchronous Q-Channel request,
which enters only through its two-flop synchronizer.

## Release status

This is release 1.0. Every feature of the requirements is built, and on the final RTL lint, the
tests, elaboration, planted faults, formal proofs, coverage, `make synth`, `make synth-lec`,
`make pnr` with its equivalence runs and `make gls` pass, so every target of the requirements is
met. A sweep of the random tests on new seeds found one fault that delivered wrong data (a park
released by the latched wake let a lookup join a prefetch read that the park dropped) and one park
begun early behind the in-flight limit. Both are fixed and have directed tests (design review R4-18
and R4-19). No data corruption or hang is known now. The known issues below are performance notes
and one check of the reference documents that their own S-box does not meet.

## What was run and what was not

`.ci/run` passed on a clean clone with an empty HOME, on the commit before this README line, in 24
minutes: lint, test (394 passed, 1 known failure, `model/strict_walsh`), elab, mutants, formal and
coverage. It also passed in 26 minutes, with layouts running beside it, on the commit before a
cleanup of the cache unit testbench. The FTG unit testbench runs its cycle model in one process, because
Verilator copies a task into every call and its coverage build had grown to a 160 MB C++ file that
took more than 8 GB to compile. The largest C++ file of any Verilator build is now 7 MB.

Layout and netlist checks:

- `make -j3 pnr` laid out all 13 units from the final budgets, then ran `scripts/check_layout.py`
  over them and `make gls` on the netlist of `make synth-lec`. The flow's own steps run in order
  (`-j1`), because its makefile stops with no rule for the floorplan SDC under a parallel make.
- The port budgets come from a synthesis that keeps each laid-out unit as its own module. Its worst
  setup slack is +216.0 ps by synthesis and +220.3 ps by the port timing, where the flat synthesis
  of the same build gives +118.2 ps, so the two netlists place their worst paths differently. Both
  are timed before layout, with ideal clocks.
- The equivalence runs leave registers free (not paired one to one). KLayout DRC, LVS and IR drop
  were not run. The glue logic of the top level is checked by `make synth-lec` only, before layout.
- `make model` was run on this tree. Its models are written by hand from the specification and do
  not read the RTL.

Limits of the checks:

- Formal proofs: the aligner proofs are bounded (8 and 7 cycles), and so are `keystream_reuse` (24)
  and `xip_defer` (40). No proof contains the PRESENT rounds, and the release of a held read's beats
  is checked only in simulation. `ftg_wake` assumes that only a wait bundle with a record completes,
  that the record queue never overflows and that the loop unit never releases a park the FTG holds
  after a restart. That the youngest record belongs to the delivered bundle is a property of the
  whole subsystem, checked only in simulation. `xip_install` needs about 2 minutes of CPU, close to
  its 300 s limit on a loaded machine. The harnesses read internal signals of the units, so a
  rename makes a job fail, never pass.
- The FTG orders of `unit/ftg/release_record` are driven at the FTG's ports. Whether the whole
  subsystem can produce them was argued, not proved. A redirect that drops two released wait bundles
  at once, where the one-bit latch is set only once, has no directed test.
  `wake_restart_fall_through` and the timing model take a loop restart that drops a released
  fall-through to set the wake latch again, as a redirect does, which the specification implies but
  does not state for that case.
- The page-boundary phases of `static_timing` start their timing model at the boot redirect, so the
  cycle of that redirect itself is not compared.
- `interrupt_returns` checks the return stack only, so a wrong restore of the global history would
  not show there. `static_timing` crosses only from static pages into dynamic ones, because the
  timing model has no rule for dynamic code. In the dynamic phases of `wake_stress` a release is
  checked at the specification's cycle, except for a wait bundle that loops back on a level the
  loop buffer can take, where the core cannot see whether a loop restart follows and the bound is
  four cycles after the wait bundle is accepted (704 of 19,842 releases over the listed seeds). A
  release by a latched wake is checked only for its latest cycle. The `interrupt_returns` replay of
  the BTB counts an entry as gone if it was missing at any time between the last redirect and the
  delivery, about a cycle wider than the rule. The predecode unit tests drive the late-prediction
  inputs low, so a BTB exit reaches predecode only as found at the cut.
- The external memory model can only check at the ports that a line is not read twice while its read
  is in flight, and any invalidate since the last redirect excuses a second read.
- Every model of the testbench draws from one random source, so one seed gives different stimulus in
  the simulator and in Verilator wherever two models draw at the same clock edge. Two test tasks in
  `dv/tests/stop_tests.svh` read the cycle count right after a clock edge and can place the end of a
  40-cycle window one cycle apart between the two simulators.
- The RTL assertions run from unknown values without the random two-state start only in runs made by
  hand (`unit/loop`, `loop_restart_wake`). CI always uses the random start, which is a trial feature
  of the simulator.
- A sweep of 17 random top-level tests ran 1,689 runs on new seeds on the tree before the last three
  RTL changes. Four failed, and each seed is now in the list and passes: wrong data from the cache
  after a park released by the latched wake (`loop_random` 97005, design review R4-19), a park begun
  two cycles early behind the in-flight limit (`wake_stress` 90031, R4-18), and two testbench faults
  (`interrupt_returns` 75111, `static_timing` 115003). The sweep was not repeated on the final RTL.
  One fault in about 250 full-build `loop_random` runs shows that the listed seeds alone would be
  unlikely to catch a return of it, which is why `unit/icache/park_release` tests it directly.
- Planted faults M20 and M45 are waived with their reasons in the table.
- The Verilator builds compile the design at `-O1` and the testbench code that waits at `-O0`. The
  full top-level testbench took 14 to 23 minutes to build with 2 jobs on a loaded machine.

## Known issues

Each line is a target that is missed or a performance note, with its reason.
`dv/tests/known_issues.txt` lists the tests that fail and do not fail CI.

- Synthesis results move by 100 to 300 ps between runs of nearly the same text, all before layout
  with ideal clocks. The full build missed its target by 4.4 ps until the FTG's next block was
  formed without the execute restart, which now picks its state in the last mux level, and its
  figure went to +243.4 ps. The two later fixes gave +129.1 and +118.2 ps each and +120.1 ps
  together, while a logically equal first form of the cache fix's top-level change gave -49.2 ps.
  The FTG's late execute paths (`parked_r`, `wait_used_r`, `t_ckpt_r`) are the ones to watch.
- The strict single-bit Walsh check of the S-box (`model/strict_walsh`) fails, because the reference
  documents ask for a coefficient of plus or minus 4 for every single-bit mask pair and the paper's
  own S-box gives 0 for 8 of the 16 pairs. The bound of 4 holds and is checked.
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
- In dynamic mode, a BTB false hit whose bundle runs past the predicted exit into the predicted
  target's packet is dropped and fetched again from its own address. It costs the four cycles of a
  redirect instead of the two bubbles of a correction.
- The wake latch holds one wake, as the specification gives. A wake in the first parked cycle of a
  park that also finds the latch set is used up with it, so firmware that counts wakes sees one
  fewer park released.
- The loader slave keeps one read and one write burst open at a time, so back-to-back bursts leave
  a gap of about a cycle. Fetch has priority on a TCM half, so it can hold the loader off for as
  long as it reads the half the loader needs. The loader proof (`tcm_loader`) bounds the wait in
  free cycles of the half, not in clock cycles.
- The burst registers of the loader slave (`wb_r`, `ra_r`, `op_loc_r` in the TCM controller) have no
  reset, because one made synthesis miss. Each use is qualified by a valid that is reset.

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

- Fetch target generator with a 256-entry two-way BTB banked by packet parity, a 1,024-entry gshare,
  an 8-entry return stack with checkpoints and a resolved copy, per-packet regions, static mode, a
  loop predictor for loops run from fetch, and park and wake on sleep and wait-for-frame bundles.
- Fetch target queue of eight 32-byte blocks.
- TCM controller with two banks of even and odd 128-bit rows and a 64-bit AXI4 loader slave that
  stalls only on the half that fetch reads.
- Fetch buffer and aligner that cut one bundle a cycle at any parcel alignment, and a dictionary
  decompressor with four read ports.
- A second dictionary bank that firmware loads through `DICT_ALT` while code runs, exchanged with
  the active bank in one cycle after the first execute redirect that follows the arming write to
  `DICT_CTRL.SWAP` (`DICT_STATUS.PENDING` shows an armed swap).
- Loop control with a three-level loop stack, a 64-bundle loop buffer captured on the first
  iteration and replayed with zero overhead, loop faults and loop-stack save and restore.
- Instruction cache of 8 KiB, two ways, 32-byte lines, with hit under miss, two fill buffers,
  critical word first, way lock, invalidate and a key slot per line, behind an AXI4 read master
  with four reads in flight, `RREADY` always high and a ciphertext buffer per read.
- PRESENT keystream engine in counter mode, one block a cycle, with two write-only key slots of 80
  or 128 bits (`KEY_SIZE`) that lock until reset and can be zeroized. Blocks of the two sizes
  follow each other cycle by cycle at the same latency.
- Next-two-line prefetcher that stops on sleep, wait-for-frame, a Q-Channel request and a zeroize,
  and a Q-Channel that accepts once no read is outstanding.
- In-flight queue of 16 bundles with a one-cycle restore, an APB4 register block and a C register
  header (`sw/gsi_ifu_regs.h`).
- SECDED ECC on every 8-byte word of the TCM and the cache data array, with check bits in macros
  beside the data. A correctable error in fetched code retries the bundle once and enters its row
  into a four-entry correction buffer, an uncorrectable TCM word delivers fault 6 and an
  uncorrectable cache line is refetched. Loader merges and reads are corrected, the TCM is
  initialized after every reset, and a scrubber (`gsi_scrub`) walks both arrays at the lowest
  priority. `ECC_CTRL`, `ECC_STATUS`, `ECC_CE_COUNT`, `ECC_UE_ADDR`, `ECC_INJECT`, `IRQ_ENABLE`
  and the output `o_irq`.
- Four shipped builds (full, without keystream, without decompressor, TCM-only), and a layout
  configuration with 8 KiB banks.

## Building and testing

The test command is `make lint test elab mutants formal coverage`, which `.ci/run` calls after
installing what is missing. `make regress`, `make synth`, `make synth-lec`, `make gls`,
`make pnr` and `make model` run outside CI. CI runs the top-level tests of
`dv/tests/tests.list`, and `make regress` runs them together with the further seeds of
`dv/tests/regress.list` on the final RTL of every change to `rtl/`. The tools, their versions and
the tool behind each step are listed in `tools/README.rst`. On a clean clone `.ci/run`
took 39 minutes on two cores (`taskset -c 0,1`) and 22 minutes on six cores beside it, on the tree
before the last change, which added no test. On the final RTL it passed in 30 minutes on all eight
cores (`doc/verification.rst`).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the four builds (waivers in `lint/verilator.vlt`) |
| `make test` | model self-test, unit testbenches and top-level tests from `dv/tests/tests.list`, and the smoke test on the Verilator build that coverage uses |
| `make regress` | the top-level tests of `dv/tests/tests.list` and `dv/tests/regress.list`, every listed seed, on the simulator |
| `make elab` | synthesis lint of each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | every SymbiYosys job in `dv/formal`, each of which must pass |
| `make coverage` | the unit tests and the first seed of each top-level test of the full build on Verilator, with line, branch and cover-point coverage of `rtl/` (exclusions in `dv/coverage/exclusions.txt`); `COVERAGE_BUILDS` adds the other builds and `COVERAGE_SEEDS` more seeds |
| `make synth` | synthesis of the full build at 400 MHz, ASAP7 slow corner (`SYNTH_BUILD=full8k` for the layout build) |
| `make synth-lec` | `make synth`, then the equivalence of its netlist with the RTL |
| `make gls` | the synthesized netlist from an unknown start through reset, and the smoke test on it |
| `make pnr` | layout of the whole 8 KiB-bank build at both corners, the equivalence of the routed netlist and the report check, then `make gls` |
| `make model` | protocol models of the external fetch path |


`make pnr` lays out the whole design in one run, with 8 KiB TCM banks and every other size at
its default, from `syn/pnr/config.mk` and the constraints of `make synth` (`syn/gsi_ifu.sdc`). It
is about 311,000 cells when synthesized. The requirements allow a block past 40,000 cells to be
laid out at reduced sizes or unit by unit. The whole layout takes about 17 minutes on eight threads with its proof,
and it holds every unit and the top-level glue, as `doc/verification.rst` describes.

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
| Cycles that decryption adds to a sequential external miss whose first beat returns 8 or more cycles after the request, 80-bit and 128-bit key slots | 0 | 0 for first-beat latencies of 8 to 28 cycles, prefetch off and on, for both key sizes | `make test` (`xip_decrypt_latency`, `xip_decrypt_latency128`) |
| Cycle of every bundle in the TCM-only static mode | the timing model's cycle | every bundle on the model's cycle, with backpressure, redirects, wakes, loops of every kind and `CTRL.LBUF_EN` written in every cycle of a loop | `make test` (`static_timing`, `loop_static`, `lbuf_en_live`, `wake_stress`) |
| Returns mispredicted after interrupts with nothing unresolved | 0 | 0 wrong return addresses in 841 to 1,029 returns a seed (the 9 seeds of both lists). A return that runs on sequentially is accepted only where a replay of the trained transfers through the BTB's replacement rule has lost its entry: 10 of 900 in seed 75111, 4 of 928 in seed 95124, 0 in the rest, and 0 that the replay does not explain | `make regress` (`interrupt_returns`) |
| Fetch while the loader writes the other bank or the same bank, INCR and WRAP bursts | no fetch cycle lost | 1.0000 bundle a cycle in every case | `make test` (`loader_other_bank`, `loader_same_bank`, `loader_wrap`) |
| Prefetch handshakes on AR after a park, a Q-Channel request or a zeroize | none from the stopped cycle that the specification gives | none in 48 trials of each stop with the prefetch reads allocated, presented and issued | `make test` (`prefetch_stop_sleep`, `prefetch_stop_wait`, `prefetch_stop_qchannel`, `prefetch_stop_zeroize`) |
| Straight external code from a cold cache, first-beat latency 8 and 16 cycles, plaintext and encrypted | no target; the bus allows 0.769 bundles a cycle for this mix | 0.307 demand reads a line, 0.522 and 0.360 bundles a cycle (5.43 and 3.75 bytes a cycle) | `make test` (`prefetch_ahead`, `xip_straight_rate`) |
| Cost of a correctable error in a word a bundle uses, TCM and cache hit, every word, alignment and straddle | exactly 3 cycles, once | 3 cycles in each of 1,368 cases (full) and 912 (TCM-only), data and check bits, and nothing on the next fetch of the row | `make test` (`ecc_single`) |
| Stuck data or check bit (DR-12) | one retry, later fetches of the row cost nothing | one retry, then six fetches at the released cost before and after the write-back, in every TCM bank and half and cache way and half | `make test` (`ecc_stuck`) |
| Every bundle's cycle in the TCM-only static mode with random correctable and uncorrectable errors | the timing model's cycle, retries included | every bundle on the model's cycle, 141 to 198 retries a run | `make test` (`ecc_static_random`) |
| Retried fall-through of a buffered loop, loop end accepted in x or earlier, x+1, later (r: last replayed bundle accepted, w: its wake) | r+4, r+2, r+1, and w+6, w+4, w+3 after a replayed wait bundle, as the specification gives | as specified in all 64 cases of each seed, plain and wait bodies, the bundle after it inside and outside the fall-through's block | `make test` (`ecc_loop_fall_retry`) |
| Every bundle's cycle in random static loop programs with errors in loop words | the timing model's cycle, retries included | every bundle on the model's cycle over the four listed seeds, 10,000 bundles each, with 5, 13, 8 and 17 retried fall-throughs (four of them with the loop end accepted one cycle late) | `make test` (`ecc_loop_random`) |
| `ECC_CE_COUNT` after one retry with a correctable error in each of the four words of two rows | 4 | 4, as the model counts | `make test` (`ecc_two_rows`) |
| `CACHE_STATUS.INV_BUSY` against the specification's bound | set until the last covered beat reaches the cache, clear from the cycle the specification gives | as specified in each of 768 trials, short latencies and reordered, interleaved replies among them, where the earlier 16-cycle allowance would have failed | `make test` (`inv_busy_clears`) |
| Released figures with dictionary swaps and `DICT_ALT` writes running | unchanged | throughput 1.0000, first bundle 4 cycles after a redirect at all 16 offsets, wake 3 cycles, 0 extra loop cycles at depths 1 to 3, 65,535 cycles for a count of 65,535 | `make test` (`dict_targets`) |
| Every bundle's cycle in the TCM-only static mode with swaps | the timing model's cycle | every bundle on the model's cycle, 257 swaps armed and 255 exchanged (full), 309 and 307 (TCM-only) | `make test` (`dict_static`) |
| Arming write against the synchronizing redirect (DR-20) | the model's stream in both orders | the stream equal in every case, 20 redirects before the write's completion, 4 in its cycle and 20 after it, each seed | `make test` (`dict_swap_order`) |
| TCM initialization after reset | 2,048 cycles (256 with 8 KiB banks) | first loader address in cycle 2,048 (256), first bundle of a redirect at release in cycle 2,051 (259) | `make test` (`ecc_regs`, `ecc_init_partial`) |
| Macro enables of the TCM and cache during a loop replay, scrubber at its shortest interval (DR-16) | none | none in 35,261 sampled replay cycles | `make test` (`scrub_replay`) |
| Released figures with the scrubber at its shortest interval | unchanged | throughput 1.0000, redirect, wake and loop figures unchanged | `make test` (`scrub_targets`, `scrub_busy`) |
| Scrub pass at the shortest interval with no other traffic | 8R cycles in the TCM plus 4 a valid and 2 an invalid cache line, at most 17,408 with 64 KiB banks | exactly the rule's length with one corrected row: 16,897 cycles (full) and 2,561 (8 KiB banks) | `make test` (`scrub_drop`, `scrub_counts`) |
| Worst setup slack, full build, 400 MHz, ASAP7 slow corner | 0 ps or more | +72.7 ps on the final RTL, on the correction buffer's write-back pointer (`u_fetch.u_cbuf.wb_slot_r`). Runs of nearly the same text move by up to about 300 ps (`doc/verification.rst`) | `make synth` |
| Worst setup slack, 8 KiB-bank build | 0 ps or more | +32.5 ps on the final RTL, from loop replay's `rep_r` into the correction buffer's write-back pointer | `make synth SYNTH_BUILD=full8k` |
| Cells, area and memories of the full build | | 312,019 cells, 107,605 um2, 32 x fakeram_256x128 for the TCM and 4 for the cache data, each with a fakeram7_256x32 for its check bits (36), and 1 x fakeram7_64x256 for the loop buffer; the in-flight queue, both dictionary banks, cache tags and BTB stay in flops | `make synth` |
| Paths from `i_exe_redirect` into the dictionary (DR-21) | none | none among its 12,021 endpoints | `make synth` |
| Synthesized full design against its RTL | equal | equal on the final RTL (under 4 minutes with the synthesis, eight threads) | `make synth-lec` |
| Line and branch coverage of `rtl/`, every build together | 90% and 90% | 99.94% of lines and 99.73% of branches over 258 tests (the full build's top-level tests, 99.56% and 98.56%, and the unit testbenches, 99.21% and 98.64%), 33 exclusions with reasons, in CI, which builds the full configuration alone | `make coverage` |
| Cover points of the test plan | every point hit | all 299 cover points hit, the ECC unit events and the dictionary swap's points included | `make coverage` |
| Formal proofs | every job passes | 20 of 20 pass in 120 s inside the six-core `.ci/run` and in 225 s on two cores: 14 unbounded (k-induction or PDR, `ecc_cbuf`, `ecc_version` and `scrub_writeback` among them), 5 bounded (aligner 8 and 7 cycles, `ecc_retry` 12, `keystream_reuse` 24, `xip_defer` 40) and the cover job `ftg_wake_pair` (24); the properties and sizes are in the test plan | `make formal` |
| Planted faults (108 rows of `dv/mutants/mutants.tsv`, M105 to M110 on the dictionary swap's lines) | every row killed or proved equivalent, at most two waived | 100 killed, 6 proved equivalent (M24 and M57 with eqy, M47, M67, M68 and M108 with sby), 2 waived with their reasons (M20, M45) | `make mutants` |
| Synthesized netlist from an unknown start | every control output known from the first reset edge, and the smoke test passes | passes on the final RTL's netlist | `make gls` |
| Layout of the whole design, 8 KiB banks, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack, the routed netlist equal to its RTL | met on the final RTL: 309,886 cells synthesized and 423,528 laid out, every net routed, no router DRC violation, +144.2 ps of setup and +37.2 ps of hold at WC, +610.5 and +18.1 ps at BC, the routed netlist equal to its RTL, with one clock of 2,500 ps, a minimum and a maximum delay on each of the 1,220 data ports and the Q-Channel request's false path the one exception | `make pnr` |
| Protocol models | each under 5 minutes | 902,907 and 15,284 states, no error, 36 s and 12 s, run on release 1.0; the models read no RTL, did not change and were not run again | `make model` |

The layout's figures and settings are in `doc/verification.rst`.

## Release status

This is release 1.0 with three of the later features: 128-bit PRESENT key slots, ECC with
scrubbing on the TCM and the cache, and a dictionary swap in operation. The cache, loop control,
FTG and TCM controller are split into modules of their own. On the final RTL lint, the tests,
`make regress`, elaboration, planted faults, formal proofs, coverage, `make synth-lec` and `make
gls` pass, and so do `make synth` and `make pnr`. The last change lays out the whole design in
one run with the top-level constraints instead of unit by unit, and takes two late paths out of
synthesis: the correction buffer's write-back pointer leaves the grant out of its search and
takes the cache's victim clear only at its last select, and the keystream engine registers the key
of its block. No data corruption or hang is known. The known issues are performance notes, limits
of the checks and one check of the reference documents that their own S-box does not meet. The
two-bundle mode, integrity tags on encrypted lines and branch trace are not built.

What was run, and the limits of the checks, are in `doc/verification.rst`.

## Known issues

Each line is a missed target or a performance note, with its reason. `dv/tests/known_issues.txt`
lists the tests that fail and do not fail CI.

- Synthesis results move by up to about 300 ps between runs of nearly the same text, before
  layout with ideal clocks, because nets of high fan-out are left unbuffered until layout. The
  final RTL meets the clock by 72.7 ps on the full build and 32.5 ps on the 8 KiB-bank build, but
  texts of the same logic gave -96.4 to +72.7 ps on the full build, each worst on another path.
  The paths to watch are in `doc/verification.rst`.
- Coverage in CI builds the top-level testbench for the full configuration alone, because four
  Verilator builds do not fit two cores. `make coverage COVERAGE_BUILDS="full nokeystream nodecomp
  tcmonly"` measures every build, and was last run before the dictionary swap.
- The reference model finds a loop fault at the cut and stops there, where the design cuts on until
  the redirect and takes the ECC decisions of the bundles behind it, as the specification gives.
  The model also keeps the `ECC_INJECT` mask off a partly written word that an uncorrectable error
  leaves as it was, where the design and the specification apply it. No test reaches either case.
- ECC with loops: the random test keeps double errors out of loop setups, loop ends and wait
  bundles, and a retry decided in the cycle of a loop restart is reached only by chance in its
  seeds. The bundle after a retried fall-through whose loop end is accepted one cycle late is not
  run with the in-flight limit holding the fall-through back (`doc/verification.rst`).
- A correctable header error whose corrected length reaches a packet that the aligner does not yet
  hold at the cut enters that row at a second retry, as the specification gives, and only the unit
  testbench checks that case.
- With one region that covers both the last page and page 0, the prefetcher does not offer line 0
  after the last line of the address space. Only a prefetch is lost.
- `dict_targets.full.1161` fails on the Verilator coverage build only: a `DICT_ALT` read in cycle
  136,389 returns the right data with `PSLVERR` set. The same seed passes on the simulator. Its
  cause was not found, so a design fault is not ruled out (`dv/tests/known_issues.txt`).
- One seed of a test can run different stimulus in the simulator and in Verilator, because models
  and test processes that act at the same clock edge run in the simulator's own order, and the unit
  testbenches draw from the simulator's own random source (`doc/verification.rst`).
- The strict single-bit Walsh check of the S-box (`model/strict_walsh`) fails: the reference
  documents ask for plus or minus 4 for every single-bit mask pair, and the paper's own S-box gives
  0 for 8 of the 16 pairs. The bound of 4 holds and is checked.
- Straight external code: the two prefetch reads cannot stay far enough ahead of a fetch at one
  bundle a cycle, so about every third line is a demand miss and at most three reads are in
  flight, 5.4 bytes a cycle at a first-beat latency of 8 and 3.75 at 16 against the bus limit of 8
  (`prefetch_ahead`). The specification gives the rule.
- With prefetch on and a memory that answers the youngest read first, later bundles of an
  encrypted run were seen up to 5 cycles after a plaintext run (not measured again since the
  prefetch changes). The first bundle of the demand miss is never later.
- In the cache the second packet of a block waits about a cycle when the first takes the only free
  fill buffer. A demand read that a redirect orphans while the Q-Channel is stopped keeps
  `o_qactive` high until the exit. A line write has no time bound while fetch reads both data
  halves in every cycle, and the waiting bundles are served from its line buffer meanwhile.
- Fixed costs given in the specification: the setup of a loop run from fetch with a count above one
  costs 2 bubbles, and in dynamic mode a BTB-predicted transfer that leaves loop levels costs 2.
- Front-end corrections and loop restarts restore only the return stack's pointer and top entry. A
  dropped capture marks its levels as run from fetch only until the next redirect. A BTB false hit
  whose bundle runs into the target's packet costs 3 bubbles, as the cost table of the specification
  gives.
- The wake latch holds one wake, as the specification gives. A wake in the first parked cycle of a
  park that also finds the latch set is used up with it, and a redirect that drops two released
  wait bundles gives back one wake, so firmware that counts wakes sees one fewer park released.
- The loader slave keeps one read and one write burst open at a time (a gap of about a cycle
  between bursts), and fetch has priority on a TCM half. The loader proof (`tcm_loader`) bounds the
  wait in free cycles of the half, not in clock cycles.
- ECC: the cache's row writes and line clears take no part in the correction buffer's choice of
  places, because they arrive late. A place that they free is reused from the next cycle, and a
  creation for a cache row written in its cycle takes a place and leaves it empty, so when the
  buffer is full the oldest entry can be lost for nothing. This costs at most a later retry.
- ECC: a retry's corrected words are counted at its decision, also for a row whose entry the
  correction buffer refuses in that cycle, because another unit writes the row or it has an entry.
- `interrupt_returns` reads the design's internal front-end correction signal to tell a return
  that a correction left mispredicted, which the specification allows, from one that it does not.
- The planted faults of the dictionary swap (M105 to M110) are all in data or decode lines, because
  the drawing script's pattern for control logic matched none of the swap's lines.
- A swap fires at the first execute redirect after the arming write, a mispredicted branch or an
  interrupt included, so code between the arming write and the synchronizing bundle, and any
  handler that can run there, must use full slots or words that are the same in both banks. The
  specification states the sequence.
- ECC: a `CACHE_INV` of one line removes every cache entry of the correction buffer and marks
  every held cache packet stale, which costs retries only where errors are. A correction
  write-back waits while any loader row write waits, because the halves share one write bus.
- ECC: a double error stuck in a cache row is found again at every fetch of its line after the
  refill, and each time the line is invalidated and read again from the external memory. The
  retried bundle is served from the line buffer, which is clean, so fault 6 from the cache is
  reached only in the unit testbench.
- The burst registers of the loader slave (`wb_r`, `ra_r`, `op_loc_r`) have no reset, because one
  made synthesis miss. Each use is qualified by a valid that is reset.

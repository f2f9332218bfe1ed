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
`make pnr-budgets`, `make pnr` and `make model` run outside CI. CI runs the top-level tests of
`dv/tests/tests.list`, and `make regress` runs them together with the further seeds of
`dv/tests/regress.list` on the final RTL of every change to `rtl/`. The tools, their versions and
the tool behind each step are listed in `tools/README.rst`. On the final tree `.ci/run` took
@CI2@ on two cores and @CI6@ (`doc/verification.rst`).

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
| `make pnr-budgets` | the port budgets of each laid-out unit, from the timing at its pins in the synthesized 8 KiB-bank build (`syn/pnr/budgets/`) |
| `make pnr` | layout of each unit of the 8 KiB-bank build at both corners, the report check and the equivalence of each routed netlist, then `make gls` |
| `make model` | protocol models of the external fetch path |


Layout runs unit by unit on the 8 KiB-bank build, as `doc/verification.rst` describes.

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
| `ECC_CE_COUNT` after one retry with a correctable error in each of the four words of two rows | 4 | 4, as the model counts | `make test` (`ecc_two_rows`) |
| `CACHE_STATUS.INV_BUSY` against the specification's bound | set until the last covered beat reaches the cache, clear from the cycle the specification gives | as specified in each of 768 trials, short latencies and reordered, interleaved replies among them, where the earlier 16-cycle allowance would have failed | `make test` (`inv_busy_clears`) |
| Released figures with dictionary swaps and `DICT_ALT` writes running | unchanged | throughput 1.0000, first bundle 4 cycles after a redirect at all 16 offsets, wake 3 cycles, 0 extra loop cycles at depths 1 to 3, 65,535 cycles for a count of 65,535 | `make test` (`dict_targets`) |
| Every bundle's cycle in the TCM-only static mode with swaps | the timing model's cycle | every bundle on the model's cycle, 257 swaps armed and 255 exchanged (full), 309 and 307 (TCM-only) | `make test` (`dict_static`) |
| Arming write against the synchronizing redirect (DR-20) | the model's stream in both orders | the stream equal in every case, 20 redirects before the write's completion, 4 in its cycle and 20 after it, each seed | `make test` (`dict_swap_order`) |
| TCM initialization after reset | 2,048 cycles (256 with 8 KiB banks) | first loader address in cycle 2,048 (256), first bundle of a redirect at release in cycle 2,051 (259) | `make test` (`ecc_regs`, `ecc_init_partial`) |
| Macro enables of the TCM and cache during a loop replay, scrubber at its shortest interval (DR-16) | none | none in 35,261 sampled replay cycles | `make test` (`scrub_replay`) |
| Released figures with the scrubber at its shortest interval | unchanged | throughput 1.0000, redirect, wake and loop figures unchanged | `make test` (`scrub_targets`, `scrub_busy`) |
| Scrub pass at the shortest interval with no other traffic | 8R cycles in the TCM plus 4 a valid and 2 an invalid cache line, at most 17,408 with 64 KiB banks | exactly the rule's length with one corrected row: 16,897 cycles (full) and 2,561 (8 KiB banks) | `make test` (`scrub_drop`, `scrub_counts`) |
| Worst setup slack, full build, 400 MHz, ASAP7 slow corner | 0 ps or more | +30.6 ps, from the loop replay's `rep_r` into the correction buffer's rows (`u_fetch.u_cbuf.row_r`) | `make synth` |
| Worst setup slack, 8 KiB-bank build | 0 ps or more | not run with ECC; +73.1 ps before it | `make synth SYNTH_BUILD=full8k` |
| Cells, area and memories of the full build | | 278,827 cells, 101,993 um2, 32 x fakeram_256x128 for the TCM and 4 for the cache data, each with a fakeram7_256x32 for its check bits (36), and 1 x fakeram7_64x256 for the loop buffer; the in-flight queue, dictionary, cache tags and BTB stay in flops | `make synth` |
| Synthesized full design against its RTL | equal | not run with ECC; equal before it | `make synth-lec` |
| Line and branch coverage of `rtl/`, every build together | 90% and 90% | 99.94% of lines and 99.73% of branches over 420 tests, by build full 99.39% and 98.28%, nodecomp 97.30% and 95.19%, nokeystream 96.01% and 94.06%, tcmonly 97.88% and 96.56%, unit testbenches 99.09% and 98.54%. The layout build's tests are not run there. 32 exclusions with reasons. 25 minutes inside the eight-core `.ci/run` | `make coverage` |
| Cover points of the test plan | every point hit | all 271 cover points hit, the ECC port and RAM-wrapper points included | `make coverage` |
| Formal proofs | every job passes | 19 of 19 pass in 165 s inside the eight-core `.ci/run`: 13 unbounded (k-induction or PDR, `ecc_cbuf` and `scrub_writeback` among them), 5 bounded (aligner 8 and 7 cycles, `ecc_retry` 12, `keystream_reuse` 24, `xip_defer` 40) and the cover job `ftg_wake_pair` (24); the properties and sizes are in the test plan | `make formal` |
| Planted faults (102 rows of `dv/mutants/mutants.tsv`, M75 to M104 on the ECC lines) | every row killed or proved equivalent, at most two waived | 95 killed, 5 proved equivalent (M24 and M57 with eqy, M47, M67 and M68 with sby), 2 waived with their reasons (M20, M45) | `make mutants` |
| Synthesized netlist from an unknown start | every control output known from the first reset edge, and the smoke test passes | not run with ECC; passed before it | `make gls` |
| Layout of each unit, 8 KiB banks, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack, each routed netlist equal to its RTL | all 14 units pass (the scrubber is new), worst setup +7.5 ps (cache, WC), worst hold +12.7 ps (loop control, BC), with the port budgets of this tree, about 40 minutes with `make -j3 pnr` beside other runs | `make pnr` |
| Protocol models | each under 5 minutes | 902,907 and 15,284 states, no error, 36 s and 12 s, run on release 1.0; the models read no RTL, did not change and were not run again | `make model` |

The layout figures of each unit are in `doc/verification.rst`.

## Release status

This is release 1.0 with two of the later features, 128-bit PRESENT key slots and ECC with
scrubbing on the TCM and the cache, and with the cache, loop control and FTG split into modules of
their own. On the final RTL lint, the tests, elaboration, planted faults, formal proofs, coverage,
`make synth`, `make pnr-budgets` and `make pnr` with its equivalence runs pass. `make synth-lec`,
`make gls` and the 8 KiB-bank synthesis were not run again after ECC was added. No data
corruption or hang is known. The other known issues are
performance notes and one check of the reference documents that their own S-box does not meet.
The two-bundle mode, integrity tags on encrypted lines, branch trace and a dictionary swap in
operation are not built.

What was run, and the limits of the checks, are in `doc/verification.rst`.

## Known issues

Each line is a missed target or a performance note, with its reason. `dv/tests/known_issues.txt`
lists the tests that fail and do not fail CI.

- Synthesis results move by 100 to 300 ps between runs of nearly the same text, before layout with
  ideal clocks, so the +30.6 ps of the full build is no margin for the next change. The paths to
  watch and the history of the figure are in `doc/verification.rst`.
- `.ci/run` took 42 minutes on eight cores with ECC, above the aim of half an hour, and was not
  timed on two cores, where it took 92 minutes before ECC. ECC added 43 top-level runs and four unit
  testbenches; the bring-up now fills the TCM through a testbench backdoor instead of 16,384 loader
  beats, which takes much of that back, but the two-core time is not known.
- The cache unit is now 50,377 cells in the layout build's synthesis, above the 40,000 that the
  layout runs otherwise keep a unit under. Its layout passes, with +7.5 ps of setup slack.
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
  whose bundle runs into the target's packet is fetched again, 3 cycles late, as the target of a
  correction to its own address.
- The wake latch holds one wake, as the specification gives. A wake in the first parked cycle of a
  park that also finds the latch set is used up with it, and a redirect that drops two released
  wait bundles gives back one wake, so firmware that counts wakes sees one fewer park released.
- The loader slave keeps one read and one write burst open at a time (a gap of about a cycle
  between bursts), and fetch has priority on a TCM half. The loader proof (`tcm_loader`) bounds the
  wait in free cycles of the half, not in clock cycles.
- ECC: a `CACHE_INV` of one line removes every cache entry of the correction buffer and marks
  every held cache packet stale, which costs retries only where errors are. A correction
  write-back waits while any loader row write waits, because the halves share one write bus.
- ECC: a double error stuck in a cache row is found again at every fetch of its line after the
  refill, and each time the line is invalidated and read again from the external memory. The
  retried bundle is served from the line buffer, which is clean, so fault 6 from the cache is
  reached only in the unit testbench.
- The burst registers of the loader slave (`wb_r`, `ra_r`, `op_loc_r`) have no reset, because one
  made synthesis miss. Each use is qualified by a valid that is reset.

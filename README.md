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
  parcel, and park and wake on sleep and wait-for-frame bundles.
- FTG loop predictor for loops that run from fetch, checkpointed in every FTQ and in-flight entry.
- Fetch target queue of eight 32-byte blocks with full and partial flush.
- TCM controller with two 64 KiB banks of even and odd 128-bit rows and a 64-bit AXI4 loader slave
  that stalls only when fetch reads the half of the bank it needs.
- Fetch buffer and aligner that cut one bundle a cycle at any parcel alignment, across blocks, with
  arrival and fetch faults kept per 8-byte beat.
- Dictionary decompressor with four read ports.
- Loop control with a three-level loop stack, loop faults, a 64-bundle loop buffer captured on the
  first iteration and replayed with zero overhead, and loop-stack save and restore on interrupts.
- Instruction cache of 8 KiB, two ways, 32-byte lines, with hit under miss, two demand fill buffers,
  critical word first, way lock, invalidate by line and all, and a key slot per line.
- External AXI4 read master with four reads in flight (two demand, two prefetch), WRAP bursts from
  the critical beat, `RREADY` always high and a ciphertext buffer per read.
- PRESENT-80 keystream engine in counter mode, eight stages of four rounds, one block a cycle, with
  two write-only key slots that lock until reset and can be zeroized.
- Next-two-line prefetcher that stops on sleep and wait-for-frame, at region ends and on a Q-Channel
  request, and never reads under an empty key slot.
- Q-Channel for the AXI master that accepts once no read is outstanding and never denies.
- In-flight queue of 16 bundles with a one-cycle restore on a redirect.
- APB4 register block with every register of the interface description, and a C register header
  (`sw/gsi_ifu_regs.h`).
- The four shipped builds (full, without keystream, without decompressor, TCM-only) lint, elaborate
  and pass their own tests, and the layout configuration with 8 KiB banks passes its top-level tests.

## Building and testing

The test command is `make lint test elab mutants`, which `.ci/run` calls after installing what is
missing. `make synth` synthesizes the full-size design and `make model` runs the protocol models.
The tools and their versions are listed in `tools/README.rst`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the four builds (waivers in `lint/verilator.vlt`) |
| `make test` | model self-test, unit testbenches and top-level tests from `dv/tests/tests.list` |
| `make elab` | synthesis lint of each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make synth` | synthesis of the full build at 400 MHz, ASAP7 slow corner |
| `make model` | protocol models of the external fetch path (outside CI) |

`make pnr` is not written yet. It will use 8 KiB TCM banks (`TCM_BANK_BYTES` = 8,192), the
configuration that the build list `full8k` runs in `make test`.

## Measured results

Figures from `make test` come from the `MEASURE` lines of the named tests, and `make synth`
reports the synthesis figures.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Bundles a cycle from the TCM while decode is ready, random mixes, 18-byte bundles at every alignment, the bank boundary and the TCM end | 1 | 1.0000, never a gap | `make test` (`throughput`) |
| First bundle after a redirect into the TCM | exactly 4 cycles at every parcel offset | 4 cycles at offsets 0 to 7 in both banks | `make test` (`redirect_latency`) |
| First bundle after a redirect into a cache hit | exactly 4 cycles | 4 cycles, plaintext and encrypted | `make test` (`xip_cache_timing`) |
| Bubbles per BTB-predicted taken branch | exactly 1 for every alignment | 1 over 64 pairs of branch end and target offset, and 1 for taken transfers between the TCM and cache hits with the FTQ empty and full | `make test` (`btb_bubble`, `xip_cache_timing`) |
| Zero loop overhead, N bundles run M times | exactly N x M cycles at every nesting level | 0 extra cycles at depth 1, 2 and 3 for N from 1 to 64, 65,535 cycles for a one-bundle loop with count 65,535, also for loops in cached code | `make test` (`loop_zero_overhead`) |
| Loops run from fetch | 1 bubble at every loop-back | 1 bubble at every loop-back, the first included, plus the 2 bubbles of the setup that the specification gives | `make test` (`loop_from_fetch`, `loop_shared_end`) |
| Wake to first TCM bundle | exactly 3 cycles | 3 cycles, also with a latched wake, in replay, with the Q-Channel stopped and with reads outstanding | `make test` (`wake`, `loop_wait`, `quiesce_wake`, `xip_quiesce_wake`) |
| Cycles that decryption adds to a sequential external miss whose first beat returns 8 or more cycles after the request | 0 | 0 for first-beat latencies of 8 to 28 cycles, prefetch off and on | `make test` (`xip_decrypt_latency`) |
| Cycle of every bundle in the TCM-only static mode | the timing model's cycle | every bundle on the model's cycle, with backpressure, redirects, wakes and loops of every kind | `make test` (`static_timing`, `loop_static`) |
| Returns mispredicted after interrupts with nothing unresolved | 0 | 0 of about 900 to 1,030 returns a seed | `make test` (`interrupt_returns`) |
| Fetch while the loader writes the other bank or the same bank | no fetch cycle lost | 1.0000 bundle a cycle in both cases | `make test` (`loader_other_bank`, `loader_same_bank`) |
| Worst setup slack, full build, 400 MHz, ASAP7 slow corner | 0 ps or more | +68.1 ps, no failing path | `make synth` |
| Cells, area and memories of the full build | | 244,674 cells, 85,228 um2, 32 x fakeram_256x128 for the TCM, 4 x fakeram_256x128 for the cache data and 1 x fakeram7_64x256 for the loop buffer; the in-flight queue (9,104 bits), dictionary, cache tags and BTB stay in flops | `make synth` |
| Planted faults (64 rows of `dv/mutants/mutants.tsv`) | every row killed or proved equivalent, at most two waived | 59 killed, 3 proved equivalent (M24 and M57 with eqy, M47 with sby), 2 waived with their reasons (M20, M45) | `make mutants` |
| Protocol models | each under 5 minutes | 902,907 and 15,284 states, no error, about 40 s in all (not run again here) | `make model` |

## Known issues

Each line is a feature not built yet, a check that is not run, a target that is missed, or a
weakness found by a test or by reasoning. `dv/tests/known_issues.txt` lists the tests that fail
and do not fail CI.

- The synthesis figures are the tool's estimate before layout, and its results moved by up to about
  250 ps on single paths between small changes of the text, so the 68 ps margin is not a layout
  result.
- `make pnr`, equivalence checks of netlists, gate-level simulation, coverage and formal proofs are
  not written yet. The decompressor alone is about 49,000 cells, so `make pnr` will have to take it
  at a reduced size or on its own.
- The strict single-bit Walsh check of the S-box (`model/strict_walsh`) fails, because the reference
  documents ask for a coefficient of plus or minus 4 for every single-bit mask pair and the paper's
  own S-box gives 0 for 8 of the 16 pairs. The bound of 4 holds and is checked.
- With prefetch on and a memory that answers the youngest read first, bundles after the first one
  of an encrypted run were seen up to 5 cycles later than in a plaintext run, because encrypted reads
  issue at least four cycles apart and the prefetch reads then return in another order. The first
  bundle of the demand miss is never later (`xip_decrypt_latency`).
- In straight external code running at one bundle a cycle, every third line is still a demand miss,
  because a prefetch buffer stays busy until its line is installed and two prefetches cannot stay two
  lines ahead.
- The second packet of a block waits about one cycle when the first packet takes the only free
  demand fill buffer.
- A prefetch that was requested before a sleep bundle or a Q-Channel request can still issue.
- A setup of a loop that runs from fetch with a count above one costs 2 bubbles (a correction to the
  loop start), and in dynamic mode a BTB-predicted transfer that leaves loop levels costs 2 bubbles
  instead of 1. Both are fixed costs given in the specification.
- Front-end corrections and loop restarts restore only the return stack's pointer and top entry. The
  resolved copy of the return stack is restored only on execute redirects.
- A capture dropped for overflow or for a transfer in the body marks its loop as run from fetch only
  until the next redirect, after which it pays one loop restart to try the capture again.
- If the bundle right after a buffered loop is itself a wait bundle, a wake during the replay
  releases it directly instead of through the wake latch, and a later redirect that drops it does
  not give the wake back. No test covers this case.
- A change of `CTRL.LBUF_EN` while loop levels are live is not tested.
- The loop buffer relies on its macro holding the read data while it is not enabled, as the PDK's
  single-port macros do.
- In dynamic mode, a BTB false hit whose bundle runs past the predicted exit into the predicted
  target's packet is dropped and fetched again from its own address. It costs the four cycles of a
  redirect instead of the two bubbles of a correction.
- The loader slave keeps one read and one write burst open at a time, so back-to-back bursts leave
  a gap of about a cycle, and fetch can hold the loader off for as long as it reads the half the
  loader needs.
- `interrupt_returns` checks the return stack only, so a wrong restore of the global history would
  not show there. `static_timing` crosses only from static pages into dynamic ones, because the
  timing model has no rule for dynamic code.
- The external memory model can only check at the ports that a line is not read twice while its read
  is in flight, and any invalidate since the last redirect excuses a second read.
- Planted faults M20 and M45 are waived with their reasons in the table.
- The Verilator build of the top-level testbench compiles its C++ without optimization, because the
  tests are inlined into one very large function. Its build took about 7 minutes on a loaded
  machine here.
- The simulator's random two-state start of every design module is a trial feature of the tool.

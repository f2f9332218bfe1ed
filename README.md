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
   AXI4 loader --> +-----------------------v---------------+   (cache, external port,
     (64-bit)      |  TCM: 2 banks x even/odd 128-bit rows |    keystream: not built yet)
                   +-----------------------+---------------+
                                           | L
            +------------------------------v-------------------------------+
            |  fetch buffer (4 packets) and aligner, predecode             |
            +------------------------------+-------------------------------+
                                           | X
            +------------------------------v-------------------------------+
            |  decompressor (dictionary 256 x 32, four read ports)         |
            +------------------------------+-------------------------------+
                                           | D
                                           v
                                 bundle port to decode (valid/ready)
```

## Features

Built and tested:

- Fetch target generator with a 256-entry two-way BTB banked by packet parity, a 1,024-entry gshare on
  a 10-bit history, an 8-entry return stack with pointer and top-entry checkpoints, region lookup per
  packet, static prediction per region, and park and wake on sleep and wait-for-frame bundles.
- Fetch target queue of eight 32-byte blocks with full and partial flush.
- TCM controller with two 64 KiB banks of even and odd 128-bit rows and a 64-bit AXI4 loader slave
  that stalls only when fetch reads the half of the bank it needs.
- Fetch buffer and aligner that cut one bundle a cycle at any parcel alignment, across blocks.
- Dictionary decompressor with four read ports.
- In-flight queue of 16 bundles with a one-cycle restore on a redirect.
- APB4 register block and a C register header (`sw/gsi_ifu_regs.h`).
- The four shipped builds (full, without keystream, without decompressor, TCM-only) lint, elaborate
  and pass their own tests.

Not built yet: loop control and loop buffer, instruction cache, external fetch port, keystream
engine, prefetcher and the Q-Channel handshake that waits for outstanding reads. Their top-level
ports sit at idle values and their registers read as zero. See the known issues below.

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

`make pnr` is not written yet. It will use 8 KiB TCM banks (`TCM_BANK_BYTES` = 8,192).

## Measured results

Figures from `make test` come from the `MEASURE` lines of the named tests, and `make synth`
reports the synthesis figures. Features that are not built have no figure yet.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Bundles a cycle from the TCM while decode is ready, random mixes, 18-byte bundles at every alignment, the bank boundary and the TCM end | 1 | 1.0000, never a gap | `make test` (`throughput`) |
| First bundle after a redirect into the TCM | exactly 4 cycles at every parcel offset | 4 cycles at offsets 0 to 7 in both banks | `make test` (`redirect_latency`) |
| Bubbles per BTB-predicted taken branch | exactly 1 for every alignment | 1 (minimum and maximum) over 64 pairs of branch end and target offset | `make test` (`btb_bubble`) |
| Wake to first TCM bundle | exactly 3 cycles | 3 cycles, also with a latched wake | `make test` (`wake`) |
| Cycle of every bundle in the TCM-only static mode | the timing model's cycle | every bundle on the model's cycle, with and without backpressure and redirects | `make test` (`static_timing`) |
| Fetch while the loader writes the other bank or the same bank | no fetch cycle lost | 1.0000 bundle a cycle in both cases | `make test` (`loader_other_bank`, `loader_same_bank`) |
| Zero loop overhead, N x M cycles | exact | not built | |
| Cycles that decryption adds to a sequential external miss | 0 | not built | |
| Worst setup slack, full build, 400 MHz, ASAP7 slow corner | 0 ps or more | +185.6 ps | `make synth` |
| Cells, area and memories of the full build | | 176,821 cells, 69,499 um2, 32 x fakeram_256x128 for the TCM; the in-flight queue (9,072 bits), dictionary and BTB stay in flops | `make synth` |
| Planted faults (30 rows of `dv/mutants/mutants.tsv`) | every row killed or proved equivalent, at most two waived | 27 killed, 1 proved equivalent with eqy (M24), 2 waived with their reasons (M20, M29) | `make mutants` |
| Protocol models | each under 5 minutes | 902,907 and 15,284 states, no error, about 40 s in all | `make model` |

The synthesis figure is the tool's estimate before layout. The same tool estimates 19 ps to spare
once wires, the clock tree and port buffers are counted, and its result moves by up to about 150 ps
between small changes of the text.

## Known issues

Each line is a feature not built yet, a check that is not run, or a weakness found by a test or by
reasoning. `dv/tests/known_issues.txt` lists the tests that fail and do not fail CI.

- Loop control and the loop buffer are not built. A loop setup is delivered as a plain bundle and
  raises no loop fault, `o_loop_stack` reads zero and `i_exe_loop_save` and `i_exe_loop_restore` are
  ignored. The loop rules of the specification (among them `loop_pop`, the loop fault on a transfer
  that ends a loop body, saving the loop stack on an interrupt, and capture and replay) are not
  implemented.
- The instruction cache, external fetch port, keystream engine and prefetcher are not built. Every
  fetch outside the TCM delivers a region fault, the AXI read master stays idle, and the cache and
  key registers read zero.
- With no AXI read ever outstanding, `o_qaccept_n` simply follows the synchronized `i_qreq_n` and
  `o_qactive` never rises.
- The strict single-bit Walsh check of the S-box (`model/strict_walsh`) fails, because the reference
  documents ask for a coefficient of plus or minus 4 for every single-bit mask pair and the paper's
  own S-box gives 0 for 8 of the 16 pairs. The bound of 4 holds and is checked.
- A redirect with nothing unresolved (an interrupt during sleep) keeps the FTG's live return stack
  and history, which can include blocks fetched beyond the last delivered bundle. Later returns and
  branches can then be mispredicted. The delivered stream stays correct.
- In dynamic mode, a BTB false hit whose bundle runs past the predicted exit into the predicted
  target's packet is dropped and fetched again from its own address. It costs the four cycles of a
  redirect instead of the two bubbles of a correction.
- Static mode is applied to BTB candidates by the packet of the exit parcel, not by the bundle's
  first parcel. A bundle that crosses from a static region into a dynamic one can be predicted by
  the BTB, and a bundle that crosses the other way is not.
- The loader slave keeps one read and one write burst open at a time, so back-to-back bursts leave
  a gap of about a cycle, and fetch can hold the loader off for as long as it reads the half the
  loader needs.
- The fetch buffer keeps fetch faults per packet, which is exact for region faults. Bus errors of
  the external path come per 8-byte beat and will need finer marks when that path is built.
- The AXI4 memory model for the external port (`dv/bfm/axi_mem_slave.sv`) is written but not
  exercised yet.
- The top-level tests run the four builds with 64 KiB banks. The 8 KiB banks of `make pnr` are
  covered only by the TCM's own testbench and by hand runs of the top-level tests.
- `make pnr`, equivalence checks of netlists, gate-level simulation, coverage and formal proofs are
  not written yet. The decompressor alone is about 49,000 cells, so `make pnr` will have to take it
  at a reduced size or on its own.
- The simulator's random two-state start of every design module is a trial feature of the tool.

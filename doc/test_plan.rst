=========
Test plan
=========

The IFU is verified against one transaction-level reference model, a SystemVerilog
package written from the specification. From a memory image, the dictionary, the keys
and the redirects it produces the expected bundle stream, and in the TCM-only static
mode it also gives the cycle of every bundle. Expected values come from the model,
never from the design.

Top-level tests run the real ``gsi_ifu`` with bus-functional models around it: an
AXI4 memory with programmable latency, reordering across IDs and error injection, the
loader DMA master, an APB master, a Q-Channel controller, and a decode model with
random backpressure that resolves bundles and issues redirects. Each test is selected
by name, runs on the fixed seeds of the test list with assertions on, and passes only
when the simulator exits cleanly and the test prints its ``PASSED`` line. The hardest units also have their own
testbenches. The model has a self-test (``tb_model``) that checks the PRESENT
functions against the test vectors of *PRESENT: An Ultra-Lightweight Block Cipher*,
appendix, and its S-box against the design criteria of section 4.

Status is "written" when the test exists and "planned" when it does not exist yet. A
written test is not claimed to pass here, and the results are in the README.

Targets
=======

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Target
     - Test
     - Cover points
     - Status
   * - One bundle per cycle from the TCM for any mix of lengths, compression
       and alignment while decode is ready
     - ``throughput``
     - Random mixes, 18-byte bundles at all eight start parcels, the shortest
       bundles, mostly compressed bundles of three and four slots. Measured
       cycles per sequential pair, which must be one.
     - written
   * - Zero loop overhead at every nesting level (N x M cycles)
     - ``loop_buffered``
     - Depth 1, 2 and 3, N from 1 to 64, M of 1, 2 and 65,535, shared ends,
       loop exit into a straddling bundle. Measured cycles against N x M.
     - planned
   * - One bubble per BTB-predicted taken branch
     - ``btb_bubble``
     - All 64 pairs of exit parcel offset and target parcel offset after
       training, no mispredict, gap between the two bundles.
     - written
   * - First bundle four cycles after a redirect into the TCM
     - ``redirect_latency``
     - Target at every parcel offset 0 to 7, four rounds, random delay before
       the redirect.
     - written
   * - Three cycles from wake to the first TCM bundle
     - ``wake``
     - Sleep and wait-for-frame, wakes 2 to 30 cycles into the park, a wake
       latched before the wait bundle is delivered.
     - written
   * - Three cycles from wake while the Q-Channel is stopped
     - ``quiesce_wake``
     - Wake with the Q-Channel stopped, after dictionary and region writes,
       then the exit and compressed bundles that use the new word.
     - written
   * - Decryption adds no cycle to a sequential miss whose first beat returns
       eight or more cycles after the request
     - ``xip_decrypt_latency``
     - First-beat latency 8 to 20 cycles, encrypted against plaintext region,
       back-to-back misses, a demand miss behind a reordered prefetch.
     - planned

Invariants
==========

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Invariant
     - Test
     - Cover points
     - Status
   * - After any redirect the delivered stream is exactly the architectural
       path, with nothing lost, duplicated or from the wrong path
     - ``random_dynamic``, ``static_timing``
     - Mispredicted branch, call, return and indirect, re-execute redirects,
       random interrupts, wrong-path bundles, random backpressure. The
       scoreboard compares every delivered bundle with the model.
     - written
   * - Every beat is decrypted with the keystream of its own address and key
       slot
     - ``xip_region_boundary``, ``keystream_zeroize``
     - Both key slots, adjacent regions with different keys and nonces, every
       critical-beat position, reordered and interleaved responses.
     - planned
   * - No read is outstanding when quiesce is accepted
     - ``quiesce``
     - Request with zero to four reads outstanding, request while a read
       waits for ``ARREADY``, miss while requested and while stopped. A
       concurrent assertion checks the invariant in every test.
     - planned

Corner cases
============

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Corner case
     - Test
     - Cover points
     - Status
   * - A bundle straddling into a missing, encrypted line
     - ``xip_straddle``
     - First line hit and miss, second line miss, both lines encrypted and the
       second only, every straddle length.
     - planned
   * - A redirect in the cycle an innermost loop with count one exits
     - ``loop_redirect``
     - Buffered and from fetch, depth 1 to 3, redirect tied and not tied to
       the exit bundle.
     - planned
   * - A bus error on a prefetched line that is never used
     - ``xip_prefetch_error``
     - Error on every beat position of L+1 and L+2, the line later demanded
       and never demanded. No fault is expected unless a bundle uses the bytes.
     - planned
   * - A key zeroize while a fill is in flight
     - ``keystream_zeroize``
     - Zeroize before the first beat, at every beat, in the cycle a read
       issues, of the other slot, then quiesce.
     - planned
   * - Quiesce while the loop buffer keeps replaying
     - ``quiesce_replay``
     - Request and accept during replay, exit during replay, replay count
       unchanged, a miss after the loop while stopped.
     - planned

Features
========

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Feature
     - Test
     - Cover points
     - Status
   * - Boot and straight-line code in every build
     - ``smoke``
     - Boot redirect and straight-line code, in each of the four builds.
     - written
   * - Bundle format and illegal encodings
     - ``illegal``
     - Each illegal encoding, compressed slots in a build without the
       decompressor, a bundle running off the end of the TCM, a jump into the
       external window, a faulted bundle as the last until a redirect,
       ``FAULT_ADDR`` and ``FAULT_INFO``.
     - written
   * - Static-mode cycle model
     - ``static_timing``
     - ``STATIC_ALL`` and a static region, decode always ready and with
       random backpressure, wait bundles, indirects, random interrupts. The
       presentation cycle of every bundle is compared with the model.
     - written
   * - Loader writes to the bank not fetched from
     - ``loader_other_bank``
     - Random loader bursts into the other bank while fetch runs. Fetch keeps
       one bundle a cycle and the written bytes are read back.
     - written
   * - Loader writes to the bank being fetched from
     - ``loader_same_bank``
     - Random loader bursts into the bank being fetched from. Fetch keeps one
       bundle a cycle and the loader finishes once fetch stops.
     - written
   * - Reset in mid-traffic and the first cycle after reset
     - ``reset_mid_traffic``
     - Reset at a random point with traffic on every port, an access on every
       port in the first cycle after reset, the stream after reset.
     - written
   * - Registers
     - ``regs``
     - Reset values, access types, unmapped offsets, RW* writes while
       stopped and held, refused while running or not held, dictionary writes
       while parked, then a wake.
     - written
   * - PRESENT model
     - ``tb_model``
     - The four test vectors of the paper's appendix, all 16 S-box inputs for
       fixed points, differential and Walsh criteria.
     - written
   * - Cache lock and invalidate
     - ``cache_invalidate``
     - Line and all, against a fill in flight, locked ways, both ways locked.
     - planned

Design review
=============

.. list-table::
   :header-rows: 1
   :widths: 12 30 46 12

   * - Row
     - Test
     - Cover points
     - Status
   * - DR-1
     - ``xip_region_boundary``
     - Adjacent regions with different keys, nonces, modes and enables, a
       bundle straddling the page boundary.
     - planned
   * - DR-2
     - ``keystream_zeroize``, ``xip_decrypt_latency``
     - See the corner case and target rows.
     - planned
   * - DR-3
     - ``wake``
     - Wait and sleep bundles in straight-line code, wake latency.
     - written
   * - DR-3
     - ``loop_wait``
     - Wait and sleep bundles mid-body and at the end of a from-fetch and a
       buffered loop.
     - planned
   * - DR-4
     - ``loop_fetch``, ``loop_redirect``
     - Mispredicted branches inside unbuffered loops, a setup predecoded after
       the FTG passed the end, redirects during capture and replay.
     - planned
   * - DR-5
     - ``wake_interrupt``
     - Interrupt redirect while parked, with and without bundles unresolved,
       and with a wake in the same cycle.
     - written
   * - DR-5
     - ``loop_fault``
     - Bus error on a loop-end bundle and its retry, re-execute redirect inside
       a loop.
     - planned
   * - DR-6
     - ``btb_bubble``, ``btb_cold_target``
     - See the target row. A trained exit that ends a block fetched with the
       FTQ empty, with the fetch buffer still full when its target arrives.
     - written
   * - DR-7
     - ``loop_shared_end``
     - Shared ends at depth 2 and 3 with counts 1 and 2, buffered and from
       fetch.
     - planned
   * - DR-8
     - ``cache_timing``
     - Taken branches and redirects into cache hits with the FTQ empty and
       full.
     - planned
   * - DR-9
     - ``quiesce_wake``
     - Wait, quiesce, then wake in three cycles.
     - written
   * - DR-9
     - ``quiesce_replay``
     - Quiesce during replay.
     - planned
   * - DR-10
     - ``throughput``
     - 18-byte bundles at every alignment and random mixes.
     - written
   * - DR-10
     - ``make synth``
     - Timing of the aligner and fetch credit paths.
     - planned
   * - DR-11
     - ``make elab``
     - No unintended latch, combinational loop, undriven or multiply driven
       net.
     - written
   * - DR-11
     - ``make synth``
     - Memory mapping report: single-port arrays over 4,096 bits on macros,
       multi-port arrays in flops.
     - planned
   * - R2-1
     - ``loop_pop``
     - Early exit from each level by branch, jump and return, taken and
       mispredicted, ``loop_pop`` above the depth.
     - planned
   * - R2-2
     - ``loop_fault``
     - A transfer and a loop setup ending on the last body parcel, at each
       level, and every other loop fault.
     - planned
   * - R2-3
     - ``loop_interrupt``
     - Save and restore at depth 0 to 3, during capture and replay, a handler
       with its own loops.
     - planned
   * - R2-4
     - ``wake``
     - Wake before the wait bundle is delivered.
     - written
   * - R2-4
     - ``wake``, ``static_timing``
     - A redirect that drops a wait bundle after it used the latch.
     - written
   * - R2-5
     - ``loop_dict_write``
     - Dictionary and region write while parked in replay, wake latency after
       it, recapture.
     - planned
   * - R2-6
     - ``loop_redirect``
     - Redirect inside a buffered loop, then the number of from-fetch
       loop-backs before replay resumes.
     - planned

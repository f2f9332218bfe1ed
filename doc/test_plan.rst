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

Status is "written" when the test exists in the test list. A written test is not
claimed to pass here, and the results and known failures are in the README.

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
     - ``loop_zero_overhead``
     - Buffered loops nested one, two and three deep, N from 1 to 64, counts 1,
       2, random and 65,535. Measured cycles against N x M.
     - written
   * - One bubble at every loop-back of a loop run from fetch, the first
       included
     - ``loop_from_fetch``
     - Bodies over 64 bundles, unbuffered loops and buffered loops with the
       loop buffer disabled, at depth 1 to 3. Measured gap at every loop-back.
     - written
   * - One bubble per BTB-predicted taken branch
     - ``btb_bubble``, ``xip_cache_timing``
     - All 64 pairs of exit parcel offset and target parcel offset after
       training, no mispredict, gap between the two bundles. Taken transfers
       between the TCM and cache hits with the FTQ empty and full.
     - written
   * - First bundle four cycles after a redirect into the TCM or a cache hit
     - ``redirect_latency``, ``xip_cache_timing``
     - Target at every parcel offset 0 to 7, four rounds, random delay before
       the redirect. Redirects into cache hits with the FTQ empty and full.
     - written
   * - Three cycles from wake to the first TCM bundle
     - ``wake``, ``loop_wait``
     - Sleep and wait-for-frame, wakes 2 to 30 cycles into the park, a wake
       latched before the wait bundle is delivered. Wait bundles in a
       from-fetch loop and in replay.
     - written
   * - Three cycles from wake while the Q-Channel is stopped
     - ``quiesce_wake``, ``xip_quiesce_wake``
     - Wake with the Q-Channel stopped, after dictionary and region writes,
       with fills outstanding at the request, then the exit and compressed
       bundles that use the new word.
     - written
   * - Decryption adds no cycle to a sequential miss whose first beat returns
       eight or more cycles after the request
     - ``xip_decrypt_latency``
     - First-beat latency 8 and more cycles, an encrypted region against a
       plaintext one at the same latencies, prefetch off and on, responses in
       order and youngest first. With prefetch off every bundle is compared,
       with prefetch on and youngest-first responses the first bundle of the
       demand miss.
     - written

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
     - ``random_dynamic``, ``static_timing``, ``loop_random``, ``xip_random``
     - Mispredicted branch, call, return and indirect, re-execute redirects,
       random interrupts with loop-stack save and restore, wrong-path bundles,
       random backpressure, nested loops, external code with random latencies.
       The scoreboard compares every delivered bundle with the model.
     - written
   * - Restore on an interrupt with nothing unresolved
     - ``interrupt_returns``
     - Call-heavy code, decode stalled so the front end runs ahead over
       predicted calls, interrupts that resume at once, through a handler with
       its own call, and twice before any delivery. Every trained return within
       the stack depth must be predicted to its return address.
     - written
   * - Every beat is decrypted with the keystream of its own address and key
       slot
     - ``xip_keystream``, ``xip_region_boundary``, ``xip_zeroize``
     - Both key slots, adjacent regions with different keys and nonces, every
       critical-beat position, reordered and interleaved responses. Expected
       plaintext from the model.
     - written
   * - No read is outstanding when quiesce is accepted
     - ``xip_quiesce``
     - Request with reads outstanding, request while a read waits for
       ``ARREADY``, miss while requested and while stopped. A monitor checks
       the invariant in every top-level test.
     - written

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
     - ``xip_fetch``
     - First line hit and miss, second line missing, plaintext and encrypted
       lines, straddle lengths.
     - written
   * - A redirect in the cycle an innermost loop with count one exits
     - ``loop_redirect_exit``
     - Buffered and from fetch, depth 1 to 3, the redirect in the exit cycle.
     - written
   * - A bus error on a prefetched line that is never used
     - ``xip_prefetch_error``
     - Errors in prefetched lines that are never demanded (no fault) and that
       are later used (a precise fault).
     - written
   * - A key zeroize while a fill is in flight
     - ``xip_zeroize``
     - Zeroize at every beat position of a fill, of the other slot, then
       quiesce.
     - written
   * - Quiesce while the loop buffer keeps replaying
     - ``quiesce_replay``
     - Request and accept during replay, exit during replay, replay count
       unchanged, a miss after the loop while stopped.
     - written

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
     - Boot redirect and straight-line code, in each of the four builds and
       with 8 KiB banks.
     - written
   * - Bundle format and illegal encodings
     - ``illegal``
     - Each illegal encoding, compressed slots in a build without the
       decompressor, a bundle running off the end of the TCM, a faulted bundle
       as the last until a redirect, ``FAULT_ADDR`` and ``FAULT_INFO``.
     - written
   * - Faults of removed features
     - ``build_faults``
     - A compressed slot without the decompressor, an encrypted external region
       without the keystream engine, any external fetch in the TCM-only build,
       and decrypted external code where the features exist.
     - written
   * - Static-mode cycle model
     - ``static_timing``, ``loop_static``
     - ``STATIC_ALL`` and a static region, decode always ready and with random
       backpressure, wait bundles, indirects, random interrupts, loops of every
       kind. The presentation cycle of every bundle is compared with the model.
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
     - ``reset_mid_traffic``, ``regs_reset``, ``loop_reset``, ``xip_reset``
     - Reset at a random point with traffic on every port, during replay and
       with fills outstanding, an access on every port in the first cycle after
       reset, the stream after reset.
     - written
   * - Registers, every build
     - ``regs``, ``regs_access``
     - Reset value and access type of every register, reserved bits, read-only
       and removed-unit registers, misaligned and unmapped offsets, partial
       strobes, RW* writes refused unless stopped and held, key load order and
       lock, zeroize of a partial and a loaded slot, a write in the first cycle
       after reset.
     - written
   * - ``FAULT_INFO`` clear against a fault
     - ``regs_fault_info``
     - A clearing write one cycle before, in the same cycle as, and one or two
       cycles after the delivery of a faulted bundle.
     - written
   * - ``CTRL`` enables
     - ``regs_ctrl``, ``regs_cache``
     - ``STATIC_ALL`` switched while parked, ``PREFETCH_EN`` off and on counted
       by read ID. ``LBUF_EN`` in the loop tests.
     - written
   * - Cache lock and invalidate
     - ``regs_cache``, ``xip_cache_invalidate``
     - Line and all, all winning over line, against a fill in flight, one and
       both ways locked, ``INV_BUSY``.
     - written
   * - Cache hits, misses and latency
     - ``xip_fetch``, ``xip_latency``, ``xip_bus_error``
     - Hits, misses, blocks across two lines, latency sweeps, reordered
       responses, bus errors on demand lines.
     - written
   * - Key slots
     - ``xip_keys``
     - Key lock, write-only reads, zeroize and reset through APB, decryption
       under the paper's all-zero and all-one keys.
     - written
   * - Protocol-model counterexamples
     - ``xip_xfetch_1`` to ``xip_xfetch_5``
     - The five cases of the protocol models document, one test each.
     - written
   * - PRESENT model
     - ``tb_model``
     - The four test vectors of the paper's appendix, all 16 S-box inputs for
       fixed points, differential and Walsh criteria.
     - written
   * - Layout configuration with 8 KiB banks
     - ``smoke``, ``throughput``, ``redirect_latency``, ``static_timing``,
       ``random_dynamic``, ``regs``
     - The same tests on the build list ``full8k``.
     - written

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
     - ``xip_region_boundary``, ``static_timing``, ``random_dynamic``
     - Adjacent regions with different keys, nonces, modes and enables, a
       bundle straddling the page boundary, bundles that start in a static page
       and end in a dynamic one and the reverse.
     - written
   * - DR-2
     - ``xip_zeroize``, ``xip_decrypt_latency``, ``unit/xfetch``
     - Zeroize at every cycle around a read, a demand miss behind a reordered
       prefetch, quiesce after the zeroize.
     - written
   * - DR-3
     - ``wake``, ``loop_wait``
     - Wait and sleep bundles in straight-line code, mid-body and at the end of
       a from-fetch and a buffered loop, wake latency.
     - written
   * - DR-4
     - ``loop_fetch_restore``, ``loop_static``
     - Mispredicted branches inside unbuffered loops, nested from-fetch loops,
       redirects during capture and replay.
     - written
   * - DR-5
     - ``wake_interrupt``, ``loop_fault_retry``
     - Interrupt redirect while parked, a bus error on a loop-end bundle and
       its retry, a re-execute redirect inside a loop.
     - written
   * - DR-6
     - ``btb_bubble``, ``btb_cold_target``
     - See the target row.
     - written
   * - DR-7
     - ``loop_shared_end``
     - Shared ends at depth 2 and 3 with counts 1 and 2, buffered and from
       fetch.
     - written
   * - DR-8
     - ``xip_cache_timing``
     - Taken branches and redirects into cache hits with the FTQ empty and
       full.
     - written
   * - DR-9
     - ``quiesce_wake``, ``xip_quiesce_wake``, ``quiesce_replay``
     - Wait, quiesce, then wake in three cycles, and quiesce during replay.
     - written
   * - DR-10
     - ``throughput``, ``make synth``
     - 18-byte bundles at every alignment and random mixes, and the timing of
       the aligner and fetch credit paths.
     - written
   * - DR-11
     - ``make elab``, ``make synth``
     - No unintended latch, loop, undriven or multiply driven net, and the
       memory mapping report.
     - written
   * - R2-1
     - ``loop_pop``
     - Early exit from each level by branch, jump and return, a second call of
       a search loop left early.
     - written
   * - R2-2
     - ``loop_fault``
     - A transfer and a loop setup ending on the last body parcel, zero count,
       zero length, a fourth level, at each level.
     - written
   * - R2-3
     - ``loop_interrupt``
     - Save and restore at depth 0 to 3, a handler running the same routine, a
       handler loop inside three nested loops.
     - written
   * - R2-4
     - ``wake``, ``static_timing``
     - Wake before the wait bundle is delivered, a redirect that drops a wait
       bundle after it used the latch.
     - written
   * - R2-5
     - ``loop_dict_write``
     - Dictionary and region writes while parked in replay, wake latency after
       them, recapture.
     - written
   * - R2-6
     - ``loop_redirect``
     - Redirects into and out of a buffered loop, the fixed cost of the restart
       and the recapture.
     - written

Prefetch stops, wake after replay and live loop buffer enable
==============================================================

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Feature
     - Test
     - Cover points
     - Status
   * - No prefetch read is presented from the first stopped cycle of a park
     - ``prefetch_stop_sleep``, ``prefetch_stop_wait``
     - Sleep and wait-for-frame bundles near the end of a cached line,
       plaintext and encrypted, reached 2 to 9 bundles after a redirect. The
       prefetch reads of the next lines are allocated behind a demand read
       held on AR, presented with ``ARREADY`` low, or issued with their beats
       held. The bus is released while parked, and a monitor checks that only
       a read presented before the stopped cycle is accepted until the wake.
       The code after the wake runs through the lines whose reads were dropped.
     - written
   * - No prefetch read is presented from the first stopped cycle of a
       Q-Channel request
     - ``prefetch_stop_qchannel``
     - The same three states, set up by a short probe at the start of a line
       that jumps back to the TCM spin loop, so no lookup joins the prefetch
       reads. The channel is requested, released, stopped and exited. No
       prefetch read may be presented from the stopped cycle to 40 cycles after
       the exit, and the accept comes two cycles after the last beat or three
       after the request.
       In other trials the fetch waits on the prefetch reads at the request.
       Those reads are kept, ``o_qactive`` is high while stopped, and the code
       goes on after the exit.
     - written
   * - No prefetch read of a zeroized slot is presented from the cycle after
       the ``KEY_ZEROIZE`` write
     - ``prefetch_stop_zeroize``
     - The same three states under each key slot in turn, the zeroize while
       the core spins in the TCM. The zeroized code then faults and reads
       nothing.
     - written
   * - A prefetch stays two lines ahead of straight external code
     - ``prefetch_ahead``
     - One cold pass through 1,000 straight bundles, plaintext and encrypted, at
       first-beat latencies of 8 and 16 cycles. Demand misses per line in the
       steady state must be zero. Bundles and bytes per cycle are measured
       beside the rate that the bus limit of 8 bytes a cycle allows.
     - written
   * - A wait bundle after a replay keeps its wake across a redirect
     - ``wake_after_replay``
     - A buffered loop whose fall-through is a wait bundle, in static TCM code.
       A wake in each of the replay's last three cycles and in the cycle the
       wait bundle is first presented, with and without a wake latched before
       the park, and an interrupt in each cycle from the wake until the wait
       bundle is resolved. The timing model checks every bundle's cycle and the
       watchdog catches a lost wake.
     - written
   * - ``CTRL.LBUF_EN`` written with live loop levels
     - ``lbuf_en_live``, ``lbuf_en_live_backpressure``,
       ``lbuf_en_live_random``
     - One write in each cycle of a lap with a nested buffered loop, a buffered
       loop as the fall-through of its replay with a wait bundle in its body,
       and a loop run from fetch, clearing and setting, in static TCM code.
       Then a clear around the cuts of the two nested setups and a set in each
       later cycle, with decode always ready, and in the backpressure run with
       decode ready 70% of the cycles. Random loop
       programs with writes every 2 to 60 cycles, backpressure, interrupts with
       loop-stack saves, re-executes and completed redirects. The model checks
       the stream and the timing model every bundle's cycle.
     - written

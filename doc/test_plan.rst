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
       the stack depth must be predicted to its return address. A return may
       run on sequentially only when a replay of the trained transfers through
       the BTB's replacement rule lost its entry between the last redirect and
       its delivery. A return predicted to the address after some call, while
       a front-end correction has happened since the last execute redirect, is
       counted apart, because the correction restores only the pointer and the
       top entry.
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
     - ``xip_prefetch_error``, ``prefetch_error_unused``
     - Errors in prefetched lines that are never demanded (no fault) and that
       are later used (a precise fault).
     - written
   * - A key zeroize while a fill is in flight
     - ``xip_zeroize``
     - Zeroize at every beat position of a fill, of the other slot, then
       quiesce.
     - written
   * - A key zeroize while a demand read waits out the spacing of
       encrypted reads
     - ``xip_zeroize_spacing``
     - Prefetch off, a cold cache, first beats 20 cycles after each
       handshake and ``ARREADY`` high. A redirect in cycle r to 0x0082_045A,
       in an encrypted region under slot 1, misses both lines of its block,
       and a bundle runs from the first line into the second. The
       ``KEY_ZEROIZE`` write of slot 1 has its access phase in r+2 to r+6, one
       bring-up each. The first line's read (ID 0 at 0x0082_0458) must be
       accepted in r+2 and complete on the bus. No read of the region may be
       accepted after the write, so up to r+5 the second line is never read.
       The straddling bundle and the next one, sent there by the fault, must
       be delivered with the key fault (code 2).
     - written
   * - Quiesce while the loop buffer keeps replaying
     - ``quiesce_replay``
     - Request and accept during replay, exit during replay, replay count
       unchanged, a miss after the loop while stopped.
     - written
   * - A BTB false hit on a bundle that runs past the exit packet into the
       predicted target
     - ``false_hit_plain``
     - A taken transfer in TCM code is trained, then the loader rewrites its
       block so that a plain bundle of 2 to 9 parcels covers the exit parcel
       and ends in the packet after the block, where the fetch places the
       target's packet instead. Targets in the TCM, in a cache hit and in a
       clean miss. The bundle must be delivered with its own bytes. After a
       miss it is presented seven cycles after the target beat that its first
       cut waited for, and after a hit in the same cycle as with a TCM
       target. The correction removes the entry, so a second run of the block
       goes straight. Builds ``full``, ``nokeystream``, ``nodecomp`` and
       ``tcmonly``.
     - written
   * - The same false hit with a fetch fault in the target packet
     - ``false_hit_fault``, ``false_hit_region``, ``false_hit_key``
     - The cases of ``false_hit_plain`` with every beat of the target line
       answering with a bus error, with the target in no region, and with
       the target in an encrypted region whose key slot is empty. The fault
       of the wrongly cut bytes must be ignored. The bundle is delivered
       without a fault, the stream follows the architectural path, and the
       watchdog must not fire. The bus-error case has the timing of the
       clean miss.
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
       The page-boundary runs follow a dynamic warm-up that can leave a bundle
       presented, so their comparison starts in the cycle after the boot
       redirect. The model starts parked there, because the warm-up ends in a
       park, and a wake in the cycle of the boot redirect releases that park.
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
       reset, the stream after reset. The TCM reads zero after its
       initialization, the loader takes its first address in cycle R, the first
       bundle after a redirect in the first cycle comes in cycle R+3, or in
       t+4 when a random interrupt of the decode model is sampled in a cycle t
       from R on, and the code is loaded again. The testbench's reset task reads
       ``ECC_STATUS.INIT_BUSY`` across cycle R, as 1 in cycle R-1 and 0 in R+1,
       or as 1 in R-2 and 0 in R, by seed.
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
   * - ECC model
     - ``tb_model``
     - The code built from the specification's rule has 72 distinct columns of odd
       weight and 26 data bits under every check bit, and gives the
       specification's known answers. Every single error of a few words is
       corrected, and every double error is uncorrectable. The TCM store follows
       the loader's write rules (a fresh word, a copied word, a merge, a refusal,
       the one-shot injection), and a retry presents its bundle three cycles late
       once, also in a captured loop body, and nothing is cut before the
       initialization ends.
     - written
   * - RAM backdoor
     - ``ram_backdoor``
     - Every TCM word written through the loader, and again after the backdoor
       fill, holds the model's data and check bits at the place the backdoor
       computes. Flipped, double and stuck bits read back through the loader as
       the model corrects or refuses them, with the corrected count. Fetch counts
       TCM macro enables, and lines installed by fills are found in one way with
       the plaintext and valid check bits.
     - written
   * - Random errors in static TCM code
     - ``ecc_static_random``
     - Flipped, double and stuck bits in 40 words of a static program, with and
       without backpressure. Every bundle and its cycle match the timing model
       through every retry, entry and replacement, and fault 6, and
       ``ECC_CE_COUNT`` matches the model at the end. The scrubber is off.
     - written
   * - Random errors in static loop programs
     - ``ecc_loop_random``
     - Random nested loop programs, buffered and run from fetch, some loop ends
       and fall-through bundles made wait bundles, with flipped, stuck and
       double bits in up to 48 words, most of them in loop setups, loop ends,
       fall-through bundles and loop bodies. Backpressure on odd seeds holds
       the loop end that starts a replay for zero, one or more cycles. Every
       bundle and its cycle match the timing model, and ``ECC_CE_COUNT``
       matches the model at the end. The scrubber is off. Double bits are kept
       out of loop setups, loop ends and wait bundles, because the fault
       handler resumes at the next bundle and would leave a level on the stack
       or skip a park. The model's count of retried fall-throughs by case is
       measured.
     - written
   * - Layout configuration with 8 KiB banks
     - ``smoke``, ``throughput``, ``redirect_latency``, ``static_timing``,
       ``random_dynamic``, ``regs``
     - The same tests on the build list ``full8k``.
     - written
   * - Loader WRAP bursts
     - ``loader_wrap``
     - WRAP writes and reads of 2, 4, 8 and 16 beats of 1, 2, 4 and 8 bytes,
       each starting inside its window so that it wraps, into either bank while
       fetch runs from the other, with and without gaps and backpressure. The
       bytes are read back with WRAP and full-width reads, and fetch loses no
       cycle. Builds ``full``, ``tcmonly`` and ``full8k``.
     - written
   * - Bus error on a prefetched line that is never used
     - ``prefetch_error_unused``
     - Straight external code from cache hits ends in a jump to TCM code in the
       first packet of its line, and the line two ahead is prefetched with an
       error beat. No fault is delivered, the read completes, and quiesce is
       then accepted. A later redirect into the line reads it again and
       delivers the bus-error fault, and once the error is gone reads it again
       and delivers it clean, so the errored line was never installed.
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
     - Interrupt redirect while parked, a wake in the redirect cycle that sets
       the latch again for the next wait bundle, a wait bundle released by a
       wake and then re-executed (``i_exe_again``) that leaves its park without
       a second wake, a bus error on a loop-end bundle and its retry, a
       re-execute redirect inside a loop.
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
       bundle after its park was released, by the latch or by a wake.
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
   * - DR-12
     - ``ecc_stuck``, ``formal ecc_cbuf``
     - A stuck data bit and a stuck check bit in every TCM bank and half and
       every cache way and half. The bundle comes after one retry, and later
       fetches of the row cost nothing, before and after the entry's
       write-back. The proof holds one entry a row with the data it was made
       from.
     - written
   * - DR-13
     - ``ecc_other_word``
     - A correctable error in one word of a row and a full-strobe loader beat
       into the other word, landing from six cycles before to six after the
       entry's write-back. Both words are read back afterwards.
     - written
   * - DR-14
     - ``ecc_stale``, ``unit/aligner/ecc_stale``, ``formal ecc_version``
     - Loader writes of the row in every cycle from its read to the bundle's
       first X cycle, on the right and the wrong path, and a same-set refill in
       the cache. In the aligner testbench, random row writes near the fetch
       address while single errors, some stuck, sit in the rows. The proof
       takes any row writes and line clears in any cycle.
     - written
   * - DR-15
     - ``ecc_init_partial``, ``ecc_regs``, ``unit/tcm``
     - Random macro contents at reset and partial-strobe bursts from the
       release cycle, in the full, TCM-only and 8 KiB-bank builds, and the
       initialization again on request through ``ECC_CTRL.INIT``.
     - written
   * - DR-16
     - ``scrub_replay``, ``a_replay_idle``, ``formal scrub_writeback``
     - A 64-bundle buffered loop with the scrubber at its shortest interval.
       No TCM or cache macro is enabled in a replay cycle but the first and
       the last, where the fall-through fetch may start, the loop takes N x M
       cycles and the pass completes after it. The proof shows no scrub
       request while the replay hold is set.
     - written
   * - DR-20
     - ``dict_swap_order``
     - The arming write completing from five cycles after to five cycles
       before an interrupt redirect, in four rounds of the eleven distances,
       so the redirect comes before the write, in its access cycle and after
       it. APB has no wait states here, so the write is moved, not stretched.
       A redirect before
       the write swaps nothing, and the stream keeps the old words up to the
       next redirect. The firmware sequence with its ``PENDING`` poll runs in
       ``dict_swap_random``.
     - written
   * - DR-21
     - ``dict_swap_random``, ``dict_swap_loops``, ``unit/decomp``
     - Swaps at redirects with random backpressure and resolve delays, so
       bundles sit in X and D at the redirect, and at re-execute redirects.
       The unit testbench expects the old words in every expansion up to the
       cycle after the redirect and the new ones from the cycle after that.
       The synthesis check of the input's fan-out is not a test and is not
       listed here.
     - written

Unit testbenches
================

.. list-table::
   :header-rows: 1
   :widths: 22 66 12

   * - Test
     - Cover points
     - Status
   * - ``unit/predecode/target_sums``
     - Restart target and the two packets after it for direct transfers, loop
       setups and wait bundles, and the new loop level of a setup. Every start
       parcel, parcel address bits 21:11 all ones and one bit short of it,
       offsets of both signs with long runs of ones, targets near packet,
       32-byte, 2 KiB, page, TCM and top-of-memory boundaries, then 40,000
       random bundles over runs of ones. Expected sums are plain 32-bit
       testbench arithmetic.
     - written
   * - ``unit/predecode/refetch``
     - A false BTB exit inside a nine-parcel bundle whose parcels are not
       contiguous. The correction must restart at the bundle's own address
       with the state before it, and the two packets after it must be exact.
       Every start parcel and exit position at the corner addresses of
       ``target_sums``, then 20,000 random bundles.
     - written
   * - ``unit/predecode/btb_exit``
     - Branches, jumps, calls, returns and indirect transfers that the BTB
       predicted taken at their last parcel, with zero to three loop levels
       loaded and ``loop_pop`` up to the depth. Without ``loop_pop`` fetch
       moves on to the target with no correction, and with it a correction to
       the target carries the popped levels. Both cases check the target and
       the two packets after it, for targets at every corner address and
       parcel.
     - written
   * - ``unit/predecode/loop_back``
     - A plain bundle at the end of one to three loaded levels that can share
       the end, with counts of one, two and more and some levels buffered.
       The expected outcome follows the loop-end rule of the specification.
       An unpredicted loop-back raises a correction to the loop start with the
       counted-down levels, a loop-back that the FTG predicted raises none,
       and a fall-through raises none. Loop starts at every corner address.
     - written
   * - ``unit/predecode/lbuf_setup``
     - A buffered loop setup cut while ``LBUF_EN`` is set raises no
       correction. With a stale BTB hit at its last parcel it raises one to
       the loop start, which carries the new buffered level. Bodies of 1 to
       18 and 1,006 to 1,023 parcels at every corner address and parcel.
     - written
   * - ``unit/aligner/refetch_fault``
     - A false BTB exit inside a bundle that straddles into the predicted
       target's packet, which lies outside the TCM and lands with a region
       fault. The bundle must be dropped and refetched from its own address,
       then handed on with its own parcels and no fault within 24 cycles of
       the refetch.
     - written
   * - ``unit/aligner/ecc_refetch``
     - The same false exit sent to a bundle inside the TCM, with a single-bit
       error in the target's first word, which the wrong cut uses, and one in
       the refetched bundle's own second packet, which the wrong cut does not
       read. The wrong cut must be refetched without a retry or an entry, and
       the refetch must then retry once, enter one row and deliver the
       bundle clean. In ``ecc_random`` an error in the first packet of a wrong
       cut must still retry it.
     - written
   * - ``unit/ecc/errors``
     - The package's ``ecc_encode``, ``ecc_syndrome``, ``ecc_classify`` and
       ``ecc_correct`` against the model on every single and double error of 16
       words, zero and all ones among them.
     - written
   * - ``unit/ecc/random``
     - The same functions on 100,000 random words with fresh check bits and again
       with random check bits, which reach every syndrome, and ``ecc_encode_row``
       on random rows.
     - written
   * - ``unit/icache/inv_next``
     - A prefetch read queued behind a full line buffer and issued on the bus
       is covered by ``INV_LINE``, and in a second run by ``INV_ALL``. Once
       the read has moved into its buffer and its last beat has come,
       ``INV_BUSY`` must be low, and the line must be read again by a later
       lookup.
     - written
   * - ``unit/icache/zeroize_shown``
     - The last packet of one encrypted line and the first of the next miss
       together. The port takes the first read at once and shows the second
       without taking it, as the spacing of encrypted reads does, and the
       slot is zeroized one to three cycles later. The second read must leave
       the port in the cycle after the write, never issue, and complete its
       beats with the key fault. A miss looked up in the cycle of the
       zeroize write must never be shown. A second read already held on AR
       when the zeroize comes stays there and issues.
     - written
   * - ``unit/icache/prefetch_top``
     - The last page of the address space as one region and page 0 as
       another. From each of the last four lines the prefetcher must offer
       only the lines that follow in the last page, a two-packet lookup whose
       second packet wraps to line 0 must offer lines 1 and 2, and no
       assertion may fire on the wrap.
     - written
   * - ``unit/ftg/wake_pair``
     - Two wait bundles released and not yet resolved, each fetched and
       released by a wake in a parked cycle, fetched and released by a
       latched wake, or replayed and released early, are dropped by one
       redirect, with and without a wake latched before it and with the
       second park released in the redirect cycle. The latch must be set
       once. The first wait bundle to come again (fetched, or replayed and
       released by the loop unit) takes the latch, and the second parks until
       the next wake.
     - written
   * - ``unit/tcm``
     - The ECC cases of the TCM testbench, whose check bits come from its own
       encoder built from the code's rule. Random macro contents before a
       reset, with a partial-strobe write and a read presented from the release
       cycle: ``init_busy`` for exactly one cycle a row, both addresses taken
       in cycle R, and every row zero with valid check bits. Partial writes
       over a data-bit and a check-bit error are merged and encoded, a full
       beat copies the other word with its stored check bits, and a partial
       write over a double error is refused with ``SLVERR`` and leaves that
       word. With checking off the raw word is merged and nothing is
       recorded. Loader reads correct single errors and answer ``SLVERR`` on
       double ones, and give the raw data with checking off. The injection
       mask goes into the next row write only. An initialization
       on request waits for a pending row, holds the loader and every
       maintenance grant, and ends R cycles after the last row. Correction
       write-backs and scrub requests are granted only on halves that fetch
       and the loader leave free, never beside a waiting loader row write,
       and never delay the loader. Then random loader traffic with fetch on
       both banks and background write-backs and scrub accesses, with every
       row and every fetched byte checked.
     - written
   * - ``unit/icache/ecc_fill``
     - Four lines filled into two sets. Each half of each line holds its
       memory bytes with the check bits of ``ecc_encode_row``. A block across
       two lines hits in both and hands on each lane's own way and check bits
       in L, and a miss or a region fault is not marked as a macro read.
     - written
   * - ``unit/icache/ecc_inv``
     - An ECC invalidate from the fetch side and from the scrubber, each
       broadcast in its own clear slot. A lookup in the cycle of the
       invalidate still hits, the next one misses, and the line is read
       again from the bus.
     - written
   * - ``unit/icache/ecc_pin``
     - A line of a locked way invalidated by ECC comes back into its own way,
       also with both ways locked and from the scrubber's port, and is read
       once. An invalidate of the line by register or an unlock ends the pin,
       a register invalidate in the same cycle makes none, and two pins in
       one cycle followed by a third replace the oldest.
     - written
   * - ``unit/icache/ecc_grant``
     - A correction write-back and a scrub access take a data macro only in
       cycles that the lookup and the line writer leave it, to the cycle:
       a stream of lookups on one half holds the write-back, a scrub read
       returns the raw row in the next cycle and waits for a write-back to
       its macro, and a scrub write-back is a full row broadcast with its
       set. A line that the writer holds while fetch reads both halves is
       written in the first free cycle, so a write-back to its way waits a
       cycle and one to the other way goes. Register writes and zeroizes are
       broadcast as a clear of every line.
     - written
   * - ``unit/icache/random_ecc``
     - The ``random`` run with ECC invalidates of valid lines, correction
       write-backs made from hits and scrub reads and write-backs, each
       dropped after a broadcast write to its row as the real units do. A
       stale write-back that got through shows as wrong bytes in a later
       hit, and every valid line must hold its bytes with matching check
       bits at the end. The run fails unless write-backs were done and
       dropped and scrub reads and write-backs happened.
     - written
   * - ``unit/icache/reset_ecc``
     - Five resets in the middle of that traffic, each followed by a
       write-back granted in the first cycle after it and the directed
       lookups of ``test_basic``.
     - written
   * - ``unit/cbuf/random``
     - The correction buffer against a list model of its entries, on three
       rows of each half, bank and way so that rows meet often. Random
       allocations in both lanes, lookups in A with the way given in L, row
       writes from the loader, fills, the initialization, clears from three
       ports and clear-all, holds and grants at random. Every cycle checks
       the hit and row of each lane, the write-back offer and its row, and
       the probe. The run fails unless each path of the model (hits in
       both arrays, removal before and after the write-back, a dropped
       allocation, replacement of the oldest, a freed slot) was taken at
       least 20 times.
     - written
   * - ``unit/cbuf/writeback`` and ``unit/cbuf/reset``
     - Every offer granted with no holds, and no entry may wait more than
       10 cycles for its write-back. Twenty resets in mid-traffic, each
       leaving no offer, hit or probe hit in the first cycle after it.
     - written
   * - ``unit/scrub/pass_length``
     - A quiet pass at interval 0 over 256-byte banks and 128 sets with 60%
       of the lines valid, which must take two cycles a TCM position, four a
       valid line and two an invalid one, counted between two pass pulses.
       The TCM-only scrubber beside it takes two cycles a TCM position.
     - written
   * - ``unit/scrub/find``
     - Single and double errors in 30% and 10% of the words. After one pass
       at interval 1 every correctable row is clean, a TCM row with an
       uncorrectable word has only its correctable word fixed, and a cache
       line with one is invalid. The testbench decodes with its own code
       built from the specification's column rule.
     - written
   * - ``unit/scrub/random``
     - Busy arrays, other units' writes and clears of the row in flight, the
       initialization (also while a write-back waits), replay holds and
       correction-buffer entries, at intervals 0 to 2. Every read is checked
       for its order and spacing, every event and invalidate against the row
       read, and every write-back for its row and its correction, with no
       other write of the row since the read and no entry for it in the
       correction buffer. At least six passes, each reading every TCM
       position once and no cache position twice. The run fails unless each
       outcome was reached five times.
     - written
   * - ``unit/scrub/reset``
     - Twenty resets in mid-pass, each followed by a read of the first row in
       the first cycle after it.
     - written
   * - ``unit/fetch_ecc/random``
     - 20,000 cases of two packets of TCM or cache rows with random clean,
       corrected and uncorrectable words, held in the fetch buffer for a
       random number of cycles. Row writes and clears meet a packet, or only
       come near it, in A, in L and while it waits, and one more in the first
       X cycle must not change the decision. The cut follows the header as
       read, some beats carry a fetch fault, and when the cut stays in the
       first packet the next one is sometimes not held. The retry, the fault,
       the entries with
       their rows and the cache invalidate are compared with a reference
       decision written from the specification, and the events one cycle
       later. A retried bundle sometimes comes again, to reach the rule for a
       second uncorrectable error of one cache line. Each outcome must be
       reached.
     - written
   * - ``unit/fetch_ecc/header_length``
     - A TCM header with one flipped bit, read longer than it is (two
       parcels read as six), shorter (six read as two), shorter with the
       next packet not yet held, and with the length unchanged, and a
       correctable word at the start of the next packet. The cut follows the
       header as read, and the entries must follow the corrected header, so
       the next packet's row is entered only when the bundle really reaches
       it and that packet is held.
     - written
   * - ``unit/aligner/ecc_timing``
     - The fetch unit with its ECC decision and correction buffer on a random
       TCM program, with single-bit errors in 3% of the words, 30% of them
       stuck, and decode always ready. Every bundle is compared with the
       program and its cycle with the fixed costs, retries included. The
       retry of every bundle in X is checked against the rows and entries of
       a model, and every entry and write-back against the row's data.
     - written
   * - ``unit/aligner/ecc_random``
     - The same with single errors in 4% and double errors in 0.4% of the
       words, backpressure, redirects and resets. Fault 6 must be delivered
       at least once.
     - written
   * - ``unit/aligner/ecc_stale``
     - Single errors in 6% of the words, 40% stuck, while rows near the fetch
       address are written in 20% of the cycles in which fetch leaves the
       TCM free. A written row loses its errors that are not stuck and its
       entry. The stream and the entries are checked, and a stale packet
       must be retried at least once.
     - written
   * - ``unit/aligner/init_hold``
     - The TCM initialization raised in bursts of about ten cycles. No TCM
       read may be issued during it, and the stream is checked.
     - written
   * - ``unit/predecode/ecc``
     - Bundles of every kind with a retry or an ECC fault in the first X
       cycle, with and without a predicted exit and a fetch fault, at every
       start parcel of the corner addresses and then 20,000 random ones. A
       retry drops the bundle and restarts at its own address with the loop
       levels and history from before it, and nothing else. An ECC fault wins
       over every other fault, stops the stream and is held.
     - written
   * - ``unit/regs_decomp``
     - The ECC cases of the register testbench, against its model, in the
       four builds side by side. ``ECC_CTRL`` fields with INIT a strobe that
       reads zero, each sticky bit of ``ECC_STATUS`` from its own source and
       cleared alone, an event beating the clear of its own bit, the count
       with up to nine words a cycle and its saturation, ``ECC_UE_ADDR`` in
       the order of its sources and kept until both UE bits are clear, the
       one-shot ``ECC_INJECT`` mask, ``o_irq`` for each enable against each
       flag, and ``PASSES``. A reset cuts off an INIT write without its
       strobe, and events in the first cycle after reset are recorded. The
       random register phase adds ECC events beside the transfers.
       ``DICT_CTRL``, ``DICT_STATUS`` and the ``DICT_ALT`` window take part in
       the reset, access type, strobe and random phases. A swap armed there
       gets a redirect before the dictionary is loaded, and the model
       exchanges its banks.
     - written
   * - ``unit/decomp``
     - ``gsi_regs`` and ``gsi_decomp`` of the full build against a two-bank
       array model in the testbench. Swaps with the redirect from zero to
       five cycles after the arming write, a write to ``DICT``,
       ``DICT_ALT`` or ``SWAP`` completing from the cycle before the
       redirect to the one after the exchange, reads of both windows and
       ``PENDING`` around it, and resets in the exchange cycle and the cycle
       after. Then random window writes, partial strobes, reads, redirects
       and resets with a stream of compressed bundles under backpressure and
       flushes. As at the top level, a redirect flushes the stream and leaves
       X empty for two cycles. Every expansion is checked against the bank
       that is active in its cycle.
     - written

Gate-level simulation
=====================

``make gls`` simulates the synthesized netlist of the full build, which is the output of
``make synth``, with the PDK's functional cell models and no timing. The SRAM macros run
on our own models in ``dv/gls``. They register read data on the clock and give unknown
data after every cycle that does not read, as the RAM wrapper's simulation does for an
array that becomes a macro. A cycle with an unknown enable, write or address makes the
whole macro unknown.

Every register of the netlist starts unknown, and none is given a random or zero start.
Two checks run, and either one failing fails the target.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Check
     - Testbench
     - Passes when
   * - reset
     - ``tb_gls_reset``
     - With every input idle and ``i_qreq_n`` low, reset is held for 8 cycles as in
       the top-level testbench. From the first edge of reset on, every valid and
       ready output, ``o_pslverr``, the three Q-Channel outputs and ``o_irq`` are
       known and at their idle value, and they stay known for 64 cycles after reset.
       ``o_loop_stack`` is zero in reset.
   * - smoke
     - ``tb_top``
     - The ``smoke`` test with seed 1 passes against the reference model.

The top-level testbench reaches the design through its ports, and through one
backdoor into the simulation models of the TCM and cache data RAMs
(``dv/tb/ram_backdoor.svh``), which injects flipped and stuck bits, reads rows back and
fills the TCM with random code. The define ``GSI_NETLIST`` leaves the backdoor out, and
every use of it then fails the test, so the bring-up fills the TCM through the loader
there. The define also drops the parameter overrides of the instance, because the
netlist has no parameters. Its build list (``full``) sets the testbench's parameters
instead. Data outputs that a low valid qualifies may stay unknown after reset. The reset
check counts them in its log and does not fail on them.
Formal proofs
=============

``make formal`` runs every SymbiYosys job in ``dv/formal`` (one ``.sby`` file and one harness
each) and prints one line a job with its mode, depth, engine, result and run time. The target fails
unless every job passes, so a failed or undecided proof, a job that runs past its 300 seconds, a
missing tool and an empty folder all fail it. A job file holds one engine and no tasks, and the
runner reads its mode and depth from the file.

A harness drives the unit's ports with assumptions taken from the specification and the
interface document, and checks the property as immediate assertions, at the ports where they
show it. Where no port shows the state, the harness reads it inside the unit: the loader proof
the pending row and the grants of ``gsi_tcm_loader`` and the halves that fetch reads and the row
write enables of ``gsi_tcm``, and the ECC proofs the entries of the correction buffer, the
scrubber's row in flight and the location and stale mark of each packet on the fetch side. The
same property is also written as concurrent assertions at the end of the RTL module, so every
simulation checks it too. The sizes are those of the shipped design unless the table says
otherwise, and a bounded proof gives its depth in cycles from reset.

Order and ownership are checked with one tracked entry. The harness picks it freely when it
enters, tags it with a bit that the unit does not interpret, and clears that bit in every other
entry. The tagged entry must then come out exactly when every older one has, and no untagged
output may take its place. The k-induction jobs also assert the unit's own pointers and entry
tags against the harness model, which is what makes their properties inductive.

.. list-table::
   :header-rows: 1
   :widths: 30 12 20 12 12 14

   * - Property
     - Unit
     - Sizes and limits
     - Engine
     - Depth
     - Assertion in the RTL
   * - Bundles resolve in delivery order, each exactly once, and a redirect
       drops every entry (``inflight``)
     - ``gsi_inflight``
     - 16 entries
     - smtbmc (yices)
     - unbounded, k-induction with k = 2
     - ``a_resolve_in_order``, ``a_unresolved_count``,
       ``a_redirect_drops_all``
   * - Blocks start (their first packet is read) in allocation order, once
       each, and a flush or a front-end correction drops every block not
       started (``ftq``)
     - ``gsi_ftq``
     - 8 blocks, fetch buffer of 4 packets modelled at the ports, T block
       offered as soon as it is loaded
     - smtbmc (bitwuzla)
     - unbounded, k-induction with k = 2
     - ``a_start_in_order``, ``a_second_start_in_order``,
       ``a_start_not_past_tail``
   * - A closed loader row is written by the third cycle in which fetch
       leaves its TCM half free, and a write beat waits only for the row
       before it or for the initialization. Correction write-backs and scrub
       accesses take only halves that fetch and the loader leave free, a
       scrub access never the half of a write-back, and outside the
       initialization at most one row is written in a cycle (``tcm_loader``)
     - ``gsi_tcm``, ``gsi_tcm_loader``
     - ``TCM_BANK_BYTES`` = 64 (two rows a half), any fetch pattern inside
       the TCM and none during the initialization, AXI masters that hold a
       request until it is taken, write-back and scrub requests to any TCM
       row in any cycle
     - abc pdr
     - unbounded
     - ``a_loader_progress``, ``a_w_waits_for_row``, ``a_cbuf_yields``,
       ``a_scrub_yields``, ``a_one_write``
   * - Bundles are handed on from X in address order, the first one after a
       flush at the entry of the first packet read after it, each parcel from
       its own address and read after the last flush, and nothing after a
       faulted bundle (``aligner``)
     - ``gsi_aligner``
     - TCM data only, no predicted exit, one free set of eight parcels read
       at every packet, headers of plain bundles (any slot count and
       compressed mask, so every length and illegal ones too)
     - smtbmc (bitwuzla)
     - 8 cycles, reset in the first
     - ``a_hand_on_in_order``, ``a_nothing_after_fault``,
       ``a_flush_empties``
   * - The same, with corrections: a correcting bundle is still handed on
       after its correction, and nothing read before the correction after
       it (``aligner_fix``)
     - ``gsi_aligner``
     - As above, with free headers, so transfers, waits and loop setups
       raise corrections (``CORRECTIONS`` = 1 in the harness)
     - smtbmc (bitwuzla)
     - 7 cycles, reset in the first
     - ``a_hand_on_in_order``
   * - A loaded or zeroized key slot stays locked until reset, a loaded key never
       changes, and a zeroized slot holds zero and is never loaded again
       (``keystream_slots``)
     - ``gsi_keystream``, ``gsi_regs``
     - Both slots, any writes, zeroizes and issues
     - abc pdr
     - unbounded
     - ``a_locked_until_reset``, ``a_zeroized_never_loaded``,
       ``a_loaded_key_kept``, ``a_zeroized_key_cleared``
   * - No read is presented or open on the bus while ``QACCEPTn`` is low, and
       ``QACCEPTn`` is low once ``QREQn`` has been low for three cycles and no
       read was presented or open in the cycle before (``qchannel_quiesce``)
     - ``gsi_qchannel``, ``gsi_xfetch``
     - Four IDs, keystream entries free in every cycle
     - abc pdr
     - unbounded
     - ``a_no_read_while_stopped``, ``a_accept_in_time``
   * - The wake gate of a parked replay opens within 3 cycles of a wake or a
       latched wake, and a gate that follows the parked FTG opens within 2
       cycles of the FTG leaving its park (``loop_wake``)
     - ``gsi_loop``, ``gsi_loop_replay``, ``gsi_loop_wake``
     - Loop buffer macro cut, so every replayed bundle is free; all other
       inputs free
     - abc pdr
     - unbounded
     - ``a_wake_gate_leaves``, ``a_ftg_gate_leaves``
   * - Every release marks the record of its own park, the FTG never holds
       for a wait bundle whose park has been released, and after a redirect
       that drops two released wait bundles the latch is set, the first wait
       bundle to park again is released by the latch and the next one only
       by the next wake (``ftg_wake``)
     - ``gsi_ftg``
     - BTB, gshare, return stack and loop predictor cut; loop unit, in-flight
       queue and decode free within the assumptions listed under the limits
       of the checks in ``doc/verification.rst``
     - abc pdr
     - unbounded
     - ``a_release_recorded``, ``a_loop_release_recorded``,
       ``a_held_park_unreleased``, ``a_released_redirect_returns``,
       ``a_latch_kept``; the order of the releases after the redirect only in
       the harness and in ``unit/ftg/wake_pair``
   * - Reachability of the redirect above and of both releases after it
       (``ftg_wake_pair``, cover mode)
     - ``gsi_ftg``
     - As above
     - smtbmc (bitwuzla)
     - 24 cycles
     - none
   * - Each block enters the engine with the counter block of its read and
       position and the key of its slot, and leaves it with its own read ID and
       position. Every beat of a read whose slot was empty at its issue or
       zeroized since leaves with the key fault, and its entry stays killed
       while the read holds the ID (``keystream_tags``)
     - ``gsi_xfetch``, ``gsi_keystream``
     - One tracked ID and burst position, picked freely; cipher state and round
       keys not checked
     - abc pdr
     - unbounded
     - ``a_block_of_its_read``, ``a_killed_beat_key_fault``,
       ``a_zeroized_entry_cleared``
   * - An ID takes a new read only once every block of its previous read has
       left the engine, and an encrypted beat that leaves without a fault uses
       an entry written for its own read (``keystream_reuse``)
     - ``gsi_xfetch``, ``gsi_keystream``
     - As above
     - abc bmc3
     - 24 cycles
     - ``a_issue_on_finished_id``, ``a_no_issue_and_write_on_one_id``,
       ``a_keystream_ready_at_send``
   * - A beat leaves as its ciphertext XOR the keystream entry of its own ID and
       position, a killed beat with the key fault and zero data, and an error
       beat with the bus fault, in burst order and only for a read that holds
       its ID (``keystream_xor``)
     - ``gsi_xfetch``
     - Keystream entries free in every cycle, data bits 0 and 63
     - abc pdr
     - unbounded
     - ``a_keystream_ready_at_send``, ``a_killed_beat_key_fault``,
       ``a_sent_after_received``
   * - A read ID is allocated, to a free buffer or as the next read of a
       prefetch ID, only after the port has freed it and its previous read has
       issued, been cancelled or been dropped, and it keeps that read until the
       port frees it. A read is requested only on a freed ID and held unchanged
       while presented, every allocation goes on the bus once, and a beat is
       taken only by the issued read of its ID, once for each position, into a
       buffer that the line before has left (``xip_ids``)
     - ``gsi_icache``
     - Lines 0 to 4; tag compares, victim choice and data macros cut; port
       played by the harness; prefetch stop free
     - abc pdr
     - unbounded
     - ``a_alloc_free``, ``a_next_alloc_free``, ``a_read_kept_on_id``,
       ``a_req_held``, ``a_presented_held``, ``a_issue_requested``,
       ``a_beat_expected``, ``a_next_beats_held``, ``a_request_on_free_id``
       (``gsi_xfetch``)
   * - A line is installed at most once for each allocation, only with all four
       beats in, none faulted, no invalidate or zeroize covering its read, and at
       the line its read fetched, also while the next read of its prefetch ID
       waits or is on the bus (``xip_install``)
     - ``gsi_icache``
     - As above
     - abc pdr
     - unbounded
     - ``a_install_complete_clean``, ``a_writer_holds_full_line``
   * - Once the port has freed a demand read, a deferred miss waits at most 10
       cycles before that buffer is allocated again, unless a restart drops
       the deferred misses (``xip_defer``)
     - ``gsi_icache``
     - As above
     - abc bmc3
     - 40 cycles
     - ``a_deferred_miss_served``
   * - At most one entry holds a row, a row that another unit writes or
       clears has no entry in the next cycle, every use of an entry (the hit
       in L, the write-back, the probe) gives the row it was made from, and
       an entry that no write removes is replaced only when a creation finds
       no slot free after the TCM writes, never while an older entry stays
       (``ecc_cbuf``)
     - ``gsi_correction_buffer``
     - 4 entries, full rows, two tracked rows picked freely
     - smtbmc (bitwuzla)
     - unbounded, k-induction with k = 4
     - ``a_cbuf_one_per_row``, ``a_cbuf_write_clears``,
       ``a_cbuf_age_order``, ``a_cbuf_idle_in_hold``, ``a_cbuf_offer``
   * - A scrub write-back goes to the row read last, carries that row
       corrected word by word, and is never made after another unit's write
       or clear of the row since the read or while the correction buffer
       holds the row. No request is made while the loop buffer replays or
       the TCM is initialized (``scrub_writeback``)
     - ``gsi_scrub``
     - ``TCM_BANK_BYTES`` = 64 (two rows a half) and the cache walk, one
       tracked row picked freely
     - smtbmc (bitwuzla)
     - unbounded, k-induction with k = 6
     - ``a_scrub_no_stale_writeback``, ``a_scrub_idle_in_replay``,
       ``a_scrub_idle_in_init``, ``a_scrub_one_side``
   * - An entry is made only from a packet whose row nobody wrote or cleared
       since its read, every entry holds the current version of its row, and a
       write-back is offered only with that version (``ecc_version``)
     - ``gsi_fetch_ecc``, ``gsi_correction_buffer``
     - ``TCM_BANK_BYTES`` = 64 and cache sets 0 and 1, 16 rows in all; fetch
       buffer and X played by the harness; versions of 2 bits
     - smtbmc (bitwuzla)
     - unbounded, k-induction with k = 4
     - ``a_entry_current``, ``a_writeback_current`` (``gsi_fetch``)
   * - The first bundle retried for ECC after a reset or flush is back in X
       exactly three cycles after its retry, with nothing handed on in
       between, and is then handed on without a second retry (``ecc_retry``)
     - ``gsi_aligner``, ``gsi_predecode``, ``gsi_fetch_ecc``
     - TCM packets only with 8 KiB banks, plain headers, no row writes,
       decode always ready, see ECC below
     - smtbmc (bitwuzla)
     - 12 cycles, reset in the first
     - ``a_retry_returns`` (the return only)

The loader bound is counted in free cycles of the half and not in clock cycles, because fetch
always wins a half and the specification puts no limit on how long fetch can keep reading one
half. A wall-clock bound therefore holds only where the fetch pattern leaves the half free.

The aligner proofs are bounded because the data path with free bundle lengths is too large for
k-induction or PDR in the time a CI job has. Free headers make each cycle several times harder, so
corrections have a job of their own, one cycle shorter. Both leave out what their harness holds
constant: taken exits and loop-backs (the blocks carry no prediction and the loop predictor is
empty), cache packets with late beats, and beat faults. The simulation checks
``a_hand_on_in_order`` across taken exits as well.

External path
-------------

These jobs in ``dv/formal`` cover the cache's line buffers, the external port, the keystream
engine, the Q-Channel and the wake gate of the loop control. Each harness drives the units at
their ports with assumptions taken from the specification and the interface document: an AXI
slave that returns beats only for open reads, four per read in burst order with ``RLAST`` on the
fourth, cache requests that wait for a freed ID and stay unchanged until issued, and a Q-Channel
controller that changes ``QREQn`` only while the handshake is settled. Where the cache is proved
without the port, the harness plays the port as the specification describes it. It presents at
most one new request a cycle, only in run, and holds it until the bus takes it, which can happen
in the cycle it is first presented. It hands over the beats of an issued read in burst order, none
while the cache holds them, and frees the ID once the last beat is handed over. The prefetch stop
is a free input, and a stopped prefetcher offers no line.

A prefetch ID can take its next read while its buffer still holds the line of the read before,
so the cache harnesses keep two allocations for such an ID. The earlier one is kept from the
next read's allocation until that read's first beat arrives, and an install in that time is
checked against it. Otherwise an install is checked against the latest allocation.

The cache jobs reduce its size in the harness rather than by parameters. Lookups, prefetches and
invalidates use lines 0 to 3 (the second packet of a lookup can reach line 4), so lines meet
often. The tag compares, the victim choice and the data macros are cut points, so every lookup can
hit or miss in any cycle and every way can be the victim. An invalidate or zeroize written in
cycle w is counted as covering every read allocated up to cycle w, deferred misses included, as
under Invalidate and zeroize in the specification.

No proof contains the PRESENT rounds. Instead, the keystream harnesses keep a label with the read
ID and burst position of every block in a shift register beside the engine's eight stages and
compare it with the tags that the engine carries beside its data. At the engine's input they
check the counter block against the read that issued it and the key against a model of the key
slots written from the interface document. At the port they check that each beat goes out with
the entry of its own ID and position, or with the key fault once its slot was empty at the issue
or zeroized since. The data path of the port is checked on data bits 0 and 63 only, because every
bit takes the same path and the other bits would only slow the solver. That the rounds compute
PRESENT-80 and that the state moves through the stages with its tags is left to simulation
(``tb_model`` against the test vectors, and ``xip_keystream``, ``xip_region_boundary`` and
``xip_zeroize`` against the model).

The bound of 10 cycles in ``xip_defer`` covers a line write that is already under way when the
read is freed, then the line of buffer 0, then the line of the freed buffer, 3 cycles each,
because lines are written one at a time with the lowest ID first. While a miss is deferred the
fetch looks up nothing, so no line write waits for a macro. Without a deferred miss a line write
can wait for as long as the fetch keeps reading both halves, so the bound counts only cycles in
which a miss is deferred.

``keystream_reuse`` and ``xip_defer`` are bounded because abc pdr did not finish them within about
three minutes. The depth of ``keystream_reuse`` covers a read from reset through the reuse of its
ID, which an encrypted read holds for at least 11 cycles. With a bound of 9 cycles instead of 10,
``xip_defer`` fails at cycle 24, so its depth of 40 reaches well past the worst case that was found.
``xip_ids`` and ``xip_install`` leave to simulation what the cut points remove: the tag store, the
LRU and victim rules, and the data written into the macros. They also take the cache's beat hold
as given and prove no progress. That a held read's beats are let go once the line before has left
is checked only in simulation (``unit/icache/prefetch_next``).

The three cache jobs look up lines 0 to 4 only, so in them no second packet wraps past
0xFFFF_FFFF to line 0. The cache does no arithmetic and no order comparison on line addresses,
and it gets the second packet from its port, so a window around the top of the address space
(lines 0x7FF_FFFE to 2) has the same line and set equalities. That window makes ``xip_install``
take 238 s against 132 s for lines 0 to 4, run side by side, which is too close to the 300 s
limit of ``make formal``, so the jobs keep lines 0 to 4.

ECC
---

These jobs prove the ownership rules of the correction buffer, the scrubber's write-back, the cost
of a retry and the row versions of entries and write-backs. The harnesses of ``ecc_cbuf``,
``scrub_writeback`` and ``ecc_version`` count as a write of a row what the ports describe: a
broadcast TCM row write of that row, the initialization for every TCM row, a line write into that
cache way, half and set, an invalidate of that way and set from any of the three clear ports, and
a clear of all lines.

``ecc_cbuf`` tracks two different rows, held fixed after reset. The harness assumes only what
fetch and the arrays guarantee: the two lanes never allocate one row in one cycle, a TCM write
names a TCM row, and a grant comes only for an offer. Lookups, allocations, their data, holds,
grants, writes and clears are otherwise free. A shadow register keeps the row last allocated for
the first tracked row, and the order of the two rows' entries, which the job compares with the
unit's age matrix. The replacement check counts free slots after the TCM writes alone and counts
every creation, also one for a cache row written in its cycle, because the cache's writes and
clears take no part in the choice of places.

``scrub_writeback`` tracks one row. The arrays grant only a request, the initialization holds
every TCM half, and no other unit writes a half in the cycle that the scrubber is granted it. The
read data, the valid lines and their tags, the interval, the replay hold, the correction buffer's
answer and all other writes and clears are free, so the proof holds at every interval and position
of the walk. The harness corrects the read row with the package's ``ecc_correct`` and compares the
write-back with it. The job is built with the cache walk on, so the TCM-only walk is checked only
by its assertion ``a_scrub_cache_walk`` in simulation.

``ecc_retry`` runs the aligner, predecode and the ECC decision together on a fetch stand-in that
reads two packets from each restart address and then runs on sequentially, as fast as the credits
allow, with the data one cycle later as from the TCM. Eight parcels are chosen freely in the reset
cycle and repeated in every packet. Only their decode bits, slot count and compressed mask are
free, so bundles of every length occur, illegal ones included, but no transfer, loop, hint or
wait. One free check-bit error pattern applies to every even packet and one to every odd packet,
so a word can be clean, correctable or uncorrectable. The harness models the correction buffer as
four entries replaced oldest first, and a row that has an entry reads as its correction left it.
A pattern of three or more check bits that aliases a data column therefore comes back with that
data bit flipped, as the correction buffer would hold it. There are no row
writes, so no packet is stale. There is no initialization, cache packet, beat fault or prediction
either, decode is always ready, and flushes are free.

The proof is bounded at 12 cycles from reset, so it covers only the retries of the first few
bundles after reset. Retries later in a stream, under backpressure and of stale packets are
checked in simulation (``unit/aligner/ecc_timing``, ``unit/aligner/ecc_random``,
``unit/aligner/ecc_stale`` and the top-level ECC tests). The RTL has no assertion for the
three-cycle cost. Its ``a_retry_returns`` checks only that the next bundle in X after a retry is
the retried one.

``ecc_version`` runs the fetch side's ECC checks and the correction buffer together, as the fetch
unit wires them, with every row write and line clear free, the TCM initialization and a clear of
all lines included. The harness keeps a version for each of the 16 rows, which every write or clear
of the row increments, and a version beside each packet where the design holds it: the two lanes
in A and L, the four slots of the fetch buffer and the two packets of the bundle in X. A packet
takes its row's version in A, or the version of the entry it hits. Entries keep their version by
row, because a row has one entry at most. An entry made in a bundle's first X cycle must carry the
current version of its row, every entry must keep it, and a write-back must be offered only with
it. A correction write-back moves no version, because the property makes it write the row's own
contents back. The versions are two bits wide and count from a cycle that the solver picks, all
being zero before it. A count that wraps can therefore hide no missed write, because the count can
start just before that write.

The harness plays the aligner as the unit's ports see it. Packets land behind the held ones, a cut
takes the bundle's one or two packets from the head as a run of beats from the header's beat, X
holds while decode is not ready, and a flush, a retry or any other front-end correction empties the
buffer and drops the packets in flight. The cut, its length, taken exits, beat faults and decode
are free within these rules, and so is whether the packet after the head follows it when two
packets are held. Data and check bits in L are free, so any word can be clean,
correctable or not, and a lane that hits an entry takes the entry's row. The two lanes never
enter one row in one cycle, because a bundle's two packets are consecutive. To make the induction
close, the job also asserts that a packet in the fetch buffer or in X that is not marked stale
holds the current version of its row. In X this includes the packet after a one-packet cut when
it was held and followed, because a corrected length can enter its row. It checks versions only. That an entry holds the data it
was made from is ``ecc_cbuf``'s property.

Coverage
========

``make coverage`` runs every unit testbench and the top-level tests of
``dv/tests/tests.list`` on Verilator, one build per testbench and build list, and
merges the coverage of each test. CI builds the top-level testbench for the full build
list alone, because a Verilator build of it takes about 11 minutes of CPU and four of
them do not fit the time that CI has on two cores. On the data of a coverage run of all
four builds, on the tree before the dictionary swap, the full build and the unit
testbenches reached every line, branch and cover point that the other builds reached.
The other builds' top-level tests run on the simulator in ``make test``. The model self-test holds no RTL and is not run
there, and neither are the tests of the layout build (``full8k``), which differs from
the full build only in the TCM's size and whose Verilator build would take about a
quarter of the coverage run on two cores. A top-level test runs there on the first seed
that the test list gives it for each build, and its later seeds run only on the
simulator, in ``make test`` or ``make regress``. On the data of a run of the first two
seeds, the figures over all builds and the cover points hit were the same with the first
seed alone. ``COVERAGE_BUILDS`` and ``COVERAGE_SEEDS`` set the builds and the number of
seeds, and CI uses the full build and one seed. The Verilator test of ``make test`` is built
as the coverage build of the full configuration, in the same cache, so the two targets
compile it once. The figures count ``rtl/*.sv`` only, for each build list (the unit
testbenches together count as ``unit``) and over all of them together. The target is
90% of the lines and 90% of the branches over all builds together, and the target
fails below either figure. It also fails on a failing test that is not marked
``known``, a test that leaves no coverage data, a line of the data that it cannot
read, an empty report, an exclusion that matches nothing, and a cover point that no
test hits. A test that fails on Verilator alone, and a cover point that no test hits,
can be listed in ``dv/tests/known_issues.txt`` with a reason (``verilator NAME:
reason`` and ``cover NAME: reason``), and then they do not fail the target.

A line is a source line that Verilator places in a block or in an arm of a
decision, and it is covered when one of its points ran. A branch is an arm of an
``if`` (an implicit ``else`` included), of a ``?:`` or a ``case`` item. Note that
Verilator gives a continuous assignment no line point, so ``assign`` logic counts
only through the branches of its ``?:`` operators. The report
(``build/coverage/report.txt``) lists every uncovered line and branch.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, as the file,
the lines and the reason. The lines are given as numbers or as a pattern range
(``/start/ .. /end/``), so that an exclusion follows its code when lines move. The
assertions and checkers between ```ifndef SYNTHESIS`` and ```endif`` are excluded,
and so is the ``default`` arm of the loop buffer's release gate, which only takes
unused state codes.

Cover points
------------

Port-level points sit in ``dv/coverage/gsi_ifu_port_cover.sv``, which is bound to
the ports of ``gsi_ifu``. The others are cover properties and covergroups in a cover
module for each unit (``dv/coverage/gsi_<unit>_cover.sv``), bound to the unit's
internals by ``dv/coverage/gsi_cover_bind.sv``. They are compiled only into the
coverage builds, so the design files are unchanged. A name below is the covergroup
or the cover property as the report prints it. Covergroups are sampled by explicit
``sample()`` calls from ``always_ff`` blocks. In the top-level build, a covergroup
with a clocking event saw the FTQ count of after the flush, always zero, where the
design's own assertion on the same count held.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Cover point
     - Hit when
     - Defined in
   * - ``cg_bundle.x_length_parcel``
     - A bundle of each length 2 to 9 is delivered at each start parcel 0 to 7
       (64 bins), without a fault.
     - port cover
   * - ``cg_bundle.cp_compressed``
     - A bundle with 0, 1, 2, 3 and 4 compressed slots is delivered.
     - port cover
   * - ``cg_fault.cp_fault``
     - A bundle is delivered with each fault code 1 to 6.
     - port cover
   * - ``c_straddle_tcm``, ``c_straddle_cache_hit``,
       ``c_straddle_line_buffer``, ``c_straddle_deferred_miss``
     - A bundle is cut across two packets, and the second packet came from the
       TCM, from a cache hit (both beats present on arrival), from a line buffer
       that a fill is still filling, or from a miss that waited for a buffer.
     - aligner cover
   * - ``c_refetch_drop_stopped``
     - A false hit is dropped for a refetch while the stop flag is set, because
       its straddle beat came from a faulted packet.
     - aligner cover
   * - ``cg_ftq_at_flush``, ``cg_ftq_at_fix``, ``c_flush_ftq_full``
     - The FTQ is empty, partly filled and full at a full flush (execute redirect
       or loop restart), and partly filled and full at a partial flush (front-end
       correction), which always finds the correcting block in the queue.
     - FTQ cover
   * - ``c_inflight_full``, ``c_inflight_full_redirect``
     - 16 bundles are unresolved, and a redirect arrives then.
     - in-flight cover
   * - ``cg_loop_setup.x_level_mode_count``
     - A loop setup pushes level 1, 2 and 3, buffered and from fetch, with a
       count of one and above one (12 bins).
     - loop cover
   * - ``c_loop_back_level0_replay`` to ``c_loop_back_level2_fetch``
     - A loop-back at each level (0 is the outermost), from the loop buffer and
       from fetch.
     - loop cover
   * - ``c_capture_drop_overflow``, ``_transfer``, ``_unbuffered_setup``,
       ``_redirect``, ``_config_write``
     - A capture is dropped for each of its reasons.
     - loop cover
   * - ``c_exit_redirect_same_cycle``, ``_next_cycle``, ``_second_cycle``
     - A redirect comes in the cycle a loop with count one exits (the exit
       bundle is presented), and one and two cycles after the exit is
       delivered.
     - loop cover
   * - ``c_lookup_hit``, ``c_lookup_join_demand``, ``c_lookup_join_prefetch``,
       ``c_lookup_miss``, ``c_lookup_deferred_miss``,
       ``c_both_demand_buffers_busy``, ``c_all_buffers_busy``
     - A cache lookup hits, joins a demand or a prefetch fill, misses with a free
       buffer, and misses with both demand buffers busy. Both demand buffers, and
       all four read buffers, are busy at once.
     - cache cover
   * - ``c_invalidate_line_during_fill``, ``c_invalidate_all_during_fill``
     - An invalidate by line and of all lines takes effect while a fill is in
       flight.
     - cache cover
   * - ``c_install_way0_locked``, ``c_install_way1_locked``,
       ``c_miss_both_ways_locked``
     - A line is installed while only way 0 or only way 1 is locked, and a miss
       allocates while both ways are locked.
     - cache cover
   * - ``c_key_missing_slot0``, ``c_key_missing_slot1``
     - A lookup in an encrypted region finds its key slot empty or zeroized.
     - cache cover
   * - ``cg_read.cp_issue_id``, ``cg_in_flight.cp_in_flight``
     - A read of each ID 0 to 3 is issued, and one to four reads are in flight.
     - port cover
   * - ``c_reordered_id0`` to ``c_reordered_id3``
     - A beat of each ID arrives while a read issued before it is still open.
     - port cover
   * - ``c_bus_error_demand``, ``c_bus_error_prefetch``,
       ``cg_prefetch_error.cp_use``
     - A bus error on a demand read and on a prefetch read, and a prefetched line
       with an error that is used (a bundle of the line is delivered with the bus
       fault) and that is never used before the run ends.
     - port cover
   * - ``c_zeroize_fill_in_flight``
     - ``KEY_ZEROIZE`` is written while a read is outstanding.
     - port cover
   * - ``c_qreq_idle``, ``c_qreq_address_waiting``,
       ``c_qreq_reads_outstanding``, ``c_qactive_requested``,
       ``c_qactive_stopped``, ``c_qexit``, ``c_qreq_replay``, ``c_qaccept_replay``
     - ``QREQn`` falls with the read port idle, with an address waiting for
       ``ARREADY`` and with reads outstanding. A demand miss waits (``QACTIVE``)
       while the request is pending and while stopped. ``QREQn`` rises to leave
       the stopped state. ``QREQn`` falls and the channel is stopped while the
       loop buffer replays.
     - port cover
   * - ``c_slot0_loaded`` to ``c_slot1_issue``
     - Each key slot is loaded, zeroized while loaded and while empty, and
       serves an encrypted read.
     - keystream cover
   * - ``c_slot0_loaded_128``, ``c_slot1_loaded_128``
     - Each key slot is loaded with a 128-bit key.
     - keystream cover
   * - ``c_block_128_after_80``, ``c_block_80_after_128``
     - Blocks of the two key sizes enter the engine in adjacent cycles, in
       both orders.
     - keystream cover
   * - ``c_zeroize_128_in_flight``
     - A 128-bit slot is zeroized with its blocks in the engine.
     - keystream cover
   * - ``c_key_size_changed``, ``c_key_size_refused_started``,
       ``c_key_size_refused_zeroized``, ``c_key0_w3_refused``,
       ``c_key1_w3_refused``
     - ``KEY_SIZE`` is changed while allowed and refused after a key word and
       after a zeroize, and a ``KEYn_W3`` write to an 80-bit slot is refused.
     - register cover
   * - ``cg_register_write.cp_offset``
     - Every register is written, read-only ones included, and a dictionary
       word.
     - port cover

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
       first-beat latencies of 8 and 16 cycles, ``ARREADY`` high. In the
       plaintext passes every demand read of the steady state presented in
       cycle d must find each prefetch ID freed in cycle d-2 or later, or not
       yet freed, where the freed cycle is taken from the last R beat of the
       ID's latest read. Demand reads per line, bundles and bytes per cycle are
       measured beside the rate that the bus limit of 8 bytes a cycle allows.
     - written
   * - Prefetch in the last page of the address space
     - ``prefetch_page_top``
     - Region 0 covers the page at 0xFFFF_F000, plaintext in one bring-up and
       encrypted under a loaded slot in the other, with prefetch on. Straight
       code from about 0xFFFF_FE00 ends in a hinted jump back within the last
       two lines and runs six laps from a cold cache, so the prefetcher
       follows L into the last lines, where the line two after L wraps to
       0x0000_0000 in the TCM. The model checks the stream. Every read must
       lie in the page, each line of the code is read once and the last line
       of the page at least once, and no assertion may fail.
     - written
   * - ``CACHE_STATUS.INV_BUSY`` falls once the covered reads that had issued
       have handed their last beats to the cache
     - ``inv_busy_clears``
     - Cold passes through straight plaintext code with prefetch on, at a
       first-beat latency of 16 cycles with ``ARREADY`` always high and high in
       40% of the cycles, at 8 and 2 cycles, and at 3 cycles with the memory
       reordering and interleaving its replies. A ``CACHE_INV`` write by line,
       for the newest line on AR or one or two lines after it, or all, at 64
       offsets into each pass, while the fetch runs on or is sent to the TCM at
       the write. ``CACHE_STATUS`` is polled from the cycle after the write.
       The testbench watches the last beat of each read where the external port
       hands it to the cache. With the write in cycle w and c the cycle in which
       the last covered read issued by w+1 hands over its last beat,
       ``INV_BUSY`` must be set in every poll from w+1 to c and clear from
       c+1, or from w+2 if that is later. The write meets
       covered reads allocated, presented, issued with beats to come, and
       issued while their prefetch buffer still held the line before them (a
       prefetch read issued by three cycles after the last beat of its ID's
       previous read). The test fails if one of these states is never met. The
       stream then runs through the invalidated lines.
     - written
   * - A wait bundle after a replay keeps its wake across a redirect
     - ``wake_after_replay``
     - A buffered loop whose fall-through is a wait bundle, in static TCM code.
       A wake in each of the replay's last three cycles and in the cycle the
       wait bundle is first presented, with and without a wake latched before
       the park, and an interrupt in each cycle from the wake until the wait
       bundle is resolved. The timing model checks every bundle's cycle. A wait
       bundle run again after the interrupt must leave its park on the latch
       that the redirect set again, with its successor 3 cycles after it when
       decode is ready, and no lap may need a second wake.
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

Wake stress
===========

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Feature
     - Test
     - Cover points
     - Status
   * - Every wake that must release a park releases it, and the stream
       survives wakes and redirects in any cycle
     - ``wake_stress``, ``wake_stress_body``
     - Random TCM programs with loops of up to three levels, buffered, run
       from fetch and with a count of one, and sleep or wait-for-frame bundles
       in the bodies, as a body's first bundle and as its last. Wakes come at
       random cycles and in the cycle of a redirect, and interrupts come with a
       wake or up to five cycles after one. In static mode wakes also come back
       to back and in the cycle a wait bundle is first presented, which the
       timing model gives a cycle ahead. Decode backpressure, slow resolves,
       re-executes, completed redirects and interrupts that save and restore the
       loop stack. In static mode the timing model checks every bundle's cycle.
       In dynamic mode the core gives a wake only while no earlier wake is
       outstanding, counting a wake given back by a redirect as outstanding, so
       a lost wake hangs the front end and the watchdog fires. The release
       bound is given under Release bound below.
       ``wake_stress_body`` puts no wait bundle at the end of a loop body, so
       none takes a loop restart.
     - written
   * - Two wait bundles parked at once each take their own wake, the older
       one first
     - ``wake_replay_pairs``
     - Static mode, buffered loops of three bundles, exactly two wakes for
       every two parks, so a lost wake hangs the front end. Two replayed wait
       bundles in a row with decode held on the first while both wakes come,
       the same with decode ready and both wakes after the first is delivered
       unreleased, and a wait bundle at a loop end whose loop start is a wait
       bundle, with decode held on the loop end, in its fetched first
       iteration and in replay. The timing model checks every bundle's cycle.
     - written
   * - A wait bundle at a loop end that takes a loop restart, with a wait
       bundle as its fall-through
     - ``wake_restart_fall_through``
     - Static mode, a buffered loop of two runs whose capture a jump in the
       body drops. Decode holds the loop-end wait bundle until the wake that
       releases it has let the fall-through wait bundle park behind it. The
       fall-through then gets no wake, a wake latched before its park, one
       while it is parked, one in the cycle of the restart or one after it,
       and in a sixth case a redirect drops both wait bundles. The loop start
       must come four cycles after the delivery, and the exit run's wait
       bundle must release at once exactly when the specification leaves a
       wake in the latch. The timing model checks every bundle's cycle.
     - written
   * - The in-flight limit delays the park of a wait bundle that is the
       fall-through of a replay
     - ``wake_limit_fall_through``
     - Static mode, a buffered loop followed by a wait bundle and a plain
       bundle, with resolves 17 to 30 cycles after delivery so that 16
       bundles are often unresolved when the replay ends. One wake a lap comes
       during the loop and is latched. The bundle after the wait bundle must
       come three cycles after the wait bundle is first presented, and the
       test fails if the limit never held the wait bundle after the replay.
       The timing model checks every bundle's cycle.
     - written
   * - A redirect that drops two released wait bundles sets the one-bit latch
       once, so the first re-executed wait bundle leaves its park on the latch
       and the second waits for the next wake
     - ``wake_drop_pair``
     - Two wait bundles of either kind, each delivered, parked and released by
       a wake in a parked cycle, with the bundle before them held unresolved.
       The core then resolves that bundle with a re-execute or as completed,
       and the redirect drops both. The second wait bundle is released before
       the redirect, in its cycle or not at all. The next wake comes from two
       cycles before the redirect up to the first parked cycle of the first
       re-executed wait bundle, where it adds nothing to the latch, between the
       first release and the second park (latched), in a parked cycle of the
       second, or not until the second is presented again. Straight code and a
       buffered loop whose pass is replayed, or fetched while it is captured,
       in the TCM in static mode and in the cache, with decode always ready and
       with random backpressure. With decode ready the test checks the target
       four cycles after the redirect, the second wait bundle three cycles after
       the first and the bundle after it three cycles after its wake, and that
       nothing follows the second wait bundle without a wake of its own. In the
       TCM the timing model checks every bundle's cycle as well. Under
       backpressure in the cache only the order and the earliest cycle of the
       bundle after the second wait bundle are checked.
     - written

Release bound
-------------

In the ``wake_stress`` and ``wake_stress_body`` phases that give a wake only while none is
outstanding, the decode model checks when the successor of a released wait bundle is presented.
For a release in cycle w it must come in cycle w+3, or in the cycle after the wait bundle is
accepted if that is later, as Sleep and wake and Wait bundles in replay in the specification give
it. After a wake in a parked cycle this is checked to the cycle. A park that took a latched wake was
released in X or in its first parked cycle, which the ports do not show, so there the first
presentation of the wait bundle stands in for w and only the latest cycle is checked.

A wait bundle that loops back on a level the loop buffer can take keeps a looser bound of four
cycles after it is accepted. Its successor follows the rule above at the end of a capture and in
replay, but comes in cycle w+3 or d+4 after a loop restart, and the core cannot see which applies.
A wait bundle predicted to loop back on a wrong path or with a wrong prediction gets the same bound,
because the core does not know the front end's loop levels there. Each phase reports how many
releases met each bound (``release_bounds_tight``, ``release_bounds_tight_exact`` for those checked
to the cycle, ``release_bounds_loose``) and how many were skipped because 16 bundles were
unresolved, and it fails when no release was checked to the cycle.

PRESENT-128 key slots
=====================

Each key slot takes an 80-bit or a 128-bit key, as its ``KEY_SIZE`` bit says. The model
implements both key schedules and the key registers with their error rules, so the tests take
every APB response, every ``KEY_STATUS`` value and every decrypted beat from it.

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Feature
     - Test
     - Cover points
     - Status
   * - PRESENT-128 in the model
     - ``tb_model``
     - The three 128-bit known answers of the specification, an 80-bit key
       whose unused upper key bits are set, the counter block with a 128-bit
       key. The key registers: sizes before and after the first word, the
       same value, a refused write that would also change the other slot, W3
       of an 80-bit slot, words in any order with a rewrite, a zeroized empty
       slot, and a build without the keystream engine.
     - written
   * - Blocks of the two sizes in adjacent cycles
     - ``unit/keystream/mixed``, ``unit/keystream/mixed_zeroize``,
       ``unit/keystream/vectors128``
     - Random keys of both sizes in the two slots, new sizes after each
       reset, encrypted reads that take the two slots in turn at the closest
       spacing, so the last block of one read and the first of the next have
       different sizes. Every entry is compared with the model in every cycle.
       The run must keep a block out in almost every cycle and must see more
       than 1,000 blocks that follow a block of the other size. The 128-bit
       answer for plaintext and key zero goes through the ports, and the same
       key in both sizes back to back. The two all-ones plaintexts are not
       counter blocks, so only ``tb_model`` checks those.
     - written
   * - Key loading of both sizes
     - ``unit/keystream/keyload``
     - Every size pair and then random ones, words in random order with
       words written twice, the two slots interleaved with idle cycles. The
       loaded flag is checked in every cycle, so each slot must load in
       exactly the cycle after its last word. Writes to a loaded slot change
       nothing, and a read under each slot checks its key.
     - written
   * - Zeroize of a 128-bit slot with blocks in flight
     - ``unit/keystream/zeroize128``
     - The 128-bit slot zeroized at every cycle offset 0 to 13 from one of its
       read issues, either slot, with the other slot at either size. Killed
       entries hold no keystream, and the other slot's blocks go on.
     - written
   * - An 80-bit and a 128-bit region interleaved
     - ``xip_key_sizes``
     - Two encrypted regions, one under each slot, in a ring of segments that
       switch region with a taken transfer every one to six bundles, some
       segments running straight over several lines. A cold lap with demand
       misses and prefetches in both regions, three warm laps that must read
       fewer lines, then random latency, reordering across IDs, gaps,
       ``ARREADY`` and decode backpressure with background invalidates. Then
       the same with the sizes swapped between the slots. The decode model
       compares every delivered bundle with the model.
     - written
   * - Decryption adds no cycle with a 128-bit slot
     - ``xip_decrypt_latency128``
     - The ``xip_decrypt_latency`` run with a 128-bit key in the encrypted
       region: first-beat latencies 8 to 28, prefetch off and on, responses
       in order and youngest first.
     - written
   * - Zeroize of a 128-bit slot with a fill in flight
     - ``xip_zeroize128``
     - The eight cases of ``xip_zeroize`` (zero to three beats accepted, line
       complete, read waiting for ``ARREADY``, read issued in the zeroize
       cycle, the other slot) with the zeroized slot at 128 bits and the
       other at 80 bits.
     - written
   * - Key register access rules
     - ``key_access``
     - ``KEY_SIZE`` written with its own value, with reserved bits, with a
       partial strobe, after a key word, after a zeroize, after a zeroize of
       an empty slot, and a write that would change both slots when one is
       fixed. ``KEYn_W3`` of an 80-bit slot and the size change that it does
       not block. Words in any order with one written twice before the last,
       words of a loaded and of a zeroized slot. A reset in the middle of a
       128-bit load, with a write in the first cycle after it, after which
       W3 is refused and earlier words do not count. ``KEY_STATUS`` and
       ``KEY_SIZE`` after every write. In the ``nokeystream`` and
       ``tcmonly`` builds the same full-strobe writes get no error and every
       key register reads zero.
     - written

ECC initialization, loader, registers and scrubber
==================================================

These top-level tests reach the TCM and cache macros through the testbench's backdoor into the
RAM models. They plant errors by flipping stored bits and read rows back to check what the design
wrote. The reference model gives the loader's responses, read data and stored words, and the
tests check the register fields, cycle numbers and scrubbed rows against the specification's
rules directly. A planted error is known to be scrubbed once two passes have completed after
it, whatever position the walk had reached.

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Feature
     - Test
     - Cover points
     - Status
   * - Partial-strobe loader writes from the first cycle after reset (DR-15)
     - ``ecc_init_partial``
     - Random data and check bits in every TCM row during reset. A partial-strobe burst
       presented in the release cycle, taken in cycle R and answered OKAY. INIT_BUSY read as
       set exactly in cycles 0 to R-1, every other row zero afterwards. The program then
       written only with partial strobes (each beat twice, with a random strobe set and its
       complement), read back and run. Builds full, TCM-only and 8 KiB banks.
     - written
   * - Loader merges, refusals, reads and ECC_INJECT
     - ``ecc_loader``
     - Merges over a single data-bit or check-bit error in either word, counted once each.
       A full-strobe beat copies the other word with its error. A partial strobe over an
       uncorrectable word answers SLVERR, leaves that word as it was and writes the other
       one, and ECC_UE_ADDR keeps the first error until TCM_UE is cleared. A four-beat read
       of a clean, a corrected data bit, a corrected check bit and an uncorrectable word with
       a response a beat. One-shot masks for a single error in each word and for a double
       error. Every TCM word and the registers against the model at the end.
     - written
   * - ECC registers, o_irq and initialization
     - ``ecc_regs``
     - Reset values, reserved bits, partial strobes, a misaligned address and a write to the
       read-only ECC_UE_ADDR. W1C with zeros and ones, the CE count cleared by any full write.
       o_irq for each enable bit alone and all together, and after each clear. CHECK off: raw
       read data, a merge of the raw word, no count or record, and a scrubber that holds. A
       redirect in the release cycle presents its first bundle in cycle R+3. INIT written in
       cycle t: INIT_BUSY from t+1 to t+R, a waiting loader address taken in t+1+R, a second
       INIT write ignored, a redirect's bundle in t+4+R, and every row zero.
     - written
   * - Reset in mid-scrub and mid-init
     - ``ecc_reset``
     - A reset while the scrubber runs at its shortest interval with an error planted, and a
       reset in the middle of the initialization after random contents. In the first cycle
       after each: an APB read that sees INIT_BUSY, a loader write and read taken in cycle R,
       and a redirect. Every row zero after the initialization and after one more pass.
     - written
   * - The scrubber finds errors in every array
     - ``scrub_find``
     - A data-bit, a check-bit and an uncorrectable error in both halves of both TCM banks and,
       in the full build, in both halves of both cache ways. After two passes the corrected
       rows are clean, the TCM rows with uncorrectable errors are unchanged, the cache lines
       with them miss on their next fetch and the corrected lines hit. ECC_CE_COUNT counts
       every corrected word, ECC_UE_ADDR names one of the planted words with its scrub bit,
       and o_irq follows each enable bit.
     - written
   * - Write-back dropped on a meeting write
     - ``scrub_drop``
     - The pass length, which must be the specification's figure for a pass with one
       corrected row, and the loader's write latency are measured first. Then a planted error
       and a full-strobe loader beat to the other word of its row that reaches the macro from
       six cycles before the scrubber's write-back to four after it. The loader's word must
       survive, the planted word must decode to its data, and at least one write-back must be
       dropped and one kept.
     - written
   * - Write-back dropped on a meeting fill
     - ``scrub_drop_fill``
     - Two lines of one set with way 1 locked, so every fill of the set goes into way 0. An
       error planted in the cached line X, and a miss on line Y timed so that its fill writes
       the row from four cycles before the scrubber's expected write-back to six after it.
       The row must end with line Y's data and Y's bundles must be delivered as the model
       gives them, and the sweep must see fills both before and after a write-back.
     - written
   * - Counts and status
     - ``scrub_counts``
     - Two passes at intervals 0 and 1. The clean pass at interval 0 must take the
       specification's figure within the 100 cycles that polling PASSES allows, and the pass at
       interval 1 at least half as long again. PASSES and
       SCRUB_PASS, W1C with a zero and a one, no pass with SCRUB clear. Eight words corrected
       in six rows give a count of eight, then zero after a write and after a clean pass.
     - written
   * - A pass while fetch is busy
     - ``scrub_busy``
     - Two passes completed while a ring across the bank boundary runs at one bundle a cycle,
       with the throughput measured and the planted error corrected.
     - written
   * - Targets with the scrubber at its shortest interval
     - ``scrub_targets``
     - The ``throughput``, ``redirect_latency``, ``wake``, ``btb_bubble`` and
       ``loop_zero_overhead`` runs with ECC_CTRL at interval 0 from the bring-up on.
     - written
   * - Scrubber held during replay (DR-16)
     - ``scrub_replay``
     - A 64-bundle buffered loop that replays for about two pass lengths. The enable counts of
       the TCM and cache macros do not move in any replay cycle but the first and the last,
       PASSES does not move during the replay, the loop takes N x M cycles, and two passes
       complete after it and correct a planted error.
     - written

The cover points below are bound to the ports of ``gsi_ifu`` by
``dv/coverage/gsi_scrub_port_cover.sv``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Hit when
   * - ``c_init_aw_waits``, ``c_init_ar_waits``
     - A loader address waits during the initialization after a reset.
   * - ``c_init_reset_mid_init``
     - A reset comes before the initialization after the last reset ends.
   * - ``c_init_demand``, ``c_init_demand_again``, ``c_init_demand_aw_waits``
     - INIT is written, written again while the initialization runs, and a loader address
       waits for it.
   * - ``c_loader_read_slverr_after_okay``, ``c_loader_write_slverr``
     - A read beat answers SLVERR after an OKAY beat of its burst, and a write burst answers
       SLVERR.
   * - ``c_inject_write``
     - ECC_INJECT is written with a nonzero mask.
   * - ``c_irq_rise``, ``c_irq_fall``
     - o_irq rises and falls outside reset.
   * - ``c_scrub_fast_replay``, ``c_scrub_reset_mid_scrub``
     - The loop buffer replays, or a reset comes after the initialization, while the scrubber
       runs at its shortest interval.

ECC on the fetch path
=====================

These tests plant errors through the testbench's backdoor into the simulation models of the
TCM and cache data arrays, so the design sees them only where it reads the rows. A planted TCM
error goes into the model too, which then gives fault 6 for an uncorrectable word and, in the
TCM-only static mode, the cycle of every bundle with its retries. The model keeps no cache
contents, so the cache cases check their outcome at the external port and in the registers.
The scrubber is switched off in these tests, because a scrub read could correct a planted error
before fetch uses it.

A retry is measured against the same run without the error. The test redirects to a bundle,
records the cycles of the first bundles presented, plants the error, redirects again and
expects the same bundles, each one from the first user of the word on exactly three cycles
later. A third run with the row in the correction buffer must match the first one exactly.
Between runs the front end waits in a spin loop in the other bank, because fetch there keeps
the loader off the bank it spins in.

.. list-table::
   :header-rows: 1
   :widths: 30 18 40 12

   * - Feature
     - Test
     - Cover points
     - Status
   * - A single-bit error costs one retry of three cycles, once
     - ``ecc_single``
     - A program with a bundle of every length 2 to 9 at every start parcel.
       A data bit and a check bit in every word each bundle uses, in both TCM
       banks and in the cache. A bundle across two packets is also reached
       from the packet before, so it crosses two fetch blocks as well. Each
       case checks the stream, the cycle of every bundle, ``ECC_CE_COUNT``
       (one more) and ``ECC_STATUS``, and then that the next fetch of the row
       costs nothing and counts nothing. The row is loaded again afterwards,
       which removes its entry, and a cache line is invalidated.
     - written
   * - Stuck data and check bits (DR-12)
     - ``ecc_stuck``
     - A stuck data bit and a stuck check bit in every bank and half of the
       TCM and in every way and half of the cache, the line placed in its way
       by locking the other one. One retry, three later fetches at the
       released cost, 300 cycles for the write-back, three more at that cost,
       and one corrected word counted.
     - written
   * - A loader write to the other word of a row around its write-back (DR-13)
     - ``ecc_other_word``
     - A jump at the start of a row with a correctable error, and one
       full-strobe beat into the other word of the row. The beat is started
       so that its row write lands from six cycles before to six after the
       entry's write-back, measured at the RAM without the beat. The written
       word must hold the new data with its own check bits and the jump's word
       must still decode to the image. A run fails unless writes landed both
       before and after the write-back.
     - written
   * - Loader writes to a row between its read and its use (DR-14)
     - ``ecc_stale``
     - The jump's row is read with two bundles ahead of it, and decode holds
       the first of them for 0, 2, 5 or 12 cycles, so the jump waits in the
       fetch buffer. A loader write of the whole row, the jump's word unchanged
       and the other word new, lands in every cycle from one before the row's
       read to two after the jump's first X cycle. The same with a branch that
       is resolved taken ten cycles late, so the jump is decided on the wrong
       path. The row must hold exactly what the loader wrote, and the next
       fetch costs nothing. In the cache the jump's target lies one way
       stride on and is absent, so its demand miss fills the jump's way, the
       other way locked, while the jump waits behind the held bundle. The fill
       must land between the row's read and the jump's X cycle at least once,
       the row must then hold one of the two lines with valid check bits, and
       both bundles must be delivered as the image holds them.
     - written
   * - Double-bit errors
     - ``ecc_double``
     - Two bits of every word of 16 swept bundles: fault 6 in the bundle's own
       cycle, ``FAULT_ADDR``, ``FAULT_INFO``, ``ECC_STATUS`` and
       ``ECC_UE_ADDR``. Words read with a predicted taken jump but used by no
       bundle, and bundles dropped by a redirect one to four cycles after the
       one into them, raise nothing. In the cache the line is read once more
       and the bundle is delivered clean, a line of a locked way comes back
       into its way with valid check bits, and with both bits stuck the
       retried bundle, which takes its words from the line buffer, is
       delivered clean after one read of the line.
     - written
   * - Errors on special bundles
     - ``ecc_special``
     - Static code under the timing model: a correctable error on a wait
       bundle, on a buffered loop's setup, on a bundle of its body captured on
       the first iteration, and on the last bundle of a loop run from fetch.
       ``ECC_CE_COUNT`` must match the model. Then a bundle with an error under
       a second redirect one to five cycles after the one into it, from the
       cycle before its first X cycle to three after it.
     - written
   * - Corrected words of two rows
     - ``ecc_two_rows``
     - Static code under the timing model: a bundle that runs from one row
       into the next, with a flipped bit in both words of each row. The one
       retry enters both rows, and ``ECC_CE_COUNT`` must read the model's
       count, which is 4.
     - written
   * - A corrected header that changes the bundle's length
     - ``ecc_header_length``
     - Static TCM code from 0x7F0 under the timing model: four bundles of a
       header and one full slot, then a bundle of three full slots at 0x808
       whose header word holds ``slots_m1`` bit 1 inverted under the check
       bits of the true header (flipped through the backdoor), and a check
       bit of the word at 0x810 inverted by a row write with ``ECC_INJECT``
       0x0001. After a redirect in cycle t the
       bundles come in t+4 to t+7, the long one in t+11 after one retry that
       enters both rows, and the next two in t+12 and t+13. ``ECC_CE_COUNT``
       must read 2.
     - written
   * - A retried fall-through of a buffered loop
     - ``ecc_loop_fall_retry``
     - Static TCM code from 0x400 under the timing model: a buffered loop of
       12 iterations over a one-bundle body at 0x42C, and a fall-through F of
       three full slots at 0x432 whose word at 0x438 holds a check-bit error.
       Decode accepts the loop end in F's first X cycle x or one, two or
       three cycles later, and can hold the last replayed bundle as well.
       With r the acceptance of the last replayed bundle, F comes in r+4
       for a loop end accepted in x, in r+2 for x+1 and in r+1 from x+2 on,
       as without the error. The bundle after F comes one cycle after it,
       or two after F's r+2 when it needs the packet at 0x450.
       Three more copies of the loop have a wait-for-frame body, with wakes
       made by the test, or a bundle after F that stays inside F's block.
       After a wait bundle F comes 3, 1 or 0 cycles after w+3 or r+1,
       whichever is later. Each retry adds 1 to ``ECC_CE_COUNT``.
     - written

The fault cover point counts fault 6 as well. The other cover points of these tests are in
``dv/coverage/gsi_ecc_row_cover.sv``, which is bound into every ECC data array.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Cover point
     - Hit when
     - Defined in
   * - ``c_read_ce_data_word0``, ``c_read_ce_data_word1``,
       ``c_read_ce_check_word0``, ``c_read_ce_check_word1``
     - A row is read with a single data-bit or check-bit error in its low or
       its high word.
     - ECC row cover
   * - ``c_read_ue_word0``, ``c_read_ue_word1``
     - A row is read with a double error in its low or its high word.
     - ECC row cover
   * - ``c_error_row_written_clean``
     - A row read with an error is next written with valid check bits in both
       words, by a write-back or by the loader.
     - ECC row cover

The events inside the units have cover points bound into the units as the aligner's are:
``dv/coverage/gsi_fetch_ecc_cover.sv`` into ``gsi_fetch_ecc``,
``gsi_correction_buffer_cover.sv`` into ``gsi_correction_buffer``, ``gsi_scrub_cover.sv`` into
``gsi_scrub``, and one point in the cache cover. The last column names a test that hit the point
in a coverage run of the ECC, scrubber and stop tests of the full build and of the unit
testbenches ``unit/cbuf``, ``unit/fetch_ecc``, ``unit/aligner/ecc_stale`` and
``unit/icache/ecc_pin``.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Cover point
     - Hit when
     - Hit by
   * - ``c_retry_correctable``
     - A bundle is retried for a correctable word of a packet that is not
       stale.
     - ``ecc_single``
   * - ``c_retry_stale``
     - A bundle is retried for a word with an error in a stale packet.
     - ``ecc_stale``
   * - ``c_stale_in_a``
     - A row write or line clear meets a packet in its A cycle. Only a line
       clear can, because fetch wins the half in A.
     - ``inv_busy_clears``
   * - ``c_stale_in_l``, ``c_stale_in_fetch_buffer``
     - A row write or line clear meets a packet landing in L, or one held in
       the fetch buffer.
     - ``inv_busy_clears``, ``unit/aligner/ecc_stale``
   * - ``c_stale_in_x``
     - A row write or line clear meets the row of a packet that a bundle uses,
       in the bundle's first X cycle, so an entry made then is void.
     - ``inv_busy_clears``, ``unit/aligner/ecc_stale``
   * - ``c_cbuf_hit_lane0_tcm``, ``c_cbuf_hit_lane1_tcm``
     - The compare in A of lane 0 or lane 1 finds an entry of a TCM row.
     - ``ecc_single``
   * - ``c_cbuf_hit_lane0_way0``, ``c_cbuf_hit_lane0_way1``,
       ``c_cbuf_hit_lane1_way0``, ``c_cbuf_hit_lane1_way1``
     - The compare in A of lane 0 or lane 1 finds an entry of cache way 0 or
       way 1.
     - ``ecc_stuck`` (lane 0, both ways), ``ecc_single`` (lane 1, way 0),
       ``unit/cbuf/random`` (all four)
   * - ``c_cbuf_writeback_dropped``
     - An entry leaves before its write-back, because another unit wrote or
       cleared its row or a new entry replaced it.
     - ``ecc_other_word``, ``ecc_stale``
   * - ``c_scrub_writeback_dropped``
     - A scrub write-back is dropped for a write or clear of its row since the
       read, or for an entry of the row.
     - ``scrub_drop``, ``scrub_drop_fill``
   * - ``c_refill_locked_way``
     - A line is installed into a locked way, which only a pinned line is.
     - ``ecc_double``, ``unit/icache/ecc_pin``

Dictionary swap in operation
============================

The reference model keeps both banks, applies ``DICT``, ``DICT_ALT`` and ``DICT_CTRL``
writes with their error rules, and exchanges the banks at the first execute redirect
sampled in or after the cycle of the arming write. It is a transaction-level model, so
the testbench tells it when things happen: the test tasks report each dictionary access
with its access cycle, and the decode model reports every redirect it samples outside
reset. Both use the decode model's cycle count. The model makes the exchange as soon as
it knows both cycles, which is always before the first bundle of the new path is
delivered, and it answers a read from before the exchange from the other bank. A reset
disarms the swap and, when it starts in the exchange cycle or before, undoes the
exchange. Expected responses, read data and every expanded slot come from the model.
The TCM-only timing model is unchanged.

Most tests arm the swap at a planned cycle and add an interrupt redirect at a chosen
distance from it, so the distance covers every value the test asks for. Other redirects
(mispredicts, faults, re-executes) may come first, and then the model swaps there.

.. list-table::
   :header-rows: 1
   :widths: 22 66 12

   * - Test
     - Cover points
     - Status
   * - ``dict_swap_random``
     - Random programs with 60% compressed slots, mispredicts, interrupts,
       re-executes, faults and wait bundles. Eighty swaps, each after a few
       random ``DICT_ALT`` writes: the redirect from zero to eight cycles after
       the arming write, and every tenth swap the firmware sequence with its
       ``PENDING`` poll. Both windows are read around each swap and in full at
       the end. Reports whether D was empty, stalled or ready at each swapping
       redirect. Full and no-keystream builds, two seeds each.
     - written
   * - ``dict_swap_order``
     - DR-20, see above. Reports how many redirects came before the arming
       write, in its cycle and after it.
     - written
   * - ``dict_alt_live``
     - Back-to-back ``DICT_ALT`` writes, with a cycle left out now and then so
       access phases fall in both parities, during ordinary fetch, through
       the capture and replay of buffered and nested loops, while parked on a
       wait bundle and while the Q-Channel is stopped. The stream must match
       the model, which does not change the active bank, and a swap after each
       phase must bring in the written words.
     - written
   * - ``dict_swap_loops``
     - Swaps at interrupt redirects inside a buffered loop in replay, an
       unbuffered loop and a loop too long for the buffer, and a nest, and at
       re-execute redirects in the same places. Checks the FTG's loop
       predictions afterwards.
     - written
   * - ``dict_access``
     - Held after reset and stopped: ``DICT_STATUS`` write, partial strobes on
       ``DICT``, ``DICT_ALT`` and ``DICT_CTRL``, and 0 written to ``SWAP``.
       With a swap armed and no redirect, writes to ``DICT`` (in the allowed
       state), ``DICT_ALT`` and ``SWAP`` are refused and reads allowed, then
       the boot redirect exchanges. Each kind of write completing from the
       cycle before the redirect to the cycle after the exchange, and
       ``PENDING`` and both windows read with setup phases from t-1 to t+2.
       ``DICT`` written again once parked and stopped. Without the
       decompressor (``nodecomp``) the removed unit's rule in
       every state.
     - written
   * - ``dict_reset``
     - A reset with a swap pending and no redirect, a reset starting in the
       exchange cycle t+1 and one in t+2, each with ``PENDING`` and both
       windows read after it and the program run again, and a ``DICT_STATUS``
       read and an arming write whose setup phase is the first cycle after a
       reset. Reports whether each exchange was kept.
     - written
   * - ``dict_targets``
     - ``throughput``, ``redirect_latency``, ``wake`` and
       ``loop_zero_overhead`` with background traffic from the boot of each
       phase on: ``DICT_ALT`` writes and reads, arming writes and
       ``DICT_STATUS`` reads. Swaps are exchanged at whatever redirects the
       phase makes. The phases check and print their figures as in the
       released tests.
     - written
   * - ``dict_static``
     - Three ``static_timing`` phases (decode ready, backpressure with
       interrupts, a static region) with the same background traffic, every
       bundle's cycle from the timing model. Full and TCM-only builds.
     - written

The cover points below are bound to the ports of ``gsi_ifu`` by
``dv/coverage/gsi_dict_port_cover.sv``, which follows the swap from the APB and redirect
ports.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Hit when
   * - ``c_swap_armed``
     - A write of 1 to ``SWAP`` completes without an error.
   * - ``c_swap_exchange``
     - The cycle after the first redirect from the arming cycle on, at whose
       end the banks are exchanged.
   * - ``c_swap_redirect_in_arm_cycle``, ``c_swap_redirect_before_arm``
     - A redirect in the access cycle of the arming write, and one in the
       cycle before it with no swap pending.
   * - ``c_swap_redirect_d_stalled``
     - The redirect that triggers a swap comes while decode holds off a
       bundle in D.
   * - ``c_swap_refused_dict``, ``c_swap_refused_dict_alt``,
       ``c_swap_refused_swap``
     - A write to ``DICT``, to ``DICT_ALT`` or of 1 to ``SWAP`` gets an error
       while a swap is pending.
   * - ``c_swap_refused_in_exchange_cycle``
     - A ``DICT_ALT`` or ``SWAP`` write gets an error in the exchange cycle.
   * - ``c_dict_alt_write_replay``, ``c_dict_alt_write_stopped``
     - A ``DICT_ALT`` write is accepted while the loop buffer replays, and
       while the Q-Channel is stopped.
   * - ``c_swap_reset_pending``, ``c_swap_reset_exchange_cycle``
     - A reset starts while a swap is armed, and in the exchange cycle.

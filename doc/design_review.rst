=============
Design review
=============

The architecture was reviewed before design work began by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they could
show with a failing case. A second review covered the loop, interrupt and sleep rules
that the specification adds, and a third covered the built main fetch path. Each
fault of these reviews is fixed in the specification. The review of release 1.0 also found
points in the code and the flow, and a reading of the RTL found two faults of the RTL.
Each is fixed where it was found.

The covering column names the test in the test list. The status column records what
was run with ``make test``, ``make elab`` and ``make synth``.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-1
     - A block that starts in the last packet of a 4 KiB page used the first
       page's region for both packets. The second page's line was decrypted
       with the wrong key and nonce, recorded under the wrong key slot, and a
       region or key fault was missed.
     - high
     - Region attributes are looked up per packet. A bundle takes the mode of
       its first parcel, and a fill takes the attributes of its own line.
     - ``xip_region_boundary``, and the page-boundary phases of
       ``static_timing`` and ``random_dynamic``
     - All pass (``make test``).
   * - DR-2
     - A zeroize killed the keystream of a fill while ``RREADY`` held its beat,
       so the R channel hung and quiesce was never accepted. A prefetch beat
       held off by ``RREADY`` also delayed a demand miss by five cycles.
     - high
     - ``RREADY`` stays high, beats wait in per-read ciphertext buffers, and
       keystream entries are pending, ready or killed. Killed beats are
       accepted, dropped and faulted, and their line is not installed.
     - ``xip_zeroize``, ``xip_decrypt_latency``, ``unit/xfetch``
       (zeroize at every cycle around a read, then quiesce)
     - All pass (``make test``).
   * - DR-3
     - A wait-for-frame bundle at the end of a loop parked on the fall-through
       block, so the wake resumed after the loop with iterations lost.
     - high
     - The front end parks on the wait bundle's predicted successor, and in
       replay the replay sequencer holds. Wake to bundle is three cycles in
       both cases.
     - ``wake``, ``loop_wait``
     - Both pass with three cycles from fetch and from replay (``make test``).
   * - DR-4
     - The FTG loop predictor was not restored on a redirect or partial flush,
       so it predicted an exit too early after a mispredicted branch inside a
       loop run from fetch. A buffered loop whose capture was dropped was
       never handed to it.
     - high
     - The FTG loop predictor is checkpointed in every FTQ and in-flight entry
       and restored on every flush and redirect. Levels left by a dropped
       capture are loaded into it, and an assertion compares it with the loop
       stack at every delivered loop end.
     - ``loop_fetch_restore``, ``loop_static``, ``loop_redirect``
     - All pass (``make test``). A setup of a from-fetch loop raises a
       correction to the loop start, so the FTG never has to be caught up
       behind a loop end it has passed.
   * - DR-5
     - A faulted bundle at a loop end counted the loop down, and its retry
       counted it again. A redirect with nothing unresolved, as during sleep,
       had no entry to restore from.
     - high
     - A faulted bundle changes no state. In-flight entries hold the state
       before their bundle, a redirect says whether its bundle runs again, and
       a redirect with nothing unresolved keeps the live state.
     - ``wake_interrupt`` (interrupt while parked, with and without bundles
       unresolved), ``random_dynamic`` (re-execute redirects),
       ``loop_fault_retry``
     - All pass (``make test``). A redirect with nothing unresolved now
       restores the oldest undelivered checkpoint (see the third table).
   * - DR-6
     - A taken bundle whose target lay in the second packet of an aligned
       32-byte block and ran into the next block cost two bubbles, because the
       lookup of the next packet came a cycle late.
     - high
     - A fetch block is the 32-byte window that starts at the target's
       packet, and the fetch and the BTB lookup cover the same two packets.
     - ``btb_bubble``, ``btb_cold_target``
     - Both pass with one bubble for all 64 pairs of exit and target offset
       (``make test``).
   * - DR-7
     - With three loops sharing one end, the two inner ones at count one
       popped and the outer one was never checked, so its loop-back was lost
       and the next setup faulted on a fourth level.
     - high
     - All three levels are checked in one cycle. Matching levels at count one
       pop from the innermost outward, and the first matching level above one
       loops back.
     - ``loop_shared_end``
     - Passes (``make test``).
   * - DR-8
     - A taken branch from the TCM into a cache hit cost two bubbles with an
       empty FTQ and one with a full one, because a cache hit took a cycle
       longer than a TCM read.
     - high
     - Both ways' data macros are read in A while the flop tags are compared,
       and the way is selected in L.
     - ``xip_cache_timing``
     - Passes with four cycles to the first bundle and one bubble per taken
       branch, FTQ empty and full (``make test``).
   * - DR-9
     - After a wait bundle the whole IFU was quiesced, so a wake had to wait
       for the Q-Channel exit through the synchronizer and took six cycles or
       more.
     - high
     - The Q-Channel covers the AXI master only. Dictionary and region writes
       need the stopped state and held delivery.
     - ``wake`` (Q-Channel running), ``quiesce_wake`` (stopped, after dictionary
       and region writes), ``xip_quiesce_wake`` (fills outstanding at the
       request), ``quiesce_replay``
     - All pass with three cycles (``make test``).
   * - DR-10
     - With four packets and a credit from registered state, 18-byte bundles
       arrived at 16 bytes a cycle, a bubble every nine cycles. A credit using
       the current cut made a 2.25 ns path from the SRAM to the TCM enable.
     - high
     - The fetch reads one or two packets a cycle, as many as were free at the
       start of the cycle. The aligner frees at most two, so at least two
       packets are always held or in flight.
     - ``throughput``. The timing of the credit path from ``make synth``.
     - ``throughput`` passes at one bundle a cycle. ``make synth`` meets the
       clock (+68.1 ps worst slack) with the credit from registered state.
   * - DR-11
     - The in-flight queue, cache tags and dictionary are over 4,096 bits and
       need several accesses a cycle, which a single-port macro cannot give.
     - medium
     - Only single-port arrays over 4,096 bits map to macros. Multi-port
       arrays stay in flops, and the BTB is 1R1W.
     - ``make elab``, memory mapping report of ``make synth``
     - ``make elab`` passes. ``make synth`` maps the TCM to 32 macros, the cache
       data to 4 and the loop buffer to 1, and keeps the in-flight queue,
       dictionary, cache tags and BTB in flops.

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Rule now in the specification
     - Covered by
     - Status
   * - R2-1
     - A taken branch that leaves a loop body early left the loop's level on
       the stack. A later bundle at that address looped back into the dead
       loop, and the next setup faulted on a fourth level.
     - high
     - A taken transfer pops ``loop_pop`` levels (header bits 13:12). A
       mispredicted transfer is recomputed from its resolved direction.
     - ``loop_pop``
     - Passes (``make test``).
   * - R2-2
     - A branch whose bundle ends a loop body asks for both the loop-back and
       its own target, and the loop stack, replay and FTG disagreed on which
       one applies.
     - medium
     - A control transfer or loop setup whose last parcel is the last body
       parcel of an active loop is a loop fault.
     - ``loop_fault``
     - Passes (``make test``).
   * - R2-3
     - An interrupt inside a loop left the loop stack live, so the handler
       matched the interrupted loop's end or ran out of levels, and the
       interrupted loop was lost on return.
     - high
     - An interrupt entry saves the loop stack on ``o_loop_stack`` and clears
       it. An interrupt return loads ``i_exe_loop_stack`` and drops the
       capture.
     - ``loop_interrupt``
     - Passes (``make test``).
   * - R2-4
     - A wake that arrived before the wait bundle reached predecode was lost,
       and the core slept until the next frame. A wait bundle dropped by a
       redirect after it used a wake lost that wake too.
     - high
     - ``i_wake`` is latched when the front end is not parked. A wait bundle
       uses the latch, and a redirect that drops it sets the latch again.
     - ``wake`` (latched wake, and a redirect that drops the wait bundle that
       used it), ``static_timing`` (random redirects over parked wait bundles)
     - Both pass (``make test``).
   * - R2-5
     - A dictionary write while parked in replay left bundles expanded with
       the old dictionary in the loop buffer, and replay delivered them after
       the wake.
     - high
     - A dictionary or region write while a capture is held drops it. The
       successor block is loaded into T so the wake still takes three cycles,
       and the loop is captured again from fetch.
     - ``loop_dict_write``
     - Passes (``make test``).
   * - R2-6
     - After a redirect inside a buffered loop the capture was gone and the
       loop ran from fetch to its end, so a loop that resumed after an
       interrupt lost its zero-overhead timing.
     - medium
     - The buffered flag stays in the loop stack. After a redirect a buffered
       level starts a new capture at its next loop-back and replays from the
       iteration after.
     - ``loop_redirect``
     - Passes (``make test``).

Review of the main fetch path
=============================

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R3-1
     - Code calls a routine, and the call's block has been predicted but its
       bundles still wait in the front end. With every delivered bundle
       resolved the core takes an interrupt, and the redirect kept the FTG's
       live return stack and history, so returns after the handler were
       mispredicted on every such interrupt.
     - medium
     - A redirect with nothing unresolved restores the checkpoint of the
       oldest bundle not yet delivered (D, else X, else the oldest block in the
       fetch buffer or FTQ), and keeps the live state only when the front end
       holds nothing. The FTG also keeps a copy of the return stack as
       resolved and restores it on every execute redirect, because a
       run-ahead pop, pop, push overwrites the entry below the checkpointed
       top.
     - ``interrupt_returns``
     - Passes with no mispredicted return (``make test``).
   * - R3-2
     - The specification gave a bundle the mode of its first parcel, but the
       RTL applied static mode to BTB candidates by the exit parcel's packet,
       so a bundle crossing from a static page into a dynamic one could be
       predicted by the BTB.
     - medium
     - The RTL follows the first-parcel rule. A BTB entry records whether its
       bundle starts in the packet before its exit parcel, and the mode of
       that packet decides.
     - page-boundary phases of ``static_timing`` and ``random_dynamic``
     - All rows pass (``make test``).
   * - R3-3
     - The loop rules of the second review were written into the
       specification before loop control existed.
     - high
     - Loop control, the loop buffer and the FTG loop predictor implement
       them.
     - ``loop_pop``, ``loop_fault``, ``loop_interrupt``, ``loop_dict_write``,
       ``loop_redirect``
     - All pass (``make test``).
   * - R3-4
     - The layout configuration with 8 KiB TCM banks ran only in the TCM's own
       testbench.
     - low
     - The top-level tests run it as the build list ``full8k``.
     - ``smoke``, ``throughput``, ``redirect_latency``, ``static_timing``,
       ``random_dynamic``, ``regs`` on ``full8k``
     - All pass (``make test``).

Review of loops, the cache and the external path
================================================

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R4-1
     - A sleep bundle is predecoded while a prefetch read is allocated but
       waits behind a demand read that ``ARREADY`` holds, or behind the
       four-cycle spacing of encrypted reads. The prefetcher stopped offering
       lines, but the cache still presented the allocated read after the
       park, so the bus was used while the core slept. A read waiting at a
       Q-Channel request was presented after the exit, and a read of a
       zeroized slot could still be presented and then killed.
     - medium
     - The park is registered into a stop from the cycle after the
       correction. From then on the cache drops every prefetch read that the
       external port is not holding on AR, and frees its buffer and ID. A
       held read stays until ``ARREADY``. A Q-Channel request drops the same
       reads from the first cycle with the synchronized request low, except a
       read that a lookup has joined. A zeroize drops the unpresented prefetch
       reads of its slot from the cycle after the write and completes them
       with the key fault. The prefetcher forgets its line while stopped. The
       stop cycles are given under Prefetch in the specification.
     - ``prefetch_stop_*`` (top level, written from the specification), unit
       ``icache/prefetch_stop`` and ``icache/prefetch``, assertions in the
       cache, the prefetcher and the external path
     - Unit tests and all 266 top-level tests pass (``make test``), and the
       planted faults of these units are all killed or proved equivalent
       (``make mutants``). The ``prefetch_stop_*`` tests were not run here.
   * - R4-2
     - A wait bundle right after a buffered loop parks the FTG from X before
       the replay starts. A wake during the replay released that park at
       once, so the park had not used the latch, and a redirect that then
       dropped the wait bundle left the latch clear. When the core comes back
       to the bundle it waits for a wake that has already been taken, which is
       a hang. The bundle's record of parks also went in ahead of the replayed
       wait bundles delivered before it, so resolving one of those removed the
       wrong record. A bench of the FTG alone, driven with this sequence,
       showed the latch clear after the redirect.
     - high
     - The specification says that the park of such a wait bundle begins when
       it is presented after the replay. The loop unit marks the park, and the
       FTG latches every wake until then. The park then takes the latched
       wake and joins the record in delivery order, so a redirect gives the
       wake back. Delivery is not reported held before the park begins. This
       also keeps a fetched wait bundle at the end of a first iteration from
       waiting on the fall-through's park (found by reading, not tested on
       its own).
     - ``unit/ftg/replay_wake`` (48 cases: latch set before or not, wake
       before the replay, in each of its last three cycles, in the park's
       first cycle or never, redirect in the last replay cycle or in each of
       the park's first three cycles), deferred parks in
       ``unit/ftg/random``, and the top-level ``wake_after_replay`` tests
     - The unit tests pass (``make test``). The top-level tests were not
       run here.
   * - R4-3
     - ``CTRL.LBUF_EN`` was read live in X by predecode and the X-order loop
       copy and again at delivery. A write between a setup's X and D cycles
       made them disagree. With the setup corrected in X as a loop from fetch
       and delivered with ``LBUF_EN`` set, the loop unit started a capture
       and a replay while the FTG had already fetched the loop start, which
       repeats an iteration (found by reading). In the opposite order the
       setup cost a loop restart instead of its correction, so static timing
       depended on the write's cycle. A nested buffered setup replayed after
       ``LBUF_EN`` was cleared lost its replay start, and the replay went back
       to the start of the outer body.
     - high
     - The specification gives the rule under Loop buffer enable. Every bundle
       carries ``LBUF_EN`` from its cut cycle to D, and predecode, the
       X-order copy and the loop stack take a setup's choice from it. A
       replayed setup counts as buffered. A redirect reads ``LBUF_EN`` for the
       levels it restores, and a loop restart does not read it.
     - ``unit/loop/lbuf_live`` (``LBUF_EN`` changed at random during capture,
       replay and fetch, with interrupts, redirects, waits and configuration
       writes, the stream and loop stack checked against the architectural
       model), ``unit/ftg/random``, and the top-level ``lbuf_en_live`` tests
     - The unit tests pass (``make test``), and ``unit/loop/lbuf_live``
       fails when a replayed setup reads the live ``LBUF_EN``. The top-level
       tests were not run here.
   * - R4-4
     - In straight external code a prefetch buffer stayed busy until its
       line was installed, so the offer of L+2 waited and the fetch often
       reached that line first. Plaintext code with the first beat after 8
       cycles took 0.38 demand reads per line.
     - low
     - A prefetch ID takes its next read as soon as the port has freed it,
       while the previous line still waits in its buffer to be installed.
       Lookups join the queued read, and the port holds its beats until the
       line has left the buffer. Demand reads per line fall to 0.30
       (plaintext) and 0.32 (encrypted). Bytes per cycle stay at 5.3 with the
       first beat after 8 cycles and fall from 3.76 to 3.64 (plaintext) at 16
       cycles, because two prefetch IDs bound the reads in flight. Neither the
       line buffers nor the bus limit of 8 bytes a cycle is the limit.
     - ``xip_straight_rate`` (measures, no pass mark), unit
       ``icache/prefetch_next``, ``prefetch_ahead*`` (top level)
     - Figures as given (``make test``). The ``prefetch_ahead*`` tests were
       not run here. ``make synth`` missed 400 MHz by 129.8 ps on a path from
       the in-flight queue's training register into the BTB, outside the
       changed units.
   * - R4-5
     - The in-flight queue's ``o_restart_valid`` repeated ``i_exe_redirect``
       and the top sank it. The FTG's ``o_lookup`` repeated ``o_t_valid`` and
       the top read it only in an assertion.
     - low
     - Both outputs are removed. No other output of the FTG, BTB, gshare, FTG
       loop predictor, return stack, FTQ, in-flight queue, fetch side,
       aligner, predecode, TCM controller, decompressor, loop unit, loop stack
       or register block is left unused by the module above it. The loop
       stack's ``o_match`` is read only by an assertion in the loop unit and
       stays. Every output of the cache, the external port, the prefetcher,
       the keystream engine, the Q-Channel and the external path wrapper is
       read at the top or by the unit it feeds. ``o_qdeny`` is a constant,
       but it drives the top-level port.
     - ``make lint`` on the four builds, ``make elab``
     - Both pass.
   * - R4-6
     - The specification said under Staying two lines ahead that L+1 is
       always requested by the time the fetch looks up L, which leaves no
       demand miss in straight code, and in the next paragraph that the two
       prefetch IDs fall behind. A traced run of straight plaintext code with
       the first beat after 8 cycles showed a demand read about every third
       line. Each came where both prefetch IDs held the two lines before it
       and the fetch looked the line up no later than the first cycle in
       which one of those IDs could take it, so rule 3 gave it to a demand
       ID. No cycle was found in which a prefetch ID could take a read while
       a line was offered and not taken.
     - low
     - No RTL change. Giving the tie to the prefetch would not raise the
       rate, because the demand read is presented in the same cycle and
       leaves the prefetch ID free for the next line. The specification
       states when a line is a demand miss, with a rule that holds at the
       ports, and derives the rate of straight code (96 bytes every
       first-beat latency + 10 cycles) under Demand misses in straight code.
     - ``xip_straight_rate`` (measures, no pass mark), ``prefetch_ahead``
       (top level)
     - Traced in a run of ``prefetch_ahead`` (seed 5001). Its steady state
       took 5.43 bytes a cycle with the first beat after 8 cycles and 3.75
       after 16, against 5.33 and 3.69 derived for groups of three lines,
       and the groups of four account for the rest. The test still expects
       no demand miss and fails.
   * - R4-7
     - A lookup joined a prefetch read held back behind a read that
       ``ARREADY`` kept waiting, and a redirect then sent the core to TCM
       code. At a later Q-Channel request the read still counted as joined,
       so it was kept, ``o_qactive`` stayed high for the whole stopped period
       although nothing waited for it, and it was presented after the exit.
     - low
     - A redirect or a front-end correction ends every join of a prefetch
       read from the next cycle, and a lookup in the cycle of the restart,
       whose packets are dropped, joins nothing. A Q-Channel stop then drops
       the read like one that was never joined. Demand reads still wait for
       the exit.
     - Unit ``icache/prefetch_stop`` (restart before the request and while
       stopped), assertion ``a_restart_ends_join`` in the cache
     - Passes, and the unit test fails on the cache without the change.
   * - R4-8
     - After the merge of the queued prefetch reads with the cache
       assertions, ``a_install_complete_clean`` fired whenever a prefetch ID
       had its next read requested while its previous line was installed,
       which is the intended case.
     - low
     - The assertion now allows a request that belongs to the next read.
     - Unit ``icache/random*`` and ``icache/reset*``, ``xip_fetch.*``,
       ``xip_straight_rate``
     - These failed on the merged branch and pass with the change.
   * - R4-9
     - A wake taken in a parked cycle was lost when a redirect dropped the
       wait bundle. The record of parks marked only a park that used the
       latched wake, so the wait bundle delivered again (re-executed after an
       interrupt, or refetched after an older branch's redirect) parked again
       and waited for a wake that had already been taken. With a single wake
       event the core stayed parked for good.
     - high
     - The specification now gives the rule under Sleep and wake: a redirect
       that drops a wait bundle whose park has been released, by either kind
       of wake, sets the latch again. The FTG marks the youngest entry of its
       record of parks whenever its own park is released, and the loop unit
       reports every release of a replayed park (``o_loop_release``), also
       one in the cycle of a redirect before the wait bundle is delivered.
       Assertions ``a_release_recorded`` and ``a_released_redirect_returns``
       in the FTG check the mark and the wake given back.
     - ``unit/ftg/replay_wake`` (a wake in the first parked cycle of a
       deferred park, with a redirect in that cycle and in the two after it),
       ``unit/ftg/random``, ``wake_after_replay``
     - ``unit/ftg*`` and ``unit/loop*`` pass, and ``unit/ftg/replay_wake``
       fails on the FTG without the change in its three new cases. The
       top-level ``wake*``, ``loop_wait*`` and ``quiesce*`` tests pass except
       ``wake_after_replay`` (both builds) and ``wake_interrupt`` (both
       builds), and six ``static_timing`` seeds fail. All of them pass on the
       design before the change, and they expect the old rule: the timing
       model gives a wake back only for a park that used the latch, and
       ``wake_interrupt`` expects no wake latched after an interrupt in the
       cycle of a wake over an unresolved wait bundle. ``make lint`` and
       ``make elab`` pass.
   * - R4-10
     - A wait bundle at a loop end whose delivery takes a loop restart parks
       the FTG on the loop start. When a wake had already released the
       bundle's park (while the bundle waited for decode, or as the latched
       wake in the first parked cycle, which is the cycle of the delivery
       when decode is ready), the restart parked the FTG again with no wake
       left, and the core stayed parked until another wake. A replayed wait
       bundle that the loop unit released before or in the cycle of its
       delivery did the same. The park of such a restart had no record of its
       own and relied on the youngest one.
     - high
     - Every park now carries the record of its own wait bundle as a one-hot
       slot that moves with the record, and a release marks that record. A
       loop restart that parks takes the youngest record, which belongs to
       the wait bundle it delivers, and does not park when that record is
       marked released. Assertions ``a_held_park_unreleased``,
       ``a_release_recorded``, ``a_loop_release_recorded`` and
       ``a_slots_in_queue`` in the FTG check the rule, and the formal job
       ``ftg_wake`` proves them unbounded for every input sequence at the
       FTG's ports. It assumes that only a wait bundle with a record
       completes, that the record queue never overflows, and that the loop
       unit never releases a park the FTG holds after a loop restart. That
       the youngest record belongs to
       the delivered wait bundle is a property of the whole IFU and is not
       proved.
     - ``unit/ftg/restart_park``, ``loop_restart_wake`` (fetched and replayed
       wait bundles, a wake after the delivery, in its cycle, while it waits
       for decode and latched before the park), ``unit/ftg/random``,
       ``formal ftg_wake``
     - ``restart_park`` fails on the FTG before the change in every case
       whose wake came first, and ``loop_restart_wake`` hangs there. Both
       pass with the change. On copies, removing the check makes
       ``a_held_park_unreleased`` fire and ``ftg_wake`` fail, and marking the
       youngest record does the same for ``a_release_recorded``.
   * - R4-11
     - The FTG's park released in the cycle in which the loop unit records a
       replayed park marked the youngest record before the new one. When the
       loop unit had recorded another replayed park, not yet released, while
       the FTG was parked, that record was marked instead of the FTG's own.
       Once the FTG's wait bundle had completed, a redirect over the replayed
       ones gave back a wake that no park had taken, and until then the FTG's
       bundle had no mark of its own.
     - medium
     - The slot of R4-10. The FTG's release marks its own record and the
       loop unit's release marks the record of its replayed park, also in
       the same cycle. The order of records that fails was driven at the
       FTG's ports. It was not shown that the top level can produce it: the
       loop unit takes the wake whenever its wait window is open, so the FTG
       can then release only with its latched wake in its first parked cycle.
       This was argued and not proved.
     - ``unit/ftg/release_record``, ``unit/ftg/random``, ``formal ftg_wake``
       (every order of records at the FTG's ports)
     - ``release_record`` fails on the FTG before the change in the case of
       an older replayed record, a replayed park that is not released and
       the FTG's bundle completed before the redirect. It passes with the
       change.
   * - R4-12
     - The assertion ``a_next_wait_read`` of the loop unit failed in every
       cycle of a run started from unknown values without the simulator's
       random two-state start, until the rows it read had been written. The
       wait flags of the loop buffer rows have no reset, and the successor
       select also reads rows not captured yet, where its result is unused.
     - low
     - The wait flags are reset. The assertion is unchanged.
     - ``unit/loop/*`` and ``loop_restart_wake`` run from unknown values
       without the random start (by hand, not in CI)
     - No failure from unknown values. On copies, a wrong next row index and
       a wrong level for the loop start flags still make the assertion fire.
   * - R4-13
     - Two replayed wait bundles in a row, the first released while it
       waited for decode. The park of the second had begun, one cycle after
       the first was presented, but the loop unit kept one release flag and
       took no wake for the second, so a wake in that time went to the FTG's
       latch. When the second was presented, the latch and a wake in the
       same cycle were both used for its park, and a later wait bundle
       waited for a wake that had been taken (``wake_stress_body`` seed 6402).
       Without a wake in that cycle, the successor came one or two cycles
       late.
     - high
     - The loop unit keeps a second release flag for the replayed wait bundle
       after a released one. A wake while the first waits for decode
       releases the second and records its park with the FTG. The flag moves
       to the first place when the first is delivered. The specification
       states the order of two open parks under Wait bundles in replay.
     - ``wake_replay_pairs`` kind 0, ``wake_stress*``, assertions
       ``a_second_release_behind_first`` and ``a_release_kept``,
       ``formal loop_wake``
     - ``wake_replay_pairs`` fails on the loop unit before the change in
       each of its three kinds. ``wake_stress_body`` seeds 6301, 6402 and
       6506 and ``wake_stress`` seed 6002 pass with the change and the
       timing model fix of R4-16.
   * - R4-14
     - A replayed wait bundle delivered before its release, followed by a
       second replayed wait bundle. The first wake released the first one,
       but a wake while the replay passed its release gate went to the
       FTG's latch, because the loop unit took wakes only with its gate
       open. The second wait bundle then used the latch in its first
       presented cycle, and its successor came up to two cycles late.
     - medium
     - The gate keeps the wait flag of the bundle it releases, and a wake
       in the gate releases that bundle's park when it is a wait bundle.
     - ``wake_replay_pairs`` kind 1, ``formal loop_wake``
       (``a_wake_gate_unreleased``)
     - Kind 1 fails on the loop unit before the change, with a bundle
       presented later than the timing model gives, and passes with it.
   * - R4-15
     - A fetched wait bundle at a loop end in its first iteration, with a
       replayed wait bundle as loop start. While the FTG was parked on the
       loop end, the loop unit's wait window for the loop start took the
       wake, so the FTG stayed parked. A release of the loop start taken
       before the loop end was delivered was cleared at that delivery. After
       the FTG left its park, a wake while the replay waited for the FTG
       went to the latch (``wake_stress`` seeds 6001 and 6101 once R4-13 and
       R4-16 were fixed).
     - high
     - The loop unit leaves the wake to the FTG while the FTG holds the park
       of the fetched wait bundle in D, keeps a release of the loop start
       over that delivery, and takes a wake for the loop start while the
       replay follows the FTG out of its park.
     - ``wake_replay_pairs`` kind 2, ``wake_stress*``,
       ``wake_restart_fall_through``
     - Kind 2 fails on the loop unit before the change and passes with it.
       ``wake_restart_fall_through`` covers the loop restart whose
       fall-through is a wait bundle parked behind the held loop end. It was
       written after the change and has only been run on the changed RTL.
   * - R4-16
     - Under backpressure, the timing model began the park of a replayed
       wait bundle two cycles after its cut. The specification (Wait bundles
       in replay) begins it one cycle after the bundle before it is first
       presented, which is earlier when the bundle before it is a wait
       bundle that waited for decode. A wake in between was latched by the
       model and released the park up to two cycles late.
     - medium
     - The timing model begins the park at the first presentation of the
       bundle before it plus one, and a wake latched since then releases the
       park at its cut.
     - ``wake_stress*``, ``wake_replay_pairs``
     - Testbench only. With the loop unit fixed for R4-13 and the old
       model, ``wake_stress_body`` seed 6301 fails at cycle 32545 with the
       loop unit one cycle ahead of the model, and passes with the model
       fixed.
   * - R4-17
     - A direct transfer or loop setup whose target packet number has a
       long run of ones (address bits 21:11 nearly all ones) and an offset
       with many ones. The carry-select adders of predecode dropped a carry
       out of their middle section, so the correction named a wrong second
       or third packet (``target_second``, ``target_third``) and fetch read
       the wrong packets after the target. Found by a miter of the predecode
       unit against its rewritten form, not by a test.
     - high
     - The target sums are exact parallel-prefix sums, picked by the carry.
       The packets after an execute or loop restart's target are summed by
       the in-flight queue and the loop unit.
     - ``unit/predecode/target_sums``
     - 7,317 of 235,100 checked bundles are wrong on the old predecode, every
       one in ``target_second`` or ``target_third``, and none on the current
       one. The aligner unit tests pass on the old predecode, because their
       8 KiB memory never reaches those addresses.
   * - R4-18
     - A wait bundle that is the fall-through of a replay, reached with 16
       bundles unresolved after the last replayed bundle is delivered, and a
       wake latched during the replay. The in-flight limit keeps
       ``o_bundle_valid`` low, so the wait bundle is first presented later,
       but the FTG began the deferred park as soon as the replay hold ended.
       The latched wake released it there and the successor came up to two
       cycles early (``wake_stress`` seed 90031 on the nodecomp build).
     - medium
     - The FTG also defers the park while the in-flight queue is full
       (``i_limit_hold``), so the park begins at the first presentation. The
       specification says under Wait bundles in replay that the limit delays
       the park.
     - ``wake_limit_fall_through``, ``unit/ftg/replay_wake``,
       ``unit/ftg/random``, ``wake_stress`` seed 90031
     - ``wake_limit_fall_through`` (all three seeds), ``unit/ftg/replay_wake``
       and ``unit/ftg/random.1`` fail on the FTG before the change and pass
       with it. ``formal ftg_wake`` passes with the new input left free.
   * - R4-19
     - A wait-for-frame bundle in encrypted external code whose park is
       released by the latched wake in its first parked cycle
       (``loop_random`` seed 97005). The successor was looked up in that
       cycle and the next while the prefetch stop was still dropping reads
       not yet on AR, here a read of ID 3 that had just moved out of its
       queue. A lookup joined it, the read was dropped, and ID 3 then read
       line 0x1004A0, whose first word was delivered as the last slot of the
       bundle at 0x100478 without a fault. The stop also lasted one cycle
       past a release by the latch.
     - high
     - A lookup cannot join a prefetch read that the park stop drops in
       that cycle or, for a read that has just left its queue, in the next
       one, so its line misses and is read on demand. The mask is built
       from registered state only and stays off the tag compare. A read
       that has left its queue is dropped in the next cycle even when the
       stop has ended by then, and the stop ends after a release by the
       latched wake.
     - ``loop_random`` seed 97005, ``unit/icache/park_release``
     - Both fail on the design before the change, with the assertion
       ``a_park_stop_has_no_join``, and pass with it. The ``xip``,
       ``prefetch``, ``loop_random``, quiesce, wake and sleep tests, the
       cache and external port unit tests, the formal jobs ``xip_defer``,
       ``xip_ids`` and ``xip_install``, the seven cache mutants whose lines
       moved, ``make lint`` and ``make synth`` were run on the change. A
       read still held by ARREADY low can be joined in the release cycle.
       It goes on the bus as the specification keeps it, so the data is
       right, and ``a_park_stop_has_no_join`` now leaves such a read out
       (``unit/icache/park_release_held``).

Review of release 1.0
=====================

A review of release 1.0 read it as a design review would and reported these points.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R5-1
     - One redirect drops two wait bundles whose parks were both released.
       The one-bit wake latch is set only once, so if a park were then
       never released although a wake arrives, the core would hang.
     - high
     - The specification states that the latch is set once, that the first
       wait bundle is released by it when delivered again and that the
       second waits for the next wake. The design already did this, so no
       RTL changed. ``ftg_wake`` now proves the latch set and kept after
       such a redirect, the first park released by it and the next only by
       a wake.
     - ``wake_drop_pair``, ``unit/ftg/wake_pair``, ``formal ftg_wake``,
       ``formal ftg_wake_pair``
     - Pass.
   * - R5-2
     - A loop restart drops a fall-through wait bundle whose park was
       released. The specification implied, but did not state, that the
       wake is given back as after a redirect.
     - low
     - Stated in the specification. The design and the timing model
       already followed it.
     - ``wake_restart_fall_through``, the directed case in ``tb_model``
     - Pass.
   * - R5-3
     - The cache, loop control and FTG modules were well past about 600
       lines of logic, the size at which a module is split.
     - low
     - Each is split along its own seams, with the unit's top and ports
       unchanged. The splits moved synthesis to -9.5 ps, and five RTL
       changes on the worst paths brought it to +42.7 ps.
     - The whole suite, every formal job, ``make synth``, ``make pnr``
     - Pass.
   * - R5-4
     - On a two-core machine ``.ci/run`` took more than 106 minutes and was
       stopped, close to the 120 minutes that a CI run is given.
     - medium
     - The Verilator test of ``make test`` is built as the coverage build of
       the full configuration, so the two targets share it, and the layout
       build's tests are left out of coverage.
     - ``.ci/run`` under ``taskset -c 0,1``
     - Passed in 92 minutes on the final tree, above the aim of 90
       (``doc/verification.rst``).

A review of the plan for the later work, by a reviewer who had no part in it, found no
fault in its section on 128-bit PRESENT key slots. Its findings on ECC and scrubbing
come with that feature. The tests of the key slots are listed in the test plan.

Faults found by reading the RTL
===============================

A later reading of the fetch path and the cache found two faults that no test had
reached. Each is fixed in the RTL, and each test below failed
before its fix.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R6-1
     - A BTB false hit whose bundle runs into the predicted target's packet,
       and that packet carries a fault (bus error, no region, empty key
       slot). The aligner's stop flag is set by the faulted cut, the bundle
       is refetched instead of delivered, and only an execute redirect
       cleared the flag, so nothing was cut again.
     - hang
     - The refetch drop clears the stop flag as a redirect does. The
       specification now states the refetch and its cost.
     - ``unit/aligner/refetch_fault``, ``false_hit_fault``,
       ``false_hit_region``, ``false_hit_key``, ``false_hit_plain``
     - Pass.
   * - R6-2
     - An invalidate covers a prefetch read that waits behind a full line
       buffer and has been issued. When the read moves into its buffer,
       its wait bit was copied but never cleared, so ``INV_BUSY`` stayed
       set after the read's last beat, and software polling it could wait
       forever.
     - hang
     - The move clears the queued read's wait bit, and an assertion ties
       the bit to a queued read.
     - ``unit/icache/inv_next``, ``inv_busy_clears``
     - Pass.

Faults found by seed sweeps of the ECC tests
============================================

Sweeps of the aligner testbench's and the top-level tests' seeds, run on the tree with ECC,
found two faults of the fetch side's ECC decision that no listed seed had reached.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - S7-1
     - A BTB false hit whose bundle runs into a packet that does not follow
       its first one is cut from the wrong bytes and fetched again. The ECC
       decision still judged the second packet's words, so a correctable
       error there retried the bundle, entered a row it never used and kept
       the false BTB entry for one more pass.
     - cost
     - The decision leaves out the second packet of such a cut, taking the
       flag from the cut's registers, with an assertion that predecode
       refetches exactly these cuts.
     - ``unit/aligner/ecc_refetch`` (failed before on both simulators),
       ``unit/aligner/ecc_random``
     - Pass.
   * - S7-2
     - A correctable error in a bundle's header word changes its length as
       read. The retry enters the rows of that length, so a row the bundle
       does not use gets an entry and the next bundle comes 3 cycles early,
       or a row it uses is missed and a second retry follows.
     - cost
     - The rows are worked out at the cut. The length code as read and its
       six single-bit flips each give a beat mask, the header word's
       syndrome picks one, and the mask is registered beside the cut. The
       next packet's row is entered only when the aligner holds that packet
       and it follows the first one. Otherwise a second retry enters it,
       as the specification gives.
     - ``ecc_static_random`` seed 611812, ``unit/fetch_ecc/header_length``,
       ``formal ecc_version``
     - Pass.

Review of the ECC and scrubbing plan
====================================

The review of the plan for the later work found five faults in its section on ECC and
scrubbing. Each is fixed in the architecture before any of it was built, and the
specification's section on ECC and scrubbing gives the rules.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-12
     - A stuck check bit in a word. The retry took the corrected data from
       the correction buffer but the stored check bits from the macro, so
       the syndrome was nonzero again and the bundle was retried forever. A
       stuck data bit looped the same way once the entry left at its own
       write-back.
     - hang
     - An entry is a whole row with fresh check bits, a fetch of a row that
       has an entry takes the entry's row and decodes clean, and an entry
       stays after its write-back. It leaves only when it is replaced, when
       another unit writes its row or when its line is invalidated.
     - ``ecc_stuck`` (stuck data and check bits in every TCM bank and half
       and every cache way and half), ``formal ecc_cbuf``
     - Pass (``make test``, ``make formal``).
   * - DR-13
     - An entry held one word, but the macros have no write mask, so its
       write-back overwrote the other word of the row. A loader write to
       the other word between the read and the write-back was undone.
     - data corruption
     - Entries and write-backs are whole rows, written in one cycle, and a
       loader write to the row removes the entry in its own cycle.
     - ``ecc_other_word`` (the loader's write swept around the write-back;
       a waiting loader row write holds the write-back off, so the runs are
       told apart by which of the two wrote first)
     - Pass (``make test``).
   * - DR-14
     - A wrong-path fetch read row R of the bank being loaded, the loader
       wrote R a cycle later, and the bundle then reached X and created an
       entry from the old word, whose write-back sealed old code over the
       new one.
     - data corruption
     - Every TCM and cache row write and every line invalidation is compared
       with the rows held in A, L, X and the fetch buffer and marks them
       stale. A stale packet creates no entry, and its retry reads afresh.
     - ``ecc_stale`` (loader writes in every cycle from the row's read to
       the bundle's X cycle, right and wrong path, and a same-set fill in
       the cache), ``unit/aligner/ecc_stale``, ``formal ecc_version`` (row
       versions against any writes and clears), the assertions
       ``a_entry_current`` and ``a_writeback_current``
     - Pass (``make test``, ``make formal``).
   * - DR-15
     - After power-up the rows held random check bits and most words decoded
       as uncorrectable, so a partial-strobe loader write was refused with
       ``SLVERR`` and the image had holes.
     - data corruption
     - The TCM is initialized by hardware after every reset, 2,048 cycles
       (256 with 8 KiB banks), while the loader and TCM fetch wait.
       ``ECC_CTRL.INIT`` repeats it.
     - ``ecc_init_partial`` (random macro contents, partial-strobe bursts
       from the release cycle, in the full, TCM-only and 8 KiB-bank
       builds), ``ecc_regs``, ``unit/tcm``
     - Pass (``make test``).
   * - DR-16
     - The scrubber used the free cycles of a loop replay, when the
       requirements keep the TCM and the cache idle.
     - missed requirement
     - The scrubber and the correction buffer's write-backs hold while the
       loop buffer replays, and the scrubber goes on from the same row
       after the loop.
     - ``scrub_replay`` (no TCM or cache macro enabled in any replay cycle,
       the pass completes after the loop), the assertion ``a_replay_idle``,
       ``formal scrub_writeback``
     - Pass (``make test``, ``make formal``).

Review of the dictionary swap plan
==================================

The review of the plan for the later work found two faults in its section on the
dictionary swap. Each is fixed in the architecture before any of it was built, and the
specification's section on the dictionary swap gives the rules.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-20
     - The core resolves the store that arms the swap before its APB write
       completes, and resolves the synchronizing bundle with its redirect in
       the next cycle. The redirect comes before the arming write and swaps
       nothing, so code compressed for the new dictionary is expanded with
       the old words, and the swap fires at some later redirect.
     - data corruption
     - Firmware reads ``DICT_STATUS`` until ``PENDING`` is set before it
       executes the synchronizing bundle, and the specification states the
       sequence. The swap is triggered by the first redirect sampled in or
       after the cycle in which the arming write completes.
     - ``dict_swap_order`` (the arming write delayed on APB against
       redirects in every cycle around its completion, the stream compared
       with the model)
     - Pass (``make test``).
   * - DR-21
     - Exchanging the banks in the cycle in which the redirect is sampled
       makes the late ``i_exe_redirect`` the load enable of 16,384 flops,
       which the rule for that input forbids and the clock cannot take.
     - timing
     - The redirect is registered, and the banks are exchanged at the end of
       the next cycle, when no expansion that can be delivered sees them.
       ``PENDING`` and the write errors hold until the exchange.
     - ``make synth`` with no path from ``i_exe_redirect`` to a dictionary
       flop; ``dict_swap_random``, ``dict_swap_order`` and
       ``dict_swap_loops`` (swaps at redirects with bundles in every stage),
       with the assertions that X is empty in the exchange cycle and the
       cycle after it
     - Pass (``make test``; ``make synth`` reports 12,019 endpoints of
       ``i_exe_redirect``, none of them a dictionary flop, and fails if one
       is).

Faults found in the laid-out design
===================================

Reading the RTL and the layout flow of the laid-out design found three faults against the
specification and one in the port budgets of the unit layouts, which the layout of the whole
design has since replaced.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 27 20 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - S8-1
     - A demand miss of an encrypted line waits for the four-cycle spacing
       of encrypted reads, and a ``KEY_ZEROIZE`` of its slot comes in that
       wait. The request stays shown and goes on the bus when the spacing
       ends, under an empty slot.
     - protocol
     - A killed request of either kind leaves the external port unless the
       port holds it on AR, and its beats complete with the key fault.
     - ``xip_zeroize_spacing``, ``unit/icache/zeroize_shown`` (both failed
       before the fix)
     - Pass (``make test``).
   * - S8-2
     - Region 0 covers the page 0xFFFF_F000 with prefetch on. With L at
       0xFFFF_FFC0 the legal offer of 0xFFFF_FFE0 fails the prefetcher's
       offer-window assertion, because L+2 wraps to line 0.
     - check
     - The assertion compares the difference of the two line addresses.
       The other address checks and proofs were read for the same wrap.
     - ``prefetch_page_top``, ``unit/icache/prefetch_top`` (both failed
       before the fix)
     - Pass (``make test``).
   * - S8-3
     - A correctable header error that changes the length (the directed
       case of S7-2 at the ports): B is presented in t+14 after two
       retries instead of t+11 after one.
     - cost
     - As S7-2.
     - ``ecc_header_length`` (failed before the fix)
     - Pass (``make test``).
   * - S8-4
     - The unit budgets gave each end of a crossing between units its whole
       slack, so two layouts that each pass could together miss the period
       (the cache's ``o_clear_valid[1]`` with 580 ps beyond the pin and the
       fetch unit's ``i_cache_clear_valid[1]`` arriving at 1,515 ps allowed
       2,905 ps against 2,500).
     - timing
     - The whole design is laid out in one run with the top-level
       constraints, so no layout takes a unit's budget alone.
     - ``make pnr``, which now lays out the whole design with the
       top-level constraints, so every crossing is timed end to end
     - Closed. The budgets fitted every crossing, but six unit layouts
       missed setup or hold with them. The whole-design layout has no unit
       budgets and meets setup and hold at both corners (README).

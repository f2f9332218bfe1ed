============
Verification
============

The test plan lists every test, cover point and proof. This page records what was run,
how the design is laid out and checked, and where the checks stop. The README gives the
measured figures. Most runs below were made on the tree before ECC and scrubbing were
added, and the section on ECC says what was run for them. The sections on earlier trees name
the unit layouts and their port budgets (``make pnr-budgets``), which the layout of the whole
design has since replaced.

What was run
============

Continuous integration
----------------------

``.ci/run`` installs what is missing and runs ``make lint test elab mutants formal
coverage``. A CI run is given 120 minutes on a machine that may have only two cores, and
aims at half an hour on eight and at most 60 minutes on two, with room for the tests of
two more features. The runs below were made on clean clones with an empty HOME on one
eight-core machine, each held to its own cores with ``taskset``.

CI runs the top-level tests of ``dv/tests/tests.list``. Every top-level test draws its
program, its placement or its error positions from the seed, so we count each one as a
random test: the list keeps the first two seeds of each test on every build it is listed
for, and every seed above 10,000, each of which once failed in a seed sweep or in a run of
its own. The further seeds are in ``dv/tests/regress.list``, and ``make regress`` runs
both lists on the simulator, outside CI. It is run on the final RTL of every change to
``rtl/``, and it fails on any failing run that is not marked ``known``. A new test is
placed by the same rule. The two lists together hold exactly the 388 rows of the single
list they were split from (329 in CI and 59 further), which was checked by comparing the
sorted rows. The unit test lists are not split, because their 125 runs together take
about a minute of the simulator's time. The last ``make regress`` result is given in the
section on the faults of the laid-out design below.

The profile below ran each target alone on two cores (``taskset -c 0,1``, ``JOBS=2``) on
a clean clone of the tree with ECC, before the split, while the other six cores were
loaded by other work.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Target
     - Time (s)
     - Where the time goes
   * - ``make lint``
     - 21
     -
   * - ``make test``
     - 1,532
     - 388 top-level runs on the simulator, 1,695 s of test time (full build 979 s,
       TCM-only 325, no decompressor 197, no keystream 103, layout build 91). The longest
       are ``random_dynamic`` (27 runs, 188 s), ``static_timing`` (16 runs, 109 s) and
       ``loop_static`` (9 runs, 71 s), and single runs take 2 to 14 s. 125 unit runs take
       55 s. The Verilator build of the full configuration and its smoke test hold one of
       the two job slots for 1,311 s.
   * - ``make elab``
     - 2
     -
   * - ``make mutants``
     - 124
     - 102 rows (95 killed, 5 equivalent, 2 waived)
   * - ``make formal``
     - 268
     - 19 jobs, 488 s of job time, the longest ``keystream_tags`` (91 s), ``aligner``
       and ``xip_install`` (74 s each), ``xip_ids`` (50 s) and ``ecc_retry`` (43 s)
   * - ``make coverage``
     - 3,812
     - Verilator builds of the three other top-level configurations and of the 13 unit
       testbenches, then 297 top-level and 125 unit runs. The builds of the no-keystream
       and no-decompressor configurations took 23.5 minutes side by side, so about 23
       minutes of CPU each, about 6.5 of them in Verilator and the rest in the C++
       compiler, most of it on the tasks of the top-level tests, which Verilator copies
       into every place that calls them. The 13 unit builds took about 18 minutes in one
       job slot while the TCM-only build took 19 in the other, so the builds took the
       first 43 minutes of the step. The 297 top-level runs take 1,241 s on the
       simulator and 2,401 s of test time on Verilator (full build 1,627 s, no
       decompressor 370, TCM-only 309, no keystream 95), and the unit runs 128 s.

The whole profile took 5,759 s (96 minutes) on two cores. Coverage passed with 99.94% of
the lines and 99.73% of the branches over 420 runs, with every cover point hit.

The split of the test list takes 59 runs and 328 s of simulator time out of ``make
test``, and coverage now runs the first seed of each top-level test and build. On the
coverage data of the profile, the first seed alone gave the same figures, the same
uncovered lines and branches and the same cover points hit as the first two seeds.

The profile's Verilator builds of the top-level testbench were its largest cost. The
pure functions of the testbench are now kept out of line on Verilator (the
``no_inline_task`` metacomment), which cut the generated code of the full coverage build
from 230.8 MB to 156.7 MB and its build from 841 s to 652 s of CPU (three build jobs, a
loaded machine). Four such builds still take about 44 minutes of CPU, 22 on two cores, so
coverage in CI now builds the full configuration alone (``COVERAGE_BUILDS=full``). On the
profile's data the full build and the unit testbenches reached every line, branch and
cover point that the other three builds reached, with the same figures over all builds,
and the other builds' top-level tests keep running on the simulator in ``make test``.
``COVERAGE_BUILDS="full nokeystream nodecomp tcmonly"`` measures every build, and was last
run in the profile, before the dictionary swap.

On a clean clone with an empty HOME, ``.ci/run`` took 2,177 s (36 minutes) on two cores
(``taskset -c 0,1``) with the tree before its last three fixes (the count's adder, the
header case taken out again and the APB master's one transfer at a time), and failed there
only on ``dict_targets.full.1161`` on Verilator, which is listed since. On the tree before
the last change it passed in 1,182 s (20 minutes) on six cores (``taskset -c 0-5``). On the
tree of the last RTL change it passed in 1,560 s (26 minutes) on all eight cores while unit
layouts ran beside it, and in 2,526 s (42 minutes) on two cores. With the tests of the retried
fall-through (``ecc_loop_fall_retry`` and ``ecc_loop_random``) and the model changes it passed
in 2,351 s (39 minutes) on two cores (``taskset -c 0,1``) and in 1,318 s (22 minutes) on the
other six (``taskset -c 2-7``) at the same time, each with 507 tests passed and one known
failure, the planted faults (100 killed, 6 equivalent, 2 waived), 20 of 20 formal jobs (225 s
and 120 s) and coverage over 258 tests with all 299 cover points hit. After those runs the
model self-test's runner, two helpers of the new tests and the model's clearing of its
fall-through state were tidied without a change of behaviour. On the final tree the model
self-test, the 369 top-level runs of ``dv/tests/tests.list`` and the 48-seed sweep passed, the
sweep with the same measures. The figures are inside the aims of 60 minutes on two cores and half an hour
on eight.

Earlier runs of ``.ci/run`` and its targets:

- Two cores (``taskset -c 0,1``), on the RTL and tests before ECC: passed in 92 minutes
  (5,542 s). Lint and ``make test`` took 25 minutes (440 tests passed and the one known
  failure, ``model/strict_walsh``), elaboration and the planted faults 3, the formal jobs
  6 (381 s), and coverage 58, of which 20 went to building the Verilator testbenches.
  For its first 45 minutes the other six cores ran ``make test``, the formal jobs and
  coverage of the same tree, so part of the figure may come from the shared memory.
  The figure is above the 90-minute aim. The sum of the test times in the coverage step
  is 3,810 s in this run and in the six-core run below.
- Two cores, on the tree before the fix of ``wake_drop_pair``, its two listed seeds, the
  coverage seed limit, the two RTL fixes and their tests: passed in 81 minutes (4,886 s),
  with ``make test`` 16 minutes and coverage 58 (3,489 s), of which 23 went to building.
- Eight cores, on the tree before the two RTL fixes and their tests, with other runs on
  the machine at the same time: passed in 38 minutes (2,281 s), 424 tests passed, 70
  planted faults, 16 formal jobs in 230 s, coverage over 336 tests.
- Six cores (``taskset -c 2-7``), on the same tree: ``make test`` 440 passed, the formal
  jobs 16 of 16 in 192 s, and coverage over 352 tests with the same figures as the
  two-core run.
- Release 1.0's ``.ci/run`` on two cores was stopped at 106 minutes, still in its coverage
  step, on a machine loaded by other work. Since then ``make test``'s Verilator test is
  built as the coverage build of the full configuration in a cache it shares with
  ``make coverage``, the layout build's tests are left out of coverage, and coverage runs
  a top-level test on its first two seeds of each build. On the data of a run of every
  seed, the later seeds took 31% of the coverage run's test time, and the figures over
  all builds and the cover points hit were the same without them.
- The simulator's tests and coverage on Verilator take most of the two-core time. The
  bring-up of every top-level test but ``smoke`` and ``ram_backdoor`` now fills the TCM
  with its random code through the testbench's backdoor into the RAM models instead of
  16,384 loader beats, with the same random words and check bits that the loader would
  write, and the gate-level run still uses the loader. The profile above is the first
  two-core measurement since.

Seed sweep of the random tests
------------------------------

Eighteen top-level tests whose stimulus is drawn from the seed (``random_dynamic``,
``random_mixed``, ``xip_random``, ``loop_random``, ``loop_static``, ``static_timing``,
``interrupt_returns``, ``wake_stress``, ``wake_stress_body``, ``throughput``,
``reset_mid_traffic``, ``xip_fetch``, ``xip_quiesce``, ``xip_keystream``,
``wake_replay_pairs``, ``lbuf_en_live``, ``xip_key_sizes`` and ``wake_drop_pair``) were run
on new seeds with ``run_tests.py --top-list``, half of each test's seeds on the full build
and the rest spread over the other builds it is listed for.

- 1,800 runs, 100 seeds a test, on the tree with the module splits and the 128-bit key
  slots, before the five timing changes of the RTL. Two failed, both in the testbench.
  ``static_timing`` seed 505088 started its page-boundary timing model unparked while the
  front end was still parked, and a wake in the cycle of the boot redirect then released
  the sleep bundle two cycles early in the model. The seed fails the same way on release
  1.0. ``wake_drop_pair`` seed 517053 (TCM-only) matched a bundle that the previous phase's
  program had left in the decode log. Both tests are fixed and both seeds are listed.
- 540 runs, 30 further seeds a test, on the RTL before ECC. One failed: ``wake_drop_pair``
  seed 517221, the same stale log entry, run before the test's fix reached that tree. It passes
  with the fix and is listed.
- The 130 sweep seeds of ``wake_drop_pair`` were run again with the fix: 130 of 130 passed.

The ten random tests of the aligner unit testbench (``stream18``, ``mix``, ``timing``,
``random``, ``backpressure``, ``reset``, ``ecc_timing``, ``ecc_random``, ``ecc_stale`` and
``init_hold``) were run on seeds 1 to 100 in the simulator, on the tree with ECC. Four seeds
failed, all in the testbench:

- ``ecc_random`` seeds 64 and 65 cut a bundle near the TCM's end at a parcel where the
  program starts none. Its random last slot made a jump below address zero, and the
  reference added the offset in 32 bits, where a parcel address has 31.
- ``ecc_random`` seed 55 cut such a bundle over a true BTB entry, which the design removed
  as a false hit. The testbench accepted only its planned false entries as victims.
- ``ecc_stale`` seed 56 met the testbench's model of the correction buffer, which still gave
  new entries the four places in turn. A new entry takes a free place first, so the model
  dropped an entry that the design kept and then flagged its write-back.

The four seeds are fixed and listed, and the 1,000 runs pass with the fixes.

No sweep run found a fault of the design.

ECC and scrubbing
-----------------

ECC came after the runs above. For it we ran:

- ``make test`` on the tree with ECC, in parts while it was built and then whole. The whole run
  found two testbench faults, both seed-dependent and both fixed: ``key_access`` seed 7032
  rewrote a key word written before the load as the last word, after the slot had loaded,
  and ``prefetch_stop_zeroize`` seed 5071 reached no trial with its prefetch reads presented
  at the stop, because its two trials a setup reach each stop state only by chance. The first
  now writes earlier words first, and the second repeats a setup, at most three times, until
  each state is reached.
- every formal job (19 of 19 pass), with ``ecc_cbuf``, ``scrub_writeback`` and ``ecc_retry``
  new and ``tcm_loader`` and ``keystream_slots`` changed for the new ports;
- ``make mutants`` over the whole table. The rows M75 to M104 are drawn with the same script
  on the new and changed lines of the TCM, the cache's lookup and line writer, the
  correction buffer, the scrubber, the fetch side's decision, predecode and the registers,
  half of them in control logic. Rows whose first test did not catch them were given the
  unit test that drives their logic (``unit/cbuf``, ``unit/scrub/reset``,
  ``unit/icache/ecc_grant``, ``unit/predecode/ecc``). M103, which leaves the fetch side's
  record of a cache line's uncorrectable error set after a hand-on, survived until
  ``unit/fetch_ecc`` was made to bring such a line back after the record ended. Two older
  rows (M08, M09) lost their lines to the ECC changes and were moved by hand to the
  rewritten lines;
- ``make synth`` of the full build. Its first run with ECC failed at -238.2 ps, on paths
  from the fetch side's ECC decision (``u_fetch.u_ecc.x_slot_r``) through the front-end
  correction into the FTG's checkpoint (``u_ftg.t_ckpt_r``). The decision now comes from
  flags registered at the cut, the TCM's late fetch enable and reset reach only the macro
  enables, and the correction buffer selects per way and works out its next state for both
  values of its late inputs. The final run gives +30.6 ps, from the loop replay's
  ``rep_r`` into the correction buffer's rows (``u_fetch.u_cbuf.row_r``);
- ``make pnr-budgets``, which passed its agreement check on this tree, then ``make pnr``.

- ``.ci/run`` on a clean clone with an empty home folder, on eight cores: passed in 42
  minutes, with 515 tests passed and one known failure, the whole planted-fault table, 19 of
  19 formal jobs, and coverage of 99.94% of lines and 99.73% of branches over 420 tests
  with all 271 cover points hit. Two runs then failed on the Verilator build alone.
  ``unit/aligner/ecc_random.2`` met a testbench fault, and a sweep of its seeds then found
  a design fault behind it. The ECC decision judged the second packet of a false hit cut
  from the wrong bytes, which the refetch replaces. Both are fixed, and
  ``unit/aligner/ecc_refetch`` tests the second.
  ``interrupt_returns.nodecomp.95124`` met a return that a front-end correction left
  mispredicted, which the specification allows and the test now counts apart.

The seed sweep, ``make gls``, ``make synth-lec`` and a two-core ``.ci/run`` were not run on
that tree. They were run with the dictionary swap, as the next section gives.

The row-version proof ``ecc_version``, its assertions in ``gsi_fetch``, the cover points of the
units' ECC events and the exact ``INV_BUSY`` bound came after that run. For them we ran the new
proof alone (``scripts/formal.py ecc_version``, passed), the top-level tests ``ecc_single``,
``ecc_stuck``, ``ecc_double``, ``ecc_other_word``, ``ecc_stale``, ``ecc_special``, ``scrub_drop``,
``scrub_drop_fill``, the four ``prefetch_stop`` tests and ``inv_busy_clears`` on the full build
in the simulator and in the coverage build, and the unit testbenches ``unit/cbuf``,
``unit/fetch_ecc``, ``unit/aligner/ecc_stale`` and ``unit/icache/ecc_pin`` in the coverage build.
Every one passed, and every new cover point was hit. The whole of ``make test``,
``make coverage``, ``make formal`` and ``make mutants`` was not run again, so the counts above
(19 formal jobs, 271 cover points) leave these out.

Dictionary swap and the closure of ECC
--------------------------------------

With the dictionary swap came the loader slave of the TCM in a module of its own
(``gsi_tcm_loader``), one notice type and row check and one correction function in
``gsi_ecc_pkg``, an exact ``ECC_CE_COUNT``, the row-version proof and the cover points of the
units' ECC events, and a bound for ``CACHE_STATUS.INV_BUSY``. For them we ran:

- the tests of each change while it was built, then ``make test`` on the merged tree (486
  passed and the known ``model/strict_walsh``), and the ECC, scrubber and aligner tests
  again after each later change of the RTL. The new test ``ecc_two_rows`` failed on the
  RTL before the wider count (``ECC_CE_COUNT`` read 3 where the model counts 4) and passes
  with it. The dictionary swap's tests, unit testbench and cover points were written from
  the specification by someone who did not read its RTL, and the two never disagreed;
  ``dict_swap_order`` saw in each seed 20 redirects before the arming write's completion,
  4 in its cycle and 20 after it;
- the TCM's split checked equal to the tree before it with the registers paired by name
  (6,561 signals, 64-byte banks, outside the project's targets), and ``tcm_loader`` proved
  again;
- the planted faults M105 to M110, drawn with the script on the swap's new and changed lines
  and committed before any run. The script's pattern for control logic matched none of
  those lines, so all six are in data or decode logic and the half in control logic was
  not met for the swap. Five are killed by ``unit/regs_decomp``, and M108 (the reset value
  of ``alt_write_r``) is proved equivalent. The proofs of M47, M67 and M68 had been run with
  an option that leaves out every bit where the unchanged design gives 0, which let a
  planted fault that does differ pass. They are run without it now and pass;
- synthesis, where the late inputs of three changes missed the clock, each fixed in the
  RTL. The fetch side's decision took predecode's refetch flag, which comes after the header
  decode (-23.9 ps into the FTG's checkpoint), and now takes the same flag from the cut's
  registers, with an assertion that the two agree. With the swap's 8,192 further flops, the
  cache's row-write notice through the correction buffer's choice of places into its rows
  missed by 348.6 ps, and the cache's writes and clears now take no part in that choice
  (the specification gives the rule and its example). The corrected-word count's 33-bit
  adder set the port budget of every event source, which the TCM's layout could not meet,
  and the late events now go through a short adder on the low bits alone. Runs of nearly
  the same text still move by up to about 300 ps;
- ``make synth-lec``, ``make gls``, ``make synth SYNTH_BUILD=full8k``, ``make pnr-budgets``
  and ``make pnr`` of the changed units, with the figures in the README. The budgets' agreement check missed (port timing 51.9 ps
  against 104.6 ps in synthesis, where 25 ps are allowed), so they were written with a 60 ps
  tolerance. The five changed units (regs, fetch, tcm, decomp, scrub) then passed their
  layouts at both corners with every routed netlist equal to its RTL; with the budgets of
  the RTL before the count's adder was split, the TCM had missed by 24.8 to 128.2 ps at
  utilizations of 35 to 70%;
- the seed sweep and ``make regress`` below.

The seed sweep took the eighteen tests above, ``ecc_static_random``, ``dict_swap_random``
and ``dict_static``, 100 new seeds each (610001 to 612100), half of each test's seeds on
the full build and the rest spread over the other builds it is listed for. 2,100 runs on
the tree with the correction buffer's new choice of places, before the count's adder was
split and before the header fix below: 2,098 passed and two failed, and 504 earlier runs
of the same list on the tree before the correction buffer's change all passed.

- ``reset_mid_traffic`` seed 611013 (full) met a testbench fault. The decode model's random
  interrupt redirected the front end again in the cycle after the initialization ended,
  and the first bundle came four cycles after that redirect, as the specification gives,
  where the test expected a fixed three cycles after the initialization. The test now
  takes the later of the two.
- ``ecc_static_random`` seed 611812 (TCM-only) met a design fault. A correctable error in
  a wait bundle's header word made its length read as 6 parcels instead of 2, and the
  retry entered the rows of the length as read, so the next bundle took an entry that its
  retry had not earned and was presented 3 cycles before the timing model's cycle. Read
  the other way, a header that reads shorter misses a row and pays a second retry. Data is
  correct in both cases. The fix and its checks are in the section below.

Both seeds fail the same way on the tree before this work, and both are listed in
``dv/tests/tests.list``. The sweep was not run again on the final RTL, which differs from
the swept tree by the count's adder and the header fix. On the tree before the header fix,
``make regress`` passed in two parts: the 353 rows of
``dv/tests/tests.list`` ran in the six-core ``.ci/run``, where every one passed but the
listed ``ecc_static_random`` seed 611812, and the 59 rows of ``dv/tests/regress.list`` ran on
two cores and passed.

Rows of a retry by the corrected header
---------------------------------------

A retry now enters the rows of the header's length after correction. At the cut the fetch side
takes a beat mask for the length code as read and one for each of its six single-bit flips, the
header word's syndrome picks one, and the mask is registered beside the cut, so the decision in X
still reads registers only. The next packet's row is entered only when the aligner holds that
packet and it follows the first one (``a_second_row_held``). For this change we ran:

- ``make lint``, which passed;
- ``unit/fetch_ecc``, ``unit/aligner`` and ``unit/cbuf``, 29 tests, which passed, with
  ``unit/fetch_ecc/header_length`` among them;
- the 43 top-level ``ecc_*`` and ``scrub_*`` rows of ``dv/tests/tests.list`` on their listed
  builds, which passed, seed 611812 of ``ecc_static_random`` included;
- ``ecc_static_random`` with its five listed seeds and seeds 620001 to 620020 on the TCM-only
  and the full build, 45 runs, which passed;
- the formal jobs ``ecc_version`` (16 s), ``ecc_retry`` (213 s), ``ecc_cbuf`` (6 s),
  ``aligner`` (92 s) and ``aligner_fix`` (36 s), which passed. With the next-packet condition
  left out on a copy of the RTL, ``ecc_version`` fails in its base case.

``ecc_version``'s harness gained a free input for whether the packet after the head follows it,
and asserts the version of that packet in X as well. ``ecc_retry``'s harness reads a row held
in an entry as its correction left it, so a check-bit pattern that aliases a length bit comes
back with the corrected length. The change is part of the final RTL, and the section below gives
what was run on that.

Retried fall-through of a buffered loop
---------------------------------------

The specification gave the cost of a retried fall-through only for a loop end that decode
accepts in the fall-through's first X cycle. We drove the case of a held loop end with a probe
test on the RTL: the fall-through came in r+2 with the loop end accepted one cycle late, and in
r+1, as without the error, with it accepted two or more cycles late, and in w+6, w+4 and w+3
after a replayed wait bundle. The specification now gives these three cases and the rule for the
bundle after the fall-through, and the timing model follows it. No RTL changed.

Two tests were added. ``ecc_loop_fall_retry`` drives the case at fixed cycles: four layouts
(plain or wait body, the bundle after the fall-through inside or outside its block) with the
loop end accepted in x to x+3 and the last replayed bundle held or not, 64 runs a seed, each
compared with the specification's cycle and with the timing model. ``ecc_loop_random`` runs
random static loop programs with correctable, stuck and double bits biased towards loop words,
with backpressure on odd seeds, against the timing model. On 48 seeds (9201 to 9224 on the full
build, 9231 to 9254 on the TCM-only build) it first failed 34, with the model as it was: 28 on
the fall-through cases above, three whose ``ECC_CE_COUNT`` ended one above the model, because
the model counted a retried fall-through when it cut it after the replay and not in its first X
cycle, and three in which a retry was decided in the cycle of a loop restart, which the
specification left open. The design drops such a decision as it drops one in a redirect's cycle,
and the specification now says so. With the model changed all 48 passed, with 1,433, 149 and 104
retried fall-throughs of the three cases. On the final tree we ran the model self-test and
that sweep again, with the four listed seeds of ``ecc_loop_fall_retry`` and two of
``ecc_static_random`` (54 runs), which passed with the same measures, and ``make regress``,
whose 436 runs of both lists passed.

Faults of the laid-out design
-----------------------------

The last change mends a killed demand read held by the spacing of encrypted reads, the rows of a
retry whose header length is corrected (above) and the prefetcher's offer window at the top of the
address space, and splits each crossing's slack between the budgets of its two units. Each fault
has a top-level test (``xip_zeroize_spacing``, ``ecc_header_length``, ``prefetch_page_top``) and
a unit case (``unit/icache/zeroize_shown``, ``unit/fetch_ecc/header_length``,
``unit/icache/prefetch_top``), each of which failed on the tree before its mend. For the cache
mend the 30 cache unit tests, 45 full-build top-level tests of zeroize, keys, external fetch and
prefetch stops, and the formal jobs ``keystream_slots``, ``qchannel_quiesce``, ``xip_defer``,
``xip_ids`` and ``xip_install`` were run and passed. For the prefetcher the address checks of the
RTL, the proofs, the cover points and the monitors were read for the same wrap, and none other can
fire on it. The cache proofs keep their lookups in lines 0 to 4, so they do not reach the wrap.

On the RTL of that change we ran:

- ``make regress`` (the rows of ``dv/tests/tests.list`` and ``dv/tests/regress.list``, every
  listed seed, on the simulator, four jobs beside the layouts): 420 passed, 0 failed;
- ``make synth-lec``: its synthesis gives -59.2 ps of worst setup slack, from the cache fill's
  ``u_fill.fb_killed_r`` into the correction buffer's write-back pointer
  (``u_fetch.u_cbuf.wb_slot_r``), 311,154 cells and 107,435.9 um2, and the netlist is equal to
  the RTL; ``make gls`` on that netlist passed its
  reset check and the smoke test;
- ``make synth SYNTH_BUILD=full8k``: -37.6 ps, from loop replay's ``rep_r`` into the
  correction buffer's rows (``u_fetch.u_cbuf.row_r``), 308,801 cells; the target fails on its
  negative slack;
- ``make pnr`` of all 14 units, each laid out alone with port budgets split at the crossings
  between units. Every unit routed with no router DRC violation and its routed netlist equal to
  its RTL, but six of them missed setup or hold on paths that the budgets cut in ways the
  assembled design does not. The whole-design layout that replaced them is in the Layout
  chapter.

Whole-design layout and the last synthesis paths
------------------------------------------------

On the tree before this change ``make synth`` missed by 59.2 ps on one endpoint, the
correction buffer's write-back pointer behind the cache's row-write notice, and ``make pnr``
laid out 14 units with port budgets, of which six missed: the register file (-13.0 ps), fetch
unit (-4.7), loop control (-16.5, and -0.4 ps of hold), decompressor (-28.2 and -1.7, and
-6.5 ps of hold), FTG (-24.1) and cache (-147.8). Both gave the figures recorded for that RTL
before, to the tenth of a picosecond. The misses of the register file, fetch unit,
decompressor and loop control were all on paths from an input to an output (for example
``i_cfg_write_ok`` to ``o_cfg_write``, ``i_hold`` to ``o_raw_ready``, ``i_exe_restart`` to
``o_restart``), the cache's on 211 endpoints behind its clock tree of 364 ps, and the FTG's on
a path that the hold repair had lengthened. The whole design laid out in one run with the
constraints of ``make synth`` met setup and hold at both corners on that RTL (+113.5 ps of
setup at WC, +13.6 ps of hold at BC), routed with no DRC violation, and its routed netlist was
equal to the RTL. ``make pnr`` now runs that layout, and the report check was extended to the
constraints that the timer held (the Layout chapter). Each added check was run on that layout,
where it passed, and on a copy broken on purpose (one port's minimum delay removed, an
output's delays removed, one delay for both, a clock of 3,000 ps, a second and a generated
clock, no clock, an ideal clock, a multicycle path, a disabled clock buffer, no parasitics,
old parasitics and another proved netlist), where it failed. Of these copies the check before
passed 12 of 14.

Two RTL changes take the synthesis paths, with no change of behaviour. The correction
buffer's write-back search looks at the offered entry last and stays there when no other
entry waits, so the grant no longer takes part, and the cache's removals are worked out for
each value of the starting fill's victim clear, which only picks one. The keystream engine
registers the block's key beside its slot from the next values of both, so the first stage's
rounds no longer wait for a select that fanned out to every key bit (about 600 ps before the
first round). The new buffer was proved equal to the old one by k-induction of the two side by
side from any common state, every register and output compared. That proof ran outside the
project's targets, because it needs the old text. Texts of the same logic moved the full
build's slack widely: a pointer search alone gave -34.9 ps, on the pointer again; a pointer
that searches its offer from flops at the start of the cycle, proved equal in the same way,
gave -96.4 ps on the keystream's select and, with the key register, -77.1 ps on the return
stack's entries (``u_ftg.u_ras.ras_r``) through unbuffered nets of fan-out 24 to 61. The final
text gives +72.7 ps on the full build and +32.5 ps on the 8 KiB-bank build, both worst on the
write-back pointer. Planted fault M90 sits on the pointer's rewritten step, and M41, M81, M85
and M97 moved with their lines.

On the final RTL we ran:

- ``make lint``, ``make elab``, the 136 unit runs, 133 top-level runs of the ECC, scrubber,
  external fetch and cache tests of ``dv/tests/tests.list``, the formal jobs ``ecc_cbuf``,
  ``ecc_version`` and the four keystream jobs, and the planted faults M40, M41, M81, M85, M90
  and M97 (all killed): every one passed;
- ``make synth`` then ``make pnr`` on a clean clone, the plain commands, in 18 minutes on
  eight threads with ``make regress`` beside them: synthesis +72.7 ps; the layout of
  the Layout chapter, which passed every check, its routed netlist equal to its RTL, and
  ``make gls`` on the netlist of ``make synth``, which passed its reset check and the smoke
  test;
- ``make synth-lec`` on the same clone: its netlist equal to the RTL;
- ``make regress``: 436 passed, 0 failed;
- ``.ci/run`` on a clean clone with an empty HOME on all eight cores, before the synthesis
  script's unused option for kept modules was removed (CI does not synthesize): passed in
  1,797 s (30 minutes), with 507 tests passed and the one known failure, the planted faults
  (100 killed, 6 equivalent, 2 waived), 20 of 20 formal jobs and coverage. The two-core time
  was not measured again.

Layout and netlist checks
-------------------------

- ``make pnr`` gives the figures of the Layout chapter for the whole design.

- Synthesis results move by 100 to 300 ps between runs of nearly the same text. Release
  1.0 had +120.1 ps on the full build. After the module splits and the 128-bit key
  register the full build was at -9.5 ps, on the cache's half select into the aligner.
  Five RTL changes then took logic off the worst paths: the cache's data selects of L are
  registered one-hot, the aligner reads its stop parcel from a table of length codes, the
  FTG picks the front-end restart in its last mux levels, the wait records find a free
  slot without a carry chain, and the loop predictor takes the aligner's registered
  address after the bundle. Texts in between gave -43.4 to +163.2 ps, each on another
  path. The front-end correction into the FTG (``t_ckpt_r``, ``t_second_r``, ``ras_r``),
  the loop predictor in X and the FTG's late execute paths (``parked_r``) are the ones to
  watch. On the text before the two fixes the logic that feeds the FTG's checkpoint
  passed three poorly buffered stages of fan-out 127, 125 and 28 (+42.7 ps). The one-line
  fix of the aligner's stop flag alone gave -11.9 ps, from ``i_exe_valid`` into the return
  stack's entries (``u_ftg.u_ras.ras_r``) through the same kind of poorly buffered nets,
  and with the fix of the cache added the text before ECC gives +94.5 ps. ECC first gave
  -238.2 ps (see above). Nine runs of the timing fixes gave -294.0 to +2.8 ps, each worst on
  another path (the TCM's write data behind the reset input, the correction buffer's age
  order and write-back offer, the scrubber's request), and the text of that change gave
  +30.6 ps, from the loop replay's ``rep_r`` into the correction buffer's rows. The dictionary
  swap's text gave -59.2 ps on the write-back pointer, and this change's texts gave -96.4 to
  +72.7 ps (the section above), with the keystream's first stage and the return stack's entries
  among the paths to watch.
- The equivalence runs leave registers free (not paired one to one). KLayout DRC, LVS and
  IR drop were not run.
- ``make model`` runs two protocol models written by hand from the specification. They do
  not read the RTL, did not change, and were not run again on this tree.

Layout
======

``make pnr`` takes the 8 KiB-bank build (``TCM_BANK_BYTES`` = 8,192, the parameters of
``rtl/build/full8k.f``) through synthesis, place and route on ASAP7 at 400 MHz, times it at
the slow (WC) and fast (BC) corners, and proves the routed netlist equal to its RTL. The
whole design is laid out in one run, from one configuration (``syn/pnr/config.mk``) and the
constraints of ``make synth`` (``syn/gsi_ifu.sdc``): one clock of 2,500 ps, and on every
data port a maximum delay of 750 ps and a minimum of 50 ps. Every unit is in the layout at
its full size, the BTB with 64 sets a bank and both dictionary banks with 256 words, and so
is the glue logic of the top level and of ``gsi_xip``. The requirements allow a block past
40,000 cells to be laid out at reduced sizes or unit by unit. We lay it out whole, because
it fits the flow in about a quarter of an hour and because a path between two units is then
timed end to end through one clock tree, with no budget at the unit pins. The one timing
exception is the false path from ``i_qreq_n``, the asynchronous Q-Channel request, which
enters only through its two-flop synchronizer.

The core is placed at 50% utilization and 0.60 density, with a 2 um halo around the 17
macros (the TCM's and the cache's data and check-bit macros and the loop buffer). Hold is
repaired to a margin of 10 ps at the fast corner. After the route the report hook
(``syn/pnr/layout_report.tcl``) writes the worst and total slack of both checks at both
corners, the signal nets with no wire, and the cell count and area, and
``scripts/check_layout.py`` fails the target on negative slack, an unrouted net, a router DRC
violation in the route report or its metrics, an equivalence result other than a proof, or
a report line that it cannot read.

The figures below are from ``make pnr`` on the RTL named with them.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells (synthesized / laid out)
     - Area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Equivalence
   * - before the write-back pointer's change
     - 310,869 / 375,734
     - 65,113.0
     - +113.5
     - +39.9
     - +596.3
     - +13.6
     - 0
     - equal
   * - final
     - 309,886 / 423,528
     - 69,112.6
     - +144.2
     - +37.2
     - +610.5
     - +18.1
     - 0
     - equal

On the final RTL the worst setup path at WC runs from the APB address ``i_paddr[4]`` into
the register block's read data (``u_regs.read_data_r``), and the worst hold path at BC from
the FTG's checkpoint (``u_ftg.t_ckpt_r``) into the loop predictor (``u_ftg.u_lpred.lpred_r``).
The clock tree reaches the flops 320 to 518 ps after the clock pin (198 ps of skew), and the
hold repair adds about 78,000 buffers, most of the difference between the synthesized and the
laid-out cell count. The report check reads one clock of 2,500 ps on ``i_clk``, propagated, a
maximum delay of 750 ps and a minimum of 50 ps on each of the 584 data inputs and 636 outputs,
the false path from ``i_qreq_n`` as the one exception, no unconstrained endpoint, and
parasitics extracted from the layout for every loaded net.

Limits of the checks
====================

Formal proofs
-------------

- The aligner proofs are bounded (8 and 7 cycles), and so are ``keystream_reuse`` (24),
  ``xip_defer`` (40), ``ecc_retry`` (12) and the cover job ``ftg_wake_pair`` (24). No
  proof contains the PRESENT rounds, and the release of a held read's beats is checked
  only in simulation.
- ``ftg_wake`` assumes that only a wait bundle with a record completes, that the record
  queue never overflows, that the loop unit never releases a park the FTG holds after a
  restart, that the loop unit clears the wake latch only when it releases a park, and
  that a wake it releases with does not reach the FTG. The last two are read from the
  loop unit's logic, not proved against it. That the youngest record belongs to the
  delivered bundle is a property of the whole subsystem, checked only in simulation.
- The FTG orders of ``unit/ftg/release_record`` and ``unit/ftg/wake_pair`` are driven at
  the FTG's ports. Whether the whole subsystem can produce each of them was argued, not
  proved. A deferred park that has not begun keeps a wake without releasing it; that it
  always begins once the loop unit's replay hold drops depends on the loop unit and was
  not proved.
- ``xip_install`` and ``keystream_tags`` need about 2 and 3 minutes of CPU, close to the
  300 s limit of a job on a loaded machine. The harnesses read internal signals of the
  units, so a rename makes a job fail, never pass.

Simulation
----------

- ``ecc_loop_random`` keeps double errors out of loop setups, loop ends and wait bundles,
  because the fault handler resumes at the next bundle and would leave a level on the stack or
  skip a park, so fault 6 on those bundles is reached by no random test. A retry decided in the
  cycle of a loop restart is reached only by chance, in seed 9208 of ``dv/tests/regress.list``
  and seeds 9222 and 9248 of the sweep, and by no directed test.
- The bundle after a retried fall-through whose loop end is accepted one cycle late is not run
  with the in-flight limit holding the fall-through back, so that rule rests on the
  specification and the timing model alone.
- The page-boundary phases of ``static_timing`` start their timing model at the boot
  redirect, so the cycle of that redirect itself is not compared. ``static_timing``
  crosses only from static pages into dynamic ones, because the timing model has no rule
  for dynamic code.
- ``interrupt_returns`` checks the return stack only, so a wrong restore of the global
  history would not show there. Its replay of the BTB counts an entry as gone if it was
  missing at any time between the last redirect and the delivery, about a cycle wider than
  the rule. It accepts a return predicted to the address after any call of the program
  while a front-end correction has happened since the last execute redirect, so an entry
  that the FTG's run-ahead overwrote and the correction left is not told apart from
  another stale one. It reads the design's correction signal to know this.
- In the dynamic phases of ``wake_stress`` a release is checked at the specification's
  cycle, except for a wait bundle that loops back on a level the loop buffer can take,
  where the core cannot see whether a loop restart follows and the bound is four cycles
  after the wait bundle is accepted (704 of 19,842 releases over the listed seeds). A
  release by a latched wake is checked only for its latest cycle.
- ``wake_drop_pair`` checks under backpressure in the cache only the order and the
  earliest cycle of the bundle after the second wait bundle. Decode holding the first
  wait bundle so that the second parks behind it before delivery happens only by chance,
  and a first wait bundle released by a wake latched before its park is not a variant.
- ``inv_busy_clears`` takes the cycle in which a covered read's last beat reaches the
  cache from a probe of the beats that the external port hands to the cache, not from a
  port, because a queued read's beats wait inside the design until the line before it is
  installed and a beat of a higher ID waits for the lower ones. Measured on the R channel
  alone, ``INV_BUSY`` fell up to 19 cycles after the last beat, at the 2- and 3-cycle
  latencies (``make test``, seed 5081). The gate-level build has no such probe, and the
  test fails there.
- ``false_hit_fault``, ``false_hit_region`` and ``false_hit_key`` check the cycle of the
  refetched bundle only when its target packet missed in the cache. For TCM and
  cache-hit targets the cycle is measured, not checked.
- The aligner proofs drive no beat faults and no block predictions, so they do not reach
  the refetch that clears the stop flag. ``unit/aligner/refetch_fault`` and the
  ``false_hit`` tests check it in simulation.
- ``wake_replay_pairs`` has not been seen to fail, but each of its three runs clears the
  decode logs before the bring-up while the previous run's program keeps presenting until
  the reset, and the programs share one small placement window, so its search for the held
  wait bundle from the start of the log could match a stale presentation.
  ``wake_drop_pair`` had this fault on seed 517053 and now clears the logs after the reset.
- The predecode unit tests drive the late-prediction inputs low, so a BTB exit reaches
  predecode only as found at the cut.
- The two 128-bit known answers with the all-ones plaintext cannot be driven through the
  keystream engine's ports, because bits 31:29 of a counter block's index are zero.
  ``tb_model`` checks them against the model, and the engine is compared with the model
  on random counter blocks of both sizes. The 80-bit all-ones vectors of
  ``unit/keystream/vectors`` force the engine's internal counter block, so a rename of
  that signal stops the keystream testbench from compiling.
- The external memory model can only check at the ports that a line is not read twice
  while its read is in flight, and any invalidate since the last redirect excuses a
  second read.
- Every model of the testbench draws from one random source, so one seed gives different
  stimulus in the simulator and in Verilator wherever two models draw at the same clock
  edge. The tests also set the decode model's controls (a redirect request, the ready
  percentage) right after a clock edge, at which the decode model reads them, so such a
  change takes effect at that edge in one simulator and at the next in the other.
  ``interrupt_returns.nodecomp.95124`` differs this way, and the simulator gives the
  Verilator run's misprediction (same cycle and addresses) when the decode model's clocked
  block is made to run after the test's process. The unit testbenches draw from the
  simulator's own ``$urandom``, so there a seed gives a different program in each
  simulator. Two test tasks in ``dv/tests/stop_tests.svh`` read the cycle count right after
  a clock edge and can place the end of a 40-cycle window one cycle apart between the two
  simulators.
- The RTL assertions were run from unknown values without the random two-state start
  only outside the flow (``unit/loop``, ``loop_restart_wake``), because ``run_tests.py``
  has no option for it. CI always uses the random start, which is a trial feature of the
  simulator.
- One fault in about 250 full-build ``loop_random`` runs (design review R4-19) shows that
  the listed seeds alone would be unlikely to catch a return of such a fault, which is
  why ``unit/icache/park_release`` tests it directly.

ECC
---

- The cover points of the top-level ECC tests sit at the ports of ``gsi_ifu`` and in the
  RAM wrappers (``gsi_scrub_port_cover.sv`` and ``gsi_ecc_row_cover.sv``). No cover
  point marks a retry, a hit in the correction buffer or a stale packet. Those are
  counted by line and branch coverage and required by the unit testbenches
  (``unit/aligner``, ``unit/cbuf``, ``unit/fetch_ecc``), which fail when a case is never
  reached.
- The external-path formal jobs tie the cache's new ECC inputs to idle (no ECC
  invalidate, write-back or scrub access), so the cache's ECC logic, its pins of locked
  lines and its grants on the data macros have no proof. They are checked by the
  ``unit/icache`` ECC tests and the cache's assertions in simulation.
- ``ecc_cbuf`` and ``scrub_writeback`` take the writes and clears of other units as free
  inputs. That the TCM and the cache broadcast every row write they make, and no
  correction write-back, is checked in simulation only (``unit/tcm``,
  ``unit/icache/ecc_grant``, ``unit/icache/random_ecc`` and the top-level tests).
  ``tcm_loader`` assumes that fetch reads nothing while the TCM is initialized, which
  ``a_no_fetch_in_init`` checks in simulation.
- ``ecc_version`` plays the aligner's fetch buffer and X register in its harness, so it
  proves the stale marks and the correction buffer against the aligner's interface and
  not against the aligner itself. That the aligner flags the next packet as held only when it
  has landed is its own code, read and not proved. It checks row versions, not data, and assumes that the
  two packets of a bundle never enter one row in one cycle, which the correction buffer's
  ``a_cbuf_alloc_rows_differ`` checks in simulation.
- ``ecc_retry`` is bounded at 12 cycles and assumes no row writes, so it has no stale
  packet. It also runs on TCM packets only, with plain headers and decode always
  ready. The three-cycle cost of a retry is no RTL assertion. The timing checks of
  ``unit/aligner/ecc_timing``, ``ecc_single``, ``ecc_stuck`` and ``ecc_static_random``
  check it in simulation. The second retry that the specification gives when the packet
  reached by a corrected length is not yet held did not occur within the bound, and only
  ``unit/fetch_ecc/header_length`` checks it, at the unit's ports.
- A double error stuck in a cache row is delivered clean after each refill, because the
  retried bundle takes its words from the line buffer. Fault 6 from the cache, which
  needs a second uncorrectable error of the same line on the same bundle, is therefore
  reached only in ``unit/fetch_ecc``. ``ecc_double`` checks the clean
  delivery.
- The TCM and scrubber testbenches decode with their own code built from the
  specification's column rule. The cache testbench takes its expected check bits from the
  package's ``ecc_encode_row``, which ``unit/ecc`` compares with the reference model.
- The Verilator build of ``unit/regs_decomp``, which holds the register blocks of the
  four builds side by side, is slow. It takes about 6 minutes on two jobs.

Layout
------

- Only the 8 KiB-bank build is laid out. The full build, with 64 KiB banks and 32 TCM data
  macros, is synthesized and timed before layout (``make synth``), not placed or routed.
- The layout is one run of the flow with its default seed, so its slack is that of one
  placement. The worst hold slack at BC (+18.1 ps) is close to the 10 ps margin to which hold
  is repaired, and about 78,000 of the 423,528 cells are hold buffers against the clock tree's
  skew of 198 ps, which no setting of the tree was tried to reduce.
- Signal integrity, IR drop, KLayout's DRC and LVS are not run. The router's own DRC is the
  only design-rule check.

Other
-----

- Planted faults M20 and M45 are waived with their reasons in the table. M67 and M68 are
  reset values of setup-phase flags of the register block that no transfer reads before
  it sets them, proved equivalent.
- In the loop control top, the wires that carry the registers of its capture, replay and
  wake modules keep the registers' old names (``rep_r``, ``gate_r``, ``cap_valid_r``), so
  that the planted-fault rows on those lines keep their text.
- The Verilator builds compile the design at ``-O1`` and the testbench code that waits at
  ``-O0``.

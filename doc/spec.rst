===============================
Greipstad-IFU specification
===============================

Greipstad-IFU is the instruction fetch subsystem of our hearing-aid DSP. It is a
decoupled front end that hands one VLIW bundle of up to 128 bits a cycle to decode.
A fetch target generator (FTG) predicts a stream of 32-byte fetch blocks into a fetch
target queue (FTQ). The fetch side reads each block from the instruction TCM or from
an instruction cache over encrypted external flash, an aligner cuts bundles out of
the fetched bytes, and a decompressor expands compressed slots through a dictionary.
A loop buffer takes over delivery while a short loop runs, and the fetch side stays
idle meanwhile. The core resolves every delivered bundle in order and can redirect
the front end.

Firmware timing is computed offline from cycle counts, so every cost in this document
is a fixed number. Code regions can be switched to static prediction, and in the
TCM-only static mode the cycle of every bundle follows from the rules in `Pipeline and
timing`_.

Everything runs on one clock (``i_clk``, 400 MHz in the reference flow) with one
synchronous active-low reset (``i_rst_n``). The ports and registers are listed in the
interface document.


Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Unit
     - Module
     - Job
   * - Fetch target generator
     - ``gsi_ftg``
     - Selects the next fetch block, holds the BTB, gshare, return stack and
       the FTG loop predictor, looks up regions and static mode. The region
       lookup (``gsi_ftg_region``) and the park, wake latch and records of
       parked wait bundles (``gsi_ftg_park``) are modules of their own.
   * - Fetch target queue
     - ``gsi_ftq``
     - Eight blocks with their per-packet attributes and prediction
       metadata, full and partial flush.
   * - TCM controller
     - ``gsi_tcm``
     - Two banks of SRAM macros, their arbitration and initialization. The
       64-bit AXI4 loader slave (``gsi_tcm_loader``) is a module of its own.
   * - Fetch buffer and aligner
     - ``gsi_fetch``
     - Four 128-bit packets, cuts one bundle a cycle at any parcel, runs
       predecode and raises front-end corrections.
   * - Dictionary decompressor
     - ``gsi_decomp``
     - Two 256-word dictionary banks, the active one with four read ports,
       the swap of the two banks and the output register that drives the
       bundle port.
   * - Loop control and loop buffer
     - ``gsi_loop``
     - Three-level loop stack, capture and replay of up to 64 expanded
       bundles. The top holds the presented bundle, the loop restart and
       the buffer macro, and wires the stack (``gsi_loop_stack``), the
       capture writer (``gsi_loop_capture``), the replay sequencer
       (``gsi_loop_replay``) and the park and wake of replayed wait
       bundles (``gsi_loop_wake``).
   * - Instruction cache
     - ``gsi_icache``
     - 8 KiB, two ways, 32-byte lines, two demand fill buffers. The top holds
       the L stage and wires three modules: ``gsi_icache_lookup`` (tag store,
       hit, join and miss of each lane, deferred misses, prefetch check),
       ``gsi_icache_fill`` (the line buffers of the four read IDs, next reads,
       prefetch stops and the requests to the external port) and
       ``gsi_icache_writer`` (line writer and data macros).
   * - External fetch port
     - ``gsi_xfetch``
     - AXI4 64-bit read master with four reads in flight.
   * - Keystream engine
     - ``gsi_keystream``
     - PRESENT-80 and PRESENT-128 in counter mode, one 64-bit block a cycle, two key
       slots of either size.
   * - Prefetcher and sleep stop
     - ``gsi_prefetch``
     - Next-two-line prefetch and the Q-Channel handshake.
   * - In-flight queue
     - ``gsi_inflight``
     - One entry per delivered, unresolved bundle (16 entries) with the
       state needed to restore the front end.
   * - Registers
     - ``gsi_regs``
     - APB4 slave.


Bundle format
=============

Code is a stream of 16-bit parcels in little-endian order. The parcel at byte address
A is ``{mem[A+1], mem[A]}``, and a 128-bit packet at a 16-byte aligned address holds
parcel i in bits 16i+15 to 16i. A bundle is one header parcel followed by one to four
slots. A slot is either a full 32-bit instruction (two parcels, low half first) or a
16-bit compressed slot. A bundle is therefore 2 to 9 parcels (4 to 18 bytes) long,
and it can start on any parcel.

Header parcel
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``slots_m1``
     - Number of slots minus one.
   * - 5:2
     - ``cmask``
     - Bit i set means slot i is compressed, clear means it is a full slot.
   * - 8:6
     - ``ctrl``
     - Control kind: 0 none, 1 conditional branch, 2 jump, 3 call,
       4 return, 5 indirect, 6 loop setup, 7 reserved.
   * - 9
     - ``hint``
     - Static taken hint of a direct transfer.
   * - 11:10
     - ``wait_kind``
     - 0 none, 1 sleep, 2 wait-for-frame, 3 reserved.
   * - 13:12
     - ``loop_pop``
     - Number of innermost loop levels left when this transfer is taken.
   * - 15:14
     - ``decode``
     - Passed to decode unchanged.

The slots follow the header in order, slot 0 first. The bundle length in parcels is
one plus one for every present compressed slot and two for every present full slot.

Slots
-----

A full slot is passed to decode as it is. A compressed slot holds a dictionary index
in bits 15:8 and an operand in bits 7:0, and it expands to the dictionary word with
the operand XORed into bits 7:0 (``dict[index] ^ {24'b0, operand}``).

A control transfer or a loop setup (``ctrl`` 1 to 6) lives in the last slot, which
must be a full slot. The IFU reads that slot as follows.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Kind
     - Last slot
   * - Branch, jump, call
     - Bits 23:0 are a signed offset in parcels from the bundle's own address,
       so the target is ``addr + 2 * sext(offset)``. Bits 31:24 go to the
       core unchanged.
   * - Return, indirect
     - The core's instruction. The IFU does not read it.
   * - Loop setup
     - Bits 15:0 are the iteration count, bits 25:16 the body length in
       parcels, bit 26 the buffered flag, and bits 31:27 must be zero.

The body of a loop starts at the next bundle (``addr + 2 * len``), and the loop end is
the first parcel after the body. The count is the number of times the body runs, so
a count of one runs it once. The assembler sets the buffered flag when the body holds
at most 64 bundles and no control transfer.

A wait kind marks a sleep or wait-for-frame bundle. The IFU treats both alike (see
`Sleep and wake`_), and decode sees the kind in the header.

Illegal encodings
-----------------

A bundle with any of the following is delivered with the illegal-encoding fault:

* ``ctrl`` 7,
* ``wait_kind`` 3,
* a ``cmask`` bit set for a slot that is not present,
* any compressed slot in a build without the decompressor,
* ``ctrl`` 1 to 6 with a compressed last slot,
* ``ctrl`` 1 to 6 together with a wait kind other than none,
* ``hint`` set on a kind other than branch, jump or call,
* ``loop_pop`` nonzero on ``ctrl`` none or loop setup,
* a loop setup slot with bits 31:27 not zero.

Every other combination is legal. The ``decode`` bits and bits 31:24 of a direct
transfer slot can take any value.

Examples
--------

A bundle with a full slot 0 and a compressed slot 1 and no control has the header
0x0009 (``slots_m1`` 1, ``cmask`` 0010b) and is four parcels long. With slot 0 equal
to 0x1234_5678 and the compressed slot 0x2107, the bytes in memory are
``09 00 78 56 34 12 07 21``. If dictionary word 0x21 holds 0xA0B0_C0D0, decode
receives slot 1 as 0xA0B0_C0D7.

A hinted jump back by six parcels is a one-slot bundle with the header 0x0280
(``ctrl`` 2, ``hint`` 1) and the slot 0x00FF_FFFA. At address 0x0000_0100 it is three
parcels long and jumps to 0x0000_00F4.

A buffered loop of 100 iterations over a 12-parcel body has the header 0x0180 and the
slot 0x040C_0064. At address 0x0000_0200 the body runs from 0x0000_0206 to
0x0000_021D, and the loop end is 0x0000_021E.


Address map and regions
=======================

Addresses are 32-bit byte addresses, and code addresses have bit 0 clear. Fetch
addresses wrap from 0xFFFF_FFFE to 0x0000_0000. The TCM
holds ``2 * TCM_BANK_BYTES`` bytes (128 KiB by default) from ``TCM_BASE``, which must
be aligned to the TCM size. Address bit log2(``TCM_BANK_BYTES``), bit 16 by default,
selects the bank. Every other address belongs to the external window, which is
fetched through the instruction cache.

Four code regions give attributes to pages of 4 KiB. A region has a base page and an
inclusive limit page (address bits 31:12), an enable, a static-mode bit, an encrypted
bit, a key slot and a 32-bit nonce. A region matches an address when it is enabled
and the address's page lies between base and limit. The lowest-numbered matching
region applies. These are the four cases:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Address
     - Fetch
   * - TCM, in a region
     - From the TCM, in the region's prediction mode. Encryption does not
       apply to the TCM.
   * - TCM, in no region
     - From the TCM, in dynamic mode.
   * - External, in a region
     - Through the cache, decrypted when the region is encrypted.
   * - External, in no region
     - Nothing is read. The bundle is delivered with the region fault.

Attributes are looked up for each packet, because a fetch block can cross a page
boundary. A bundle takes the prediction mode of its first parcel, and a fill takes the
attributes of its own line. ``CTRL.STATIC_ALL`` forces static mode everywhere.


Pipeline and timing
===================

Fetch blocks
------------

A fetch block is the 32-byte window that starts at a packet boundary. After a
redirect or a taken exit it starts at the packet that holds the target, and otherwise
it is the previous block plus 32 bytes. The BTB lookup covers the two packets of the
block. The fetch reads both, except that it reads the first alone when the block's
prediction is resolved before that read and ends the block with a taken exit in the first
packet. A bundle of at most 18 bytes that starts in the first packet always ends in the second, so the first read
after a redirect always holds the whole first bundle.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - T
     - The FTG selects the next block (execute redirect, front-end
       correction, loop-end prediction, predicted target, sequential) and
       registers it.
   * - A
     - The block address drives the TCM macros, or the cache data macros of
       both ways while the flop tags are compared.
   * - L
     - The SRAM data reaches the aligner, which cuts the bundle at its head
       pointer into the raw bundle register.
   * - X
     - Predecode reads the header, and the decompressor expands the slots
       into the output register.
   * - D
     - The bundle is presented on the bundle port.

The FTG has its own two-cycle loop. It registers a block in T, reads the BTB and
gshare in the next cycle and resolves the prediction in the cycle after that. While
the FTQ holds no block waiting to be fetched, the block in T is read in the same
cycle. Otherwise the FTG runs ahead by up to eight blocks.

The fetch buffer holds four packets. In each cycle the fetch side reads one or two
packets, as many as were free at the start of the cycle after counting those in
flight, so a block can be read in two parts. The aligner frees at most two packets a
cycle. Together the buffer and the packets in flight never hold fewer than two packets,
and these always contain the next bundle, except after a retried fall-through of a
buffered loop whose block was read before the replay (see `Cost of a retry`_).

Cycle rules
-----------

We say a bundle is cut in cycle c when the aligner loads it into the raw bundle
register at the end of c. It is then in X from c+1 and can be presented from c+2.
Each of X and D holds one bundle, and they move as follows:

* D leaves at the end of a cycle in which its bundle is accepted
  (``o_bundle_valid`` and ``i_bundle_ready`` high, no redirect).
* A redirect empties D, X, the aligner and the fetch side at the end of its cycle.
* X moves to D at the end of a cycle in which D is empty or leaves.
* The aligner cuts at the end of a cycle in which X is empty or moves, all parcels of
  the bundle are in the fetch buffer or arrive from the SRAM in that cycle, and the
  earliest cut cycle of the bundle has been reached.

The earliest cut cycle depends on how the bundle was reached:

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Bundle
     - Earliest cut
   * - Sequential successor of a bundle cut in c (TCM or cache hit)
     - c+1
   * - First bundle after a redirect sampled in cycle t
     - t+2
   * - Target of a predicted taken exit (BTB or loop-back from fetch) whose
       bundle was cut in c
     - c+2
   * - Target of a front-end correction raised by a bundle first in X in
       cycle x
     - x+2
   * - Successor of a wait bundle, released by a wake in cycle w
     - w+1
   * - Bundle retried for an ECC error, first in X in cycle x (TCM or
       cache hit)
     - x+2

With decode always ready these rules give the fixed costs below, the same for every
bundle length, alignment and compression.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Event
     - Cost
   * - Sequential bundles from the TCM or the cache
     - one bundle a cycle
   * - Redirect into the TCM or a cache hit, to its first bundle presented
     - 4 cycles
   * - Predicted taken exit (BTB in dynamic mode)
     - 1 bubble
   * - Loop setup that runs from fetch, with a count above one
     - 2 bubbles
   * - Loop-back of a loop run from fetch, the first one included
     - 1 bubble
   * - Loop-back of a buffered loop, and every loop exit
     - none
   * - Hinted direct transfer in static mode
     - 2 bubbles
   * - Unpredicted direct jump or call, or a BTB hit that matches no bundle,
       in dynamic mode
     - 2 bubbles
   * - A BTB hit inside a bundle whose bytes run into a packet that does not
       follow its first packet (the bundle is fetched again)
     - 3 bubbles
   * - Wake while parked, to the successor presented
     - 3 cycles

As an example, a redirect in cycle 10 into the TCM gives its first bundle in cycle 14.
If that bundle is a hinted jump in static mode, it is in X in cycle 13, presented in
cycle 14, and the jump target is cut in cycle 15 and presented in cycle 17.

The front-end correction and the bubble of a predicted taken exit come from the FTG.
A correction restarts the FTG, so the target is two cycles behind the sequential
case. A predicted taken exit kills the sequential block the FTG has already put into
T. When the FTQ runs ahead this bubble would vanish, so the aligner does not cut in
the cycle after it cuts a bundle that ends at a predicted taken exit or a loop-back
from fetch. The penalty is then one bubble in every case.

Under backpressure the stages hold their bundles, and the rules above still apply.
A bubble is absorbed when the stage it would leave empty is blocked anyway, and no
bubble is added once decode is ready again. Delivery also stops while 16 bundles are
unresolved, which acts like backpressure.

Static mode and the TCM-only timing model
-----------------------------------------

In static mode the BTB, gshare and return stack are neither read nor trained, and a
bundle in static mode leaves the history and the return stack as they were.
Predecode takes a direct transfer whose hint is set, and everything else runs on
sequentially. Returns and indirect transfers are therefore predicted not taken, and
the core corrects them with a redirect. The FTG loop predictor and the loop buffer
work in static mode as in dynamic mode.

A bundle takes the mode of its first parcel, also when it runs on into a page of the
other mode. The FTG finds a BTB entry by the packet of its exit parcel, so every entry
also records whether its bundle starts in the packet before that one, and the FTG uses
the mode of the packet where the bundle starts. Training sets this bit from the
resolved bundle. For example, a branch that starts in the last packet of a static page
and ends in the next page, which is dynamic, is never predicted from the BTB, and a
branch that starts in a dynamic page and ends in a static one is.

In static mode, for code in the TCM, the cut cycle of every bundle follows from the
movement rules, the earliest cut cycles, the loop rules, the redirects and wakes and
the decode ready signal. The reference model computes it this way. No rule depends
on predictor state or on the depth of the FTQ. The FTG loop predictor counts as part
of the loop rules here, because it learns every loop at its setup and then follows
the loop stack exactly (see `Loops run from fetch`_).


Prediction
==========

Dynamic mode uses three predictors, all read in the FTG's lookup cycle.

BTB
---

The BTB has two banks selected by packet parity (address bit 4), 64 sets a bank
(address bits 10:5) and two ways, so any two consecutive packets are looked up
together. An entry holds a 12-bit partial tag (address bits 22:11), the exit parcel
(the last parcel of the transfer bundle within its packet), the kind and the target
as a parcel address. An entry lives in the packet that holds the last parcel of its
transfer bundle.

A block's lookup reads the set of each of its two packets. Of the valid candidates
whose exit parcel lies at or after the block's entry parcel, taken in address order,
the first one predicted taken ends the block. Jumps, calls, returns and indirect
transfers are predicted taken. A branch is predicted taken when its gshare counter is
2 or 3.

A taken transfer updates its own entry (same tag and exit parcel) when there is one.
Otherwise it allocates the lowest-numbered invalid way of the set, or else the set's
victim way. Every allocation or update points the victim at the other way.

gshare
------

gshare has 1,024 two-bit counters, which reset to 2 (weakly taken). The index is
address bits 10:1 of the exit parcel XORed with the 10-bit global history. The history shifts left by
one for every taken conditional branch and takes in at bit 0 the XOR of address bits
4:1 of the branch's exit parcel. Not-taken branches leave it unchanged, so a block
changes it at most once.

Return stack
------------

The return stack has eight entries, a pointer and a checkpoint of its top entry. A
predicted call pushes the address after its bundle, and a predicted return pops and
predicts the popped address. The stack is circular, so a push onto a full stack
overwrites the oldest entry and a pop from an empty one predicts a stale entry, which
the core then corrects.

Training
--------

The core trains with a resolve that has ``i_exe_train`` set. A branch moves its gshare
counter, at the index formed with the history from before the bundle, up when taken
and down when not taken, saturating at 0 and 3. A taken transfer allocates or
updates its BTB entry with the target ``i_exe_target``, and return targets are not
stored. A bundle that a BTB entry predicted taken and that resolves not taken removes
that entry, except for a conditional branch. Bundles fetched in static mode do not
train.

Training takes effect a few cycles after the resolve. The in-flight queue registers it,
gshare moves the counter in the next cycle and the BTB writes its entry one cycle after
that. A lookup sees the new counter from the second cycle after the resolve and the new
BTB entry from the third. Two trainings of one BTB set in consecutive cycles see each
other in resolve order. No fixed cost depends on this timing.

Front-end corrections
---------------------

Predecode in X raises a correction for a hinted direct transfer in static mode, for an
unpredicted direct jump or call in dynamic mode, and for a BTB hit that does not match
the end of a bundle, which also removes the entry. A correction drops every younger
block from the FTQ and restarts the FTG at the correct address with the state after
the bundle.

A BTB hit inside a bundle whose bytes run into a packet that does not follow the
bundle's first packet means that the bundle was cut from the wrong bytes. Predecode then
drops the bundle instead of handing it on and raises a correction to the bundle's own
address with the state before it. The faults and ECC errors that the wrong bytes
carried are ignored, so they neither retry the bundle nor enter a row into the
correction buffer or invalidate a cache line. An error in the bundle's first packet,
which holds its own bytes, is judged as usual. Its retry keeps the BTB entry, because
the header that made the hit look false may itself be wrong. The aligner cuts again
after the restart. The bundle is in X again three cycles after its
first cycle there, as the target of any correction is.

Restore on redirect
-------------------

A redirect drops every bundle younger than the resolved one and restores the global
history, return stack, loop stack and FTG loop predictor in one cycle:

* when the resolved bundle will run again (``i_exe_again``), to the state before it,
* otherwise to the state before it with the bundle's own effect applied in its
  resolved direction: a taken branch shifts the history, a call pushes, a return
  pops, and a taken transfer pops ``loop_pop`` loop levels,
* when the redirect is not tied to a bundle (``i_exe_valid`` low), to the state before
  the oldest unresolved bundle.

The second case equals the state before the next bundle whenever the resolved bundle
was predicted correctly. A faulted bundle changes no history, return-stack or loop
state.

When no bundle is unresolved, the state before the oldest bundle that has not been
delivered is restored. That bundle is the one in D, else the one in X, else the first
one of the oldest block held in the fetch buffer or waiting in the FTQ. The live
state is kept only when the front end holds nothing at all. For example, an interrupt
taken while the block of a call has been predicted, but its bundles still wait in the
FTQ, restores the history and return stack from before that block, so the handler
and the code after it never see the call's push.

Every block and bundle carries the history, the return stack pointer and a copy of the
top return stack entry. On top of that, the FTG keeps the return stack as resolved,
which only completed calls and returns change (not faulted, not in static mode, not
run again), and every execute redirect copies all eight entries of it back. We need
this because the FTG, while it runs ahead, can pop twice and push once, which
overwrites the entry below the checkpointed top. Front-end corrections and loop
restarts restore the pointer and the top entry only.

The FTG loop predictor takes the levels that run from fetch from the loop stack as the
redirect leaves it (see `Loops run from fetch`_).


Loops
=====

Loop stack
----------

Loop state changes when a bundle is delivered, and only then. A loop setup pushes a
level with its start, end, count and buffered flag, and the stack has three levels.
The body follows the setup directly. A buffered setup and a setup with a count of one
cost no cycle, and `Loops run from fetch`_ gives the cost of the others. A loop with a
count of one runs its body once and never loops back.
A delivered transfer that is predicted taken pops ``loop_pop`` innermost levels, and a
redirect recomputes this from the resolved direction.

When a delivered bundle ends at a loop end, all levels are checked in the same cycle.
Working outward from the innermost, each level whose end matches and whose count is
one pops, and the first matching level whose count is above one loops back and
counts down. The check stops at the first level whose end does not match. The replay
sequencer and the FTG loop predictor use the same rule. For example, with three loops
that share one end and counts 1, 1 and 2, the two inner levels pop and the outer one
loops back, all at one delivered bundle.

Loop faults
-----------

The setup or transfer bundle is delivered with the loop fault in these cases:

* a count of zero,
* a body length of zero,
* a fourth nested level,
* a ``loop_pop`` larger than the current depth, whatever the transfer's direction,
* a control transfer or loop setup whose last parcel is the last body parcel of an
  active loop.

Loops run from fetch
--------------------

A loop without the buffered flag, a buffered loop whose setup was cut while
``CTRL.LBUF_EN`` was clear (see `Loop buffer enable`_), and a buffered loop whose
capture was dropped run from fetch. Their loop-backs
are predicted by the FTG loop predictor, a copy of the loop stack that the FTG keeps in
fetch order. Every block carries the levels that hold before it. When the last body
parcel of a level lies in the block, at or after its entry parcel, the FTG applies the
loop-end rule there: levels on their last run pop, and the first level with runs left
ends the block with a predicted taken exit to its start and counts down. A level that
the loop buffer takes counts as on its last run, so the FTG predicts fall-through at
its end. A BTB exit earlier in the block ends the block first, and on the same parcel
the loop-back wins, because a transfer there is a loop fault.

The FTG learns a level only when it restarts. A setup of a loop that runs from fetch,
with a count above one, raises a front-end correction to the loop start (its own
sequential successor) in its first cycle in X, and the correction brings the new level
to the FTG. The first body bundle is therefore cut two cycles late, like any
correction. Every loop-back of the loop, the first one included, is then a predicted
taken exit and costs one bubble, and the exit costs nothing. With decode always
ready, N bundles run M times take N x M + M - 1 cycles, counted from the presentation
of the first body bundle to that of the fall-through bundle. A setup with a count of
one and a buffered setup cost nothing. None of this depends on how far the FTG runs
ahead.

As an example, a setup with a count of 3 over a body of 4 bundles, cut in cycle 20, is
in X in cycle 21. The first body bundle is cut in cycle 23 instead of 21, the body
bundles of the first run are cut in cycles 23 to 26, and the loop start is cut again in
cycle 28 and in cycle 33. The fall-through bundle is cut in cycle 37, 14 cycles after
the first body bundle, which is 4 x 3 + 3 - 1.

Predecode checks every bundle against a second copy of the levels, which follows the
bundles in fetch order as they leave X. A bundle that ends where a level loops back
but was not predicted to, or that was predicted to loop back where no level does,
raises a front-end correction to the right address. A transfer that the BTB predicted
and that leaves loop levels (``loop_pop`` above zero) raises a correction as well,
because the BTB does not know the count. In static code in the TCM none of these
corrections occurs.

Every restart brings the levels it needs. An execute redirect and a loop restart load
the levels that run from fetch from the loop stack as the restart leaves it, and a
front-end correction loads the levels after the correcting bundle from the copy in X.
An assertion checks at every delivered loop end that the predicted next address
agrees with the loop stack.

Buffered loops
--------------

A buffered loop is captured during its first iteration, which runs from fetch, and
replayed from the loop buffer from the second. The buffer is a single-port RAM of 64
expanded bundles, and each bundle of the first iteration is written into it as it
enters D. The replay sequencer reads the buffer one cycle ahead of delivery, so replay
delivers one bundle a cycle. The FTG predicts fall-through at the end of every level
that the loop buffer takes, so when replay starts the fall-through bundle is already
in D and the bundles after it wait in the fetch buffer. The aligner cuts the next one
in the last replay cycle, so that its corrections and taken exits count from there.
During replay the FTG, the fetch side, the TCM, the cache and the decompressor are
idle, and quiesce does not stop the replay. Neither the first loop-back nor the exit
costs a cycle, so N bundles run M times take exactly N x M cycles, for N up to 64 and
M up to 65,535.

In cycle terms, from the last bundle of the first iteration to the fall-through
bundle, every bundle is presented in the cycle after its predecessor is accepted, and
the replay holds while decode is not ready. The bundles after the fall-through follow
the cut rules as if the fall-through had been cut two cycles before it was presented,
or before it could have been presented, when only the in-flight limit held it back.

A buffered setup delivered while a capture or a replay is active belongs to it. Its
body is captured with the enclosing loop, and it replays from the same capture, so
nested buffered loops have no overhead at any level. A buffered setup delivered while
no capture is active starts a new capture that replaces the previous one. For example,
an outer loop of two bundles and an inner loop of five bundles, three and four times,
fills eight words of the buffer during the first outer iteration. The inner loop
replays from its second iteration on, and the outer loop from its second.

A capture is dropped when its body turns out to hold more than 64 bundles, a control
transfer or a loop setup that runs from fetch, on any redirect, and on a
dictionary or region write while it is held (see `Wait bundles in replay`_). Its levels
stay on the loop stack, and every bundle delivered after the write is expanded with the
new words.

Loop restart
~~~~~~~~~~~~

A loop-back of a buffered level that has no capture is not predicted by the front
end, because the FTG predicts fall-through there. The loop control then restarts the
front end at the loop start from D, as an execute redirect would. The loop start is
presented 4 cycles after the cycle in which the loop-end bundle is delivered, which
costs three bubbles. The iteration after the loop restart is captured, and replay
starts at the loop-back after that. A buffered level meets this once after every
redirect that leaves it on the stack while ``CTRL.LBUF_EN`` is set (an interrupt
return, for example) and once after
a dictionary or region write while parked in replay. A level whose capture was dropped
for a control transfer or for overflow also takes one loop restart, and from then on
runs from fetch until the next redirect. This holds for every level of the dropped
capture, the nested buffered levels included. Each takes its own loop restart at its
next loop-back, even when another level of the capture has restarted in the meantime.

For example, an interrupt taken in a buffered loop of 10 bundles returns with 40
iterations left. The rest of the interrupted iteration runs from fetch, its loop-back
costs three bubbles, the next iteration runs from fetch while it is captured, and the
last 38 iterations replay from the buffer.

Wait bundles in replay
~~~~~~~~~~~~~~~~~~~~~~

A replayed sleep or wait-for-frame bundle parks the replay sequencer, and the front end
stays held. The park begins one cycle after the bundle before it is first presented,
or could first have been presented, when only the in-flight limit holds it back. That
is where a fetched wait bundle would be in X, so replayed and fetched wait bundles
follow the same rules in `Sleep and wake`_. A wake in cycle w from then on, or
the latched wake in the first parked cycle, releases it. The successor (the next
replayed bundle, or the fall-through at the exit) is presented in cycle w+3, or in the
cycle after the wait bundle is accepted if that is later. A redirect that drops a
replayed wait bundle whose park has been released, by the latched wake or by a wake in
a parked cycle, sets the latch again, and one whose park has not been released leaves
the latch as it is. Once the
wait bundle is accepted, the parked replay counts as held for configuration writes.

Two parks can be open at once, because the park of a replayed wait bundle can begin
before the wait bundle in front of it has been released or delivered. This happens with
two replayed wait bundles in a row, and with a fetched wait bundle at a loop end whose
loop start is a replayed wait bundle. A wake then releases the older park, and the next
wake releases the younger one, also while the older wait bundle still waits for decode
or before its successor is presented. For
example, with a buffered body of two wait bundles A and B and a plain bundle C, A is
presented in cycle 40 and decode takes it in cycle 46. Wakes in cycles 41 and 42
release A and B, so B is presented in cycle 47 and C in cycle 48. With decode ready, A
delivered unreleased in cycle 40 and wakes in cycles 43 and 44 give B in cycle 46 and C
in cycle 47.

A dictionary or region write while parked in replay drops the capture and parks the
FTG on the successor instead, so a later wake still gives the successor in cycle w+3,
and the loop continues from fetch until its next loop-back, which is a loop restart. A
wake in the cycle of the write gives the successor in cycle w+4. A write in the cycle in
which a replay would start turns that loop-back into a loop restart.

A fetched wait bundle at the end of the first iteration parks the front end on the
fall-through bundle as usual. The wake then releases the front end, and the replay
presents the loop start in cycle w+3. A wait bundle whose delivery in cycle d takes a
loop restart parks on the loop start, which is then presented in cycle w+3 or d+4,
whichever is later. The wake w is the one that released the bundle's park, so a wake
taken before the delivery (while the bundle waits for decode, or the latched wake in the
first parked cycle) gives the loop start in cycle d+4 and is not needed again. This
holds for a replayed wait bundle released before or in the cycle of its delivery too.

A wait bundle that is the fall-through bundle of a replay is fetched, but its park
begins in the cycle in which it is first presented, after the replay, as if it had been
cut two cycles before. A wake during the replay, or while the loop-end bundle that
starts the replay is still in D, is therefore latched, and the park uses the latched
wake in its first parked cycle. While 16 bundles are unresolved the wait bundle is not
presented, so the in-flight limit delays the start of its park as well, and a wake in
that time is latched too. The successor of the wait bundle is then presented three
cycles after the wait bundle is first presented, or in the cycle after it is accepted
if that is later. For example, with decode always ready, a replay whose last
bundle is presented in cycle 50 presents the wait bundle in cycle 51 and its successor
in cycle 54 when the wake came in cycle 51 or during the replay (in cycle 48, 49 or
50, say), and in cycle w+3 for a wake in a cycle w after 51. A redirect that drops the
wait bundle follows the rules in `Sleep and wake`_. It sets the latch again when the
park has been released, by the latched wake or by a wake after the park began, and it
leaves a latched wake in place when it comes before the park begins.

Loop buffer enable
~~~~~~~~~~~~~~~~~~

``CTRL.LBUF_EN`` is read in two places only: when a loop setup is cut and when a
redirect restores the loop stack. A write to it takes effect from the cycle after its
access phase and costs no cycle by itself.

A loop setup from fetch reads ``LBUF_EN`` in the cycle in which it is cut. When both
``LBUF_EN`` and the setup's buffered flag are set, the level is buffered. Otherwise it
runs from fetch, with the costs given in `Loops run from fetch`_. The setup keeps this
choice until it is delivered, even if ``LBUF_EN`` changes while it waits in X or D. The
fall-through bundle of a replay is cut before the replay starts, as the sequential
successor of the loop-end bundle, so a setup there reads ``LBUF_EN`` before any write
made during the replay. A setup replayed from the loop buffer belongs to the capture
and does not read ``LBUF_EN``.

A live level keeps its mode when ``LBUF_EN`` changes:

* A capture in progress goes on, and the first loop-back of its level starts the
  replay as usual. A buffered setup cut into the body after ``LBUF_EN`` is cleared runs
  from fetch, so it drops the capture like an unbuffered setup, and the capture's level
  then takes one loop restart and runs from fetch (see `Loop restart`_).
* A replay in progress runs to its exit, also when it is parked on a wait bundle. A
  write in the cycle in which a replay would start does not stop it. Only the
  dictionary and region writes turn that loop-back into a loop restart.
* A buffered level without a capture, after a dictionary or region write for example,
  takes its loop restart at the next loop-back and is captured there, whatever
  ``LBUF_EN`` is at that point.
* A level that runs from fetch keeps running from fetch after ``LBUF_EN`` is set.

A redirect reads ``LBUF_EN`` in its own cycle for every level it leaves on the stack,
for an interrupt return as well. With ``LBUF_EN`` set, a level with the buffered flag
has no capture and takes one loop restart at its next loop-back, as `Loop restart`_
describes. With ``LBUF_EN`` clear, it runs from fetch, and every loop-back costs one
bubble from the first one on, because the redirect hands the level to the FTG loop
predictor directly. A level whose capture was dropped for its content is read again in
the same way.

As an example, ``LBUF_EN`` is cleared while a buffered loop of 8 bundles with a count
of 100 replays. The replay goes on, and the loop still takes exactly 800 cycles. A
buffered setup with a count of 5 that is cut after the write runs from fetch. Its first
body bundle is cut two cycles late, and each of its four loop-backs costs one bubble.

Interrupts
----------

A redirect with ``i_exe_loop_save`` is an interrupt entry. The loop stack as restored
by that redirect appears on ``o_loop_stack`` in the next cycle and stays there until
the next save, and the live loop stack is cleared, so the handler starts with three
free levels. A redirect with ``i_exe_loop_restore`` is an interrupt return and loads
``i_exe_loop_stack`` as the loop stack. Both drop any capture.

The counts live in the saved stack, so a handler that runs the same loop code leaves
the interrupted loop's count intact, and a handler loop inside three nested loops does
not fault. After the return, each buffered level takes one loop restart at its next
loop-back (see `Loop restart`_).

Instruction cache
=================

The cache holds 8 KiB in two ways of 128 sets with 32-byte lines. Address bits 11:5
select the set and bits 31:12 form the tag. The tags, a valid bit and the key slot of
every line, and an LRU bit for every set are flops banked by set parity, so a block
that crosses a line boundary looks up both of its lines in one cycle. The data sits in
four single-port macros of 128 x 128 bits, one for the even and one for the odd
packets of each way. A fetch reads both ways' macros in A while the tags are compared,
and the hit way picks the data in L. A hit therefore takes as long as a TCM read and
follows the same cycle rules in `Pipeline and timing`_.

Lookup
------

Every packet that the fetch reads outside the TCM is looked up in A and gets one of
these outcomes:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Packet
     - Outcome
   * - In no enabled region
     - Region fault on the whole packet. Nothing is read.
   * - In an encrypted region whose key slot is not loaded
     - Key fault on the whole packet. Nothing is read.
   * - Its line is valid in the cache
     - Hit. The data reaches the aligner in L.
   * - Its line is being read by a fill buffer or a prefetch, and no invalidate or
       zeroize has covered that read
     - The packet waits for that read.
   * - Any other
     - Miss. A demand fill buffer is allocated, and its read is presented in the next
       cycle, or the miss is deferred (see below).

There are four line buffers, one for each read ID: IDs 0 and 1 are the demand fill
buffers and IDs 2 and 3 hold the prefetches. A buffer is busy from its allocation until
its line is installed or dropped. A demand buffer takes a new read only once it is no
longer busy and the external port has also freed its ID. A prefetch ID can take its next
read while its buffer still holds a complete line that waits to be installed (see
`Prefetch`_). Two packets of one line that miss together share one buffer, and
a block whose two lines both miss takes both demand buffers. Of two waiting reads of one
kind, the cache shows the external port only the older one, so the reads of each kind
are presented in the order of their misses even when the four-cycle spacing of
encrypted reads holds them back.

A miss that finds no free demand buffer is deferred. A free buffer is set up for its
lane before the lookup result is known, the first free buffer for the first packet and
the second for the second packet, so a miss of the second packet is also deferred when
the first packet holds the only free buffer. Each lane has one deferred entry, which
takes the first demand buffer that frees, lowest ID first, and its read is then
presented in the next cycle. While a miss is deferred, the fetch reads
no packet outside the TCM, so hits are never held back by busy buffers, only by a
deferred miss. TCM fetch and delivery of what is already fetched go on. A redirect or a
front-end correction drops the deferred misses with their packets, and a deferred miss
counts as allocated at its lookup for the invalidate and zeroize rules below. A packet
outside the TCM that is followed by a TCM packet is read alone. While the Q-Channel is
not in run, ``o_qactive`` is high for a waiting demand read, a deferred miss, and a
waiting prefetch read that a lookup has joined, because the fetch waits for each of
them. A prefetch read that no lookup has joined does not raise ``o_qactive``, because
it is dropped (see `Prefetch`_).

A join lasts only as long as the packets that made it. A redirect or a front-end
correction in cycle r drops every packet in the fetch buffer, so from cycle r+1 no
prefetch read counts as joined until a later lookup joins it again. A lookup in cycle
r belongs to the dropped path and joins nothing. For example, a lookup joins a
prefetch read that waits behind a read held by ``ARREADY`` low, and a redirect then
sends the core to TCM code. A Q-Channel request then drops the prefetch read like any
other that was never joined, and ``o_qactive`` stays low for it. If the channel is
already stopped at the redirect, the read is dropped in cycle r+1 and ``o_qactive``
falls in that cycle unless something else waits. Demand reads are not dropped this way,
and a demand read that is not presented yet still waits for the exit with ``o_qactive``
high.

Misses
------

A demand read starts at the critical beat, the beat that holds the first parcel the
fetch needs from its line. That is the block's entry parcel for the first packet of a
block and parcel 0 of the packet otherwise. For example, a redirect to 0x8000_0A1C
reads the line at 0x8000_0A00 from the beat at 0x8000_0A18, so the beats arrive in the
order 3, 0, 1, 2.

A packet that waits keeps its slot in the fetch buffer. Each of its two beats is
written into the slot, with its fault, in the cycle the beat reaches the cache, which
is one cycle after the external port accepts it when no keystream wait intervenes. A
bundle is cut once every beat it uses is there, so a bundle whose last beat reaches
the cache in cycle b can be cut in cycle b+1. When the beat arrives while its packet
is in L, the bundle can be cut in cycle b itself.

Faults are kept per beat. A bundle gets the fault of the first faulted beat among
those that hold its parcels, and a bundle that uses no faulted beat is delivered
normally even when its packet has one. When the beat that holds the header is faulted,
the bundle is cut at once with that fault.

Installs
--------

When all four beats of a read have arrived, the line is installed unless a beat had a
bus error or was killed, or an invalidate or a zeroize covered the read. Otherwise the
buffer is released at once. Lines are installed one at a time, the lowest ID first.
The line is written in two halves, the even packet and the odd packet. A half is
written in a cycle in which the fetch does not read that half's macros, so both halves
can go in one cycle, and a fetch never waits for a line write.

The victim way is chosen when the line's writing starts, one cycle before its first
data write. It is an invalid unlocked way (way 0 before way 1), else the LRU way if it
is unlocked, else the other way if that one is unlocked. With both ways locked, the
line is not installed, so every later lookup that finds no read of the line in progress
reads it again. A line that two fetch blocks touch can then be read twice in one pass
over the code. The victim stops hitting from the cycle after the start, so before the
first data write, and the new line becomes valid in the cycle after its last data
write (rule 4 under `Reads, fills and lookups that meet`_). Its buffer stays busy until
then, so a lookup of the line in between waits for the buffer. The LRU bit of a set
points at the way that was not used last. Installs update it at once and hits one
cycle later.

Invalidate and zeroize
----------------------

Invalidate by line clears the line that holds a given address, and invalidate all
clears every line, locked ways included. The cache registers the request, so the lines
are cleared at the end of the cycle after the register write, and a lookup in that
cycle can still hit. A fill in flight that the invalidate covers completes on the bus,
keeps serving the bundles waiting for it, and is not installed.
``CACHE_STATUS.INV_BUSY`` waits for the covered reads that had issued on the bus by the
cycle after the write. With the write's access phase in cycle w, and c the cycle in which
the last of these reads hands its last beat to the cache, ``INV_BUSY`` is set in every
cycle from w+1 to c and is clear from cycle c+1, or from w+2 if that is later. A covered
line whose beats are all in by then but which is not yet installed holds it in w+1 only.
With no covered read issued and no covered line waiting to be installed, ``INV_BUSY``
stays clear.
The external port hands a beat to the cache in the cycle after its R handshake, so
normally ``INV_BUSY`` clears two cycles after the last R beat. For example, a write in
cycle 100 that covers a read whose last beat is accepted in cycle 110 reads as set from
cycle 101 to 111 and as clear from 112. A beat is handed over later when the port sends
a beat of a lower read ID in that cycle, and a prefetch read queued behind a full line
buffer hands over no beat before the line ahead of it has left the buffer. A covered
read that still waits to issue, for example for the Q-Channel, does not hold
``INV_BUSY``. A lookup from the second cycle after the write misses and issues a new
read. An invalidate covers every read allocated up to
and including the cycle of the write, also one that has not issued yet because the
Q-Channel is not in run. Such a read carries the region attributes of its lookup, which
software may have changed before invalidating. A read allocated in the cycle after the
write is not covered.

Every line keeps whether it came from an encrypted region and its key slot. A zeroize
of a slot clears every encrypted line of that slot at the end of the cycle after the
write, and no read under that slot that is in flight or allocated by then is
installed. A killed read that the external port cannot be presenting yet, either a
deferred miss or a read held back behind an older one of its kind, never goes on the
bus, and neither does a killed prefetch read that is not presented yet (see
`Prefetch`_). Its four beats complete in the cache with the key fault, so the bundles
waiting for it are delivered with the key fault.

The cache does not track region writes, so software invalidates it after changing a
region that covers cached code.


External path
=============

Reads
-----

The external fetch port is an AXI4 read master with a 64-bit data bus and four reads
in flight, each with its own ID: IDs 0 and 1 serve the two demand fill buffers and IDs
2 and 3 the two prefetches. Every read is a WRAP burst of four 8-byte beats (``ARLEN``
3, ``ARSIZE`` 3) whose address is that of the critical beat, with ``ARCACHE`` 0010b
and ``ARPROT`` 100b. A demand read is presented in the cycle after its miss is found
in A, unless a rule below delays it. The beat at byte address A carries byte A in bits
7:0 and byte A+7 in bits 63:56. Beats of different reads can arrive in any order and
interleaved.

The port presents at most one new read a cycle, in the cycle its request reaches the
port from the cache. Demand reads go before prefetch reads, and within each kind the
lower ID goes first. A presented read stays unchanged until ``ARREADY``, and no other
read is presented meanwhile. An ID takes a new read only after its previous read has
been freed (rule 1 under `Reads, fills and lookups that meet`_).

``RREADY`` is high whenever the IFU is out of reset, so the R channel never stalls.
Each read has a ciphertext buffer where a beat waits until its keystream is ready.
``RRESP`` with bit 1 set (SLVERR or DECERR) marks the beat's eight bytes as faulted.

The port hands at most one beat a cycle to the cache, and the beats of one read leave
in burst order. A beat accepted in cycle c leaves in cycle c+1 when it needs no
keystream or its keystream is ready by cycle c. A beat that has to wait leaves in the
cycle after its keystream is ready. When beats of several reads could leave in one
cycle, the lowest ID goes first, so demand beats pass prefetch beats and a beat that
loses waits for the next cycle. A beat with a bus error and a killed beat do not wait
for their keystream. The port frees an ID in the cycle its last beat leaves, or for an
encrypted read issued in cycle i in cycle i+11 if that is later, and the ID can take a
new read from the next cycle. A prefetch read that is issued while the previous line
of its ID still waits in the line buffer keeps its beats in its ciphertext buffer. If
that line is installed or dropped in cycle r (its buffer is free from r+1), the first
beat of the read leaves no earlier than cycle r+2.

Bus errors are precise. A read with an error beat is not installed, and its error
bits travel with its bytes. A bundle built from any such byte is delivered with the
bus-error fault, and bytes that are never delivered raise nothing. A prefetched line
with an error that is never used is simply dropped. A demand fetch that later needs
the line misses and reads it again.

Decryption
----------

For an encrypted region the keystream of a beat is the PRESENT encryption of its
counter block under the region's key slot, with an 80-bit or a 128-bit key as the
slot's size gives. The counter block holds the region nonce
in bits 63:32 and the beat's byte address divided by eight in bits 31:0, and the
plaintext is the beat XOR the keystream. For example, with the nonce 0x1234_5678 the
beat at 0x8000_0A08 uses the counter block 0x1234_5678_1000_0141. The cipher state
bit b0 is bit 0 of the beat, and the key (k79..k0 or k127..k0) is written in three or
four register words (see the interface document).

The keystream engine registers a read's counter in the cycle the read issues
(``ARVALID`` and ``ARREADY``) and takes the four counter blocks of the line in beat
order, one a cycle, from the next cycle. The result of the last stage can be used in
the cycle it is computed, and the read's keystream entry keeps it after that. The
keystream for beat k of a read issued in cycle i is therefore ready in cycle i+8+k.
For this reason reads of encrypted lines issue at least four cycles apart, which costs
no bandwidth because a line takes four beats. A decrypted beat reaches the aligner in
the same cycle as a plaintext beat accepted in the same cycle would, whenever its
keystream is ready by the cycle it is accepted. Decryption therefore adds no cycle to
a sequential miss whose first beat returns eight or more cycles after the read issues.

Each keystream entry is pending, ready or killed. A zeroize of a key slot clears the
key, kills every pipeline stage and keystream entry that used it (a read issued in
the same cycle included), clears the keystream those entries hold, and invalidates
every cache line filled under it. A killed
beat is accepted and dropped, its read completes on the bus and is not installed, and
a bundle that uses its bytes is delivered with the key fault. A beat that is killed
and also has a bus error carries the key fault. A fetch into an encrypted region whose
key slot is not loaded also delivers the key fault and issues nothing.

The engine sees a zeroize in the cycle of the ``KEY_ZEROIZE`` write, and from the next
cycle on it hands out no keystream of that slot. A beat decrypted before then is not
taken back, so bytes that already reached the aligner are delivered as they are, but
their line is never installed. A read that issues while its slot is not loaded, as in
rule 2 below, is killed as a whole from its issue, and its blocks still pass the
engine so that its ID is freed at the usual time.

PRESENT-80 and PRESENT-128
--------------------------

The engine implements PRESENT with an 80-bit key as defined in *PRESENT: An
Ultra-Lightweight Block Cipher*, section 3, and with a 128-bit key as defined in its
appendix. We take from it the 64-bit block, the
S-box, the bit permutation and the key schedule. The cipher has 31 rounds of round-key
addition, S-box layer and permutation layer, followed by a final addition of the 32nd
round key (key whitening). Each round key is the top 64 bits of the 80-bit key
register. After each round key is taken, the register is rotated left by 61 bits, the
S-box is applied to its top nibble, and the round counter is XORed into bits 19 to 15.
With a 128-bit key the round key is k127..k64, the register is rotated left by 61 bits,
the S-box is applied to k127..k124 and to k123..k120 separately, and the round counter
is XORed into k66..k62. The paper's appendix gives the 80-bit test vectors. For
128-bit keys we use these known answers (plaintext, key, ciphertext, hex): 0, 0,
96db702a2e6900af; ffffffffffffffff, 0, 3c6019e5e5edd563; ffffffffffffffff, all ones,
628d9fbd4218e5b4. The S-box design criteria are in its
section 4, and a model test checks the model's S-box against them.

The engine has eight pipeline stages of four round slots each, 32 slots for the 31
rounds and the whitening. Stage n holds rounds 4n-3 to 4n, so the eighth stage holds
rounds 29 to 31 and the whitening. Its result goes to the external port in the cycle
it is computed and into the read's keystream entry at the end of that cycle. The key
schedule is computed beside the data in every stage, so the engine takes one block a
cycle and a block keeps the key it entered with. Each stage carries a 128-bit key
register and the key size beside the state, and each round applies the schedule of its
block's own size. An 80-bit key is held in the top 80 bits of that register, so the
round key is bits 127:64 for both sizes, and each round picks one of the two updated
registers with a 2:1 mux a bit. Blocks of 80-bit and 128-bit slots therefore follow
each other in any order, cycle by cycle, with the same latency, and the keystream of
beat k of a read issued in cycle i is ready in cycle i+8+k for both sizes.

Reads, fills and lookups that meet
----------------------------------

The protocol models (see the protocol models document) showed five places where two
events on one read, line or way need a fixed order. The design keeps these rules:

1. A read ID and its ciphertext buffer are free again only when the last beat has
   been accepted and the keystream of the last beat is ready, whichever is later
   (cycle i+11 for a read issued in cycle i). A read whose beats all carry errors or
   were killed would otherwise hand its ID to a new read that is then decrypted with
   the old read's keystream.
2. A zeroize also kills a read that was presented before it and is accepted after it.
3. A prefetch of a line that the lookup in A misses in the same cycle is dropped, so
   the line is read once and installed once.
4. The victim way stops hitting (its valid bit is cleared) at the first data write of
   the new line, not when the line is installed. A lookup between the writes would
   otherwise hit the old tag and get half of the new line.
5. Line writes are serialized. A fill starts writing only when no other line write is
   in progress, so two fills never pick the same invalid way.

Prefetch
--------

The prefetcher follows L, the line of the latest packet that the fetch looked up
outside the TCM in an enabled region, and offers the cache lines L+1 and L+2 in that
order, one a cycle, from the second cycle after the lookup. The cache takes an offered
line as done when the line is valid, held by a line buffer or a deferred miss, or
allocated to a prefetch ID, whose read starts at beat 0. When L changes, the
prefetcher starts again at the new L+1, and prefetches already requested go on. A line
is offered only when it lies outside the TCM, its lowest matching region is the region
of L, its key slot is loaded if the region is encrypted, and ``CTRL.PREFETCH_EN`` is
set. For example, with a region that ends at 0x8000_0FFF and L at 0x8000_0FC0, only the
line at 0x8000_0FE0 is prefetched. A demand miss has priority over a prefetch when
both could issue in one cycle, and a prefetch of the line that the lookup in A misses
in the same cycle is dropped (rule 3).

Staying two lines ahead
~~~~~~~~~~~~~~~~~~~~~~~

In straight code with bundles of about ten bytes the fetch moves on by one line every
three cycles or so, while a read keeps its ID for its first-beat latency plus a few
cycles. If a prefetch ID also waited for its line to be installed, which takes at least
three more cycles after the last beat and longer while demand lines or fetch reads hold
the line writer, the offer of L+2 would often still be waiting when the fetch reached
that line, and it would become a demand miss. We therefore let a prefetch ID take its
next read as soon as the external port has freed it (rule 1), even when its buffer
still holds the previous line. A prefetch ID takes an offered line in a cycle in which:

* the port has freed the ID in an earlier cycle, and
* its buffer is free, or holds a complete line that waits to be installed or dropped
  and no later read of the ID is waiting.

When both prefetch IDs can take it, ID 2 goes first, and a free buffer goes before one
that still holds a line. The new read is requested, and it is presented in the next
cycle as in `Reads`_. Lookups join it like any read in progress. Its beats wait in the
port until the previous line of the ID has been installed or dropped, and the read
takes over the buffer in the cycle after that (see `Reads`_ for the beat timing). The
line writer itself does not change, so lines are still installed one at a time, lowest
ID first.

Demand misses in straight code
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line is a demand miss when the fetch looks it up in A before a prefetch ID has taken
it. A prefetch ID takes an offered line in the first cycle in which it can take a read
as above. If the lookup in A misses the same line in that cycle, rule 3 drops the
prefetch, and the demand read is presented in the next cycle, which is when the
prefetch read would have been presented. So a demand miss of a line that the
prefetcher has offered always means that neither prefetch ID could take a read from
the offer until the cycle before the lookup. Seen at the ports in the steady state of
straight plaintext code with ``ARREADY`` high, a demand read presented in cycle d means
that the port freed each prefetch ID in cycle d-2 or later, or had not freed it by
then.

In straight code the fetch waits for the data of line X-2 while its four packets hold
X-2 and X-1. It looks up X in the cycle after it cuts the last bundle that starts in
the first packet of X-2. By then the prefetcher has offered X, as the line after X-1
or the second after X-2. When the two prefetch IDs hold X-2 and X-1, the ID of X-2 can
take X from the cycle after the last beat of X-2 leaves the port. That is no earlier than the lookup of X
unless the last bundle that starts in the first packet of X-2 ends in its fourth beat,
so X is usually a demand miss. The prefetch ID freed by X-2 then takes X+1 and the one
freed by X-1 takes X+2, and X+3 is the next demand miss. Straight code from a cold
cache therefore settles into groups of three lines, one demand read and two prefetch
reads, and the second demand ID stays idle. When the last bundle that starts in the
first packet of X+1 ends in its fourth beat, the lookup of X+3 comes a cycle after the
ID of X+1 is free, X+3 is prefetched too, and that group has four lines.

The table shows one group for plaintext code with a first-beat latency of 8 cycles and
``ARREADY`` high. Encrypted code gives the same cycles for the data, because its reads,
four cycles apart, still return their beats back to back.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Event
   * - 100
     - The last beat of X-2 leaves the port, which frees its prefetch ID.
   * - 101
     - The fetch looks up X and misses. The offer of X is dropped (rule 3).
   * - 102
     - The demand read of X is presented.
   * - 103
     - The free prefetch ID takes X+1, the line after X.
   * - 104
     - The read of X+1 is presented, and the last beat of X-1 frees the other
       prefetch ID.
   * - 105, 106
     - That ID takes X+2, and its read is presented.
   * - 110 to 113
     - The beats of X arrive.
   * - 114 to 117
     - The beats of X+1 arrive. The last bundle that starts in its first
       packet ends in its third beat and is cut in cycle 118.
   * - 118 to 121
     - The beats of X+2 arrive. The last beat of X+1 leaves in cycle 118.
   * - 119, 120
     - The fetch looks up X+3 and misses, and its demand read is presented.

With decode always ready, straight external code is limited by the reads in flight
and not by the bus. The demand read of X+3 is presented Lat + 10 cycles after that of
X, where Lat is the first-beat latency: Lat cycles to the first beat of X, six beats to
the third beat of X+1, and four cycles to bring that beat to the cache, cut the bundle
that ends in it, look up X+3 and present its read. A group of three lines therefore
brings 96 bytes every Lat + 10 cycles, which is 5.3 bytes a cycle at a latency of 8
and 3.7 at 16, while the R channel could carry 8. A group of four lines, as above,
raises the mean a little. Bundles per cycle follow by dividing by the mean bundle
length in bytes. The tests ``xip_straight_rate`` and
``prefetch_ahead`` measure demand reads per line and bundles per cycle for plaintext
and encrypted straight code at first-beat latencies of 8 and 16 cycles (``make test``),
and the README lists the figures beside the bus limit.

Stops
~~~~~

The prefetcher stops in three cases:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Stop
     - First stopped cycle s
     - Over from
   * - Park correction of a sleep or wait-for-frame bundle, raised when the bundle
       is first in X in cycle x
     - s = x+1. With decode ready that is the cycle in which the wait bundle is
       first presented, and it is never later.
     - The cycle after a wake releases the park or a redirect drops it, or after
       the front end has left the park otherwise.
   * - Q-Channel request, ``i_qreq_n`` first sampled low at the end of cycle q
     - s = q+2, the first cycle with the synchronized request low.
     - The cycle in which ``o_qaccept_n`` rises again (see `Quiesce`_), which is the
       first cycle in which reads can be presented again.
   * - Zeroize of a key slot by a ``KEY_ZEROIZE`` write in cycle z. This stop
       covers only the lines of that slot.
     - s = z+1
     - Reset, because a zeroized slot stays locked until then.

From cycle s until the stop ends:

* The prefetcher offers no line, and no prefetch read is newly presented on AR.
* A prefetch read that was presented in cycle s-1 or earlier and not accepted stays
  presented and unchanged until ``ARREADY``, as AXI requires. Its handshake is the only
  prefetch AR handshake that can happen in or after cycle s.
* A prefetch read that was issued (accepted on AR) completes on the bus as usual, and
  its line is installed if it is clean.
* A prefetch read that is allocated but not presented in cycle s-1 is dropped, never
  goes on the bus, and frees its ID. The drop is in cycle s. A read queued behind a line
  still in its buffer is dropped by s+1, or after a zeroize once it has taken over the
  buffer.

For a zeroize these rules apply to the lines and reads of that slot only. The stops
differ in what happens to a dropped read that the fetch waits for. On a Q-Channel
request, a prefetch read that a lookup has joined is not dropped. It waits like a demand
read, keeps ``o_qactive`` high, and is presented after the exit. A redirect or a
front-end correction ends the join (see `Lookup`_), so such a read is dropped at the
stop like any other, or in the cycle after the restart when the stop came first. On a park, every
packet that could have joined a prefetch read is dropped with the correction, so no
read is kept. A latched wake can release the park in cycle s itself, and the successor
is then looked up while reads are still being dropped, in cycle s, or in cycle s+1 for a
read queued behind a line, which is dropped then even though the stop is over. Such a
lookup does not join a read that is being dropped, so its line misses and is read on
demand. On a zeroize, a dropped read is killed, so its four beats complete in
the cache with the key fault, and a bundle waiting for it is delivered with the key
fault. The prefetcher also forgets L during a park or a Q-Channel stop, and it
starts again at L+1 of the first lookup made in the last stopped cycle or later, with
the region and key state of that time.

Regions need no stop. A line outside the region of L is never offered, so no prefetch
read ever crosses a region end or reaches the TCM. Region registers can be written
only while the Q-Channel is stopped, which drops every prefetch read that no lookup has
joined.

A sleep or wait-for-frame bundle that replays from the loop buffer is not predecoded,
so it does not stop the prefetcher. The fetch side is idle during replay, so L does not
move, and at most the two lines after it are read.

Faults
======

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Fault
     - Raised when
   * - 0
     - none
     -
   * - 1
     - bus error
     - a byte of the bundle came from a beat with an error response
   * - 2
     - key
     - a byte of the bundle came from a killed beat, or from an encrypted
       region whose key slot is not loaded
   * - 3
     - region
     - a parcel of the bundle lies in the external window and in no enabled
       region, or the build has no external path
   * - 4
     - loop
     - see `Loop faults`_
   * - 5
     - illegal encoding
     - see `Illegal encodings`_
   * - 6
     - ECC
     - a word of the bundle read from the TCM holds an uncorrectable error, or
       the same cache line does again after the bundle's retry (see `Fetch path`_)

A bundle's parcels are those its header's slot count and compressed mask give. A fetch
fault (bus error, key, region or ECC) on any of them wins over the illegal-encoding and loop
faults, and the fault of the first faulted parcel in address order is delivered. An
illegal encoding wins over a loop fault. For a faulted bundle only its address and
fault code are defined. When the header parcel itself is faulted, the bundle address
is that of the header parcel.

A faulted bundle is the last one delivered until the next redirect, and it changes no
loop, history or return-stack state. Behind a bundle with a fetch fault or an illegal
encoding nothing is cut and no ECC decision is taken, but behind a loop fault the aligner
cuts on until the redirect, and the bundles cut there take their ECC decisions as usual,
so a correctable word in one of them is retried, entered into the correction buffer and
counted. The address and code of the last delivered fault are kept in ``FAULT_ADDR`` and
``FAULT_INFO``.


ECC and scrubbing
=================

Every aligned 8-byte word of the TCM and of the cache data array carries eight check
bits of a (72,64) SECDED code. A 128-bit row holds two words and 16 check bits, kept in a
second macro beside each data macro and read and written with the data. Cache tags,
valid, lock and LRU bits, the loop buffer, the dictionary, the BTB and all flops are not
protected. A single-bit error is corrected, and a double-bit error is detected. Every
build has ECC, the TCM-only build in its TCM.

Errors change no delivered bundle except through fault 6. Without errors every fixed
cost of the design holds, also while the scrubber runs, and a correctable error costs
one retry of the bundle that uses it (see `Fetch path`_).

Code
----

Check bit i of a word covers the data bits whose column has bit i set, and its own
column is ``1 << i``. Data bits 0 to 55 take the 56 bytes of weight three in increasing
order (0x07, 0x0B, 0x0D, 0x0E, 0x13 and so on up to 0xE0). Data bits 56 to 63 take 0x1F
rotated left by 0 to 7 (0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F). Every column has
odd weight, and every check bit covers 26 data bits. Check bits 7:0 of a row belong to
data bits 63:0, and check bits 15:8 to data bits 127:64.

The syndrome is the check bits computed from the data XOR the stored ones. A zero
syndrome is clean. A syndrome equal to a column is a correctable error of that bit, of
a data or a check bit. Any other syndrome is uncorrectable. Zero data has zero check
bits, so an initialized row is all zeros. Some known answers:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Data
     - Check bits
   * - 0x0000_0000_0000_0001
     - 0x07
   * - 0x8000_0000_0000_0000
     - 0x8F
   * - 0xFFFF_FFFF_FFFF_FFFF
     - 0x00
   * - 0x0123_4567_89AB_CDEF
     - 0x42
   * - 0xDEAD_BEEF_CAFE_F00D
     - 0xD7

``ECC_CTRL.CHECK`` (reset 1) turns checking off. Then every word reads as clean, nothing
is corrected, retried, refused or recorded, and the data is used as read. Writes always
encode.

Loader writes and reads
-----------------------

A word that a write sets in full gets fresh check bits. The loader gathers the beats of a
burst that fall on one row as before, and treats each of the row's two words on its own:

* A word with all eight byte strobes set is encoded afresh.
* A word with no strobe set is copied with its stored data and check bits, so a latent
  error there stays visible instead of being sealed under new check bits.
* A word with some strobes set is read, corrected, merged with the new bytes and
  encoded. A corrected error is counted. If the word holds an uncorrectable error, it
  is left exactly as it was, data and check bits, and the error is recorded with the
  word's address. The other word of the row is still written, and so are the other
  rows of the burst, whose single response is ``SLVERR``.

A row with both words set in full is written without a read in one cycle in which its
half is free. Any other row takes a read, one merge cycle and a write, the read and the
write each in a cycle in which its half is free, as before. A row with an error costs
no extra cycle, so a closed row is still written by the third cycle in which its half
is free. The event of a merge reaches the registers two cycles after the row's read,
which is made in the first cycle after the row's last W handshake in which its half is
free. With that handshake in cycle h and the half free in h+1, the event reaches them in
h+3. For example, a one-beat write of bytes 2 to 5 into a word with a single
flipped bit writes the corrected word with the four new bytes and answers ``OKAY``, and
the same write into a word with two flipped bits changes nothing in that word and
answers ``SLVERR``.

Loader reads are corrected in the read pipeline with the same latency. Every beat
decodes the whole word it reads from. A beat whose word is uncorrectable answers
``SLVERR`` with zero data and is recorded with its word's address, and a beat whose word
is corrected answers ``OKAY`` with the corrected bytes and is counted once. The event of
a read beat reaches the registers two cycles after the beat's row read, which is the first
cycle in which the beat can be presented on R. With ``RREADY`` held high that is the cycle
of the beat's R handshake, and under R backpressure the event comes before the handshake.
A burst of
narrow beats that reads one word with a flipped bit four times counts four corrected
words.

``ECC_INJECT`` holds a 16-bit mask that is XORed into the 16 check bits of the next row
that the loader writes, fresh and copied words alike, and a partly written word kept for
an uncorrectable error too, after which the register reads zero. Bits 7:0 of the mask
belong to the lower word of the row. A burst whose beats all
fall outside the TCM writes no row and does not take the mask, and initialization never
takes it. The mask lets firmware test its error handlers, for example 0x0001 gives a
correctable error and 0x0003 an uncorrectable one in the lower word.

Initialization
--------------

Rows that were never written hold random check bits, and most random words decode as
uncorrectable, so a partial-strobe write into them would be refused. The TCM is
therefore written with zeros and valid check bits by hardware after every reset, one
row of all four halves a cycle. With cycle 0 the first cycle with ``i_rst_n`` high, the
rows are written in cycles 0 to R-1, where R is 2,048 with 64 KiB banks and 256 with
8 KiB banks. ``ECC_STATUS.INIT_BUSY`` is set in those cycles. The loader slave accepts
no address before cycle R, and no TCM read is made before cycle R, so the first bundle
after a redirect sampled in cycle t is cut no earlier than cycle R+1. A reset during an
initialization starts it again from the first row.

A write of 1 to ``ECC_CTRL.INIT`` in cycle t (its APB access phase) starts the
initialization again, and ``INIT_BUSY`` is set from cycle t+1. From cycle t+1 the loader
accepts no AW, W or AR and issues no read beat, correction write-backs and the
scrubber get no access, and fetch makes no TCM read. The rows are written in R cycles
from the first cycle u after t in which no loader row is waiting for its write. A row
waits from the cycle after the beat that closes it until the cycle after its write, and
the last row of a burst also waits for the previous write response to be accepted, so
a master that holds BREADY low delays the initialization. ``INIT_BUSY`` clears, and the
loader accepts transfers again, in cycle u+R. With the loader idle u is t+1, so that is
cycle t+1+R.

What was in flight when the request came is ordered by these rules. A row closed before
cycle t+1 is written before the initialization and then cleared. Beats of an open row
gathered before t+1 are kept, and once the initialization is done the rest of the burst
is accepted and its rows are merged into the zeroed rows. Read beats issued before t+1
return the old data, and the rest of the burst is read after the initialization. A write
to ``INIT`` while ``INIT_BUSY`` is set is ignored.

Fetch path
----------

The syndromes of the words read in L are computed beside the aligner and registered
with the packets, and nothing in L waits for them. A word read from the correction
buffer is checked like a macro word, so a corrected word reads clean and a word kept as
read still reads uncorrectable. Words from a line buffer and words of a faulted beat are
not checked. A word's error matters only when a bundle that would be delivered uses one
of its bytes, and the decision is taken from registers alone when the bundle is first in
X. The words a bundle uses are those that hold its parcels, up to but not including the
first word with a bus-error, key or region fault, because the bundle delivers that fault
anyway. When the header's word is correctable, the parcels follow from the corrected
header, so a flipped length bit never adds a row that the bundle does not use. It leaves
out a row that the bundle uses in one case only: the corrected length reaches into the
next packet, and when the bundle is cut that packet is not yet in the fetch buffer or is
not the next one in address. The retried bundle then finds that packet's error again and
is retried a second time, which enters its row. The rules apply in this order:

#. The header's word is uncorrectable and not stale. From the TCM, the bundle is
   delivered with fault 6. From the cache, the line is invalidated and the bundle is
   retried. The header's length is unknown then, so no other word is looked at.
#. A word that the bundle uses holds a correctable error, or holds any error and is
   stale (see below). The bundle is retried.
#. A word that the bundle uses is uncorrectable. The first such word decides. From the
   TCM the bundle is delivered with fault 6. From the cache the line is invalidated and
   the bundle is retried.

A retried bundle is not delivered. It and everything younger is dropped, and the front
end restarts at the bundle's own address with the prediction and loop state from before
it, as for the refetch of a BTB false hit. A retry wins over every fault and over an
illegal encoding of the same bundle, because its bytes may be wrong. A retried bundle
changes no loop, park, history or return-stack state, raises no correction of its own
and does not train or remove a BTB entry. A bundle that a redirect, a correction or a
park drops before its decision raises nothing, and neither does a word that no bundle
uses. A decision taken in a cycle with a redirect or a loop restart is dropped with the
bundle.

The row of every correctable word that a retried bundle uses is entered into the
correction buffer, unless the packet is stale. The entry holds both words of the row,
so a bundle that uses two rows enters both in the same cycle. A later fetch of a row
that has an entry takes the entry's data, which decodes clean, so the retry delivers
correct data even with a stuck bit, and every later fetch of that row costs nothing
until the entry leaves.

Cost of a retry
~~~~~~~~~~~~~~~

The retry is a front-end correction raised by the bundle in its first X cycle x, with
the bundle's own address as the target. The bundle is cut again in x+2, is in X in x+3
and is presented in x+4 instead of x+1. **A retry costs exactly 3 cycles** when the
packets hit again, for the TCM and for a cache hit, whether the bundle uses one row or
two. A row that already has an entry costs nothing. For example, a redirect sampled in
cycle 10 into a TCM row with a flipped bit in the first bundle presents that bundle in
cycle 17 instead of 14, and a wake in cycle w whose successor has a flipped bit presents
it in w+6 instead of w+3.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Error in a word the bundle uses
     - Cost
   * - Correctable, row without an entry (TCM or cache hit)
     - 3 cycles, once
   * - Any error, row with an entry (its corrected words read clean)
     - none, or fault 6 for a word kept uncorrectable
   * - Any error in a stale packet, the error gone when read again
     - 3 cycles
   * - Correctable error in a stale packet that is still there when read again
     - 6 cycles (a second retry, which enters the row)
   * - Correctable error in the next packet, reached only by the corrected header's
       length, that packet not yet held when the bundle is cut
     - 6 cycles (a second retry, which enters the row)
   * - Uncorrectable, TCM
     - no retry, fault 6
   * - Uncorrectable, cache
     - the retry misses, and the miss takes its usual time

Under backpressure the retry's cycles are absorbed like those of a correction. When the
retried bundle is the fall-through of a buffered loop, it is decided in its first X cycle
x, before the replay starts. The replay holds the fetch side from the cycle after decode
accepts the loop-end bundle that starts it, so the cost depends on that cycle. With the
last replayed bundle accepted in cycle r:

* Loop end accepted in x or earlier: the retry's read waits until the replay ends, as
  every fetch does. The fall-through is cut in r+2 and presented in r+4 instead of r+1, so
  that loop exit costs 3 cycles, and the bundles after it follow the cut rules from that
  cut.
* Loop end accepted in x+1: the retry reads the fall-through's block before the replay.
  The fall-through is cut in r and presented in r+2, and the fetch side reads again from
  r+1, so a bundle after it that needs a packet outside that block is cut no earlier
  than r+2.
* Loop end accepted in x+2 or later: the retry is over before the replay starts, and the
  fall-through and the bundles after it come as without the error.

When the last replayed bundle is a wait bundle, the fall-through is presented 3, 1 or 0
cycles after the cycle that `Wait bundles in replay`_ gives it, in the same three cases,
for example in w+6, w+4 or w+3 for a wake in cycle w. In the second case a bundle after it
that needs a packet outside its block is cut no earlier than the cycle in which the
fall-through is presented, or could be presented when only the in-flight limit holds it
back. The buffer holds four entries and replaces the oldest, so a loop body whose errors
lie in more than four rows pays the retry again for each row whose entry was replaced.

Loops, wait bundles and capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A retried loop setup pushes no level, and a retried loop-end bundle counts nothing.
Both do so when they are delivered after the retry. A retried wait bundle does not park
the front end or stop the prefetcher, and it parks when it is delivered after its retry,
so a wake that comes before that is kept as for any wait bundle. The loop buffer
captures bundles as they enter D, so a captured body bundle is always the corrected
one, and replay reads the loop buffer, whose bundles are not checked.

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

Fault 6 is precise like a bus error. An uncorrectable TCM word that a delivered bundle
uses, before any word with another fetch fault, gives that bundle fault 6, and nothing
else raises it. The decision is kept while the bundle waits in X, so a row write after
the decision does not change it.

An uncorrectable cache word invalidates its line in the bundle's first X cycle, so the
retry misses, and the invalidation is reported to the registers then. The fetch side
keeps the bundle's address with the way and set of the line. If the same bundle finds an
uncorrectable error again in the same way and set before any bundle is handed on from X
and before a redirect, it is delivered with fault 6 instead, so a double stuck bit in a
locked way cannot hold the front end. An uncorrectable error in another line of the same
bundle invalidates that line and retries again.

Counting
~~~~~~~~

A retry that enters rows reports the correctable words of those rows, used or not, so a
retry that enters two rows reports up to four. A retry or a cache invalidation decided in
the bundle's first X cycle x reaches the registers in cycle x+1. The count follows the
retry's decision, so a row is counted also when the correction buffer keeps no entry for
it, because another unit writes the row in the decision cycle or the row already has an
entry. A retry on a path that a later redirect drops is counted as well, because the
decision comes first. A retry for stale words alone enters no row and adds nothing to the
count.

Stale reads
~~~~~~~~~~~

A packet can wait in A, L, X or the fetch buffer for many cycles while the loader, a
fill or the scrubber writes its row. Every row write, every line invalidation and every
cycle of TCM initialization is compared with the rows of the packets held there. A
match from the packet's A cycle up to the cycle before its bundle's first X cycle marks
the packet stale. A stale packet never creates a correction-buffer entry, and a bundle
that uses a stale word with an error is retried, so the retry reads the row afresh. A
stale word without an error is used as read. A write to the row in the first X cycle
itself does not change the decision, but the correction buffer drops the entry for that
row, so no old word is written back over the new one.

Reads during initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``ECC_STATUS.INIT_BUSY`` is set the fetch side reads no TCM packet. A pair of
packets whose second lies in the TCM is read as its first packet alone. Packets in the
fetch buffer are stale from the first initialization cycle.

Static timing
~~~~~~~~~~~~~

In the TCM-only timing model a bundle is retried when it is first in X and a word it
uses holds a correctable error in a row without an entry. The model keeps the four
entries, replaced oldest first, two a retry at most, and removes an entry when the
loader writes its row or the TCM is initialized. The retried bundle's earliest cut is
x+2, and its fixed costs are those above.

Correction buffer
-----------------

The correction buffer holds four entries. An entry is a whole row: its place in its
array, both words, each corrected where correctable and as read otherwise, and their
16 check bits, fresh for a corrected word and as read for the other. Entries are created
in the first X cycle of a retried bundle, one for each row in which the bundle uses a
correctable word, so at most two in a cycle.

Fetch compares the row of each packet it reads with the entries in A, and a packet whose
row has an entry takes the entry's row in L instead of the macro's. The way of a cache
read is known only in L, so A compares the set and the half, and the way of the hit picks
the entry in L. An entry of a way holds the line that the way holds, because every clear
of the line removes it. An entry that leaves in the A cycle is not used in L. A lookup in the cycle in which an entry is created finds
nothing, which does not matter because the retry drops that packet.

A new entry takes a free place if there is one, and otherwise replaces the oldest entry,
so no entry is replaced while a place is free. An entry that a TCM write or the TCM
initialization removes in the cycle of a creation frees its place for it. Of two entries
created in one cycle, the bundle's first row is placed first and counts as the older, so
when the buffer is full the two oldest entries are replaced. A row that has an entry when
the cycle starts keeps that entry, and a creation for it makes nothing. A row that another
unit writes or clears in the cycle of the creation gets no entry either. For example, with
entries for rows A, B, C and D in that order, a loader write to B and the creation of E and
F in one cycle leave C, D, E and F, because E takes the place of B and F replaces A.

The cache's writes and line clears arrive too late in the cycle to choose places, so they
take no part in the choice. An entry that a cache write or clear removes in the cycle of a
creation frees its place only from the next cycle, and a creation for a cache row that is
written or cleared in its cycle still takes its place, which it leaves empty. When the
buffer is full, such a creation therefore removes the oldest entry and adds none. In the
example above, a fill into C's row in place of the loader write to B leaves D, E and F,
because E replaces A and F replaces B, and C's place is free from the next cycle.

A new entry is pending until it is written back. In every cycle in which an entry is
pending, the buffer offers one pending entry to its array as a full-row write, and it
moves on to the next pending entry in every cycle, granted or not, so a half that fetch
keeps busy holds up no other entry. A lone new entry is therefore offered from the cycle
after its creation. The array grants the write in a cycle that its other requesters
leave free, as the interface document gives. Nothing is offered while the loop buffer
replays. An entry stays after its write-back. The write-back is not broadcast, so it
removes no entry and marks no packet stale.

An entry leaves in the cycle of one of these events, so a row written or cleared in
cycle c has no entry from cycle c+1 on:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Event
     - Entries that leave
   * - Loader row write, scrub write-back of a TCM row
     - The entry of that row
   * - TCM initialization, in every cycle with ``INIT_BUSY`` set
     - Every TCM entry
   * - Line writer write of a cache row (fill), scrub write-back of a cache row
     - The entry of that row
   * - Clear of a line (``CACHE_INV`` of the line, victim allocation, ECC invalidate
       by fetch or by the scrubber)
     - The entries of both rows of the line
   * - Invalidate-all, key zeroize
     - Every cache entry

An entry replaced before its write-back loses only the write-back, and the error is
found again later.

Cache
-----

A fill encodes every beat as the line writer installs it, in the same cycles as
before. Only valid lines are read, so the cache needs no initialization. A hit reads
the check bits with the data in A, and L passes on those of the hit way. Words that L
takes from a line buffer, for a packet that waits for a read or joins one, were never
stored and have no check bits, so they count as clean, and so do the words of a packet
with a region or key fault.

Each of the four data macros (the even and the odd half of each way) does one access a
cycle, and fetch, the line writer, correction write-backs and the scrubber are served in
that order (see Cache data macro conflicts in the interface description). Neither a
write-back nor the scrubber ever delays a fetch read or a line write, so every cycle
figure of `Instruction cache`_ holds while they run.

An uncorrectable error in a line that a bundle uses invalidates the line, and the retry
misses and reads the line again from the external memory. The line is invalidated at
the end of the bundle's first X cycle x, so a lookup of the line in cycle x still hits
and the retried lookup in cycle x+1 misses. Its demand read is then presented in cycle
x+2, unless the miss is deferred or the Q-Channel is not in run, and the bundle follows
the rules under `Misses`_. No fill of the line can be in flight, because the line was
valid, so nothing is covered. The scrubber invalidates a line in the same way, at the
end of the cycle in which it acts on the line's check. If the retried bundle finds an
uncorrectable error again in a line before it is delivered, it is delivered with fault
6, so a double stuck bit cannot hold the front end.

A line of a locked way that is invalidated this way is refilled into the same way,
because a locked way otherwise takes no new line and the locked code would lose its
timing for good. The cache pins the line: it keeps the line address and the way when an
ECC invalidate, from the fetch or from the scrubber, clears a valid line of a locked
way. When the writing of a fill of a pinned line starts, the pinned way is the victim,
locked or not, ahead of the rules under `Installs`_. A pin ends when its line is
installed, when ``CACHE_INV`` clears its line or every line, and when its way is
unlocked, and the line is then placed by the usual rules. No pin is taken in a cycle in
which an invalidate through ``CACHE_INV`` acts. There are two pins, enough for a bundle
that spans two lines. A third pin takes the place of the older one.

For example, way 0 is locked and holds the line at 0x8000_1000, and way 1 holds the line
at 0x8000_3000 of the same set. A bundle at 0x8000_1004 finds a double-bit error, the
line is invalidated and the retry misses. The fill goes into way 0, so the line in way 1
stays, and from then on the locked code hits again. Without the pin the fill would have
evicted the line in way 1, the only unlocked way.

For the stale rule and the correction buffer the cache reports its row writes and line
invalidations in the cycle in which they happen. Row writes are the halves written by
the line writer and by scrub write-backs, not those of correction write-backs. Line
invalidations are the victim of a fill when its writing starts and every ECC
invalidate. An invalidate through ``CACHE_INV``, by line or all, and a zeroize count as
an invalidation of every line, because they can reach many lines in one cycle. Such a
write therefore removes every cache entry from the correction buffer and makes every
cache packet held in A, L, X or the fetch buffer stale, in the cycle in which it clears
its lines.

Scrubber
--------

The scrubber reads one row at a time at the lowest priority of its macro, checks it in
the next cycle and writes a corrected row back in full. It never delays fetch, the
loader, a fill or a correction write-back, so every fixed cost holds while it runs. A
completed pass sets ``ECC_STATUS.SCRUB_PASS`` and counts in ``ECC_STATUS.PASSES``.

It walks these positions in order and starts again at position 0 after the last, where R
is the number of rows in a half (2,048 with 64 KiB banks, 256 with 8 KiB banks):

.. list-table::
   :header-rows: 1
   :widths: 26 12 18 18 26

   * - Position
     - Array
     - Half
     - Bank or way
     - Row or set
   * - p = 0 to 4R-1
     - TCM
     - bit 0 of p
     - bit 1 of p
     - p / 4
   * - q = 0 to 511, after the TCM, in builds with the cache
     - Cache
     - bit 0 of q
     - bit 1 of q
     - q / 4

Row 0 is thus read in the even and the odd half of bank 0, then of bank 1, before row 1.
A cache position is read only if its line is valid. Otherwise, while the scrubber runs,
it is passed in one cycle without a read and without waiting for the interval.

The scrubber runs while ``ECC_CTRL.SCRUB`` and ``ECC_CTRL.CHECK`` are both set, the loop
buffer does not replay and ``INIT_BUSY`` is clear. Otherwise it holds and keeps its
position, so it goes on from the same row. A row read before it holds is still checked,
reported and written back or invalidated, but no write-back is requested during replay or
initialization. A read is requested no sooner than 2^(n+1) cycles after the previous read
grant, where n is ``ECC_CTRL.INTERVAL``. The interval keeps counting while the scrubber
holds, and a reset starts the walk at position 0 with the interval already passed. After
a reset the first read is therefore requested in cycle R, the first cycle with
``INIT_BUSY`` clear.

With the read granted in cycle t, the row is checked in t+1 and handled as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Row read
     - Action
   * - Both words clean
     - None. The next position is taken up in t+2.
   * - Correctable words and no uncorrectable one, in the TCM or the cache
     - The corrected row is written back. The request starts in t+2, and the next
       position is taken up in the cycle after the grant.
   * - A TCM row with one uncorrectable and one correctable word
     - The row is written back with the correctable word corrected and the other as read.
   * - A TCM row with only uncorrectable words
     - None. The row is left as it is, and the next position is taken up in t+2.
   * - A cache row with an uncorrectable word
     - The line is invalidated in t+2, and the next position is taken up in t+3.

A write-back is dropped when another unit writes the row or clears its line in any cycle
from t on, the events in the table of the correction buffer and initialization included,
because it would bring back old data. It is also dropped in any cycle in which the
correction buffer holds an entry of the row, because the write would remove the entry
and a stuck bit would then cost a retry after every pass. An invalidate is dropped when
the line was written or cleared from t on. A dropped write-back or invalidate counts as
done in the cycle of the drop, and the next position is taken up in the cycle after.

Each row with an error is reported in t+2, whether its write-back or invalidate is
dropped later or not. The report counts the corrected words, a correctable word of an
invalidated line included, marks an uncorrectable one, and gives the address of the
first uncorrectable word of the row, or else of the first corrected one. A cache address
is built from the line's tag as it was at the read.

Other requests on the row of the scrubber are ordered as follows:

* A scrub read or write waits while fetch, the loader, a fill or a correction write-back
  uses its half or way, and may wait without bound.
* Another write of the row or a clear of its line between the scrub read and the
  write-back drops the write-back, so the other unit's data stays.
* When the correction buffer holds the row, its entry and its own write-back stay and the
  scrub write-back is dropped. A correction write-back of the row between the scrub read
  and a scrub write-back of the same row writes the same corrected data, so their order
  is free.
* A scrub write-back of a row in the cycle in which fetch creates an entry for that row
  makes the creation void, as any row write does.

With no other traffic and n = 0, a pass of clean rows takes 8R cycles in the TCM plus 4
cycles for each valid and 2 for each invalid cache line, at most 17,408 cycles with
64 KiB banks and 3,072 with 8 KiB banks, and 8R in the TCM-only build. At the reset
interval (n = 9) a read is made every 1,024 cycles, so a pass with every line valid takes
about 8.9 million cycles. The pass pulse comes in the cycle after the last position is
done.

Registers and interrupt
-----------------------

``ECC_CTRL`` holds the check and scrub enables, the scrub interval and the
initialization start. ``ECC_STATUS`` holds sticky bits for corrected and uncorrectable
errors in the TCM and the cache and for a completed scrub pass, cleared by writing 1,
and the read-only initialization busy bit and pass count. ``ECC_CE_COUNT`` counts
corrected words and saturates. ``ECC_UE_ADDR`` holds the array and word address of the
first uncorrectable error after both uncorrectable status bits were clear.
``ECC_INJECT`` holds the one-shot check-bit mask, and ``IRQ_ENABLE`` selects status
bits for ``o_irq``. The interface document gives the fields.

A corrected word is counted once where it is corrected: by a fetch retry when it asks
for its row's correction-buffer entry, by a loader merge or read, and by the scrubber.
An uncorrectable TCM word found by fetch is recorded when its bundle is delivered with
fault 6, with the bundle's address rounded down to eight bytes. An uncorrectable cache
word found by fetch is recorded when its line is invalidated, and again, as for the TCM,
if its bundle is then delivered with fault 6. The registers tell the two arrays apart by
the bundle's address, so a bundle outside the TCM records a cache error.

The registers take five sources of events: the bundle port (a delivered bundle with
fault 6), the fetch side, loader writes, loader reads and the scrubber. Each source
reports at most one event a cycle, with its corrected words (up to four from the fetch
side, two from a loader write or the scrubber and one from a loader read), whether it
found an uncorrectable word, its array and that word's address. An event that reaches the
registers in cycle c acts at the end of c:

* ``TCM_CE`` or ``CACHE_CE`` is set for corrected words, ``TCM_UE`` or ``CACHE_UE``
  for an uncorrectable word, and ``SCRUB_PASS`` for a completed pass, which also
  increments ``PASSES``.
* ``ECC_CE_COUNT`` adds the corrected words of every source, up to nine a cycle, and
  stops at 0xFFFF_FFFF.
* ``ECC_UE_ADDR`` is loaded by the first uncorrectable word in the order of the
  sources above, if ``TCM_UE`` and ``CACHE_UE`` are both clear at the end of c apart
  from this cycle's events.

A read whose setup phase is in cycle c+1 or later sees the event, and ``o_irq`` is high
from cycle c+1 when the bit is enabled. A bundle delivered with fault 6 in cycle d sets
``TCM_UE`` (``CACHE_UE`` outside the TCM) and loads ``FAULT_ADDR``, ``FAULT_INFO`` and,
under the rule above, ``ECC_UE_ADDR`` at the end of d. The other sources give the cycle
of their events in their own sections.

Writes and events meet in the registers by these rules, which hold in every build:

* An event sets its status bit even in the cycle of a write that clears it, and the
  other bits of the write are cleared.
* A write to ``ECC_CE_COUNT`` clears the count, and the words counted in the same cycle
  are added after the clear.
* A write that clears the last set UE bit in the cycle of an uncorrectable error loads
  ``ECC_UE_ADDR`` with that error, because it is the first one after the clear. A write
  that leaves one UE bit set loads nothing.
* A write to ``ECC_INJECT`` in the cycle in which the TCM takes the pending mask keeps
  the written mask pending, and the old one goes into that row write.
* A write of 1 to ``ECC_CTRL.INIT`` is passed on in the cycle of its access phase. The
  TCM ignores it while an initialization is pending or running.

Reset clears every ECC register to its reset value, including ``PASSES`` and a pending
``ECC_INJECT`` mask, and lowers ``o_irq``. ``ECC_STATUS`` reads 0x0000_0100 while the
TCM is initialized after the reset. While ``ECC_CTRL.CHECK`` is clear no source reports
an error, and the registers keep what they hold.


Sleep and wake
==============

A sleep or wait-for-frame bundle is delivered like any other bundle. When it is in X,
predecode raises a correction to its sequential successor with park set. The FTG
then holds the successor block in T and the fetch buffer is empty. In replay, the
replay sequencer holds instead. The front end stays parked until a wake.

``i_wake`` is a one-cycle event. A wake in a cycle in which the front end is parked
releases it in that cycle, and the successor is presented three cycles later. A wake
in any other cycle is latched. A parked front end with the latch set releases in its
first parked cycle and clears the latch, so a wait bundle that finds a wake pending
costs two bubbles like a correction. A redirect that drops a wait bundle whose park
has been released, by the latched wake or by a wake in a parked cycle, sets the latch
again, because the wait bundle will be delivered again and must find its wake. So does
a redirect with ``i_exe_again`` that resolves such a wait bundle. This holds also when
the park is released in the cycle of the redirect. A redirect that
drops a wait bundle whose park has not been released, or has not begun, leaves the
latch as it is. The latch holds one wake, so a redirect that drops two released wait
bundles sets it once: the first wait bundle is released by it when delivered again, and
the second waits for the next wake. A loop restart (see `Loop restart`_) follows the same rule for the
fall-through bundle it drops, so a fall-through wait bundle whose park was released
before the restart, or by a wake in the cycle of the restart, sets the latch again.
The park also stops the prefetcher from the cycle after the correction (see
`Prefetch`_). A wake in the cycle of a redirect is taken first and the redirect after
it. Reset clears the latch.

Quiesce
-------

The Q-Channel covers the AXI read master and nothing else. TCM fetch, loop replay,
wake and the loader port work in every Q-Channel state. ``i_qreq_n`` passes a two-flop
synchronizer. Once the synchronized request is low, the prefetcher and the fills
present no new read. A read already presented stays until it is accepted, as AXI
requires. A prefetch read not yet presented is dropped then, unless a lookup has joined
it (see `Prefetch`_). ``o_qaccept_n`` falls three cycles after ``i_qreq_n`` falls when no
read is outstanding. Otherwise it falls two cycles after the last beat of the last
outstanding read is accepted, whichever is later. The IFU never denies
(``o_qdeny`` stays low). On exit ``o_qaccept_n`` rises three cycles after
``i_qreq_n`` rises, and reads can be presented from that cycle on.

A read counts as outstanding from the cycle it is presented until its last beat is
accepted. Beats that are still waiting for their keystream at that point do not count,
because they no longer need the bus, and they reach the cache while the channel is
stopped.

A demand miss while the request is pending, granted or exiting waits, and
``o_qactive`` is high while such a miss waits. Fetch from the TCM and replay go on
meanwhile.

The channel leaves reset stopped, with the synchronizer holding a request. With
``i_qreq_n`` high at the end of reset, ``o_qaccept_n`` rises in cycle 3, counting the
first cycle with ``i_rst_n`` high as cycle 0, and the first read can be presented in
that cycle.

Configuration writes
--------------------

The dictionary (its active bank, through ``DICT``) and the region registers can be
written only while the Q-Channel is stopped (``o_qaccept_n`` low) and delivery is
held. Delivery is held after reset until the first redirect and while parked on a
wait bundle. A write in any other state gets an error response and changes nothing.
The alternate bank has no such rule (see `Dictionary swap`_).

A write to the dictionary or a region register while parked in replay drops the
capture. The successor block is then loaded into T so the wake still takes three
cycles, and the loop continues from fetch until its next loop-back, where it is
captured again. Region writes apply to every block selected after the write,
including the parked successor.


Dictionary swap
===============

The decompressor holds two dictionary banks of 256 words in flops. The active bank is
the one that its four read ports read and that the ``DICT`` window reaches. The
alternate bank is reached through the ``DICT_ALT`` window, which can be read and written
in every Q-Channel and delivery state. Firmware loads the next dictionary there while
code runs with the current one, and a swap then exchanges the contents of the two
banks in one cycle. The read ports always read the same flops, so the X stage is timed
as before, and the second bank adds 8,192 flops. A swap costs no cycle and every fixed cost in this document holds. The
TCM-only timing model needs only to know which words are active for each bundle.

Arming and exchange
-------------------

Writing 1 to ``DICT_CTRL.SWAP`` arms a swap. We call c the cycle in which the arming
write completes (its access phase). The swap is triggered by the first execute
redirect (``i_exe_redirect`` high, with or without ``i_exe_valid``) sampled in a cycle
t with t >= c, so a redirect in the cycle of the arming write counts and one in c-1
does not. The redirect is registered, and both banks are exchanged in parallel at the
end of cycle t+1: the active bank takes the alternate words and the alternate bank the
active words. ``DICT_STATUS.PENDING`` is set from cycle c+1 up to and including t+1 and
is clear from t+2.

The redirect empties X and D and drops every loop capture, and the first bundle of
the new path is cut in t+2 at the earliest, so it is in X in t+3 (see `Cycle rules`_).
Nothing that can still be delivered is expanded in t+1 or t+2. Every bundle delivered
before the redirect was therefore expanded with the old words, and every bundle
delivered after it with the new ones, whatever its address and whether or not it runs
again.

For example, with the arming write completing in cycle 100 and the first redirect in
cycle 104:

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Cycle
     - Event
     - ``PENDING``
   * - 100
     - The write of 1 to ``SWAP`` completes.
     - 0
   * - 101 to 103
     - A redirect here would also trigger the swap.
     - 1
   * - 104
     - ``i_exe_redirect`` is high.
     - 1
   * - 105
     - The banks are exchanged at the end of the cycle. A second redirect here
       changes nothing further.
     - 1
   * - 106
     - The first bundle of the new path can be cut.
     - 0
   * - 107
     - That bundle is expanded in X with the new words.
     - 0

Only an execute redirect triggers a swap. A loop restart, a wake, a front-end
correction, a fault or a reset does not. ``i_exe_redirect`` drives a single flop of
the swap logic, and no path from it reaches the enable or the data of a dictionary
flop. The exchange is driven from that flop and ``PENDING``.

Firmware sequence
-----------------

The core can resolve the store that arms the swap before the APB write reaches the
IFU. A redirect that comes before the write completes swaps nothing, and the swap then
fires at some later redirect, so code compressed for the new dictionary would run with
the old words in between. Firmware therefore swaps in four steps:

#. Write the new words to ``DICT_ALT``.
#. Write 1 to ``DICT_CTRL.SWAP``.
#. Read ``DICT_STATUS`` until ``PENDING`` is set. The read must depend on the write,
   so that APB orders it after the write has completed.
#. Execute a bundle that the core resolves with a redirect to its successor, as it
   does after changing code.

Code after that bundle runs with the new words. For example, firmware that moves from
the beamformer to the noise reduction writes the noise-reduction dictionary to
``DICT_ALT`` while the beamformer runs, arms the swap, polls ``PENDING`` and then
executes its synchronizing bundle before it calls the noise-reduction code. The
beamformer's dictionary is now in ``DICT_ALT``, so the next swap returns to it without
writing it again.

Note that any redirect after the arming write triggers the swap, for example a
mispredicted branch of the polling loop or an interrupt. The code from step 2 to step
4, and every interrupt handler that can run in between, can therefore be expanded with
either bank, so it uses full slots, or compressed slots whose words are the same in
both banks.

Writes while pending
--------------------

While a swap is pending, up to and including the exchange cycle t+1, a write to
``DICT`` or ``DICT_ALT`` and a write of 1 to ``DICT_CTRL.SWAP`` get an error response
and change nothing. This keeps the words that become active exactly those that
``DICT_ALT`` held when the swap was armed, and no write meets the exchange. A write of
0 to ``SWAP`` changes nothing and gets no error. ``DICT`` writes also keep their own
rule (see `Configuration writes`_). A ``DICT_ALT`` write is no configuration write: it
drops no capture and restarts nothing.

Reads of both windows and of ``DICT_STATUS`` are allowed at all times. As for every
register, a read returns what was held in its setup phase, so a read whose setup phase
is in the exchange cycle t+1 still returns the words and the ``PENDING`` bit from
before the exchange. The interface document lists every cycle in which an access can
meet the exchange.

Reset and builds
----------------

Reset clears ``PENDING`` and the registered redirect, so a swap armed before the
reset never happens. No exchange takes place at the end of a cycle with ``i_rst_n``
low, also when that cycle would be t+1. Both banks keep their words, which are
undefined after power-up.

Without the decompressor, ``DICT_ALT``, ``DICT_CTRL`` and ``DICT_STATUS`` follow the
rule of a removed unit's registers given in `Builds`_: they read zero, and a write
changes nothing, with the error response of the interface document's access rules.
``PENDING`` is never set. ``DICT_DEPTH`` sets the words of both banks.


Reset
=====

The IFU has one clock domain and one reset, so a reset of that domain resets the whole
IFU. ``i_rst_n`` is synchronous and active low. Reset clears every control state: the
FTQ, fetch buffer, in-flight queue, loop stack and loop buffer valid state, BTB valid
bits, gshare counters, the return stack pointer, cache valid bits, fill buffers,
keystream entries, both key slots (empty and unlocked), the wake latch and the
registers. The TCM is written with zeros after every reset (see `Initialization`_), so
its code must be loaded again. A pending dictionary swap is disarmed. Other RAM
contents are kept. Both dictionary banks keep their words (undefined after power-up),
and the data macros of the cache and the loop buffer keep their data, which is not
used until it is valid again.

While ``i_rst_n`` is low, every valid and ready output is low, so no port accepts or
offers a transfer. The other outputs take their idle values (listed in the interface
document) from the first clock edge with ``i_rst_n`` low. The masters and slaves
connected to the IFU must be reset with it, as AXI and APB require. In the first cycle
with ``i_rst_n`` high every port works, except that the loader slave accepts no address
until the TCM initialization is done. After reset the IFU fetches nothing until the
first redirect, which gives the boot address. The Q-Channel leaves reset in the
stopped state and then follows ``i_qreq_n``.


Builds
======

Build parameters remove units, and four builds ship:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Build
     - ``KEYSTREAM_EN``
     - ``DECOMP_EN``
     - ``XIP_EN``
     - Removed
   * - Full
     - 1
     - 1
     - 1
     - nothing
   * - No keystream
     - 0
     - 1
     - 1
     - keystream engine
   * - No decompressor
     - 1
     - 0
     - 1
     - decompressor
   * - TCM-only
     - 0
     - 1
     - 0
     - cache, external port, prefetcher, keystream engine

A removed unit leaves its ports at their idle values, its registers read zero and
ignore writes (the error cases are listed under Access rules in the interface
document), and what it served becomes a fault:

* Without the decompressor, a compressed slot is an illegal encoding.
* Without the keystream engine, no key slot is ever loaded, so a fetch from an
  encrypted external region delivers the key fault.
* Without the external path, a fetch outside the TCM delivers the region fault. The
  regions still set the prediction mode of TCM code, and the Q-Channel still answers.

``TCM_BANK_BYTES`` is 65,536 by default and 8,192 for the layout runs, which gives a
16 KiB TCM.

Two unit parameters can make a table smaller than its full size. ``BTB_BANK_SETS`` of
the FTG sets the BTB's sets per bank (64 by default), and ``DICT_DEPTH`` of the
decompressor sets the words of each dictionary bank (256 by default). A smaller value
drops the upper index bits, so entries alias. No shipped build and no layout run sets
either of them.

===============
Protocol models
===============

The external fetch port, the keystream engine, the fill buffers and the cache tags share
state that several requests reach at once. We wrote two small Murphi models of this
protocol before its RTL, and ``make model`` runs them through rumur. Both are
under ``dv/murphi``.

Message model
=============

``xfetch_msgs.m`` models reads as messages, with one rule for each event. A read is
presented on the address channel, accepted, and then gets its beats in burst order,
each good or with a bus error, in any interleaving with other IDs. At acceptance the
keystream engine takes one entry for each beat, tagged with its ID and burst position,
and the entries of one ID leave the engine in order. A beat waits in its ciphertext
buffer until its entry is out. A lookup hits, joins a read of its line, or allocates a
demand ID. The prefetcher takes lines L+1 and L+2 of the latest demand line. Any
invalidate, a zeroize, and the power controller's request and exit can happen between
any two events.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size
   * - Read IDs
     - 2 demand, 1 prefetch
   * - Lines
     - 2, both in one encrypted region
   * - Beats a read
     - 2, WRAP from the critical beat, a bus error on the last one only
   * - Key slots
     - 1, loaded at the start, zeroized at most once
   * - Lookups
     - 1, always needing beat 1
   * - Invalidate
     - line 0, or all

It checks that a read is presented only on an idle ID, in the run state and under a
loaded slot, that every beat is decrypted with the entry of its own line, beat and a
loaded key, that a killed or erroneous beat is never installed, that a line is
installed only by its one live read and never twice, that no line stays cached under a
zeroized slot, and that no read is presented or outstanding while the Q-Channel is
stopped. Liveness properties say that a request is always accepted in the end, the
lookup is always served, and the reads can always drain. Rumur checks these three as
"can always be reached again", which is weaker than "is reached on every path".

Pipeline model
==============

``xfetch_pipe.m`` advances one clock cycle a rule. In a cycle it takes a lookup in
stage A, a prefetch request, one beat, an invalidate and a lock toggle, reads only the
registered tags and fill state, and writes the next state at the end of the cycle. The register write of a cycle is one
of an invalidate of line 0, an invalidate of all and a lock toggle of one way, because
the APB port takes one write at a time. The lookup hits, joins a live fill, or allocates a demand fill buffer. A complete fill
writes its line into the data macro one half a cycle, only in cycles without a lookup,
and sets its tag at the last write. It goes to an invalid unlocked way, else the LRU
way, else the other unlocked way. The lines all map to one set of two ways. There are
three lines, one demand fill buffer and one prefetch read, and the prefetch read only
ever fetches line 2.

It checks that a hit way holds only bytes of the looked-up line, that no hit follows an
invalidate of that line before a new install, that a line has at most one live fill and
sits in at most one way, and that a victim in mid-write does not hit. A liveness
property says that the fills can always drain.

A line stays marked as invalidated only while a fill of it is in flight. Any later
fill of that line is allocated after the invalidate, so its install is legal and the
mark has nothing left to check.

Results
=======

``make model`` runs both models with rumur's deadlock check on and the C compiled with
``-O2 -mcx16``. Both run to the end at the sizes above, so every invariant, assertion
and liveness property listed is checked over all reachable states.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Model
     - States
     - Rules fired
     - Time (``make model``, 8 threads)
   * - ``xfetch_msgs.m``
     - 902907
     - 8376286
     - 25 s
   * - ``xfetch_pipe.m``
     - 15284
     - 1834080
     - 9 s

For each rule under `Rules for the specification`_ we ran a copy of the model with
that rule taken out. These are deliberate test bugs, applied to copies under the build
folder and never to the models themselves. Rumur found every one of them.

.. list-table::
   :header-rows: 1
   :widths: 8 42 20 30

   * - Rule
     - Copy
     - Trace
     - Check that fails
   * - 1
     - ID free at its last beat, with the keystream check at acceptance and completion
       removed
     - 16 rules, 26239 states
     - beat decrypted with the keystream of another address or key
   * - 2
     - zeroize kills only accepted reads
     - 7 rules, 207 states
     - beat decrypted with the keystream of another address or key
   * - 3
     - no same-cycle prefetch drop
     - 1 cycle, 18 states
     - one live fill per line
   * - 4
     - victim tag cleared at the install, its invariant off
     - 7 cycles, 1955 states
     - hit on a way whose data belongs to another line
   * - 5
     - no wait for a line write in progress, its invariant off
     - 7 cycles, 1713 states
     - a victim in mid-write does not hit

In copy 5 both fills pick way 0, so the second one starts writing into the way that
the first one is still writing.

What the models leave out
=========================

We cut both models down until each finishes well inside the five-minute limit of
``make model``. At the earlier sizes (three lines and four read IDs in the message
model, two demand fill buffers and free choice of every input in the pipeline model)
neither finished in five minutes. The cuts keep every kind of collision that the
rules below are about.

* A third line in the message model. With two lines a demand read, a prefetch of the
  next line and the reuse of an ID still meet, but the prefetch of L+2 never happens.
* The second prefetch ID. One prefetch read still collides with both demand reads.
* A bus error on the first beat. An error on the last beat still ends a read with a
  keystream entry left in the engine, which is the case of rule 1.
* The exit state of the Q-Channel. Without cycles it only repeats the stopped state.
* The key of a beat that is already decrypted, in error or killed. It is no longer
  read, so it is dropped to merge states that differ only there.
* The second demand fill buffer of the pipeline model. Two demand fills collide in the
  same ways as a demand fill and the prefetch read, which the model keeps.
* A prefetch of any line but line 2, and an invalidate of any single line but line 0.
  Lines are alike in the one set, so the other choices repeat these.
* Plaintext regions, a second key slot, region ends and key loading after reset.
* The sleep stop of the prefetcher and ``CTRL.PREFETCH_EN``.
* Four-beat bursts. Two beats keep the wrap, the reordering and the per-beat error.
* Timing. The message model has no cycles, so the four-cycle spacing of encrypted
  reads and the eight-cycle keystream latency are not checked.
* A second lookup in the message model, so two lookups never wait on one read.
* A block that looks up two lines in one cycle. Those lines sit in different sets.
* Reset.

Decisions the specification did not settle
===========================================

* Keystream entries are taken in burst order, so beat k of a read is the k-th beat on
  the bus, starting at the critical beat.
* A lookup joins only a read that no invalidate has covered. A covered read keeps
  serving the lookups that joined it before the invalidate.
* A read keeps its decrypted beats and their fault bits until every lookup that joined
  it has taken its beat.
* A zeroize turns every beat of a read under its slot into a killed beat, also beats
  already decrypted, because the cache lines decrypted with that key are invalidated
  too.
* A read presented on the address channel counts as outstanding for the Q-Channel.
* A fill allocated in the cycle of an invalidate is not covered by it.
* The victim way is chosen at the first data write, and a lock written after that
  does not stop the write.

Rules for the specification
===========================

The specification now states these rules in its external path chapter.

The rules below close gaps that we first found by working cases by hand against the
models. Rumur then found each of them again as a trace in a copy without the rule (see
`Results`_). The cases ``dv/tests/cases/xfetch_1.txt`` to ``xfetch_5.txt`` hold them,
and each runs in simulation as the top-level test ``xip_xfetch_1`` to ``xip_xfetch_5``.

1. A read ID and its ciphertext buffer are free again when the last beat has been
   accepted and the keystream of its last beat is ready, whichever is later (cycle
   i+11 for a read issued in cycle i). A read whose beats all have errors, or were
   killed, otherwise completes before its keystream leaves the engine, and the next
   read on that ID is decrypted with the old read's keystream (``xfetch_1``).
2. A zeroize also kills a read that was presented before it and is accepted after it.
   Such a read issues with its slot already cleared, so its keystream is not that of
   any key (``xfetch_2``).
3. A prefetch of a line that the lookup in A misses in the same cycle is dropped. Both
   decisions read the same registered fill state, so both would issue a read and the
   line would be installed twice (``xfetch_3``).
4. The victim way stops hitting (its valid bit is cleared) at the first data write of
   the new line, not at the install. Otherwise a lookup between the writes hits the old
   tag and gets half of the new line (``xfetch_4``).
5. Line writes are serialized. A fill starts writing only when no other line write is
   in progress. Two fills that start together would pick the same invalid way
   (``xfetch_5``).

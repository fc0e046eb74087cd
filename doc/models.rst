Protocol models
===============

The shootdown protocol (epochs, stale walks, fills and acknowledgments) is
model-checked with rumur in two Murphi models. ``model/shootdown.m`` models
the messages between the cores, the slices, the walker and the shootdown unit.
``model/slice_pipe.m`` models one L2 slice cycle by cycle, with its tables,
the pipeline that reads and writes them and the MSHRs with their fill window.
Both use the coverage rules of
``rtl/include/pst_inv_match.vh`` reduced to their sizes, and the acceptance rule
of ``pst_epoch_accept``.

Running the models
------------------

Run ``make model``, which calls ``model/run.sh``. The script needs ``rumur`` on
the path (Debian package ``rumur``) and a C compiler. For every configuration it
writes the Murphi source with its constants set into ``build/model/``
(``MODEL_BUILD`` moves it), generates the verifier, compiles it with
``cc -O2 -mcx16`` and runs it with a limit of 300 seconds
(``MODEL_TIME_LIMIT``) on two threads (``MODEL_THREADS``). A configuration
fails if the verifier cannot be built, finds an error it should not, misses
the error it must find, or runs past the limit. The script prints one line
per configuration with its states, wall time and processor time, and ends
with the counts that passed and failed. To run only some configurations, give
part of their name, as in ``model/run.sh window``.

Each model has switches that plant a known flaw. These are deliberate test
bugs, set only in the copy that the script writes for a flawed
configuration. A flawed configuration passes only if the verifier finds its
counterexample, which shows that the property can fail and that the model
reaches the case. Every counterexample is kept as a test case in
``dv/tests/cases/model_*.txt``, with its initial state, its steps and the
expected outcome.

Message model
-------------

Two cores share one context. Each core has one L1 that can hold two pages, A
and B, with A homed in slice 0 and B in slice 1. A translation is identified by
the table edit that created it. Software on each core can edit the leaf of a
page and request INVLPG of it, or point the upper-level entry of both pages at
a new table and request an all-context flush. A core has at most one lookup
and one invalidation outstanding. The walker has one or two contexts, and each
walk reads the upper level (from the one-entry walk cache or from memory) and
then the leaf. The crossbar paths are single-slot channels.

The shootdown unit gathers every waiting request into a batch of one or two
descriptors, advances the epoch and broadcasts the descriptors one per step.
At the first descriptor the L1s, the slices and the walk cache take the new
epoch. The walker takes it after the last descriptor. L1 and walk-cache clears
and stale marking happen in the broadcast step. A by-VA descriptor leaves a
probe pending in its slice, and an all-context descriptor clears the slice at
once, as its filter would. The batch completes when every probe has cleared.
No batch starts while a walk result or an L1 fill older than the current epoch
is held on the fill path.

The model checks these properties:

- A lookup accepted after an invalidation completed at its issuer never
  returns a translation that the invalidation covered and the edit replaced,
  whether from an L1 hit or from a fill.
- No slice keeps such a translation after the completion.
- A walk result arrives only at a walking MSHR and a fill only at a waiting
  lookup, and no walk returns twice.
- From every reachable state, every lookup can be answered, every
  invalidation can complete and every walker can return (rumur ``liveness``).

Slice pipeline model
--------------------

One slice is modeled with its valid flops, an SRAM word per way (one way per
set outside the window configurations), the filters with their sweep counts, the sweep pointer, the MSHRs, the hit epoch and
the reserved S0 slot. Every rule firing is one clock edge. Lookups and walk
results arrive between edges and wait in one-entry input buffers. Descriptors
arrive as the broadcast delivers them, in batches of one or two on consecutive
cycles, and a new batch starts only after the slice acknowledged the previous
one and holds no old walk result. A walk result carries the previous epoch
until the last descriptor of a batch has been broadcast.

The pipeline is S0 arbitration (invalidation, fill, lookup, sweep), S1 SRAM
read or fill write, S2 compare, filter check and clears, S3 hit response or
MSHR. A by-VA descriptor is a probe that clears the matching valid flop in its
S2. A bulk descriptor installs a filter, or clears every valid flop and
retires every filter when none is free. The hit epoch moves to the current
epoch once every descriptor of the batch has been received and every probe has
passed S2. Each stored word carries a ghost field, the epoch of the first
descriptor that covered it after the slice accepted it.

The model checks these properties:

- A hit leaves S2 tagged with an epoch older than every descriptor that covered
  its data.
- Every filter retires within the sweep bound of the configuration.
- From every reachable state the filters can retire, the batch can take effect,
  the MSHRs can be freed and the park queue can drain.

The park configurations (``PARK_CHECK=1``) add the park queue of
``pst_l2slice`` and check that no parked miss waits more than ``PARK_BOUND``
cycles. A miss that cannot merge parks in arrival order, only the head
replays, at the priority below a fill, when an MSHR is free or when an MSHR of
its key still takes merges, and a new miss allocates only when more MSHRs are
free than misses are parked. An MSHR takes merges until its walk result
arrives, and the result arrives at most ``WALK_MAX`` cycles after the MSHR is
allocated. These configurations have no invalidations, which the answer-time
bound of the specification also leaves out. With one MSHR, two park slots and
walks of at most three cycles, no parked miss waits past 11 cycles, and 10
cycles is shown to be too few (``slice_park_tight``). Without the reservation
(``NO_RESERVE=1``) a parked miss waits without limit
(``flaw_park_no_reserve``). Their results are in the table below.

Two arbitrations are checked. The first keeps the stated S0 order, so a probe
takes S0 in the cycle its descriptor arrives. The architecture does not say what happens
to a reserved slot that a probe takes, and here it is owed to the sweep until
the sweep wins S0. The second (``ARB_RTL=1``) follows
``pst_l2slice``: the reserved slot beats probes, which wait in a queue, a fill
that is ready in a broadcast cycle holds the S0 slot but writes nothing, the slot count restarts at every filter
install, and a lookup takes its hit epoch in S0.

Fill window
~~~~~~~~~~~

The window configurations (``WINDOW=1``, with the arbitration of
``pst_l2slice``) model the MSHRs as *Crossbar and L2 slices*, section Misses,
describes them. A set has two ways, and a fill takes an invalid way first and
otherwise either way. A lookup is a load or a store, and a walk result is a
translation with or without write permission or, with ``FAULTS=1``, a fault.
A store that hits an entry without write permission misses and clears the
way, and a lookup clears a hit that a filter hides from it.

An MSHR takes merges until it accepts a translation, which it checks under
the epoch rule when the result arrives and again one cycle ahead of the fill's
S0 slot. A translation that fails the first check leaves the MSHR open while
it walks again, and one that fails the second is not written. The fill window
lasts from the accepted translation until two cycles after the fill's S0 cycle
(``WINDOW_AFTER_WRITE``), and a dropped write closes it at once. A miss of the
same page that reaches S3 in the window joins the MSHR when all of these hold:

- the held translation carries the slice's current epoch,
- no descriptor arrives in that cycle, and
- the translation passes the miss's permission check.

A miss that only the epoch or the broadcast keeps out parks, and the head of
the park queue replays when an MSHR is free or when an MSHR of its page would
take it, found one cycle ahead. A miss that cannot join takes its own MSHR,
which is marked no-fill while another MSHR of the page is walking, holds a
fault or is in its window. An MSHR is freed at any time after its window, in
place of the forwards to its waiters, and after a fault it may walk again
instead.

The window configurations check these properties, besides the hit property
above:

- No two valid ways of a set hold the same page.
- A joined miss gets a translation that its L1 accepts under the epoch rule
  once the descriptor of the join cycle, if any, is in effect. The L1 would
  drop any other, and the miss that it sends again could join the same
  translation.
- A miss that the held translation of its page answers makes no walk.

The flawed variants below are deliberate test bugs, each set by ``run.sh`` in
its own copy of the model. Each must produce its error.

.. list-table::
   :header-rows: 1

   * - Switch
     - Rule it breaks
     - Configuration
     - Error
   * - ``JOIN_OLD_EPOCH=1``
     - A miss joins only a translation of the current epoch
     - ``flaw_join_old_epoch``
     - joined miss gets a translation that its L1 drops
   * - ``JOIN_IN_BROADCAST=1``
     - No miss joins in a broadcast cycle
     - ``flaw_join_in_broadcast``
     - joined miss gets a translation that its L1 drops
   * - ``NO_WINDOW_PARK=1``
     - A miss kept out by the epoch or a broadcast parks instead of walking
     - ``flaw_window_no_park``
     - miss walks although a held translation answers it
   * - ``SECOND_WRITER=1``
     - An MSHR is no-fill while another MSHR of its page may still write
     - ``flaw_second_writer``
     - two valid ways hold one page
   * - ``WINDOW_AFTER_WRITE=1``
     - The window stays open two cycles after the fill's S0 cycle
     - ``slice_window_short``
     - two valid ways hold one page

Results
-------

The figures below were measured by ``make model`` with ``MODEL_THREADS=2`` on
this tree. Other work shared the eight cores, and the load average rose from 4
at the start to between 10 and 15 for most of the run, so the times are only a
guide. Every one of the 34 configurations gave its expected result. The whole
run took 1,571 seconds and 28.2 processor-minutes, of which the verifiers took
19.1 and generating and compiling them the rest. The window settings are
``WINDOW=1 ARB_RTL=1 NUM_SETS=1 NUM_WAYS=2 LOOKUP_CTX=1 NUM_MSHRS=2``. A flawed
configuration stops at its first counterexample, so its states are the part
explored until then, and they vary from run to run with the interleaving of
the two threads.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Settings
     - Expected
     - Result
     - States
     - Seconds
     - Processor seconds
   * - ``shootdown``
     - shootdown.m
     - no error
     - no error
     - 1,143,228
     - 27
     - 34
   * - ``shootdown_wide_stale``
     - shootdown.m, WIDE_STALE=1
     - no error
     - no error
     - 1,217,440
     - 39
     - 36
   * - ``shootdown_wrap``
     - shootdown.m, EPOCH_MOD=4 NUM_WALKERS=1 MAX_EDITS=1 MAX_BARE_INVS=2, no progress check
     - no error
     - no error
     - 2,315,734
     - 43
     - 39
   * - ``flaw_walker_epoch``
     - shootdown.m, WALKER_EPOCH_AT_FIRST=1
     - counterexample
     - found
     - 143,703
     - 2
     - 2
   * - ``flaw_hit_epoch``
     - shootdown.m, HIT_EPOCH_CURRENT=1
     - counterexample
     - found
     - 34,745
     - 0
     - 0
   * - ``flaw_no_gate``
     - shootdown.m, EPOCH_MOD=4 NUM_WALKERS=1 MAX_EDITS=1 MAX_BARE_INVS=2 NO_OLD_FILL_GATE=1, no progress check
     - counterexample
     - found
     - 641,474
     - 7
     - 8
   * - ``slice``
     - slice_pipe.m, no progress check
     - no error
     - no error
     - 1,108,890
     - 75
     - 85
   * - ``slice_progress``
     - slice_pipe.m, LOOKUP_CTX=1
     - no error
     - no error
     - 134,706
     - 14
     - 16
   * - ``slice_tables``
     - slice_pipe.m, NUM_SETS=1 NUM_FILTERS=2 NUM_MSHRS=2
     - no error
     - no error
     - 520,635
     - 61
     - 71
   * - ``slice_sweep_bound``
     - slice_pipe.m, NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=12, no progress check
     - no error
     - no error
     - 166,509
     - 5
     - 7
   * - ``slice_sweep_tight``
     - slice_pipe.m, NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=11, no progress check
     - counterexample
     - found
     - 155,729
     - 4
     - 7
   * - ``slice_sweep_in_flight``
     - slice_pipe.m, SWEEP_COUNTS_IN_FLIGHT=1, no progress check
     - no error
     - no error
     - 1,108,890
     - 54
     - 85
   * - ``slice_rtl``
     - slice_pipe.m, ARB_RTL=1, no progress check
     - no error
     - no error
     - 1,688,510
     - 56
     - 100
   * - ``slice_rtl_progress``
     - slice_pipe.m, ARB_RTL=1 LOOKUP_CTX=1
     - no error
     - no error
     - 199,458
     - 19
     - 22
   * - ``slice_rtl_tables``
     - slice_pipe.m, ARB_RTL=1 NUM_SETS=1 NUM_FILTERS=2 NUM_MSHRS=2
     - no error
     - no error
     - 937,275
     - 110
     - 124
   * - ``slice_rtl_sweep_bound``
     - slice_pipe.m, ARB_RTL=1 RESERVE_PERIOD=8 SWEEP_BOUND=11, no progress check
     - no error
     - no error
     - 2,215,315
     - 75
     - 103
   * - ``slice_rtl_sweep_tight``
     - slice_pipe.m, ARB_RTL=1 RESERVE_PERIOD=8 SWEEP_BOUND=10, no progress check
     - counterexample
     - found
     - 509,555
     - 14
     - 18
   * - ``slice_park``
     - slice_pipe.m, PARK_CHECK=1 NUM_SETS=1 NUM_CTX=3 NUM_MSHRS=1 NUM_PARK=2 WALK_MAX=3 PARK_BOUND=11, no progress check
     - no error
     - no error
     - 29,512
     - 1
     - 1
   * - ``slice_park_tight``
     - slice_pipe.m, as slice_park with PARK_BOUND=10
     - counterexample
     - found
     - 13,080
     - 0
     - 0
   * - ``flaw_park_no_reserve``
     - slice_pipe.m, as slice_park with PARK_BOUND=40 NO_RESERVE=1
     - counterexample
     - found
     - 123,636
     - 3
     - 3
   * - ``slice_window``
     - slice_pipe.m, window settings, NUM_ACC=2 NUM_PARK=1
     - no error
     - no error
     - 357,285
     - 47
     - 41
   * - ``slice_window_park``
     - slice_pipe.m, window settings, NUM_PARK=2
     - no error
     - no error
     - 121,390
     - 19
     - 18
   * - ``slice_window_pages``
     - slice_pipe.m, window settings, LOOKUP_CTX=2 NUM_PARK=1
     - no error
     - no error
     - 557,103
     - 103
     - 106
   * - ``slice_window_faults``
     - slice_pipe.m, window settings, NUM_ACC=2 NUM_PARK=1 FAULTS=1, no progress check
     - no error
     - no error
     - 1,895,805
     - 121
     - 145
   * - ``slice_window_faults_progress``
     - slice_pipe.m, window settings, NUM_PARK=1 FAULTS=1
     - no error
     - no error
     - 313,934
     - 39
     - 40
   * - ``slice_window_short``
     - slice_pipe.m, window settings, NUM_ACC=2 NUM_PARK=1 WINDOW_AFTER_WRITE=1, no progress check
     - counterexample
     - found
     - 85,980
     - 4
     - 5
   * - ``flaw_join_old_epoch``
     - slice_pipe.m, window settings, NUM_ACC=2 NUM_PARK=1 JOIN_OLD_EPOCH=1, no progress check
     - counterexample
     - found
     - 12,522
     - 1
     - 1
   * - ``flaw_join_in_broadcast``
     - slice_pipe.m, window settings, NUM_ACC=2 NUM_PARK=1 JOIN_IN_BROADCAST=1, no progress check
     - counterexample
     - found
     - 16,472
     - 1
     - 1
   * - ``flaw_window_no_park``
     - slice_pipe.m, window settings, NUM_ACC=2 NUM_PARK=1 NO_WINDOW_PARK=1, no progress check
     - counterexample
     - found
     - 7,620
     - 0
     - 0
   * - ``flaw_second_writer``
     - slice_pipe.m, window settings, NUM_ACC=2 NUM_PARK=1 SECOND_WRITER=1, no progress check
     - counterexample
     - found
     - 61,361
     - 3
     - 3
   * - ``flaw_valid_s1``
     - slice_pipe.m, VALID_READ_S1=1, no progress check
     - counterexample
     - found
     - 106,548
     - 5
     - 5
   * - ``flaw_bulk_no_slot``
     - slice_pipe.m, BULK_NO_SLOT=1, no progress check
     - counterexample
     - found
     - 145,703
     - 6
     - 7
   * - ``flaw_fill_check_early``
     - slice_pipe.m, FILL_CHECK_AT_ARRIVAL=1, no progress check
     - counterexample
     - found
     - 164,029
     - 9
     - 9
   * - ``flaw_slot_lost``
     - slice_pipe.m, NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=12 RESERVED_SLOT_LOST=1, no progress check
     - counterexample
     - found
     - 133,499
     - 4
     - 6

Before the window was added, ``slice_rtl`` checked progress at full size and
ran past the limit of 300 seconds on a loaded machine. rumur proves the
progress properties after the state search, in one thread, by sweeping all
1.69 million states until a sweep learns nothing new. In a ``make model``
run of those models the search took 81 seconds on two threads and the
progress check another 78 seconds in one, at a load average near 22, so the
wall time grew with the load past the limit. With one MSHR the last-MSHR
property also repeated the first. ``slice`` and ``slice_rtl`` therefore check
safety alone, their progress is checked with lookups of one context, and the
last-MSHR property is skipped when there is one MSHR.

``make model`` stays outside ``make ci``. The requirements place the model
checks outside CI, and the whole set takes longer than the ten minutes that
a CI run aims at.

Decisions
---------

The models needed the rules below. Each agrees with the architecture and with
the contracts of *Unit interfaces* unless it says otherwise. The last column
compares the rule with the RTL as it stood when the models were run. The only
RTL change since then is the no-fill rule on the L2 tag, which the row on
no-fill MSHRs describes.

.. list-table::
   :header-rows: 1

   * - rule
     - why
     - architecture and RTL
   * - The hit epoch stays at the previous epoch until every descriptor of the
       batch has been received, not only until the pending probes have cleared.
     - An L2 hit taken between the two descriptors of a batch is otherwise
       tagged with the new epoch although the second descriptor has not been
       applied (``model_hit_epoch.txt``).
     - Matches the architecture. ``pst_l2_inv`` waits for ``bc_last``.
   * - The walker takes the new epoch only after the last descriptor.
     - A walk that the first descriptor does not make stale can otherwise
       complete with the new epoch before the second descriptor
       (``model_walker_epoch.txt``).
     - Matches *Unit interfaces*, section Shootdown broadcast. ``pst_walk``
       takes the epoch on ``bc_last``.
   * - No batch starts while a fill older than the current epoch is held.
     - Without the gate an old fill can outlive enough batches for the epoch to
       wrap (``model_old_fill_gate.txt``).
     - Matches the architecture.
   * - A lookup's valid flop is read again in S2, after the clears of the
       previous cycle.
     - A valid bit sampled only in S1 lets a whole-slice clear in that cycle be
       missed while the hit epoch already counts it (``model_valid_s1.txt``).
     - Not stated in the architecture. ``pst_l2slice`` reads the valid flops again in
       S2.
   * - No fill wins S0 in a cycle that carries a descriptor.
     - A fill checked against the old epoch in the cycle a bulk descriptor
       clears the slice is written after the clear (``model_bulk_slot.txt``).
     - Not stated in the architecture. ``pst_l2slice`` holds fills while
       ``bc_valid`` is high.
   * - The epoch check of a fill is made in the cycle it wins S0.
     - A check on arrival misses a batch that starts while the fill waits
       (``model_fill_check.txt``).
     - Not stated in the architecture. ``pst_l2_mshr`` checks again at the write.
   * - A clear and a fill of the same valid flop in one cycle leave it clear.
     - The whole-slice clear must win. For a probe either order is safe.
     - ``pst_l2slice`` gives the whole-slice flush priority, and a fill wins
       over a lookup's S2 clear of the same way.
   * - Only sweep reads issued after a filter's install count for it.
     - This is the safe reading. Counting reads already in flight was checked
       as well (``slice_sweep_in_flight``) and is also safe, because no fill
       wins S0 in the install cycle.
     - ``pst_l2_inv`` counts reads issued after the install.
   * - A reserved slot must not be lost to a probe.
     - Probes that fall on every reserved slot starve the sweep
       (``model_sweep_slot.txt``).
     - The architecture does not say who wins. The models check both the owed slot and
       the queue of ``pst_l2slice``.
   * - A lookup is granted in S0 only while more MSHRs are free than lookups
       in S1 to S3, and a miss does not merge into an MSHR that retires in the
       same cycle.
     - The architecture does not state what a miss does when every MSHR is busy.
     - Holds outside the park and window configurations, which park such
       misses as ``pst_l2slice`` does.
   * - A hit may carry an older epoch than the one in force at its S2 check.
     - An older epoch only makes the receiver drop more fills.
     - ``pst_l2slice`` samples the epoch in S0, two cycles early. The
       architecture says S2.
   * - A miss joins a held translation only when its L1 would accept it in
       the join cycle, with that cycle's descriptor in effect.
     - Otherwise the L1 drops the answer, and the miss that it sends again
       can join the same translation (``model_window_epoch.txt``,
       ``model_window_broadcast.txt``).
     - Matches *Crossbar and L2 slices*, section Misses. ``pst_l2_mshr``
       joins only with the current epoch and no broadcast in the cycle.
   * - A miss that only the epoch or a broadcast keeps out of the window
       parks, even with an MSHR free.
     - Otherwise it walks while the held translation answers it
       (``model_window_park.txt``).
     - Matches *Crossbar and L2 slices*, section Misses, and ``pst_l2_mshr``.
   * - An MSHR is no-fill while another MSHR of its page is walking, holds a
       fault or is in its window.
     - A store that fails the held translation's permission check takes its
       own MSHR, and its write would put the page in a second way
       (``model_window_writer.txt``).
     - Matches *Crossbar and L2 slices*, section Misses, and ``pst_l2_mshr``.
       The RTL now compares the page tag, which leaves out the stage-2 root,
       where it compared the whole key when the models were run. A model
       key is a set and a context with no stage-2 root, so the rule that
       the models check is the same.
   * - The window stays open until two cycles after the fill's S0 cycle.
     - A lookup that read the set in the cycle before the fill reaches S3 two
       cycles after it. One cycle less lets it take an MSHR that writes the
       page again (``model_window_length.txt``).
     - Matches *Crossbar and L2 slices*, section Misses. ``pst_l2_mshr``
       counts two cycles after the fill is granted.

The sweep bound follows from the arbitration. With the owed slot a filter
retires within 12 cycles of its install for one set, and 11 cycles is shown to
be too few (``slice_sweep_tight``). With the arbitration of ``pst_l2slice`` it
retires within 11 cycles for two sets, and 10 cycles is shown to be too few
(``slice_rtl_sweep_tight``). This agrees with 8N - 5 cycles for N sets, because
the first reserved slot follows the install, which gives 1,019 cycles for 128
sets, within the bound of 1,024 cycles. The owed slot
would give about 8N + 4, or 1,028 cycles, past the bound. Both figures for 128
sets are extrapolated from the small configurations, not checked.

What the models leave out
-------------------------

The configurations were cut down until each finishes within five minutes.

- The message model has one context, two pages, two edits, at most two walk
  contexts, a one-entry walk cache and no faults, errors, A or D updates. Its
  coverage rules are by-VA and all-context only, and the stale rule is reduced
  to the page and the walk-cache entry used (``WIDE_STALE=1`` checks the rule
  of ``pst_inv_stales_walk`` for one context, which stales every walk).
- A walk has two reads, the upper level and the leaf, so a broadcast can land
  between them, but stage-2 steps are not modeled separately.
- L1 hits answer in one step, the ITLB and DTLB are one L1 with one lookup per
  core and no miss-queue merging, and the crossbar holds one fill per core.
- The L1s, the walk cache and the walker acknowledge in the broadcast step.
  Only the slices delay the completion.
- The epoch wraps only in ``shootdown_wrap``, which uses a 2-bit epoch, one
  walk context, one edit, two extra invalidations and no progress check.
- Outside the window configurations the slice model has one way per set, at
  most two sets, two contexts, one or two filters (four in the design) and one
  or two MSHRs (eight in the design). It has no page sizes, parity, scrub or
  reset, and it does not model the return path to the L1s beyond the S2 check
  of a hit.
- Outside the bound configurations any cycle may be a reserved slot, which
  covers every phase of the slot counter.
- The arbitration of ``pst_l2slice`` is modeled without the drain delay of a
  retired filter and the scrub. The park queue is modeled only in the park
  configurations, which have no invalidations, one set, three contexts, one
  MSHR and two park slots (eight MSHRs and four slots in the design). They
  leave out waiters and their classes, so an MSHR walks once, and the return
  credits and forwards, so the bound they check is the model's own (11
  cycles at this size), not the figure of the specification.
- The window configurations have one set of two ways (six 4 KiB ways in the
  design), one filter and two MSHRs. Their lookups use one context, the
  second appearing only in descriptors, except in ``slice_window_pages``,
  where two pages share the set. With loads and stores they have one park
  slot, which admits one new lookup at a time, and two park slots and two
  pages are checked with loads only. Progress with faults is checked with
  loads only. There are no page sizes, so no splintered result, and the
  replacement order is free among valid ways in place of the tree PLRU.
- The window configurations leave out waiters and the forwards to them. An
  MSHR is freed at any time after its window, and after a fault it walks
  again or is freed at any time. The fill to write next is the lowest MSHR
  that holds one, not the round-robin pick of ``pst_l2_mshr``. The model
  writes a fill in the cycle after its S0 slot, where ``pst_l2slice`` writes
  in S0, and reads the ways one cycle later as well, so the order of reads and
  writes is the same.
- In ``slice`` and ``slice_rtl`` progress is not checked. Their progress
  configurations (``slice_progress`` and ``slice_rtl_progress``) keep two sets,
  both contexts in the descriptors and the epoch checks, and have lookups of
  one context only.
- Progress is checked in ``shootdown``, ``shootdown_wide_stale``,
  ``slice_progress``, ``slice_tables``, ``slice_rtl_progress``,
  ``slice_rtl_tables``, ``slice_window``, ``slice_window_park``,
  ``slice_window_pages`` and ``slice_window_faults_progress``.

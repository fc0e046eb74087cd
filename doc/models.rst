Protocol models
===============

The shootdown protocol (epochs, stale walks, fills and acknowledgments) is
model-checked with rumur in two Murphi models. ``model/shootdown.m`` models
the messages between the cores, the slices, the walker and the shootdown unit.
``model/slice_pipe.m`` models one L2 slice cycle by cycle, with its tables and
the pipeline that reads and writes them. Both use the coverage rules of
``rtl/include/pst_inv_match.vh`` reduced to their sizes, and the acceptance rule
of ``pst_epoch_accept``.

Running the models
------------------

Run ``make model``, which calls ``model/run.sh``. The script needs ``rumur`` on
the path (Debian package ``rumur``) and a C compiler. For every configuration it
writes the Murphi source with its constants set into ``build/model/``,
generates the verifier, compiles it with ``cc -O2 -mcx16`` and runs it with a
limit of 300 seconds (``MODEL_TIME_LIMIT``) on four threads
(``MODEL_THREADS``). A configuration fails if the verifier cannot be built,
finds an error it should not, misses the error it must find, or runs past the
limit. The script prints one line per configuration and ends with the number
that failed. The models are not part of CI.

Each model has switches that plant a known flaw. A flawed configuration passes
only if the verifier finds its counterexample, which shows that the property
can fail and that the model reaches the case. Every counterexample is kept as a
test case in ``dv/tests/cases/model_*.txt``, with its initial state, its steps
and the expected outcome.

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

One slice is modeled with its valid flops, an SRAM word per set (one way), the
filters with their sweep counts, the sweep pointer, the MSHRs, the hit epoch and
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
- From every reachable state the filters can retire, the batch can take effect
  and the MSHRs can be freed.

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

Results
-------

The figures below were measured by ``make model`` with ``MODEL_THREADS=2``
on the current models, after the park queue and the fill slot were added, on
a machine whose load average stayed between 20 and 47 on eight cores, so the
times are only a guide. The whole run took 46 minutes. Twenty configurations
gave their expected result. ``slice`` and ``slice_rtl`` ran past the limit of
300 seconds in the progress check, after their state search had ended without
an error. ``slice`` was run again alone on four threads and passed, and the
row gives that run. ``slice_rtl`` ran past the limit on four threads as well
and counts as failed. It passed in 263 seconds on two threads before the
park and fill-slot changes, on a less loaded machine. A flawed configuration
stops at its first counterexample, so its figures are the part explored
until then. rumur prints no rules-fired total for a run that it stops.

.. list-table::
   :header-rows: 1

   * - configuration
     - settings
     - expected
     - result
     - states
     - rules fired
     - seconds
   * - ``shootdown``
     - shootdown.m
     - no error
     - no error
     - 1,143,228
     - 3,569,360
     - 19
   * - ``shootdown_wide_stale``
     - shootdown.m, WIDE_STALE=1
     - no error
     - no error
     - 1,217,440
     - 3,800,780
     - 22
   * - ``shootdown_wrap``
     - shootdown.m, EPOCH_MOD=4 NUM_WALKERS=1 MAX_EDITS=1 MAX_BARE_INVS=2, no progress check
     - no error
     - no error
     - 2,315,734
     - 8,055,984
     - 34
   * - ``flaw_walker_epoch``
     - shootdown.m, WALKER_EPOCH_AT_FIRST=1
     - counterexample
     - found
     - 223,836
     - 577,240
     - 3
   * - ``flaw_hit_epoch``
     - shootdown.m, HIT_EPOCH_CURRENT=1
     - counterexample
     - found
     - 50,764
     - 124,294
     - 0
   * - ``flaw_no_gate``
     - shootdown.m, EPOCH_MOD=4 NUM_WALKERS=1 MAX_EDITS=1 MAX_BARE_INVS=2 NO_OLD_FILL_GATE=1, no progress check
     - counterexample
     - found
     - 342,329
     - 991,868
     - 8
   * - ``slice``
     - slice_pipe.m
     - no error
     - no error (four threads)
     - 1,108,890
     - 9,280,492
     - 188
   * - ``slice_tables``
     - slice_pipe.m, NUM_SETS=1 NUM_FILTERS=2 NUM_MSHRS=2
     - no error
     - no error
     - 520,635
     - 4,608,308
     - 85
   * - ``slice_sweep_bound``
     - slice_pipe.m, NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=12, no progress check
     - no error
     - no error
     - 166,509
     - 832,773
     - 14
   * - ``slice_sweep_tight``
     - slice_pipe.m, NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=11, no progress check
     - counterexample
     - found
     - 160,854
     - 782,718
     - 11
   * - ``slice_sweep_in_flight``
     - slice_pipe.m, SWEEP_COUNTS_IN_FLIGHT=1, no progress check
     - no error
     - no error
     - 1,108,890
     - 9,280,492
     - 123
   * - ``slice_rtl``
     - slice_pipe.m, ARB_RTL=1
     - no error
     - **time-out** in the progress check
     - about 1,690,000 before the progress check
     - not printed
     - 300 (limit)
   * - ``slice_rtl_tables``
     - slice_pipe.m, ARB_RTL=1 NUM_SETS=1 NUM_FILTERS=2 NUM_MSHRS=2
     - no error
     - no error
     - 937,275
     - 7,234,192
     - 253
   * - ``slice_rtl_sweep_bound``
     - slice_pipe.m, ARB_RTL=1 RESERVE_PERIOD=8 SWEEP_BOUND=11, no progress check
     - no error
     - no error
     - 2,215,315
     - 9,482,787
     - 158
   * - ``slice_rtl_sweep_tight``
     - slice_pipe.m, ARB_RTL=1 RESERVE_PERIOD=8 SWEEP_BOUND=10, no progress check
     - counterexample
     - found
     - 436,262
     - 1,439,789
     - 22
   * - ``slice_park``
     - slice_pipe.m, PARK_CHECK=1 NUM_SETS=1 NUM_CTX=3 NUM_MSHRS=1 NUM_PARK=2 WALK_MAX=3 PARK_BOUND=11, no progress check
     - no error
     - no error
     - 29,512
     - 56,362
     - 1
   * - ``slice_park_tight``
     - slice_pipe.m, as slice_park with PARK_BOUND=10
     - counterexample
     - found
     - 17,093
     - 30,188
     - 0
   * - ``flaw_park_no_reserve``
     - slice_pipe.m, as slice_park with PARK_BOUND=40 NO_RESERVE=1
     - counterexample
     - found
     - 105,006
     - 200,101
     - 5
   * - ``flaw_valid_s1``
     - slice_pipe.m, VALID_READ_S1=1, no progress check
     - counterexample
     - found
     - 106,352
     - 664,286
     - 10
   * - ``flaw_bulk_no_slot``
     - slice_pipe.m, BULK_NO_SLOT=1, no progress check
     - counterexample
     - found
     - 154,027
     - 975,710
     - 13
   * - ``flaw_fill_check_early``
     - slice_pipe.m, FILL_CHECK_AT_ARRIVAL=1, no progress check
     - counterexample
     - found
     - 79,559
     - 465,978
     - 4
   * - ``flaw_slot_lost``
     - slice_pipe.m, NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=12 RESERVED_SLOT_LOST=1, no progress check
     - counterexample
     - found
     - 173,135
     - 812,908
     - 7

Decisions
---------

The models needed the rules below. Each agrees with the architecture and with
the contracts of *Unit interfaces* unless it says otherwise. The last column
compares the rule with the RTL as it stood when the models were run.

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
     - Holds outside the park configurations, which park such misses as
       ``pst_l2slice`` does.
   * - A hit may carry an older epoch than the one in force at its S2 check.
     - An older epoch only makes the receiver drop more fills.
     - ``pst_l2slice`` samples the epoch in S0, two cycles early. The
       architecture says S2.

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
- The slice model has one way per set, at most two sets, two contexts, one or
  two filters (four in the design) and one or two MSHRs (eight in the design).
  It has no page sizes, parity, scrub or reset, and it does not model the
  return path to the L1s beyond the S2 check of a hit.
- Outside the bound configurations any cycle may be a reserved slot, which
  covers every phase of the slot counter.
- The arbitration of ``pst_l2slice`` is modeled without the drain delay of a
  retired filter and the scrub. The park queue is modeled only in the park
  configurations, which have no invalidations, one set, three contexts, one
  MSHR and two park slots (eight MSHRs and four slots in the design). They
  leave out waiters and their classes, so an MSHR walks once, and the return
  credits and forwards, so the bound they check is the model's own (11
  cycles at this size), not the figure of the specification.
- Progress is checked only in ``shootdown``, ``shootdown_wide_stale``,
  ``slice``, ``slice_tables``, ``slice_rtl`` and ``slice_rtl_tables``.

Design review
=============

The architecture was reviewed against the requirements before design work.
Concrete cases were worked through it step by step, its budgets were
recomputed, and only faults that could be shown with a failing case were
reported. A second review of the revised architecture then looked at
contexts, walk-cache coverage, the epoch protocol and walk restarts. Every
finding below was fixed in the architecture as Penstemon-TLB architecture
and Penstemon-TLB interface specification now describe it, except where the
row gives a reason.

The last column names the test or run that covers each finding.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A load and a store to a fresh page merge in one miss-queue entry. The
       load's walk fills with D clear and the store is answered with it. A
       user and a supervisor request merge the same way, a store's fault
       answers a merged load, and two cores merge likewise in an L2 MSHR.
     - high
     - Every waiting request is checked against the fill (permissions,
       privilege, D for a store) and sent again as its own miss if it
       fails. A fault answers only requests with the walk's access type and
       privilege.
     - ``top_merge_ld_st``, ``top_merge_user_sup``, ``top_merge_cores``,
       ``l1tlb_dtlb_directed``, ``l2slice_merge``
   * - 2
     - Core 0 (VMID 5, PCID 2) walks VA X and reads a global leaf. Core 1
       (VMID 5, PCID 1) remaps X and issues INVLPG X. The walk is not marked
       stale and fills the old global translation after the completion. Host
       by-VA has the same gap across ASIDs.
     - high
     - A guest by-VA marks stale every guest walk of the VMID in the same
       1 GiB region whatever its PCID, and a host by-VA does the same for
       host walks whatever the ASID.
     - ``top_race_global`` (guest and host variants), ``walk_stale_global``
   * - 3
     - The guest repoints a PML4 entry and issues the global flush, and the
       restarted walks hit the old S1WC entry.
     - high
     - The guest global type clears every S1WC entry of the VMID.
     - ``top_global_repoint``
   * - 4
     - Under L1-missing, L2-hitting load a lookup wins slice S0 every cycle.
       Sweeps and scrub never run, four PCID flushes hold every filter, and
       the fifth is never acknowledged.
     - high
     - One S0 slot in eight is kept for sweep and scrub while one is
       pending, which bounds a sweep to 1,024 cycles. A type that finds no
       free filter clears every valid bit of the slice and retires every
       filter.
     - ``top_sat_pcid``, ``l2slice_sweep``
   * - 5
     - A lookup of X reads S1 in the cycle the INVLPG X broadcast arrives. It
       hits in S2 before the probe clears the entry, is tagged with the new
       epoch, and the L1 installs it.
     - high
     - A slice tags a hit with the newest epoch whose descriptors were all
       in effect at the hit's S2 check.
     - ``make model`` (slice pipeline model, run outside CI),
       ``l2slice_align``
   * - 6
     - The hypervisor unmaps guest table page T2 and invalidates it by IPA.
       A level-2 S1WC entry read from T2 survives and a walk skips the
       stage-2 fault. Deeper descendants of any unmapped table page behave
       the same.
     - high
     - S1WC entries carry a path signature of every table page's IPA, which
       a stage-2 by-IPA matches beside the next-table IPA.
     - ``top_s2_ipa_table`` (each guest level), ``walk_s2ipa_s1wc``
   * - 7
     - A store walk completes the A pairs of levels 0 to 2. Another vCPU
       clears P in the leaf, the compare restarts the walk, and the new
       attempt faults with the A bits already set.
     - medium
     - The rule is per attempt: an attempt that finds a fault writes
       nothing, bits set by a restarted attempt's completed pairs stay, and
       D is written last. Single-word exclusive pairs cannot make a
       multi-word update atomic, so the specification states this rule.
     - ``top_ad_update``, ``walk_edit``
   * - 8
     - L1 stage 2 (select of 48 entries, parity of 118 bits, checks and
       response valid) comes to about 20 gate levels, 2.5 ns against 2.2 ns.
     - high
     - Parity of every entry is checked in stage 1 beside the compare.
       Stage 2 is the select and permission check.
     - ``syn/synth.sh l1tlb``: the DTLB meets timing with 401.0 ps at the
       slow corner, after the access check moved to stage 1 and the
       descriptor match only suppresses the response.
   * - 9
     - Dropping ready when the fill arrives frees a slot two cycles later,
       so the L2-hit fill answers in cycle 10. Slice S2 is also at the edge
       of one cycle.
     - medium
     - The merge compare moves to L1 stage 1 so the request leaves in stage
       2, and the slice announces a return from S2 so the L1 can drop ready
       in time. ``make synth`` must confirm that S2 fits one cycle.
     - ``top_perf_l2`` (port idle and hits every cycle),
       ``l1tlb_dtlb_directed``. ``syn/synth.sh l2slice``: the slice meets
       timing with 269.4 ps at the slow corner, on RTL before the
       fill-window join (Synthesis and layout, section Results), and with
       493.2 ps in ``make synth`` of the two-core build on this tree's RTL
       (Synthesis and layout, section Two-core build). The return notice path of 73.5 ps, under the 222 ps
       margin, was on the RTL before the S1 checks and is fixed (Synthesis
       and layout, section Timing findings)
   * - 10
     - Serial invalidations take about 12 cycles each, so when eight cores
       issue at once the eighth completes near cycle 96.
     - medium
     - ``pst_sdn`` gathers every waiting command into one batch under one
       epoch advance. A fill one epoch old after a batch of more than one
       descriptor is dropped.
     - ``top_perf_inv``
   * - 11
     - A 32-entry S2WC exactly covers a compact 64 MiB IPA range and leaves
       nothing for the other levels, so four walks per 100 cycles are out of
       reach.
     - medium
     - The S2WC has 64 entries. The walk contexts stay at eight, as
       required, and the benchmark's footprint is defined in the interface
       specification.
     - ``top_perf_walk``, ``walk_perf``
   * - 12
     - A 48-bit root takes two APB writes, and a lookup between them pairs
       a new PCID with an old root.
     - medium
     - Context fields go to shadow registers, and a per-core commit write
       copies them into the active context at once.
     - ``top_ctx_switch``, ``csr_directed``
   * - 13
     - Long nested walks are restarted by each INVLPG of a sibling vCPU
       until the timeout turns them into errors.
     - low
     - Stale marking is narrowed to the 1 GiB region for by-VA types. The
       timeout part is fixed by row 19.
     - ``top_inv_storm``
   * - 14
     - The two-core, two-slice layout build still holds about 50,000 flops,
       past the 40,000-cell guide for one layout run.
     - low
     - None in the architecture. Whether the layout runs whole or unit by
       unit from one config and SDC is decided from the first synthesis.
     - ``syn/synth.sh`` per unit: in the first synthesis the DTLB alone was
       109,614 cells, the slice 67,175 and the walker 126,788, so the layout
       runs unit by unit at reduced sizes (Synthesis and layout, section
       Layout decision). ``make synth`` maps the whole two-core,
       two-slice build to 879,642 cells. The current unit figures are in
       Synthesis and layout, section Results. Nine units have a finished
       layout of this tree's RTL that passes at both corners (``make
       pnr``), and ``l1tlb`` and ``l2slice`` have none (Synthesis and
       layout, section Layout results).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - Tags omitted the stage-1 root. Two processes that share PCID 0
       under one VMID, on two cores or on one core after a root commit with
       a walk in flight, could receive each other's translations.
     - high
     - Non-global L1, L2 and S1WC tags and the miss-queue and MSHR merge
       keys include the stage-1 root page. Global entries still match any
       root.
     - ``top_shared_pcid0``, ``l2slice_random``
   * - 16
     - A stage-2 by-IPA of a 2 MiB stage-2 block left S1WC entries whose
       table lies inside the block but whose IPA page is not the one
       invalidated.
     - high
     - The ``s2blk`` flag marks S1WC entries with a table page mapped by a
       stage-2 block, and any by-IPA of the VMID clears them.
     - ``top_s2_ipa_block``
   * - 17
     - A walk that completed during a batch of several descriptors carried
       the new epoch before its own descriptor reached the walker, so a fill
       the batch covered was accepted.
     - high
     - The walker takes the new epoch only after the batch's last
       descriptor.
     - ``make model`` (message model, run outside CI),
       ``walk_stale_global``
   * - 18
     - A stale walk kept writing A and D long after the invalidation had
       completed.
     - medium
     - The update engine checks the stale mark before every exclusive read
       and write, and a stale walk restarts at once.
     - ``axi_adupd_s1`` (stale checked before each exclusive access)
   * - 19
     - A run of INVLPGs turned valid translations into walk timeouts.
     - medium
     - The timeout count starts again at every restart caused by an
       invalidation.
     - ``top_inv_storm``

The requirements ask for a single-page invalidation bound under four lookups
per cycle per core, but a core has three lookup ports. The bound is measured
with every lookup port of every core requesting every cycle.

Review of oldest-first miss admission
-------------------------------------

The change to the L2 slice's miss admission (park queue in arrival order,
MSHRs kept for the parked misses, and a stated answer-time bound) was
reviewed in the same way. Rows 20 to 23 were shown against the first
draft of the change and are closed in the specification as committed. Rows
24 to 31 were shown against that specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - Eight supervisor-only, read-only pages in one slice. One core sends
       user loads and another supervisor stores to each. Each MSHR faults
       for one class, walks again for the other and meanwhile takes a new
       waiter of the first class, so no MSHR frees and a parked miss never
       replays.
     - high
     - An MSHR takes no new waiter after its first walk result, so it makes
       at most six walks.
     - ``l2slice_starve`` (four keys that fault for every access type),
       ``a_park_bound``
   * - 21
     - INVLPGs of the same VMID and PCID back to back, or
       ``WALK_TIMEOUT`` of zero, keep a walk from ending, so the walk timeout
       does not bound it.
     - medium
     - None in the slice. The bound of Answer time counts no invalidation,
       says what each one adds, and holds only while ``WALK_TIMEOUT`` is not
       zero.
     - Specification only, no test
   * - 22
     - With 32 MSHRs waiting for eight walk contexts, a slice's last busy MSHR
       frees only after four walk times.
     - medium
     - The ``W`` term of the bound counts the walker's round robin.
     - Specification only, no test
   * - 23
     - With the lowest MSHR's walk request sent first and a stream of misses,
       MSHR 7's request loses every grant.
     - high
     - Walk requests, forwards and fills are each picked round robin.
     - ``l2slice_starve``
   * - 24
     - An L1 slot sent back after a fault of another class joins a new entry
       of that class again and again, so it is never walked as its own miss.
     - high
     - A slot that failed a fill check joins only an entry of its own access
       type and privilege, or allocates its own.
     - ``l1tlb_dtlb_classjoin``, ``l1tlb_itlb_classjoin``
   * - 25
     - L1 miss-queue entries in send state leave in index order, so with 16
       TLBs contending for one slice entries 0 and 1 alternate and entries 2
       to 7 are never sent.
     - high
     - The miss queue sends waiting entries round robin, so an entry is
       passed by at most seven others.
     - ``l1tlb_dtlb_starve``, ``a_send_bound`` in ``pst_l1_missq_sva``
   * - 26
     - With the park queue and the input queue full, an L1 miss that would
       hit the L2 waits for about 20 MSHR frees, yet the text promised the
       fixed L2-hit latency.
     - medium
     - The bound of Answer time applies to every lookup that misses the L1,
       and the L2-hit figure only without other miss traffic.
     - Specification only. ``l2sys_light`` measures the uncontended figure.
   * - 27
     - A memory that accepts every read and answers after 2,000 cycles holds
       all 16 AXI IDs, a walk's read then waits for an ID and does not expire,
       and a walk takes about 1,580 cycles against ``WALK_TIMEOUT`` of 200.
     - medium
     - The walk timeout also ends a walk whose read waits for an ID or for
       the port, and Walk timeout states ``T_end``.
     - ``axi_port_stall`` and the ARREADY half of ``walk_port_timeout``;
       ``top_axi_stall``, at a walk limit above a cold nested walk. ``formal/walk``
       tasks ``bound_one`` and ``bound_two`` prove the walker's answer bound
       without a depth bound at a walk limit of 16.
   * - 28
     - ``T_L1``, ``R_L1`` and ``T_end`` have no values, so the bound cannot
       be computed, and a TLB's one request register can wait at a stopped
       slice while another slice is idle.
     - medium
     - ``T_end`` is stated in Walk timeout, and ``T_L1`` and ``R_L1`` in
       Answer time.
     - The top-level answer-time monitor computes the whole bound in every
       top-level test (``top_bound_stress``, ``top_bound_stress_b``), and the
       L1 unit tests check the L1 terms
   * - 29
     - With four misses parked and all MSHRs free, a blanket reservation
       lets the slice take one new lookup per four cycles.
     - low
     - MSHRs are kept by count, so a new miss allocates when more MSHRs are
       free than misses are parked. Replays still go one at a time, so a
       full park queue drains at one miss per four cycles.
     - ``a_park_reserves``, ``l2slice_starve``
   * - 30
     - A head whose key has an MSHR that still takes merges waits for a free
       MSHR, while newer lookups of that key merge first.
     - low
     - The head also enters S0 when an MSHR of its key takes merges, found
       one cycle ahead. If that MSHR closes before S3 and none is free, the
       head stays and replays again.
     - ``l2slice_starve``, ``a_replay_served``
   * - 31
     - The park figure leaves out the head's wait for return slots while up
       to 15 forwards take them, so it holds by about one cycle.
     - low
     - The park figure adds ``F``.
     - ``a_park_bound``, ``l2slice_starve``

Review of the invalidation gate, replay reservation and shared compares
-----------------------------------------------------------------------

The later changes were reviewed in the same way, from the requirements and
the documents only: the walker's descriptor match after its result and fill
arbiters, the L1 miss-queue reservation by count and the L1 answer-time
terms, the slice's S0 select and shared round-robin arbiter, and the walk
caches' shared key compare and early replacement bit. The cases worked
through were descriptors in the cycle of a walk result or fill of a matching
and of a non-matching context, back-to-back descriptors, a fill phase cut by
a descriptor, a miss queue with every free entry kept for replays, with one
spare and with misses on both data ports in one cycle, the ITLB claim that a
new miss is never held back, a worst case of the answer bound, a corrupt
walk-cache entry selected while a descriptor clears it, and reset in each.
Only rows 32 and 33 could be shown.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32
     - A DTLB lookup waits in replay state for a free miss-queue entry while
       all eight entries hold L2-hit requests of older slots, and their
       fills queue in the crossbar. A batch of two INVLPGs of unrelated
       pages arrives, so every one of those fills is one epoch old after a
       batch of more than one descriptor and is dropped, and each entry sends
       again. The lookup gets an entry up to ``8 * H + T_L2`` cycles later,
       where ``H`` is the longest time one request stays on ``mreq``.
       It lost no fill or hit of its own, so Answer time gives it no
       allowance, and the top-level monitor adds one ``T_L2``. A parity
       error that masks an older slot's replay hit delays it in the same way,
       and every further batch that catches the resent fills adds the same
       delay again.
     - low
     - Confirmed in the L1 TLB. A dropped fill sends its miss-queue entry
       back to send state with its slots still waiting, and an older replay
       that misses on a corrupt entry takes the next free entry first.
       Answer time now adds ``9 * T_L2`` to ``T_L1`` of a data lookup for
       each invalidation and each corrupt DTLB entry that counts for it, and
       the top-level monitor adds the same.
     - ``l1tlb_dtlb_free_round`` (dropped fills with and without miss
       request backpressure and a masked replay hit, each added delay
       checked against its allowance). No top-level test comes near the
       widened bound, so the monitor's new term is not tested there.
   * - 33
     - ``WALK_TIMEOUT`` is 0 and the memory answers one descriptor read
       after 9,000 cycles, which the specification allows (no bound applies
       while ``WALK_TIMEOUT`` is 0). The ITLB lookup that started the walk
       is answered after about 9,050 cycles, but ``pst_l1tlb_sva``, bound
       into every L1 instance, fails any ID that is not answered within
       8,192 cycles. With ``WALK_TIMEOUT`` set, the stated data-lookup bound
       of ``205 + 72 * T_L2`` is also far above 8,192 cycles.
     - low
     - The answer limit of ``pst_l1tlb_sva`` is off unless the testbench
       defines ``PST_L1_ANSWER_BOUND``. Only the L1 unit testbench sets it
       (8,192 cycles), because its model answers every miss in a known time.
       The top-level testbench did not compile the L1 checkers before, so
       the case could not fail there. They are now bound in it as well, and
       there the answer-time monitor checks the bound of Answer time with
       the ``WALK_TIMEOUT`` in force and none while it is 0.
     - ``top_slow_read`` (a fetch and a load behind guest leaf reads held
       for 9,000 cycles with ``WALK_TIMEOUT`` at 0), which fails with the
       fixed limit

Findings from a read of the RTL, testbench and documents
--------------------------------------------------------

These findings came from a read of the RTL, the testbench and the documents
before release, and from the first synthesis of the two-core build as one
design.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 34
     - ``pst_walk_ctl`` holds logic that no input sequence reaches: a
       context waiting ungranted in S2LK (at most one context is ever in
       S2LK, and it leaves in the next cycle), a STEPPING context that the
       engine register does not name, a stale context in the fill phase (it
       enters only when unmarked and leaves on a match), two S1WC-fill
       requesters (contexts enter the fill phase one per cycle and send that
       fill in their first cycle there) and a walk-cache answer whose owner
       is not waiting.
     - low
     - Removed: the S2LK and S1WC-fill arbiters, the engine register's valid
       bit, the stale terms of the fill phase and the phase checks on the
       walk-cache answers.
     - The walker unit tests (32 when the logic was removed, 34 now) and
       ``top2_*``. Walker unit-test coverage of ``rtl/pst_walk_ctl.v`` right
       after the removal, before the per-walk clears moved into one task and
       before the three-cycle walk-cache lookup, was 248 of 248 lines, 107
       of 107 branches and 339 of 350 expression points. These
       invariants were also proved by k-induction at two walkers on the old
       and the new control, in a run whose harness and log are not in the
       repository, so that proof cannot be repeated from it. On the current
       control, ``formal/walk`` asserts that at most one context is in
       ``S2LK`` and that a ``STEPPING`` context is the one the step engine
       holds (Walker, section Exactly-once proof).
   * - 35
     - A second miss for a page reaches slice S3 after its MSHR's walk
       result and up to two cycles after the fill is written (it read the set
       before the write). It takes a second MSHR and walk, and both results
       are written into two 4 KiB ways of the set. The same happens after a
       fault result whose MSHR walks again for other waiters, and after a
       lookup whose hit a filter hid.
     - medium
     - A miss joins an MSHR in its fill window when the held translation
       passes its permission check. The window lasts until two cycles after
       the fill. Another MSHR of the page writes nothing while one may still
       write, a result dropped by the epoch check keeps its MSHR open, the
       park head also replays into a window, and S2 clears a tag hit that a
       filter hid. ``M`` in Answer time gains three cycles.
     - ``l2slice_window`` (the second miss in every cycle of the window,
       with and without a held fill), ``top2_l2_fill_window`` (a second
       core's miss swept from -24 to +48 cycles around the first walk's leaf
       read, one leaf read expected at every offset), and
       ``pst_l2_dupway_sva`` in the slice and top-level testbenches. Both
       tests and the checker fail on the RTL before the fix.
   * - 36
     - The two-core build synthesized as one design (``make synth``) fails
       setup on the S1WC lookup stage of ``pst_pwc``, which selects an entry,
       reads it through a 64-way multiplexer, checks its parity and clears it
       in one cycle: by 41.2 ps in a first run and by 100.1 ps (398
       endpoints, TNS -21,130.3 ps) on the RTL of the time, whose lookup
       took two cycles.
     - high
     - The lookup takes three cycles (``PWC_LAT`` 3). The select and the
       read of the record are in the second, and the parity check, the
       answer, the clear and the error count work on a registered copy in
       the third. Rows 41 to 45 are the review of that change.
     - ``make synth`` (230.0 ps worst slack, no endpoint under the 222 ps
       margin, on this tree's RTL)
   * - 37
     - An MSHR whose waiters hold six access-type and privilege kinds makes
       five faulting walks and then a translation. Each result costs three
       cycles outside ``W`` and ``F`` (entering the result state, registering
       the first forward, requesting the next walk), so the MSHR can stay
       busy up to ``3 * K`` cycles longer than the ``M`` of Answer time.
     - low
     - ``M`` is now ``K * (W + F + 3) + 3 * NUM_MSHRS + 3``, and the
       answer-time monitor and the slice checker use it.
     - ``formal/mshr`` task ``bound`` (fault held at most ``F + 3``
       cycles, unbounded), ``pst_l2_mshr_sva`` in the slice tests

Review of the fill-window join
------------------------------

The fill-window join (row 35) was reviewed from the requirements and the
changed architecture only, while its RTL was being written. The cases worked
through were a join in the fill cycle, a store after a load with D clear, a
user access after a supervisor walk, two cores with one context, a fault
followed by a translation in one MSHR, a splintered result, a dropped write,
a no-fill MSHR whose owner's write is then dropped, a hit hidden by a filter,
parity errors, park-queue replays before and after the write, full MSHR,
waiter and park tables, and the bound arithmetic. Rows 38 to 40 could be
shown, and each was fixed after the RTL was first written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - An MSHR's translation is accepted one cycle before an INVLPG of its
       page reaches the slice, and four other fills are ahead of its write.
       A miss of the page joins the held translation, the L1 drops the answer
       by its epoch rule and sends the miss again, and the resent miss joins
       the same record again. One invalidation then costs a lookup more than
       the one extra L2 request that Answer time allows.
     - medium
     - A miss joins a window only while the held translation carries the
       slice's epoch and no descriptor arrives in that cycle. Otherwise it
       parks until the window ends and then hits the written entry, or walks
       if the write was dropped, so it still makes no second walk.
     - ``l2slice_window_inv`` (a covering broadcast one to three cycles
       after the result, the fill held behind six others, the second miss
       from -8 to +16 cycles; fails with joins allowed to an old record),
       ``l2slice_window`` (held-fill case, a broadcast of another context)
   * - 39
     - A lookup reads a set in cycle ``f - 1``, and in cycle ``f`` a fill
       writes a new page into a way whose old tag the lookup hit but could
       not use (hidden by a filter, failing its permission check, or
       corrupt). The lookup's S2 clear then removes the new page.
     - low
     - A fill in the lookup's S1 cycle marks its way, and the lookup's S2
       clear skips that way. A fill in the S2 cycle wins the valid-pair
       write over the clear. The whole-slice flush still wins over both.
     - ``l2slice_fill_clear`` (a store failing its permission check offered
       from -8 to +8 cycles around a fill into its way; fails before the
       fix), and ``l2slice_fill_clear_hidden``, ``_corrupt``, ``_probe``
       and ``_sweep`` (the hidden-hit, corrupt-entry, probe and sweep clears
       at 17 offsets around a fill into their way, with the victim moved
       through all six 4 KiB ways). The four later tests were written
       against the fixed RTL and have not been run on the RTL before the
       fix.
   * - 40
     - Crossbar and L2 slices and the RTL gave different
       rules: the document opened the window only for a 4 KiB write and let
       a new MSHR fill after a fault, while the RTL opens it for every whole
       translation and marks that MSHR no-fill. A model written from the
       document would predict a different number of walks.
     - low
     - Crossbar and L2 slices, section Misses, states the rules as built.
     - ``l2slice_window``, ``l2slice_window_inv``
   * - 41
     - A lookup is issued in cycle ``t - 1`` and a descriptor that covers its
       selected entry is broadcast in ``t``. With the three-cycle lookup the
       lookup copies the entry in ``t`` and answers a miss, because the entry
       was cleared at the end of its select cycle. Walk caches and the unit
       test's strict reference still expected a hit, because a
       descriptor was in effect only for lookups issued in ``t + 1`` or
       later. The same holds when the descriptor clears only the deeper of
       two hitting levels.
     - low
     - Walk caches, section Lookups, and Unit interfaces, section Walk
       caches, state the second stale rule: a lookup answers a miss from a
       structure whose selected entry is cleared or rewritten at the end of
       its select cycle. The reference requires that miss when every deepest
       live entry is cleared and accepts it when some are.
     - ``pwc_s1``, ``pwc_s2``, ``pwc_long_s3`` (a descriptor from one cycle
       before to three cycles after a lookup, on all three structures and on
       an S1WC key at two levels; fails with the second stale rule removed)
   * - 42
     - Walk caches said that ``pst_pwc_sva`` checks every hit
       against a lookup issued two cycles before. A lookup in cycle 200 with
       no lookup in 201 is answered in 203.
     - low
     - Walk caches and the checker use ``PWC_LAT``, and the checker also
       requires every error event to follow a lookup ``PWC_LAT`` cycles
       earlier.
     - ``pwc_s1``, ``pwc_s2``, ``pwc_long_s3``
   * - 43
     - Penstemon-TLB architecture, Walk caches and Walker gave the
       two-cycle latency, and the expiry bound in Walker held for up to 18
       contexts. With three cycles the bound ``9 * NUM_WALKERS + 3 * PWC_LAT
       + 8`` stays inside ``T_end`` for up to 15.
     - low
     - The three documents now state three cycles and 15 contexts
       (``NUM_WALKERS`` is 8).
     - document only
   * - 44
     - The walker figures (``walk_perf``, the proofs' cover depths and run
       times) were measured with the two-cycle lookup. A warm walk makes two
       lookups, so each walk takes about two cycles longer.
     - low
     - ``walk_perf`` and the walker proofs were run again with ``PWC_LAT``
       3.
     - ``walk_perf`` (5.24 walks per 100 cycles, target 4), ``make formal``
   * - 45
     - The copy registers of the new select stage had no reset. A
       ``selected`` flag that kept its value through a reset would check a
       copy from before the reset in the first cycle after it, raising a
       parity event with no lookup or a hit that no lookup owns.
     - medium
     - ``selected`` and the one-hot select are reset. The copy registers are
       listed in the reset waivers with their reason.
     - ``make elab``, the two reset cases of the ``pwc`` tests (a reset pulse
       while a corrupt copy waits for its check fails with the flag's reset
       removed)
   * - 46
     - Two host processes (tag IDs 1 and 2, one VMID) each walk a global page,
       so set 1 holds it in way 2 for tag ID 1 and in way 3 for tag ID 2, as
       Crossbar and L2 slices allows. A store of tag ID 2 hits both, the lower
       way fails the dirty rule and only that way is cleared. The store's walk
       then writes the page into way 2 with tag ID 2, beside way 3. Found by
       the top-level seed sweep (``top2_random``, seed 2007, 5,000 cycles).
     - low
     - A hit that fails its permission check clears every way that matched,
       not only the one picked. A higher copy that would have passed is
       walked again.
     - ``l2slice_global_store`` (fails before the fix),
       ``top2_random_dupway_long`` (the build before the fix fails
       ``pst_l2_dupway_sva`` at time 34,075)
   * - 47
     - A guest load misses on a 4 KiB page with stage-2 root ``0x9002``, and
       one cycle later a load of the same context and page misses with
       stage-2 root ``0x9042`` because the hypervisor moved the VM's root.
       The keys differ, so the second miss takes its own MSHR, which was
       marked no-fill only against an MSHR of its own key. Both walks were
       written with equal tags, since the stage-2 root is not in the tag,
       and set 82 held the page in ways 0 and 1. A second miss from 15
       cycles before the first result up to that result did the same.
     - low
     - The no-fill compare uses the key without the stage-2 root, which
       gives every field of a 4 KiB tag except the global bit. Merges and
       joins still need the whole key, so each miss is answered by a walk
       with its own root and at most one of them is written.
     - ``l2slice_s2root_dup`` (the second load from 1 to 30 cycles after the
       first, for 4 KiB, 2 MiB and 1 GiB pages), which fails
       ``pst_l2_dupway_sva`` before the fix

Review of the no-fill rule on the L2 tag
----------------------------------------

The no-fill rule on the L2 tag (row 47) was reviewed from the requirements
and the changed architecture only, while its RTL was being written. The
cases worked through were a second miss before the first result, in the fill
window and after the write, a fault, a bus error and a timeout in the first
MSHR, a load and a store, a result dropped at acceptance and at the write, a
broadcast in the second miss's S3 cycle, three stage-2 roots, a no-fill MSHR
whose writer is released, global and non-global results, 2 MiB and 1 GiB
pages, park-queue replays, the clear of every matching way, parity errors,
reset and the answer bound. Rows 48 to 51 could be shown. Row 48 is older
than the rule.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 48
     - A load of VMID 5 walks with stage-2 root R1. The hypervisor commits R2
       and issues ``INV_S2_VMID``, which restarts the walk from the root with
       its R1 snapshot and completes. The restarted walk then writes the R1
       page into the L2 and the L1, and a lookup with R2 accepted after
       ``inv_done`` hits it. With no-fill on the L2 tag, a walk of the same
       page with R2 is never written while the R1 walk may write, so the R1
       entry is the one kept. The fault is older than row 47. On the RTL
       without a fix, ``top2_s2_root_move`` showed an old-root frame after
       ``inv_done`` in 236 of 242 trials.
     - medium
     - The answer-only mark (rows 68 to 70): a request that is outstanding
       when a descriptor retires its context is answered, but its result is
       written into no L1, L2 or walk cache, and no later miss joins it.
       Software commits the new root on every core and issues
       ``INV_S2_VMID``, with no table edit and no drain (interface
       specification, section Moving a stage-2 root). The table-edit rule
       of rows 60 to 67 came first and is withdrawn.
     - ``top2_s2_root_move`` (the root moved over a cold nested walk with
       the commits and the command only),
       ``top2_vmid_reuse``, ``top2_s2_root_move_clear`` (with the old root
       table also cleared) and ``top2_s2_root_move_quiesced`` (the root
       moved after the answer)
   * - 49
     - A miss with a new stage-2 root reaches S3 in the fill window of an
       MSHR of its page with the old root. The interface specification said
       that it joins and makes no walk, while the slice takes a no-fill MSHR
       and walks.
     - low
     - The specification (Where requests meet) says that only a miss of the
       same context, stage-2 root included, joins, and that a result is
       written only when no walk of the same L2 tag can still write.
     - ``l2slice_s2root_dup``
   * - 50
     - ``l2slice_s2root_dup`` maps the page alike under both roots, so a
       second load answered by the first walk is seen only in the walk
       requests, and the test has no fault, dropped-write, store or
       three-root variant.
     - low
     - Not fixed. Listed in the known issues.
     - no test (listed in the known issues)
   * - 51
     - The MSHR proofs tie the stage-2 root to zero and the slice model has
       one key per page, so no proof or model has two keys of one L2 tag.
     - low
     - Not fixed. Listed in the known issues.
     - no proof (listed in the known issues)

Findings from a read before release
-----------------------------------

These findings came from a read of the RTL, the testbench, the scripts and
the documents before release 1.0, and from the tests written for it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 52
     - The top-level, walker and memory-port testbenches each had their own
       AXI4 memory model, so a response-timing or fault knob added to one
       did not reach the others, and the walker and memory-port tests ran on
       models that the top-level tests never used.
     - low
     - One model, ``dv/tb/pst_tb_axi_mem.sv``, serves the top-level, walker,
       memory-port, environment and netlist testbenches. The walker's held
       channels, long latencies, response gaps, forced exclusive losses,
       exclusive-only stalls and write-only poison became knobs of it, and
       the memory-port testbench writes its words, poison, refusal and
       contention marks into its store before reset. The other two models
       are deleted.
     - The walker unit tests, the memory-port unit tests and the top-level
       tests on that model (``make test``)
   * - 53
     - The README held the check results, the CI times, the table of checks
       and every known issue, so the measured results and the layout table
       were hard to find.
     - low
     - The README keeps the block diagram, the features, how to run, the
       measured results and the layout table. The rest is on Known issues
       and check results, which the README links.
     - the README (block diagram, features, how to run, measured results
       and layout table)
   * - 54
     - ``make synth`` of the full-size design missed twice: with one module
       per kind of unit and the speed script it was stopped after 95
       minutes while mapping ``pst_pwc``, so no full-size timing exists.
     - medium
     - ``make synth`` synthesizes the two-core, two-slice layout build as
       one design and times it unplaced at the slow corner, with the cell
       count, the worst slack and the worst paths between units. The
       full-size run stays a listed miss.
     - ``make synth`` (Synthesis and layout, section Two-core build)
   * - 55
     - ``make synth`` failed only on negative slack, so a worst slack under
       the 222 ps margin for unplaced timing was reported as met.
     - low
     - ``syn/synth.sh`` fails when the worst setup slack is under a tenth of
       the clock period.
     - ``make synth``
   * - 56
     - No test checked the pick order of ``pst_rr_arb``, so mutation row 48
       (the pointer reset at every index but the last) survived and was
       waived.
     - low
     - A unit testbench of the arbiter checks every pick against the order
       given in Crossbar and L2 slices, at six sizes.
     - ``rr_arb_random``, ``rr_arb_random_seed2``, ``rr_arb_long``; row 48
       killed by ``rr_arb_random`` (``scripts/mutants.py run --rows 48``)
   * - 57
     - ``pst_walk_ctl`` still holds a ``default`` arm of the phase case that
       no phase value reaches, the clear of ``w_ras_v`` at allocation, which
       is already clear there, and the fill-flag clears on the stale exit
       from the fill phase, which the next allocation repeats and which no
       read sees before it.
     - low
     - Not changed. The ``default`` arm is the case's safe fallback and has
       the only coverage waiver of the walker. The two clears change no
       state that a test can observe. Listed in the known issues.
     - no test (listed in the known issues)
   * - 58
     - ``l2slice_window`` reaches no join into a fill window held open by a
       held fill: its held-fill case sees three joins refused after a
       broadcast and none accepted.
     - low
     - Not changed. Listed in the known issues.
     - no test (listed in the known issues)
   * - 59
     - A lookup of VMID 5 accepted under stage-2 root R1, outstanding while
       the root moves to R2, is answered with R2's frame when a lookup under
       R2 misses on the same page soon after ``inv_done``. The
       specification said that a lookup keeps the context of its acceptance
       cycle until it is answered.
     - low
     - The interface specification (section Moving a stage-2 root) says
       that a lookup accepted up to and including the cycle of
       ``inv_done`` may be answered with a translation or a stage-2 fault
       made through either root. Before the answer-only mark,
       ``top2_s2_root_move`` showed this in 94 of 242 trials.
     - ``top2_s2_root_move``

Review of the rule for moving a stage-2 root
--------------------------------------------

The rule for moving a stage-2 root (row 48) was reviewed from the
requirements and the specification only. The cases worked through were an L2
write, walk-cache fills and an L1 fill still on their way after the last
answer, fill-window joins, MSHR waiters, park-queue replays and miss-queue
merges, walk-cache coverage of the by-VMID command, host-mode and stage-2-off
cores with the same VMID, global pages, 2 MiB and 1 GiB pages split
differently under the two roots, another invalidation at the same time,
scrub and parity recovery, and the order of commits across cores. Rows 60 to
66 could be shown against the first form of the rule, which asked software
to drain the VMID's lookups before the commit. Row 67 came from a run of the
table-edit test on the table-edit rule. The answer-only mark (rows 68 to 70)
has since replaced both the table edit and the drain, and the Fix column
below says what now holds.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 60
     - A lookup outstanding across the move gets an old-root translation
       written after ``inv_done``, which the requirement that no port returns
       a translation built from a covered entry after completion forbids
       without exception. The drain rule made this a software duty instead
       of keeping the requirement.
     - high
     - The move was first made a table edit followed by its invalidation.
       The answer-only mark now keeps every result of a walk through the old
       root out of the TLBs and walk caches, so the requirement holds as
       worded with the commits and ``INV_S2_VMID`` alone, and neither the
       table edit nor the drain is needed (row 48).
     - ``top2_s2_root_move``, ``top2_s2_root_move_clear`` (the old root
       also cleared before the command, at every point of the walk)
   * - 61
     - Software cannot carry out the drain: no register reports outstanding
       lookups, and the answer-time bound at reset values is 0.39 s for a
       fetch and 1.58 s for a data lookup.
     - high
     - No drain is needed, because the answer-only mark covers the lookups
       outstanding at the command (row 48). The specification says that the
       requester tracks its own outstanding lookups, which it needs only to
       know when the old table pages may be reused.
     - ``top2_s2_root_move``, ``top2_s2_root_move_quiesced`` (the root
       moved after the answer)
   * - 62
     - A VMID given to another VM while a walk of the old VM runs: the
       command restarts the walk with the old VM's tables, and a global
       translation that it writes after ``inv_done`` is hit by the new VM.
     - high
     - ``INV_S2_VMID`` makes every outstanding guest request of the VMID
       answer-only, so the restarted walk of the old VM is answered and
       writes nothing, global pages included. The specification (Reusing a
       VMID) asks that every core leaves the old VM before the command and
       that the new VM starts only after ``inv_done``, with no table edit or
       drain (row 71).
     - ``top2_vmid_reuse``
   * - 63
     - The step that commits the new root on each core that will use the
       VMID cannot be followed on a core that runs another VM, and a core
       that left the VM by a mode write re-enters with the old root.
     - medium
     - The step asks for the commit on every core that uses the VMID,
       before the command, on a core that runs the VM or as part of its
       switch into it, and says that a mode write alone is not enough.
     - no test (documents only)
   * - 64
     - The rule stopped every lookup with the VMID, including host-mode
       lookups (VMID read as 0) and stage-2-off lookups, which do not use
       the stage-2 root.
     - low
     - The rule named guest nested lookups only. Under the answer-only
       mark no lookup has to stop.
     - no test (documents only)
   * - 65
     - Where requests meet had no row for a root move, and its mode-write
       row said that old lookups finish with their context.
     - low
     - A row for the root move, and the mode-write row points to it.
     - no test (documents only)
   * - 66
     - A walk that ended with ``TIMEOUT`` can still have reads and exclusive
       writes to the old tables on the bus after ``inv_done``.
     - low
     - The specification says to reuse the old table pages only after the
       memory has answered those accesses when a walk timeout was counted.
     - no test (documents only)
   * - 67
     - With the table edit, ``top2_s2_root_move_clear`` saw reads of the old
       root table after ``inv_done`` in 236 of 242 trials, against the
       statement that the block then reads no table through the old root.
       The reads come from the walk of the lookup accepted under the old root,
       which an invalidation restarts with that root.
     - medium
     - The specification says that the walks of lookups outstanding at the
       command can read the old root's tables until those lookups are
       answered, and that the old table pages may be reused only after
       that. This still holds under the answer-only mark.
     - ``top2_s2_root_move_clear`` and ``top2_s2_root_move_quiesced`` fail
       on a read of the old root after ``inv_done`` by anything but the
       lookup accepted under it, before its answer

Review of the answer-only mark
------------------------------

The answer-only mark, which replaces the table edit and the drain of rows 48
and 60 to 67, was reviewed from the requirements and its plan in the same
way. Rows 68 to 70 were shown against the plan, and each is fixed in the
contract between the units (Unit interfaces, section Answer-only requests).
In the plan, the pending slots compared no descriptor, a request carried
the epoch of its send, which the MSHR compared with its own to decide
whether a descriptor had passed, and the walk request carried the MSHR's
registered mark only. Row 71 was found later by a test of the fixed RTL,
and row 72 by reasoning about the walk caches during a root move.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 68
     - A store joins a load's miss-queue entry, which ``INV_S2_VMID``
       marks. The load's fill has D clear, so the store fails its check and
       replays after ``inv_done`` with its old stage-2 root. It allocates an
       unmarked entry, and its walk writes the L1, the L2 and the NTLB
       through the old root. A slot that waits for a free entry, or replays
       after a fault of another class, loses the mark the same way.
     - high
     - The pending slots take the mark too, by a registered compare of the
       descriptor with each slot's context one cycle later, off the hit
       path. An entry allocated by a marked slot is marked, and a marked
       slot that joins an entry marks it.
     - ``top2_mark_store_replay`` (a store replaying after a load's
       clean-page fill), ``top2_mark_mq_full`` (the DTLB miss queue full),
       ``l1_mark_slots``
   * - 69
     - In a batch of two descriptors a miss request leaves the L1 in the
       second descriptor's cycle with the batch's new epoch, so the MSHR
       sees an equal epoch although the second descriptor was never compared
       with the request. A request that waits in a full slice input queue
       while eight batches pass sees the 3-bit epoch wrap to the value it
       left with.
     - high
     - No epoch stamp. The crossbar request register, the slice input queue
       and the slice stages S0 to S3 keep a sticky crossed bit, set by any
       descriptor while the request is held there, and the MSHR ORs it into
       its mark. The L1 ORs the entry's match of the send cycle into the
       request's mark.
     - ``top2_mark_batch_second`` (``INV_S2_VMID`` as the second descriptor
       of a batch, aligned with a miss request's send cycle),
       ``top2_mark_inq_hold`` (a request held in a full input queue while
       eight batches pass), ``l2slice_mark``
   * - 70
     - The walker loads an idle context with MSHR m's request in the cycle
       of ``INV_S2_VMID``. The MSHR's compare of that cycle is not yet in
       the request, and the context compares only later descriptors, so
       neither is marked, and the walk fills the NTLB and the S2WC through
       the old root.
     - high
     - The walk request carries the MSHR's mark ORed with the MSHR's match
       in the cycle in which the walker takes it, and the walker compares
       the descriptor of that cycle with the request it loads into a
       context.
     - ``walk_mark_accept`` (the descriptor in every cycle around a walk
       request's acceptance)
   * - 71
     - Marked walk mixes two VMs' tables. In ``top2_vmid_reuse`` (seed 90)
       a lookup of the old VM that was outstanding at ``INV_S2_VMID`` was
       answered with a stage-2 fault at an IPA of the old VM's guest table.
       Its answer-only walk took stage-2 translations from S2WC or NTLB
       entries that the new VM's walks wrote after ``inv_done``, because
       those structures are keyed by the VMID alone.
     - high
     - A marked walk takes every walk-cache answer that it captures after
       it is marked as a miss and reads every descriptor through its own
       roots. A VMID is reused in the order leave, invalidate and then
       start (interface specification, section Reusing a VMID).
     - ``walk_mark_nocache``, ``top2_vmid_reuse``
   * - 72
     - Root move mixes roots before the broadcast. Between the first commit
       of a new stage-2 root and the broadcast of ``INV_S2_VMID``, the S2WC
       and the NTLB hold entries of both roots under one VMID, so a walk
       answered in that window can take some stage-2 steps through each
       root.
     - medium
     - No fix in this release, because it needs the stage-2 root in the
       S2WC and NTLB keys. The interface specification (section Moving a
       stage-2 root) allows such an answer for a lookup accepted up to and
       including the cycle of ``inv_done``. Walks in flight at the
       broadcast are made stale and restart with no walk-cache use. Listed
       in the known issues.
     - ``top2_s2_root_move`` checks the strict rule for lookups accepted
       after ``inv_done``. No test isolates the window

Review of walk cancellation
---------------------------

Walk cancellation on a pipeline flush was reviewed in two rounds. Rows 73 to
76 were shown against the first plan of the feature, in which the
cancellation travelled through the credited miss request path and a slice
removed dead waiters without answering them. Rows 77 to 83 were shown
against the specification and the unit contract of the fixed plan, before
its RTL was tested at the top level, and each is fixed in the unit contract
(Unit interfaces, section Cancellation) or in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 73
     - Orphaned L1 entry never answered. After a flush a slice removes a
       waiter from an MSHR that still has live waiters, drops a parked
       request, or finds that the MSHR already holds its result. Nothing
       answers the orphaned miss-queue entry, and eight such leaks hold the
       DTLB's ready low.
     - high
     - Every waiter, dead or live, gets exactly one return. A dead waiter,
       a dead parked request and a dead lookup at S2 get
       ``STATUS_CANCELLED`` from the slice.
     - ``top_cancel_merge_cores``, ``top_cancel_park_full``,
       ``top_cancel_result_cycle`` (each ends with a burst of fresh misses
       on every port), ``l2slice_cancel_waiter``, ``l2slice_cancel_park``,
       ``l2slice_cancel_offset``
   * - 74
     - Live miss merged into a cancelling MSHR. The refetched load to the
       same page reaches S3 just after the cancel emptied the MSHR, joins
       it, and gets ``STATUS_CANCELLED``.
     - high
     - An MSHR whose waiters are all dead takes no merge and no fill-window
       join and counts as an MSHR that does not write, so the new miss takes
       an MSHR of its own.
     - ``top_flush_refetch`` (a lookup of the page in each of the 10
       cycles after the flush), ``l2slice_cancel_refetch``
   * - 75
     - Flush misses the lookup in L1 stage 1. A lookup accepted in the
       cycle before the flush hits and is answered after it, once the core
       has reused its ID.
     - high
     - The flush kills the masked ports' lookups in stage 2 and their
       replays in stage 1, and keeps their answers out of the response
       registers.
     - ``l1_flush_hit``, ``l1_flush_miss``, ``l1_flush_replay``,
       ``top_flush_offsets``
   * - 76
     - 16-cycle stop missed through the request channel. Eight cancels
       behind round robin in one credited request register and stopped
       input queues reach the walker hundreds of cycles late.
     - medium
     - A registered vector of orphaned entries from each L1 to every slice
       and of cancelling MSHRs from each slice to the walker, without
       credits, each held until the answer.
     - ``top_perf_flush`` (flush to the last address handshake of core 0's
       tables), ``walk_cancel_all`` (every context cancelled at once),
       ``top_cancel_result_cycle``, ``top_cancel_ad_pair``
   * - 77
     - Cancel in the cycle of a merge. MSHR m holds page P for one waiter
       of core 0. Core 0 flushes, and in the cycle in which the slice sees
       the orphan bit, core 1's miss of P merges into m at S3. m cancels on
       its waiters before the merge and answers core 1 with
       ``STATUS_CANCELLED``.
     - high
     - The cancel is judged on the waiters after the merges and joins of
       the same cycle, and an MSHR with a live waiter never cancels.
     - ``top_cancel_merge_cores``, ``l2slice_cancel_refetch`` (a live miss
       from one cycle before the cancel), the MSHR proof task ``once``
   * - 78
     - Cancel of an MSHR that holds its result. m forwards its result one
       waiter at a time, and the remaining waiters, all of core 0, go dead.
       The rule then has m raise its cancel bit and wait for a walk result
       that has already arrived, so m never frees. An MSHR with no waiter
       left counts as all dead and skips its fill, and one whose fill has
       already won S0 stops counting as a writer, so a second MSHR writes
       the page into a second way.
     - high
     - An MSHR with no waiter never cancels. One that holds its result
       cancels without a cancel bit, drops a fill not yet granted S0 and
       forwards ``STATUS_CANCELLED`` to its dead waiters. A granted fill is
       written, and the MSHR counts as a writer of the page until the
       fill's settle window ends.
     - ``top_cancel_result_cycle``, ``l2slice_cancel_offset``,
       ``l2slice_cancel_walk``, and the duplicate-way checker
       in every top-level test
   * - 79
     - Join into an entry that is being orphaned. A data 1 lookup of P
       matches DTLB entry E in stage 1 in the flush cycle, which orphans E
       by flushing data 0. In the next cycle the lookup joins E on its
       registered match, E is answered ``STATUS_CANCELLED`` and the data 1
       lookup is never answered.
     - medium
     - Stage 2 masks its stage-1 merge match with the orphan flags, and the
       orphan decision counts the stage-2 joins of its own cycle.
     - ``l1_flush_masks``, ``l1_flush_miss``, the L1 checker's
       ``a_no_orphan_join`` and ``a_orphan_no_waiter``
   * - 80
     - A request seen live at S2 and dead at S3 allocates an MSHR whose
       walk request the walker takes before the MSHR cancels, so the
       result leaves in cycle 17 after the flush.
     - low
     - A miss that is dead at S3 sends no walk request. Its MSHR cancels in
       the next cycle, before the walk request register loads it.
     - ``l2slice_cancel_s2`` (the bit rising up to three
       cycles after arrival), ``l2slice_cancel_withdraw``, ``top_cancel_result_cycle``
   * - 81
     - ``CANCEL_COUNT`` cannot be checked from the ports. Withdrawn walk
       requests are not counted, and which walks are withdrawn depends on
       timing inside the block.
     - low
     - The interface specification counts the walks that the cancellation
       reaches at the walker, and bounds the rise for one flush by the walks
       that serve only its lookups.
     - ``top_cancel_park_full`` (lower and upper bounds),
       ``top_perf_flush``, ``csr_cancel_count``
   * - 82
     - A poisoned read or an update failure that reaches a walk in the cycle
       of its cancel raises a RAS class, against the rule that a cancelled
       walk raises none.
     - low
     - The interface specification (section Where requests meet) lets
       such a walk end with the error and its class, uncounted in
       ``CANCEL_COUNT``, or cancelled with no class.
     - no test aligns an error with the cancel (Known issues)
   * - 83
     - An orphaned entry freed without sending its request lowers
       ``mreq_valid`` before ``mreq_ready``, which the L1 to crossbar
       contract does not allow.
     - low
     - Only an entry whose request is not yet presented on ``mreq`` is
       freed without sending. A presented request stays until accepted.
     - ``l1_flush_masks`` (orphans held behind a slow ``mreq``) with the
       L1 checker's ``a_mreq_hold``, which the L1 unit tests and the
       two-core top-level build bind

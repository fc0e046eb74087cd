Design review
=============

The architecture was reviewed against the requirements before design work.
Concrete cases were worked through it step by step, its budgets were
recomputed, and only faults that could be shown with a failing case were
reported. A second review of the revised architecture then looked at
contexts, walk-cache coverage, the epoch protocol and walk restarts. Every
finding below was fixed in the architecture as ``doc/architecture.rst`` and
``doc/interface.rst`` now describe it, except where the row gives a reason.

The last column names the test or run that covers each finding. A row that
says "test not yet landed" or "not yet run" has no result yet.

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
     - ``syn/synth.sh l1tlb``: the DTLB misses by 75.4 ps at the slow
       corner. The failing path now starts at the same-cycle descriptor match
       and ends in the miss-queue allocation, and it is listed as a known
       issue with its fix.
   * - 9
     - Dropping ready when the fill arrives frees a slot two cycles later,
       so the L2-hit fill answers in cycle 10. Slice S2 is also at the edge
       of one cycle.
     - medium
     - The merge compare moves to L1 stage 1 so the request leaves in stage
       2, and the slice announces a return from S2 so the L1 can drop ready
       in time. ``make synth`` must confirm that S2 fits one cycle.
     - ``top_perf_l2`` (port idle and hits every cycle),
       ``l1tlb_dtlb_directed``. ``syn/synth.sh l2slice``: S2 meets timing by 73.5 ps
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
       required, and the benchmark's footprint is defined in
       ``doc/interface.rst``.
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
     - ``syn/synth.sh`` per unit: the DTLB alone is 109,614 cells, the
       slice 67,175 and the walker 126,788, so the layout runs unit by unit
       at reduced sizes (``doc/synthesis.rst``). No layout has completed.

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

Known issues and check results
==============================

This page lists the results of the checks that ``make ci`` and the flows
outside CI run on this tree, and every failing test, missed target, unbuilt
feature and known weakness, with its reason.

Check results
-------------

The rows marked "this tree" come from one ``.ci/run`` of a clean clone of
the tree with walk cancellation (commit ace3aa9) with an empty HOME on the
machine's eight cores, beside one run of mutation rows 90 to 105. Later
commits change documents, the test plan and the mutation table only. The
rows marked "release 1.0" or "earlier tree" were not run again.

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - check
     - result
     - command
   * - lint, both builds
     - this tree: clean (waivers with reasons), 977 s wall, 0.9 processor-minutes
     - ``make lint``
   * - tests
     - this tree: 248 tests, 247 pass and ``top2_random_dupway`` fails as listed in ``dv/known_failures.txt`` (2,548 s wall, 105.3 processor-minutes, built with coverage)
     - ``make test``
   * - elaboration, both builds
     - this tree: no latch, loop, undriven or multiply driven net, every register without asynchronous reset waived in ``rtl/reset_waivers.txt`` (1,579 s wall, 2.7 processor-minutes)
     - ``make elab``
   * - proofs
     - this tree: all seven proof files pass (1,693 s wall, 19.1 processor-minutes), each task in its own SymbiYosys process, including the walker's cancel tasks and the MSHR proof of one return per request with cancellation (task ``once``)
     - ``make formal``
   * - line, branch and expression coverage of the RTL
     - this tree: 99.7 % lines, 99.3 % branches, 98.7 % expressions, 80 of 80 cover points hit
     - ``make coverage``
   * - mutation table in CI, rows 1 to 30, the drawn rows (deliberate test bugs)
     - this tree: 28 killed and 2 proved equivalent (1,678 s wall, 120.3 processor-minutes)
     - ``make mutants``
   * - the placed mutation rows on walk cancellation, 90 to 105 (deliberate test bugs)
     - this tree: 14 killed. Row 91 (the flush kill of a replay in L1 stage 1 dropped) survives ``l1_flush_hit``, which flushes no replay, and row 101 (the walker's error event raised on every result) survives ``walk_cancel_timeout``. Neither is waived, and neither has been run against another test. ``scripts/mutants.py run --rows 90-105 --jobs 3``
     - ``make mutants-all`` (outside CI)
   * - the placed mutation rows 31 to 89
     - earlier trees (rows 78 to 87 on the answer-only mark, 31 to 77 on release 1.0). The whole table has not been run as one ``make mutants-all``
     - ``make mutants-all`` (outside CI)
   * - CI wall time
     - this tree: 42.5 minutes (2,553 s) and 248.4 processor-minutes on eight cores, beside a mutation run of 81.5 processor-minutes. The two-core time was not measured on this tree. At 248 processor-minutes it would miss the 80-minute target on two cores and the 120-minute limit. Release 1.0 took 37.4 minutes and 74.5 processor-minutes on an idle two-core machine
     - ``.ci/run``
   * - slow-corner timing of the two-core build, unplaced
     - release 1.0: 879,642 cells; setup met, worst slack 230.0 ps. Not run on this tree
     - ``make synth`` (outside CI), see Synthesis and layout, section Two-core build
   * - slow-corner timing, unplaced, every unit at layout size
     - every unit met the 222 ps margin on earlier RTL. Not rerun on this tree
     - ``syn/synth.sh <unit>``, see Synthesis and layout, section Results
   * - layout, unit by unit at reduced sizes
     - ``sdn``, ``axi``, ``adupd``, ``pwc`` and ``xbar`` pass at both corners on this tree's RTL of each unit, ``csr`` and ``ras`` on their RTL before ``CANCEL_COUNT``, ``itlb`` and ``walk`` on their release 1.0 RTL (README table). ``l1tlb`` and ``l2slice`` have no finished layout (below)
     - ``syn/pnr.sh <unit>`` (``make pnr``)
   * - reset of the netlist from X in Icarus, two-core netlist smoke test
     - release 1.0: passed. Not run on this tree
     - ``make netlist-reset``, ``make netlist-test`` (outside CI)
   * - protocol models
     - release 1.0: 34 of 34 configurations give their expected result. The models include neither the answer-only mark nor walk cancellation
     - ``make model`` (outside CI)
   * - seed sweeps of the top-level random and race tests
     - earlier tree only (Test plan, section Seed sweeps)
     - ``scripts/seed_sweep.sh`` (outside CI)

Known issues
------------

Each line is a failing test, a missed target, an unbuilt feature or a known
weakness, with its reason.

Failing tests, listed in ``dv/known_failures.txt`` so that they do not fail
CI:

- ``top2_random_dupway`` (the two-core random test, seed 2007, 5,000 cycles)
  fails the random test's own check of at least three lookups per error page
  type, because 5,000 cycles give two. It was added because it held one
  page in two 4 KiB ways of an L2 set. That fault is fixed, and
  ``top2_random_dupway_long`` (the same seed for 20,000 cycles) and
  ``l2slice_global_store`` cover it.

Timing, synthesis and layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``rst_n`` gates ``lk_req_ready`` and the L1 replay select through logic
  (``pst_l1tlb``, ``pst_l1_slots``), so that no lookup is taken while the
  L1 is in reset. Timing and reset checks see a path from the reset input
  to that output.
- ``lk_rsp_valid`` is not purely registered. It passes one gate after its
  flops, the late fill kill that holds back the first answer of a fill
  killed by a descriptor of the fill cycle (L1 TLB, section Fills).
- In ``make synth`` of this tree's RTL the S1WC replacement path of
  ``pst_pwc`` (touch bits, victim choice over 64 entries, fill enable)
  clears the 222 ps margin by 8.0 ps only. The mapping of a stage moves by
  tens of picoseconds between runs.
- The full-size design (``syn/synth.sh full``) has not been synthesized. On
  an earlier tree, with one module per kind of unit and the speed script,
  it was stopped while mapping ``pst_pwc``. It has not been run on this
  tree or with the area script, so no full-size figures exist. From the
  unit run of a full-size DTLB alone (``syn/synth.sh l1tlb``), the
  full-size design is estimated at well over one million cells. On earlier
  RTL the mapping of ``pst_pwc`` alone was also slow with the flow's ABC
  script (``syn/synth.sh pwc``), and it has not been timed on this tree.
- The search for paths between units in ``make synth`` keeps one path per
  endpoint for each set of unit pins, so it can miss a crossing path where a
  worse path from a block port reaches the same endpoint through the same
  pins.
- On RTL before the walk-cache filled bit and the three-cycle lookup,
  ``syn/synth.sh pwc`` met the 222 ps margin by only a few picoseconds, on
  the path from the broadcast descriptor into the NTLB records. It has not
  been run on this tree.
- The area work on the walk caches made them only a little smaller,
  because the per-entry compares dominate. The cell counts were taken with
  ``syn/synth.sh pwc`` on earlier RTL and have not been taken again on this
  tree.
- Module sharing in ``syn/synth.sh`` relies on a slang option that the
  frontend marks experimental.
- The full-size figures of ``pst_csr`` and ``pst_ras`` come from a flow
  command given in Synthesis and layout, section Small units, not from a
  make target. The full-size crossbar has not been timed, so the
  slice-to-crossbar notice budget is checked on the two-core, two-slice
  netlists.
- On RTL before the three-cycle walk-cache lookup, the walker's worst path
  in ``syn/synth.sh walk`` ran from port to port through the timeout
  arbiter, so its margin rests on the 600 ps port budgets on both sides. It
  has not been run on this tree.
- The ITLB's slack moved by tens of picoseconds between synthesis runs of
  nearly the same RTL, one in ``syn/synth.sh itlb`` and an earlier one
  whose command is not recorded. The cause was not investigated.
- Unit timing is on unplaced netlists, without wire delay or buffering,
  and hold is checked only in layout.
- ``l1tlb`` (the DTLB at 8 entries with both data ports) has no finished
  layout. Two attempts reached detailed routing with 60,178 cells. The
  first was stopped when the machine shut down, and the second after its
  first routing iteration (16,660 violations left, 18.2 GB), to free the
  machine. After global routing its setup slack at WC was only 11.7 ps, on
  the path from the broadcast descriptor input ``sdn_bc_desc`` into an L1
  slot's answer register, so routed parasitics may turn it negative.
  Both attempts were on the L1 RTL before the late fill kill
  (``syn/pnr.sh l1tlb``). The fill check now registers its verdict on a
  descriptor of the fill cycle and applies it in the next cycle (L1 TLB,
  section Fills), which takes the descriptor off this path. A third attempt,
  on that RTL before the answer-only mark, had 60,611 cells and 39.9 ps of
  setup slack at WC after global routing; its detailed route with two
  threads reached 13.3 GB and was killed by the kernel for memory in its
  first iteration, while tests ran beside it. A fourth attempt, on the L1
  with the mark and the flush, reached global routing with 62,172 cells,
  8,344 um2 and only 1.4 ps of setup slack at WC, on the path from
  ``fill_rec`` through the fill's free decision (``l1_fill_frees``) into a
  slot's answer register ``l1_sl_ans_q``. Its detailed route with one
  thread was stopped unfinished when the machine was handed back.
- ``l2slice`` has no finished layout (``syn/pnr.sh l2slice``). Its best
  attempt reached global routing with 65,696 cells and 139.7 ps of setup
  slack at WC, and then waited for the 20.7 GB that its detailed route
  needs, which is the whole machine, until the machine shut down. A second
  attempt at a lower utilization stopped in detailed placement. The reduced
  slice stays above the 40,000-cell guide, because its own level and its
  eight way checks do not shrink with the MSHR count, and only six 4 KiB
  ways have been tested.
- The ``itlb`` layout (37,163 cells) meets setup at the slow corner by
  222.5 ps and hold at the fast corner by 1.8 ps. Its route waited about an
  hour for memory while other builds ran, and the flow took 154 minutes.
- The hold slack at the fast corner is under 3 ps in every finished unit
  layout (0.3 ps in ``adupd``, 0.4 ps in ``ras`` and ``pwc``, ``make
  pnr``), because the flow repairs hold to 5 ps and routing takes most of
  it. Those layouts are of this tree's RTL of each unit.
- ``syn/pnr.sh`` waits for free memory before a unit's detailed route, sized
  by an estimate of 1.5 GB and 0.3 GB per thousand cells; two units that
  start routing at once can still exceed it.
- The port delays of the unit layouts are taken from one flop's clock pin,
  so the neighbour's clock insertion delay is assumed equal to the unit's own
  and skew between flops is left to the 50 ps uncertainty.
- ``make netlist-test`` runs only the 10-lookup two-core smoke test, without
  the L1 and no-stale checkers or the fault injectors, from random two-state
  flop values. It needs clang, because gcc took far more memory for some of
  the generated files of an earlier tree's netlist.
- On this tree ``make netlist-reset`` needs 6.2 GB in its Icarus compile.
  It cannot find a flop without reset whose next value is already known
  while reset is held, nor an X masked further down.
- The reset waivers are argued from the RTL and backed by runs from all-zero,
  all-one and random start values, not proven. The check reads the layout
  build only, and it trusts a flop with an asynchronous load as reset.
- Yosys has warned of multiple drivers on module-level loop integers of
  ``pst_pwc_store`` and on ``ctx_dec`` of ``pst_walk_ctl``. They drive only
  loop counters. The warning was not found in the logs of the last
  ``make elab`` and ``make synth`` runs.

Design
~~~~~~

- The interface specification (section Performance targets) gives the
  single-page invalidation bound under four lookups per cycle per core, but
  a core has three lookup ports. The bound is measured with every lookup
  port of every core requesting in every cycle (``top_perf_inv``), which is
  three lookups per core.
- ``pst_top`` does not check its parameters. A value outside the legal
  values of the interface specification (section Parameters) builds without
  an error.
- The answer-time bound is loose, because the L1 terms replace the crossbar
  hold time by ``T_L2``. The bound that ``top_bound_stress`` prints in
  ``make test`` on this tree is 12,299,893 cycles for a data lookup, longer
  than any test run (at most 2,000,000 cycles), so no top-level test can
  fail on a late answer. A lost
  or starved lookup is caught by the testbench's limit of 100,000 cycles
  for an open lookup and by the monitor's check that no lookup is open at
  the end. The L1 terms are derived from the RTL, not proven.
- The ``9 * T_L2`` allowance per invalidation and corrupt entry of a data
  lookup (Design review, row 32) is derived from the RTL and measured in one
  unit test (``l1tlb_dtlb_free_round``), not proven, and no top-level test
  comes near the widened bound.
- The walker's held-update and update-timeout paths are reached only in the
  walker unit tests, through a testbench stall, because ``pst_adupd`` never
  holds back a context that the walker offers.
- ``err_irq`` falls at the third clock edge after an ``IRQ_STATUS`` write that
  clears the last enabled class, one edge after an ``IRQ_ENABLE`` write would
  move it, because the clear reaches the status one cycle later. The
  interface specification states this (section Interrupt).
- A read already in the memory port's two-entry address queue is not
  withdrawn by the walk timeout. It holds an AXI ID until its late response,
  as the interface specification states (section Walk timeout).
- A cold nested walk always makes all 24 reads, because stage-2 results reach
  the walk caches only in the fill phase.
- Guest invalidations of one VMID and PCID every 150 cycles keep restarting
  cold nested walks, so lookups of that context make almost no progress. The
  interface specification allows this (section Answer time), since each
  restart adds one walk time.
- Parked L2 misses replay one at a time, so a full park queue drains at one
  miss per four cycles.
- A fill that is ready in a broadcast cycle leaves that S0 slot empty, so at
  most one lookup slot is lost per broadcast cycle.
- The L1's same-class join can send two requests for one page from one TLB.
- A miss that waits for a fill window closed to it by a broadcast is parked,
  and while it is the park queue's head it replays whenever an MSHR is free
  and parks again, taking an S0 slot each time and holding the parked misses
  behind it until the window ends.
- The fill-window changes of the L2 slice (the per-way fill mark before the
  S2 clear, and the permission check and epoch compare of held translations
  in the S3 MSHR match) are timed only unplaced in the two-core ``make
  synth`` (493.2 ps of slack in the slice, on this tree's RTL).
  ``syn/synth.sh l2slice`` was not run again.
- The clear-against-fill slice tests (``l2slice_fill_clear`` and its
  hidden-hit, corrupt-entry, probe and sweep variants) have no fill that may
  be dropped, and the four variants have not been shown to fail on RTL
  without the fill mark. When a corrupt read meets the fill of its way, the
  interface specification does not say whether the old word is counted, and
  the test accepts either.
- After a fault or error result, a miss of the same page walks again in its
  own MSHR, and that result is not written while the first MSHR may still
  write. This keeps the walks per MSHR at six.
- A miss in the fill window that fails the held translation's permission
  check (a store to a clean page, say) walks without writing, so a later
  store pays one more walk.
- The random tests answer far fewer lookups than in release 1.0: 2,556 to
  4,396 per run of ``top_random``, ``_b``, ``_c`` and ``_d`` (19,848 to 49,145
  before) and 21,384 to 39,206 per run of ``top2_random``, ``_b``, ``_c``
  and ``_d`` (52,101 to 90,311 before), from ``make test``. Their table
  edits issue ``INV_S2_VMID``, PCID and ASID flushes every few hundred
  cycles, and every miss outstanding at one of them, or crossing the
  crossbar or a slice pipeline during any descriptor, is answered without
  being cached and is walked cold. In a copy of the RTL whose crossed bits
  were set only by the five types that can mark, ``top_random_b`` and
  ``top_random`` answered 6,234 and 6,263 lookups (2,652 and 4,396 here),
  so the crossed bits are part of the loss and the coarse marks the rest.
  No target covers this load. The performance targets hold.
- A miss that is outstanding while a command retires its context is
  answered but cached nowhere, so its page is walked again on its next miss.
  The mark compares the mode, VMID and tag ID only, so a PCID, ASID or
  by-VMID flush also costs this walk to outstanding misses of pages that it
  does not cover.
- A request held in the crossbar's request register, a slice's input queue
  or slice stages S0 to S3 is marked by any descriptor, whatever its type
  and context. Under a steady stream of invalidations of any kind, many L2
  misses are therefore answered without being written, and their pages are
  walked again. This was found by reasoning, and no test measures it.
- Between the first commit of a new stage-2 root and the broadcast of the
  ``INV_S2_VMID`` that follows it, the S2WC and the NTLB hold entries of
  both roots under one VMID, so a walk answered in that window can take
  some stage-2 steps through each root. The interface specification allows
  this for lookups accepted up to and including the cycle of ``inv_done``
  (section Moving a stage-2 root). Removing the window needs the stage-2
  root in the S2WC and NTLB keys (Design review, row 72). It was found by
  reasoning, and no test isolates it.
- A lookup of an old VM that is outstanding at the ``INV_S2_VMID`` of a
  VMID reuse can be answered from an entry of the new VM that it hits on a
  later L1 or L2 lookup once the new VM runs (interface specification,
  section Reusing a VMID). The core is expected to discard such answers,
  because it flushes its pipeline when it leaves a VM. The block does not
  discard them.
- A marked walk uses no walk-cache entry, so it is a cold walk of up to 24
  reads. Every walk outstanding at a command that retires its context pays
  this.
- After a stage-2 root move or a VMID reuse, the walks of lookups that were
  outstanding at the command can read the old tables until those lookups
  are answered (interface specification, section Moving a stage-2 root).
  The block reports no outstanding lookups, so software that wants to reuse
  the old table pages must track its lookups by their request IDs.
- An MSHR marked no-fill against another MSHR of its L2 tag opens no fill
  window, so while that other MSHR can still write, misses of the no-fill
  MSHR's own key walk again instead of joining. A fault, error or timeout
  held under one stage-2 root keeps the page unwritten under the other root
  for as long, and a no-fill result whose global bit or size differs from
  the writer's is not written either.
- ``l2slice_s2root_dup`` maps the page alike under both stage-2 roots, so
  its check that the second load is not answered by the first walk looks at
  the walk requests only, not at the answers. It has no fault, bus-error,
  dropped-write, store or three-root variant, and the MSHR proofs tie the
  stage-2 root to zero and the slice model has one key per page, so no
  proof or model has two keys of one L2 tag.
- A global page filled from two contexts with different tag IDs or stage-1
  roots sits in two ways with different tags, and the lower way wins. The
  duplicate-way checker compares whole tags and does not flag it.
- In the DTLB, while no miss-queue entry is spare beyond the waiting
  replays, a new miss that cannot join becomes a replay and pays at least two
  more cycles. A miss that reaches stage 2 in the fill cycle of its page
  replays, and after a fault or error pays a second miss-queue round trip.
- A walk-cache lookup issued with a descriptor that clears that structure
  answers a miss, and a walk-cache fill in a cycle with a lookup or such a
  descriptor skips the duplicate check, so two copies of an entry can exist
  (capacity only).
- When a descriptor matches the walker's granted context in the grant cycle,
  no result or fill of that kind leaves in that cycle.
- ``pst_walk_ctl`` keeps a ``default`` arm of its phase case that no phase
  value reaches (the walker's only coverage waiver), a clear of ``w_ras_v``
  at allocation, where it is already clear, and fill-flag clears on the
  stale exit from the fill phase, which the next allocation repeats
  (Design review, row 57).
- ``l2slice_window`` reaches no join into a fill window that a held fill
  keeps open (Design review, row 58). In a run on an earlier tree its
  held-fill case refused joins after a broadcast and accepted none. The
  counts that the test prints have not been read again on this tree.
- Parity detects single-bit flips. Two flips in one word go undetected.
- An acknowledgment from an agent before the last descriptor of a batch (a
  breach of the unit contract) hangs that batch in ``pst_sdn``. The checker
  ``pst_sdn_sva`` flags it.

Walk cancellation
~~~~~~~~~~~~~~~~~

- The RTL of walk cancellation has not been synthesized or timed on its
  own (``syn/synth.sh``) or in ``make synth``. The new logic sits on known
  tight paths: the L1's orphan flags on the stage-2 miss routing and the
  fill's free decision (the global-route slack of 1.4 ps above), the
  slice's dead check (a select of the 128-bit orphan vector for every
  waiter, park entry and the S2 lookup, then an AND per MSHR), and the
  walker's cancel match.
- ``top_perf_flush`` measures the flush stop with 1 or 2 of core 0's reads
  in flight at each of its 24 flushes and found no access after the flush
  cycle, so its figure does not come from a flush aligned with a read's
  answer. The aligned cases are checked, without a figure, by
  ``top_cancel_result_cycle``, ``top_cancel_ad_pair`` and
  ``top_flush_offsets``, which fail on an access after cycle 16.
- Those checks allow the exclusive write of a pair whose read was handed to
  the memory port by cycle 16, under the orphaned-ID rule, and the
  interface specification does not bound when that write may come.
- The walker's cancel bound of 13 cycles (10 measured by
  ``walk_cancel_all``) is measured with every context cancelled at once. With
  cancelled and finished walks mixed, the result port alternates between
  them after each cancelled result, which can add a cycle per interleaved
  result.
- The widening of ``T_end`` by ``NUM_WALKERS`` cycles per flush is derived by
  reasoning, and the walker proofs show the timeout and cancel bounds with
  two contexts only.
- The walker proofs with the cancel pass by ``abc pdr`` only. k-induction at
  depth 8 fails on the new invariant ``a_walk_cancel_track`` in every task.
- A miss in L1 stage 2 in the flush cycle still allocates a miss-queue
  entry, which is orphaned at once and sends one L2 request, because the
  allocation is not gated by the flush, to keep the flush off the stage-2
  routing path. In the flush cycle the notice of an entry that the flush
  orphans can also drop a flushed port's ready for one cycle.
- The L1 tests allow an orphaned entry in send state either to be freed or
  to send its request, as the unit contract does, and print which happened
  without checking it.
- ``CANCEL_COUNT`` is checked at the top level only within bounds (no more
  than the cancelled lookups, and at least the flushed MSHR holders in
  ``top_cancel_park_full``). Its exact value is checked in the register and
  RAS unit tests only.
- No test aligns a poisoned read or an update failure with a walk's cancel
  (Design review, row 82).
- Cancelled reads keep their AXI IDs until their late responses return, so
  a burst of flushes during slow memory leaves fewer IDs for other walks.
  The walk-throughput target is measured without flushes.
- ``rtl/pst_l1tlb.v`` (802 lines) and ``rtl/pst_l2_mshr.v`` (821 lines) are
  past the guide of about 600 lines for one module, and have not been split.
  The park queue could leave the MSHR file as a module of its own.
- The MSHR answer-bound proof (``formal/mshr`` task ``bound``) ties the
  orphan bits low, so the MSHR's life with cancellation is checked in
  simulation only (``pst_l2_mshr_sva``). The slice's dead answer at S2 and
  its dead replay are modelled in the MSHR proof harness, not proved on
  ``pst_l2slice``.
- Only a dead head of the park queue leaves at once. Dead entries behind a
  live head, and dead requests in the input queue, are answered within the
  ordinary bounds, and their orphaned L1 entries stay busy until then.
- An MSHR that holds a translation and whose remaining waiters are all dead
  drops its pending L2 fill, even when a live waiter was already answered
  with that translation, so the next miss of the page walks again.
- ``top_flush_offsets`` skips its check of no access after cycle 16 when the
  reused ID's page has left the L1, and its walk, replay and full-queue
  sweeps take every third offset between cycle 40 and the last ten cycles.
- The merge of two cores' misses is allowed but not required by the
  interface specification, so ``top_cancel_merge_cores`` bounds
  ``CANCEL_COUNT`` from above only.

Verification
~~~~~~~~~~~~

- The last two-core CI run, of the tree before walk cancellation, took
  127.9 minutes beside a layout, over the 80-minute target, the 120-minute
  limit and the requirements' half-hour aim. Its 161 processor-minutes alone would fill two cores for
  about 81 minutes, and most of them go to the coverage-instrumented test
  builds, the mutation rows with their baselines and equivalence proofs,
  and the proofs. The rest of the wall time was cores waiting: a layout and
  the netlist checks held most of the machine's memory, so the test runner
  often kept to one build at a time. No two-core run on a quiet machine
  has been made on this tree.
- The top-level builds bind the port, duplicate-way, slice mark,
  no-stale, walk-once and walker checkers (and the cover checker when built
  with coverage), and the two-core build also the L1 checkers, which the
  full-size top-level tests therefore do not run. The other unit
  checkers run only in their unit testbenches, and the L1 answer-bound
  assertion is off in the two-core top-level build.
- In the L1, the path in which a marked slot joins an unmarked miss-queue
  entry and marks it is reached by no test. The counter ``marked joins of
  unmarked entries`` that the L1 random tests print was 0 in every random
  test in the runs made for the answer-only mark, so a fault in that OR is
  likely to go undetected.
- No test checks that the fill of a replayed, unmarked L1 lookup is
  written. Mutation row 79, which marks every replay, survives and is
  waived for that reason.
- A DTLB or ITLB port has one free pending slot less in the cycle after a
  direct answer, because the slot stays sent for a cycle so that the late
  fill kill can take the answer back.
- The protocol models of ``make model`` do not include the answer-only mark
  or the late fill kill.
- The walker's random tests never set the request's mark bit. Only
  ``walk_mark_accept`` and ``walk_mark_nocache`` drive it, and the walker
  proofs leave it free.
- The L1 error-count tests turn the duplicate-entry check off for the whole
  run (``+l1_sva_no_dup``), although only their last phase plants a
  duplicate.
- The unit testbenches of the L2 slice, the walk caches and the walker, and
  the checkers ``pst_nostale_sva`` and ``pst_walk_once_sva``, take the
  invalidation coverage and the epoch rule from the design's own
  ``rtl/include/pst_inv_match.vh``, so a wrong rule there is shared by the
  design and those checks. The top-level reference model has its own.
- Some expected values follow the design's state: the L1 victim in the L1
  unit tests comes from the entries' used bits, the expected L2 and NTLB
  parity counts from the entries that the injector finds, and the answer
  and park bounds of the slice unit tests grow with the time the slice's
  own MSHRs stay busy.
- ``sdn_random_s1``, ``sdn_random_s2``, ``sdn_random_2c`` and ``sdn_reset``
  allow 400 cycles per command instead of the 48-cycle bound, which only
  ``sdn_directed``, ``sdn_bound`` and ``top_perf_inv`` hold the unit to.
- Some counts are printed but not checked: the worst PCID-flush latency of
  ``top_sat_pcid`` (bounded only by the 20,000-cycle wait), and the resets,
  context switches and cross-core lookups of the top-level random tests,
  where one of three lookups per error page must carry the right cause.
- The answer checks of ``top2_l2_fill_window`` and ``top2_wc_inv_sweep``
  allow far more cycles than the 200,000-cycle wait of the test, so a
  late answer fails the test by that wait, not by the bound.
- Coverage builds instrument ``rtl/`` only (``dv/coverage.vlt``), so lines of
  the checkers and testbenches are not measured. The checkers' cover points
  are kept.
- ``top2_spec_timeout_restart`` depends on the walker's speed. Its margin
  each way was read from a run on RTL before the three-cycle walk-cache
  lookup, with no command that prints it, and it has not been read on this
  tree.
- ``top2_spec_ras_sdn`` bounds the error counters only from above in its
  invalidation rounds, because the interface specification lets the event
  be raised or not (section Where requests meet).
- The crossbar and MSHR proofs vary only a few bits of each key, ID and
  record.
- Each proof file of ``make formal`` and each run of ``scripts/mutants.py``
  is limited by the processor time of all its processes (3,000 s per proof
  file, 1,800 s per mutant run and 3,600 s per equivalence proof), with a
  wall-clock backstop of 5,400 s (10,800 s for an equivalence proof). An
  earlier wall-clock limit of 1,200 s per proof file failed CI on an
  eight-core machine with every target side by side, where the MSHR answer
  bound did not finish, although on its own it finished well within that
  limit, and the MSHR proof baselines of ``make mutants`` failed the same
  way. These runs were on an earlier tree, and the answer bound has not
  been timed on its own on this tree. A machine loaded by other work can
  still reach the wall-clock backstop.
- The MSHR answer bound (``formal/mshr`` task ``bound``) is proved with two
  MSHRs and two waiters, so ``K`` is capped at 2 instead of six kinds, with a
  walker that takes a request within 2 cycles and answers within 2, forwards
  and fills granted within 2 cycles and no broadcast. The park wait and the
  slice answer bound are checked in simulation only.
- A failing ``abc pdr`` task of ``formal/mshr`` (``own`` or ``bound``) ends
  as ERROR without a trace or property name, because SymbiYosys's witness
  conversion stops. Run the harness in ``bmc`` mode to see which limit fails.
- In a coverage run on an earlier tree, before the walker's clear task, the
  expression points of ``rtl/pst_walk_ctl.v`` that no test reached needed a
  walk of over 1,048,575 cycles, a read and an update answer for one
  context in one cycle, or eight walkers for a case that the two-walker
  build cannot make. The unreached points of that file have not been sorted
  in this way on this tree.
- The netlist checks, the layouts and ``make synth`` are outside CI, so a
  change can pass CI and break them.
- In the CI test run the full-size top-level build counts cover points only,
  so its tests add nothing to the line, branch and expression figures, which
  come from the unit testbenches and the two-core top-level build.
- The verdicts of coverage-instrumented and plain builds were compared on
  part of the unit tests and one mutant only, on an earlier tree, and not
  again on this tree.
- Expression coverage is reported per file but is not a pass condition, and
  plain continuous assignments are measured only with toggle coverage
  (``PST_COVERAGE_TOGGLE=1``), which CI does not run.
- Mutation row 28 is proved equivalent by a SymbiYosys miter at two cores and
  two slices only. At full size the induction did not finish in a run on an
  earlier tree, and it has not been run again on this tree.
- A mutation row whose line is deleted while an identical line remains is
  applied to that other line, and a row whose text is gone does not fail
  ``make mutants``.
- The walker proofs fix the walk limit at 16 and two contexts and cut the
  data inputs (Walker, section Exactly-once proof). The cover task reaches a
  translation by cycle 17, but walks longer than 16 cycles before expiry,
  such as cold nested walks, are checked only in simulation.
- The walker proofs' invariants name internal signals of ``pst_walk``
  (Walker, section Exactly-once proof). A change to the phase encoding or the
  context registers must be carried into the harness, or the induction step
  fails and the task falls back to pdr until the processor-time limit of
  its file.
- The no-stale-fill proof (``formal/nostale``) has abstract walker, slice,
  crossbar and L1 agents with restricted tag and page bits. Its checker
  ``pst_nostale_sva`` runs in every top-level test, but a planted stale fill is
  caught only by ``top_old_fill_gate`` and ``top_sdn_ctx_switch``.
- The reference model keeps the older, looser TIMEOUT rules (an elapsed
  walk limit or a configured stall is enough) for tests that declare slow
  memory (``top_axi_stall``, ``top_bound_stress``, ``top_env``), because the
  specification gives no bound on a walk's length with prompt memory. It ties
  errors to memory events from a window before acceptance that the
  specification does not state.
- The answer-time monitor counts every invalidation and every L1 flip since
  reset (ITLB flips included) for the ``9 * T_L2`` term, not only those that
  act on the lookup, so it over-counts. At a walk limit of 1,000
  cycles every walk of ``top_bound_stress`` ends in ``TIMEOUT``, so successful
  walks under that stress are covered by ``top_bound_stress_b`` only.
- The Murphi models are small. The window configurations have one set of
  two ways, one filter and two MSHRs, with one park slot when stores are
  modelled and two with loads only. They leave out waiters, forwards, page
  sizes and the round-robin fill pick. Protocol models, section What the models
  leave out, lists the rest.
- Progress of the two-set slice configurations is checked only with lookups
  of one context, because the full-size progress check runs in one thread.
  In a ``make model`` run on an earlier tree, before the fill window was
  modelled, it ran past the 300 s limit on a loaded machine. It has not
  been run at full size on this tree.
- ``make model`` stays outside CI, because it would add a sizeable share to
  the processor time of the two-core CI run. On this tree ``make model``
  took 28.2 processor-minutes on two threads beside other work.
- ``axi_port_stall`` reaches a read taken in its cancel cycle only on some
  seeds, as a sweep of a few seeds on an earlier tree showed, and the
  memory-port unit testbench's coverage of retry exhaustion and write
  errors also depends on the seed. The sweep has not been run again on
  this tree.
- No mutation row covers the clear of every matching way after a failed
  permission check. The operators of ``scripts/mutants.py`` cannot turn it
  back into the clear of the picked way alone, and ``l2slice_global_store``
  is its test.
- The walk-cache refill tests steer the victim through the used bits and
  check one replacement per case. No walk-cache test checks the replacement
  order in general, and no RTL mutant was run against the refill tests.
- The wrap branch of ``pst_rr_arb`` (the pointer set to zero after the
  last index) changes no pick at any size: at a power-of-two size the
  increment wraps by itself, and at another size a pointer past the last
  index picks the lowest requester, as zero does. Only a probe and this
  reasoning show it, and it was left in place.
- CI runs mutation rows 1 to 30, the drawn rows. The placed rows 31 to 77,
  with the walker and MSHR proof rows 68 to 76, run in ``make
  mutants-all``, outside CI, because the proof baselines of rows 68 to 76
  took ``make mutants`` from 55.1 to 75.0 processor-minutes on two cores.
- For mutation row 76, SymbiYosys's trace converter crashes after
  ``abc pdr`` finds a counterexample, and ``scripts/mutants.py`` counts the
  engine's verdict.

Later work, not built: five-level guest paging, 16 KiB and 64 KiB host
granules, stage-2 dirty logging, sequential-miss prefetch, per-VMID L2
partitioning.

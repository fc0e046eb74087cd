Test plan
=========

Penstemon-TLB is verified by self-checking SystemVerilog testbenches run in
Verilator 5.052 with assertions on, from random initial state and on fixed
seeds. The hardest units have their own testbench, and the top-level
testbench drives the whole block through its ports with the behavioral core
drivers, the AXI4 memory with its exclusive monitor, the page-table builder
and the reference model. Every test is one line of a ``tests.txt`` file and is
run by ``make test``. ``make coverage`` runs the same tests with the same
plusargs and seeds on coverage builds and measures the RTL against the plan
below.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Folder
     - Top
     - Scope
   * - ``dv/unit/l1tlb``
     - ``tb_l1tlb``
     - One ITLB or DTLB against reference page tables, with a behavioral
       crossbar, a shootdown driver and parity injection
   * - ``dv/unit/xbar``
     - ``tb_xbar``
     - Crossbar routing, credits and return arbitration
   * - ``dv/unit/l2slice``
     - ``tb_l2slice``, ``tb_l2sys``
     - One slice with a behavioral walker, and the crossbar with every slice
   * - ``dv/unit/arb``
     - ``tb_rr_arb``
     - Round-robin arbiter ``pst_rr_arb`` at 16, 8, 5, 3, 2 and 1
       requesters, every pick against the order given in Crossbar and L2
       slices, section Misses
   * - ``dv/unit/walk``
     - ``tb_walk``
     - Walker with the walk caches, the update engine and the memory port
   * - ``dv/unit/pwc``
     - ``tb_pwc``
     - Walk caches against a reference store
   * - ``dv/unit/axi``
     - ``tb_axi``
     - Update engine and memory port against an AXI4 memory
   * - ``dv/unit/sdn``
     - ``tb_sdn``
     - Shootdown unit with modeled agents
   * - ``dv/unit/csr``
     - ``tb_csr``
     - Register block against a register model
   * - ``dv/unit/ras``
     - ``tb_ras``
     - Error collection, log, counters and interrupt
   * - ``dv/top``
     - ``tb_top``
     - Whole block, full size (``top_*``) and the two-core, two-slice layout
       build (``top2_*``)
   * - ``dv/tb``
     - ``tb_env``
     - Self-test of the top-level testbench models

AXI4 memory model
-----------------

The top-level, walker and memory-port testbenches share one AXI4 memory model,
``pst_tb_axi_mem`` (``dv/tb/pst_tb_axi_mem.sv``). Its words are held in a
``pst_mem`` store (``dv/tb/pst_tb_mem.svh``) that the testbench creates and
passes to the model, so the table builder, the tests and the model see the
same memory. The store holds the exclusive monitor, with one reservation per
AXI ID, and the per-word marks for poison, refused and broken exclusives and
held reads. It flags any write by the block that changes more than the A, D or
access-flag bit of a table word, and the model counts every read or write that
is not a single 8-byte beat, reuses a busy ID or has the wrong strobes in
``protocol_errors``. Read data is taken from the store when the beat is
presented, and a write is made when its response is chosen.

You can change the variables below at any time in a test.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Variable
     - Default
     - Effect
   * - ``fixed_latency``
     - 0
     - Cycles from address to response when not 0
   * - ``min_latency``, ``max_latency``
     - 2, 30
     - Range of the uniform latency otherwise
   * - ``ready_percent``
     - 70
     - Chance that ``ARREADY``, ``AWREADY`` and ``WREADY`` are high in a cycle
   * - ``addr_hold``, ``ar_hold``, ``aw_hold``
     - 0
     - Hold both address channels, the read address channel or the write
       address channel not ready
   * - ``long_percent``, ``long_latency``
     - 0, 300
     - Chance that a response takes ``long_latency`` to twice that instead
   * - ``response_percent``
     - 100
     - Chance that a due response is presented in a cycle
   * - ``lose_exclusive``
     - 0
     - Number of the next exclusive writes that fail with ``OKAY``
   * - ``exclusive_stall``
     - empty
     - Extra cycles for the exclusive reads of a word
   * - ``write_poison``
     - empty
     - Error response for the writes of a word, which are not made

The variables from ``ar_hold`` down draw no random number while they keep
their defaults, so a testbench that leaves them alone sees the same traffic
for a seed. The model also counts ``reads``, ``writes``,
``exclusive_writes``, ``exclusive_fails`` and responses returned out of order
(``out_of_order``).

Each testbench sets the model up as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Testbench
     - Settings
   * - ``tb_top``, ``tb_env``
     - The defaults. The timed tests set ``fixed_latency`` to 60 and
       ``ready_percent`` to 100.
   * - ``tb_walk``
     - Reads of 60 cycles without back-pressure. Host and stage-2 tables are
       written in host format and guest tables in guest format.
   * - ``tb_axi``
     - Latency of 1 to 40 cycles with 5 % of the responses at 300 to 600
       cycles, responses presented in 90 % of the cycles, and the default
       ready rate. Every word the test uses is filled with a hash of its
       address before reset, and PA bits 40 to 43 mark poisoned words, words
       that refuse exclusives, words whose reservation is broken in half of
       the pairs and words whose writes fail. A word is in host format when
       PA bit 4 is set and in guest format otherwise.

Features and tests
------------------

Each row names the tests that exercise a feature and the cover points that
show it happened in a top-level run. A cover point is a ``cover property`` of
the checker ``pst_cover_sva`` (``dv/sva/pst_cover_sva.sv``), which is bound to
``pst_top`` and reads only its ports and the unit ports as ``pst_top``
connects them. Cover points are therefore hit by the top-level tests only.
A feature whose row names no cover point is checked by its tests alone.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - Tests
     - Cover points
   * - L1 hit in two cycles on every lookup port
     - ``l1tlb_*_random``, ``l1tlb_dtlb_random_seed2``,
       ``l1tlb_*_directed``, ``top_smoke``, ``top2_smoke``, ``top_perf_l1``
     - ``c_l1_hit_port0`` to ``c_l1_hit_port23``
   * - L1 hits and fills meeting on one port, and a lookup accepted in the
       cycle a fill replaces the entry it would hit
     - ``l1tlb_dtlb_random_hot``, ``l1tlb_itlb_random_hot``,
       ``l1tlb_dtlb_victim_hit``, ``l1tlb_itlb_victim_hit``
     -
   * - A freed L1 miss-queue entry goes to the oldest waiting miss, and a
       batch that drops held fills or a corrupt entry that masks an older
       replay's hit delays a parked data lookup by at most ``9 * T_L2``
       per descriptor or corrupt entry
     - ``l1tlb_dtlb_starve``, ``l1tlb_dtlb_free_round``
     -
   * - Host native, guest nested and stage 2 off, every page size on both
       stages
     - ``top_modes``, ``top2_modes``, ``walk_modes``, ``top_smoke``,
       ``walk_table_attrs`` (guest table pages inside a stage-2 block)
     - ``c_status_translation``, ``c_size_4k``, ``c_size_2m``, ``c_size_1g``
   * - 1 GiB guest page over 4 KiB host pages
     - ``top_1g_over_4k``
     - ``c_size_4k``
   * - Merging misses, each waiter checked against the fill
     - ``top_merge_ld_st``, ``top_merge_user_sup``, ``top_merge_cores``,
       ``top2_merge_cores``, ``l2slice_merge``, ``l2slice_window``,
       ``top2_l2_fill_window``, ``l1tlb_*_random``,
       ``l1tlb_dtlb_random_seed2``, ``top_random``, and
       ``l1tlb_dtlb_classjoin`` and ``l1tlb_itlb_classjoin`` (a supervisor
       lookup merged behind a faulting user lookup is translated after
       exactly one supervisor miss request)
     - ``c_miss_merge`` (hit by ``top_random`` and others, not by the
       ``top_merge_*`` tests, see below)
   * - A miss arriving around the end of another core's walk of its page
       makes no second walk
     - ``top2_l2_fill_window``
     -
   * - Two misses of one page that differ only in the stage-2 root write it
       into one way
     - ``l2slice_s2root_dup``
     -
   * - A store that fails the dirty rule on one of two ways holding a global
       page clears every way that matched, so the page ends in one way
     - ``l2slice_global_store``, ``top2_random_dupway_long`` (the two-core
       random test on the seed that first showed the case, with
       ``pst_l2_dupway_sva`` bound)
     -
   * - A stage-2 root moved by the commits and ``INV_S2_VMID`` alone, as
       Moving a stage-2 root gives it: no old-root translation for a lookup
       accepted after ``inv_done``, and no old-root entry left or written
       after it
     - ``top2_s2_root_move``, ``top2_s2_root_move_clear`` (the old root
       table also cleared before the command), ``top2_s2_root_move_quiesced``
       (the root moved after the answer)
     -
   * - A VMID given to another VM after ``INV_S2_VMID``, global guest pages
       included
     - ``top2_vmid_reuse``
     -
   * - The answer-only mark kept by replayed pending slots, slots waiting
       for a free miss-queue entry, requests in flight between holders
       during a batch, and walk requests taken in a descriptor's cycle
     - ``top2_mark_store_replay``, ``top2_mark_mq_full``,
       ``top2_mark_batch_second``, ``top2_mark_inq_hold``,
       ``l1_mark_slots``, ``l1_mark_send``, ``l1_mark_send_itlb``,
       ``l1_fill_desc``, ``xbar_crossed``, ``xbar_layout_crossed``,
       ``l2slice_mark``, ``walk_mark_accept``
     -
   * - A flush cancels the open lookups of its masked ports, a response in
       the flush cycle answers its lookup, an ID reused in or after the flush
       cycle names the new lookup only, and a cancelled walk makes no memory
       access after cycle 16
     - ``top_flush_smoke``, ``top2_flush_smoke``, ``top_flush_offsets``,
       ``top2_flush_offsets``, ``top_flush_refetch``, ``top2_flush_refetch``,
       ``top_flush_masks``, ``top2_flush_masks``, ``top_random_flush``,
       ``top2_random_flush`` (see Walk cancellation)
     - ``c_flush_kill_s2``, ``c_flush_replay``, ``c_flush_slot_*``
   * - Every waiter of a cancelled miss is answered once, a cancelled walk
       stops within 16 cycles, writes no entry and sets no bit beyond its
       queued pairs, and a live miss never joins it
     - ``top_cancel_*``, ``top2_cancel_*``, ``top_perf_flush``, the unit
       tests of Walk cancellation, ``pst_l2_cancel_sva`` and
       ``pst_walk_once_sva`` in every top-level test, and the proof tasks of
       ``formal/mshr`` and ``formal/walk``
     - ``c_cancel_*``
   * - No L1, L2 or walk-cache write from an answer-only request
     - ``a_l1_no_marked_write`` of ``pst_l1tlb_sva``,
       ``a_l2_no_marked_write`` of ``pst_l2_mark_sva`` and
       ``a_walk_no_marked_fill`` of ``pst_walk_sva``, in every test whose
       testbench binds them, and the walker proof tasks ``fill_one`` and
       ``fill_two`` (see Answer-only mark)
     -
   * - An answer-only walk uses no walk-cache entry and is answered through
       its own roots alone
     - ``walk_mark_nocache``, ``top2_vmid_reuse``,
       ``a_walk_marked_nocache`` of ``pst_walk_sva`` and the proof tasks
       ``fill_one`` and ``fill_two``
     -
   * - A clear of an L2 set that meets a fill into the cleared way keeps
       the fill and removes the cleared entry
     - ``l2slice_fill_clear``, ``l2slice_fill_clear_hidden``,
       ``l2slice_fill_clear_corrupt``, ``l2slice_fill_clear_probe``,
       ``l2slice_fill_clear_sweep``
     -
   * - Crossbar hashing, credits and fill return
     - ``xbar_random``, ``xbar_light``, ``xbar_layout_random``,
       ``l2sys_random``, ``l2sys_light``, ``l2sys_layout_random``
     -
   * - L2 three-size probe, MSHRs, hit under miss, L2-hit fill latency
     - ``l2slice_random``, ``l2slice_random_seed2``, ``l2sys_*``,
       ``top_perf_l2``, ``top2_perf_l2``, ``l2slice_shared_root`` (two host
       processes with one root, told apart by the tag ID only),
       ``l2slice_starve`` (all MSHRs kept busy, the park wait and answer
       time within their bounds)
     -
   * - L2 replacement keeps the most recently used page of a full set
     - ``l2slice_replace``
     -
   * - Round-robin pick of ``pst_rr_arb`` (the MSHR walk requests, forwards
       and fills), with the grant reported in the same cycle, a cycle late or
       at any index, and reset in mid-traffic
     - ``rr_arb_random``, ``rr_arb_random_seed2``, ``rr_arb_long``
     -
   * - Walk faults, every cause and stage, faulting walks write nothing
     - ``walk_faults``, ``top_faults``, ``top2_faults``,
       ``walk_table_attrs`` (U clear and NX set in guest table descriptors)
     - ``c_status_fault``, ``c_fault_stage2``, ``c_fault_table``,
       ``c_cause_not_present``, ``c_cause_reserved``, ``c_cause_perm_read``,
       ``c_cause_perm_write``, ``c_cause_perm_exec``, ``c_cause_perm_user``
   * - A, D and AF updates by exclusive pairs, lost pairs, retry limit, no
       exclusive support, table edits between pairs
     - ``walk_updates``, ``walk_edit``, ``axi_adupd_s1``, ``axi_adupd_s2``,
       ``axi_adupd_s3``, ``top_ad_update``, ``top_random*``, ``top2_random``,
       ``top2_random_b`` to ``top2_random_d``, ``top2_random_dupway_long``,
       ``top2_spec_pairs``, ``top2_spec_backpressure``,
       ``walk_update_stall`` (the read and update hand-overs stalled)
     - ``c_excl_exokay``, ``c_excl_okay``, ``c_cause_retry``,
       ``c_cause_no_excl``
   * - Poisoned reads (SLVERR and DECERR)
     - ``walk_poison``, ``top_poison``, ``axi_adupd_*``, ``top_random*``,
       ``top2_random``, ``top2_random_b`` to ``top2_random_d``,
       ``top2_random_dupway_long``, ``top2_spec_bus_errors``
     - ``c_read_slverr``, ``c_read_decerr``, ``c_status_error``,
       ``c_cause_bus_error``
   * - Walk timeout and the late response discarded
     - ``walk_timeout``, ``top_timeout``, ``top_random*``, ``top2_random``,
       ``top2_random_b`` to ``top2_random_d``, ``top2_random_dupway_long``,
       ``top2_spec_timeout_restart``, ``walk_stale_timeout`` (a stale walk
       whose read is held past the limit), ``walk_port_timeout`` (reads and
       updates held by ``ARREADY`` and ``AWREADY``), ``walk_update_stall``
       (the update hand-over blocked), ``walk_abort`` (an aborted update
       restarts the count), ``walk_timeout_off`` (no timeout while
       ``WALK_TIMEOUT`` is 0), ``axi_port_stall`` (the memory port
       withdraws reads held at a closed address channel when their context
       is cancelled)
     - ``c_walk_timeout``, ``c_cause_timeout``
   * - Walk caches and their invalidation, including stage-2 by-IPA of a
       guest table page
     - ``pwc_s1``, ``pwc_s2``, ``pwc_long_s3``, ``pwc_refill_s1`` to
       ``_s3``, ``walk_s2ipa_s1wc``,
       ``top_s2_ipa_table``, ``top_s2_ipa_block``, ``top_global_repoint``,
       ``top2_wc_inv_sweep``, ``walk_vmids`` and ``walk_ntlb_fills`` (every
       NTLB fill compared with the stage-2 tables of its VMID, with two
       VMIDs that map one IPA to different pages)
     - ``c_inv_s2_ipa``, ``c_inv_guest_global``
   * - Every invalidation type removes what it covers
     - ``top_inv_types``, ``top2_inv_types``, ``sdn_directed``,
       ``sdn_directed_2c``, ``l1tlb_*_random``, ``l1tlb_dtlb_random_seed2``
     - ``c_inv_guest_va``, ``c_inv_guest_pcid``, ``c_inv_guest_global``,
       ``c_inv_guest_all``, ``c_inv_host_va``, ``c_inv_host_asid``,
       ``c_inv_s2_ipa``, ``c_inv_s2_vmid``
   * - Batches of waiting invalidations and the 48-cycle bound
     - ``sdn_bound``, ``sdn_bound_2c``, ``top_perf_inv``, ``top2_perf_inv``,
       ``top_old_fill_gate``, and ``sdn_random_s1``, ``sdn_random_s2`` and
       ``sdn_random_2c`` (random commands of every type with slow agents,
       so their completion bound is relaxed to 400 cycles)
     - ``c_batch_multi``, ``c_batch_eight``
   * - Epoch rule, stale fills dropped and requested again, old-fill gate
     - ``l2slice_align``, ``sdn_directed``, ``top_sdn_mid_walk``,
       ``top_race_global``, ``top_old_fill_gate``, ``top_random*``,
       ``top2_spec_inv_wrap``, ``l2slice_window_inv`` (a covering broadcast
       between a walk result and its held fill, each miss answered with the
       old record at most once), ``walk_batch_epoch`` (walk results during
       a batch carry the epoch of the last completed batch)
     - ``c_fill_epoch_drop``, ``c_old_fill_gate``
   * - Stale walks across PCIDs and ASIDs, shootdown between guest level 2
       and the stage-2 leaf
     - ``walk_stale_global``, ``top_race_global``, ``top2_race_global``,
       ``top_sdn_mid_walk``, ``walk_stale_ends_s1`` and
       ``walk_stale_ends_s2`` (broadcasts 0 to 7 cycles after a walk's
       final leaf read that stale only that walk)
     -
   * - One S1WC fill requester per cycle and no stale context in the walker's
       fill phase
     - ``a_s1_fill_one`` and ``a_fill_not_stale`` of ``pst_walk_sva`` in
       every walker test
     -
   * - Filters and sweeps under saturating load, invalidation storm
     - ``l2slice_sweep``, ``top_sat_pcid``, ``top_inv_storm``
     -
   * - Contexts, shadow registers and commit, register access errors
     - ``csr_directed``, ``csr_random``, ``csr_all_2c``, ``top_ctx_switch``,
       ``top_shared_pcid0``, ``top_regs``, ``top2_regs``,
       ``top2_spec_errlog``
     - ``c_apb_error``
   * - Parity errors caught and recovered, the L2 scrub, error log,
       counters, interrupt
     - ``l1tlb_*_faults``, ``l1tlb_*_multihit``, ``l2slice_parity``,
       ``pwc_*``, ``ras_s1``, ``ras_s2``, ``ras_2c_s3``, ``top_ras_flip``,
       ``top2_spec_errlog``, ``top2_spec_irq_timing``, ``top2_spec_ras_sdn``,
       ``l2slice_scrub``, and ``l1tlb_dtlb_errcount``,
       ``l1tlb_itlb_errcount`` and ``l2slice_count`` (every corrupt entry
       counted once, however many lookups, scrubs or sweeps find it)
     - ``c_err_irq``
   * - Reset in mid-traffic and an access in the first cycle after it
     - ``top_reset``, ``top2_reset``, ``l2slice_reset``, ``sdn_reset``,
       ``walk_reset``, ``xbar_reset``, ``xbar_layout_reset``,
       ``l1tlb_*_kill``, ``top2_spec_reset``
     - ``c_reset_mid_traffic``, ``c_lookup_after_reset``,
       ``c_inv_after_reset``
   * - Random traffic checked by the reference model, with table edits,
       every invalidation type, context switches, lookups into other address
       spaces, error pages and resets under traffic
     - ``top_random``, ``top_random_b`` to ``top_random_d``,
       ``top2_random``, ``top2_random_b`` to ``top2_random_d``,
       ``top2_random_dupway_long``, ``walk_random_s1``, ``walk_random_s2``
     -
   * - Performance targets, including full-rate hits while walks run
     - ``top_perf_l1``, ``top_perf_l2``, ``top_perf_walk``, ``top_perf_inv``,
       ``top2_perf_l2``, ``top2_perf_inv``, ``top2_perf_walk``, ``walk_perf``
     -

The walker tests ``walk2_modes``, ``walk2_updates``, ``walk2_timeout``,
``walk2_port_timeout``, ``walk2_stale_global``, ``walk2_random``,
``walk2_reset``, ``walk2_update_stall``, ``walk2_abort``,
``walk2_stale_ends`` and ``walk2_timeout_off`` run the test of the same
name on a second build of the walker testbench with ``NUM_WALKERS=2``
instead of 8. They check the features of their ``walk_*`` counterparts in
the rows above with two walkers. ``walk2_random`` and ``walk2_stale_ends``
are the two-walker forms of ``walk_random_s1`` and ``walk_random_s2`` and of
``walk_stale_ends_s1`` and ``walk_stale_ends_s2``.

Reference model
---------------

The top-level scoreboard checks every response against the reference model
(``dv/tb/pst_tb_model.svh``). The model keeps every version of each table word
that the testbench writes, with the time of the edit, and the acceptance and
completion times of every invalidation and reset. It does not predict one
result. It searches the results that the specification allows for the lookup
and passes the response if it finds it among them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Response
     - Allowed when
   * - Translation or fault
     - A walk of the lookup's own context gives exactly this result with each
       word read at one of its versions. An older version counts only if no
       invalidation covering the entry built from it completed, and no reset
       happened, between the edit and the lookup's acceptance. A translation
       also needs the A, D and access-flag bits it relies on to be set in
       memory, and a not-present or reserved fault must come from a version
       that was still current at acceptance.
   * - Translation from another address space
     - A walk of another context that lookups have used, with the same mode
       and VMID, gives this result from a global leaf, under the same version
       rule for that context.
   * - ``BUS_ERROR``
     - A word that the walk read, or a word on its update list, was answered
       with SLVERR or DECERR.
   * - ``NO_EXCL``
     - An exclusive read of a word on the update list was answered OKAY.
   * - ``RETRY``
     - An exclusive write to a word on the update list was answered OKAY more
       than ``RETRY_LIMIT`` times.
   * - ``TIMEOUT``
     - ``WALK_TIMEOUT`` is not 0, and the memory held back a read of a word
       that the walk reads or updates. By default the model also allows a
       response at least ``WALK_TIMEOUT`` cycles after acceptance, or a walk
       over a word marked for stalling whose read was not seen, for tests
       that close the address channels, run a long fixed latency or check
       the model alone (``top_axi_stall``, ``top_bound_stress``,
       ``top_env``). ``top_timeout`` and the random tests turn that off.

The update list holds every word whose A bit or access flag the walk would
set, and a guest leaf whose D bit is clear, because a store merged into the
walk can set it. A word that the walk read whose bit the block set after the
window opened counts as well, because the tables show that bit set by the
time the answer is checked. A memory event counts only if it came after the
last reset before the lookup's acceptance and, while ``WALK_TIMEOUT`` is not
0, no earlier than ``WALK_TIMEOUT + T_end + F + NUM_SLICES + 12`` cycles
before acceptance. A lookup can join a walk that started earlier, and the
interface specification (section Walk timeout) ends a walk within
``WALK_TIMEOUT + T_end`` cycles of its start or of its last restart by an
invalidation. The specification does not say how long before a lookup's
acceptance the walk that answers it can have ended, so the model adds the
time to pass one result to every waiter (``F``) and the fixed return cycles
of one miss (``NUM_SLICES + 12``), both from the section Answer time. A test
must also declare each error cause it provokes, and any other error fails.

Random tests
------------

The random tests, listed in the table below, run the test
``random``. It maps twelve pages of random size and attributes, about one in
six of them global, in each of eight contexts: three nested contexts of one
VMID (two of them share guest tables), a nested context of a second VMID, a
context with stage 2 off and three host contexts. A large guest page over
smaller stage-2 pages is backed by up to four stage-2 pages, so one mapping
gives several L1 entries. Every lookup port keeps six lookups queued, mostly
in its own address space and one in eight in another address space of the
same mode and VMID, where only a global entry may answer. The traffic is a
mix of hits, misses that hit the L2, walks and faults.

Every 500 cycles (``+edit_gap``) the test edits one mapping and issues the
invalidations that software must issue, often from another core and covering
every type. One step in three also switches a core's context, and one in ten
sends a reserved command. The mappings of the third host context (ASID 11)
are never edited, so no command makes its walks stale. Edits are spaced this
far apart because every guest command makes the walks of its VMID and PCID
stale, and with edits every 150 cycles a cold nested walk restarts before it
can finish and the ports stall behind their misses.

Eight more pages carry a word that makes their walks end in an error: a
SLVERR or DECERR read of a guest leaf, a stage-2 leaf or a host leaf, a
SLVERR exclusive read, an exclusive read answered OKAY, an exclusive pair that
is always lost, and, in VMID 201 and in ASID 11, a read that the memory holds
for 5,000 cycles. The test sets ``WALK_TIMEOUT`` to 3,000 and ``RETRY_LIMIT``
to 2 and every 400 cycles looks up one of these pages, taking the four causes
in turn. When no core runs the page's context, it switches a core to it
first. The test notes the context in which each of these lookups was
accepted. Every lookup of an error page accepted in the page's own address
space must end in an error, and each cause needs at least three such lookups
and at least one answered with its own cause. The stalled page of VMID 201 is
left out of that count, because the edits of VMID 201 restart its walks and
each restart starts the timeout count again.

The plusarg ``+cycles`` sets the length and ``+resets`` the number of resets
in mid-traffic, after each of which the registers and contexts are
programmed again. The plusarg ``+flush_rate`` (0 by default) adds random
flushes, as Walk cancellation describes. The test prints its progress every
5,000 cycles and ends
with ``PERF random_answers``, the number of answers and the cycles from the
start of the traffic to the end of the drain.

.. list-table::
   :header-rows: 1
   :widths: 24 14 10 12 10

   * - Test
     - Build
     - Seed
     - Cycles
     - Resets
   * - ``top_random``
     - full size
     - 24
     - 80,000
     - 0
   * - ``top_random_b``
     - full size
     - 25
     - 80,000
     - 1
   * - ``top_random_c``
     - full size
     - 61
     - 80,000
     - 2
   * - ``top_random_d``
     - full size
     - 62
     - 80,000
     - 1
   * - ``top2_random``
     - two cores
     - 39
     - 200,000
     - 0
   * - ``top2_random_b``
     - two cores
     - 43
     - 200,000
     - 1
   * - ``top2_random_c``
     - two cores
     - 44
     - 200,000
     - 2
   * - ``top2_random_d``
     - two cores
     - 45
     - 200,000
     - 1
   * - ``top2_random_dupway``
     - two cores
     - 2007
     - 5,000
     - 0
   * - ``top2_random_dupway_long``
     - two cores
     - 2007
     - 20,000
     - 0
   * - ``top_random_flush``
     - full size
     - 108
     - 80,000
     - 1
   * - ``top2_random_flush``
     - two cores
     - 109
     - 200,000
     - 1

On seed 2007 a seed sweep of ``top2_random`` found one page held in two
4 KiB ways of an L2 set (Design review, row 46). ``top2_random_dupway`` is a
listed failing test. It fails a check of the random test itself, at least
three lookups of each error cause in their own address space, because
5,000 cycles are too few (Known issues and check results, section Known
issues). The feature table therefore does not count it.
``top2_random_dupway_long`` runs the same seed for 20,000 cycles and covers
the duplicate-way case.

The answers and cycles of each run are printed by its ``PERF random_answers``
line, which ``make test`` shows for every passing test.

Performance tests
-----------------

``top_perf_walk`` keeps the fetch port of every core hitting one page while
the data ports walk fresh pages, and counts the hits accepted inside the
measurement window. It fails when any fetch port falls below one hit per
cycle (``PERF walk_hit_rate``). It then builds a second 64 MiB footprint whose
A bits and access flags are clear, so that every walk makes update pairs, and
prints that throughput as ``PERF walk_throughput_with_updates``. That figure
is not measured under the target's conditions and has no target.

Old-fill gate
-------------

``top_old_fill_gate`` and ``top2_old_fill_gate`` keep every lookup port
missing its L1 and hitting the L2 on 128 pages, walk fresh pages with 60-cycle
memory, and run streams of INVLPGs from three cores (two in the two-core
build) with random gaps, half of them after remapping a page that the ports
use. Commands therefore arrive as batches end, while fills of the older epoch
are still on their way, which is the case of ``c_old_fill_gate``. Every
response is checked by the reference model, and the test fails when an INVLPG
takes more than 48 cycles.

L2 fill window
--------------

``top2_l2_fill_window`` makes two cores miss on one page so that the second
miss reaches the slice in each cycle around the end of the first walk. Both
cores run one host context, and the memory answers every read in 60 cycles
without back-pressure. The test maps one level-3 table of fresh 4 KiB pages
with the access flag set, warms the walk caches on it and times two lone
walks, which must take the same number of cycles from acceptance to the read
data of the leaf descriptor. For each offset from -24 to 48 cycles it then
looks up a fresh page on core 0 and the same page on core 1, accepted that
many cycles from the leaf data of core 0's walk. Each offset must give two
translations that the reference model accepts, with the expected PA, exactly
one read of the page's leaf descriptor on the AXI port, and answers within
the bound of the Answer time section of the specification. The leaf is
counted, not every read, because the walk caches can hold the upper levels.
One read per offset means that a miss arriving after the first walk result
joins that result or hits the fill instead of walking again.

Walk-cache invalidation sweep
-----------------------------

``top2_wc_inv_sweep`` races a table edit and its invalidation against a walk
that hits in the walk caches. Each trial builds a fresh nested context on
both cores, with A bits and access flags set, and looks up a neighbour page
so that the walk of page X finds its guest table pointers, the stage-2
translation of its level-3 table and the stage-2 table pointer of its final
IPA in the walk caches. The memory answers every read in 4 cycles without
back-pressure. A first trial times a lone warm walk, which must make
exactly two reads (the guest leaf and the stage-2 leaf).

Core 0 then looks up X, and ``d`` cycles after its acceptance the test edits
the tables and core 1 raises the matching command in the same cycle. ``d``
runs from 0 to 40 cycles, or to the answer time of the lone walk if that is
longer, so that it covers the walk-cache lookups before the first read as
well as the reads and the fill. For each ``d`` there are twelve trials.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Command
     - Edit, at each table level 0 to 3
   * - ``INV_GUEST_VA`` of X
     - X's guest descriptor at that level is pointed at a new subtree that
       maps X to a new IPA
   * - ``INV_S2_IPA`` of a guest table page
     - The guest table page of that level is moved by stage 2 to a copy in
       which X's entry points at the new subtree
   * - ``INV_S2_VMID``
     - The stage-2 descriptor of that level is pointed at a copy of the
       stage-2 tree that maps either X's final IPA or X's level-3 table page
       elsewhere

From the edit until eight cycles after the command completes, core 0's
fetch port and a data port of core 1 keep looking up X, so that lookups are
accepted on both sides of ``inv_done``. Every response is checked by the
reference model, and after the completion every port of both cores must get
the new translation. The swept lookup itself may get the old or the new
one. The test also fails when the command is not raised at its offset, when
an ``INV_GUEST_VA`` takes more than 48 cycles, or when a lookup is answered
outside the bound of the Answer time section of the specification. It
prints one line per trial and, per command type, how many swept lookups got
the old translation and how many commands were raised before the walk's
first read.

Answer-only mark
----------------

These tests check that a request outstanding when a descriptor retires its
context is answered but cached nowhere (interface specification, section
Lookups outstanding at a command). The top-level tests run on the two-core
build, and the reference model checks every response.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``top2_s2_root_move``
     - A VM's stage-2 root is moved on both cores while a cold nested walk
       of that VMID is in flight, at points over the whole walk, by the
       commits and ``INV_S2_VMID`` alone. After ``inv_done`` every lookup
       under the new root must return the new root's frame, also through a
       second guest page that only the walk caches hold. The lookup accepted
       before the commit may return either root's frame.
   * - ``top2_vmid_reuse``
     - One VMID given to a chain of 13 VMs with their own guest and stage-2
       tables, global 4 KiB and 2 MiB pages included, the last three with
       stage 2 off. In each round the old VM has cold walks in flight, two
       of them held at their guest leaf read, both cores leave it for host
       native mode or a guest of another VMID, ``INV_S2_VMID`` follows, and
       both cores commit the new VM after ``inv_done``. Every lookup of the
       new VM and of the other context must return its own context's
       translation. The old VM's lookups are checked against the old VM's
       tables, which is stricter than the specification, and at least one
       of them must be answered after a new VM lookup of its page.
   * - ``top2_mark_store_replay``
     - A store joins a load's miss to a clean page, ``INV_S2_VMID`` follows
       the root move while the miss is outstanding, and the load's fill,
       with D clear, makes the store replay after ``inv_done``. The store's
       walk through the old root must write nothing.
   * - ``top2_mark_mq_full``
     - The root move with the DTLB miss queue full, so that a miss waits in
       its slot for a free entry across the command and allocates one after
       ``inv_done``. Its walk through the old root must write nothing.
   * - ``top2_mark_batch_second``
     - A root move whose ``INV_S2_VMID`` is the second descriptor of a batch
       of two, behind an unrelated ``INV_GUEST_VA``, swept against misses
       under the old root on core 0 so that misses leave the L1 one cycle
       before, in and one cycle after the by-VMID descriptor. Every lookup
       accepted after ``inv_done``, while those misses are outstanding and
       again once the block is idle, must return the new root's frame. The
       misses themselves may return either frame.
   * - ``top2_mark_inq_hold``
     - Misses under the old root held in a full slice input queue behind
       slow walks while eight batches of one command pass, one of them
       ``INV_S2_VMID``, so that the 3-bit epoch wraps while they wait. The
       lookups after ``inv_done`` are checked as in
       ``top2_mark_batch_second``.
   * - ``walk_mark_accept``
     - Walker unit test. One descriptor in every cycle from 6 before to 8
       after a walk request's acceptance, of a kind that marks the walk and
       of kinds that do not, with the request's mark clear and set, and
       with the request held while every walk context is busy (Walker,
       section Verification).
   * - ``walk_mark_nocache``
     - Walker unit test. Two stage-2 roots of one VMID that place one guest
       root value on different pages. The walk caches hold entries of one
       root, and walks of the other are marked by their request or by
       ``INV_S2_VMID`` while they run, at each stage-2 leaf size. Every
       result must equal its own root's reference walk, and each walk cache
       must have offered a hit to a marked walk (Walker, section
       Verification).
   * - ``l1_mark_send``, ``l1_mark_send_itlb``
     - L1 unit tests on the DTLB and the ITLB. A retiring descriptor one
       cycle before, in and one cycle after a miss request's acceptance,
       and an unrelated descriptor (L1 TLB, section Verification).
   * - ``xbar_crossed``, ``xbar_layout_crossed``
     - Crossbar unit tests at full size and with two cores and two slices.
       Every slice request carries the mark exactly when a descriptor was
       broadcast in its register cycle (Crossbar and L2 slices, section
       Verification).
   * - ``l1_fill_desc``
     - L1 unit test. A covering descriptor from one cycle before to two
       cycles after a fill's cycle, and one that does not cover it in that
       cycle (L1 TLB, section Verification).
   * - ``l1_mark_slots``
     - L1 unit test. The mark of the pending slots and miss-queue entries
       around the slots' replays, allocations and joins.
   * - ``l2slice_mark``
     - Slice unit test. Descriptors at every offset from before a request's
       send to after its answer, which must meet the request at all 14
       places from its arrival to its walk (Crossbar and L2 slices, section
       Verification).

The assertions below check the mark in every test whose testbench binds
their checker.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Assertion
     - Checker
     - Fails on
   * - ``a_l1_no_marked_write``
     - ``pst_l1tlb_sva``
     - An L1 array write from a marked miss-queue entry or from a fill with
       ``RREC_AO`` set
   * - ``a_mreq_marked``
     - ``pst_l1tlb_sva``
     - A miss request without the mark from a marked miss-queue entry
   * - ``a_mreq_hold``
     - ``pst_l1tlb_sva``
     - A held miss request that changes before acceptance, other than its
       mark bit rising
   * - ``a_l2_no_marked_write``
     - ``pst_l2_mark_sva``
     - An L2 array write from a marked MSHR or from a walk result with
       ``RREC_AO`` set
   * - ``a_l2_wreq_mark``
     - ``pst_l2_mark_sva``
     - A walk request taken without the mark for a marked MSHR
   * - ``a_l2_fwd_ao``
     - ``pst_l2_mark_sva``
     - A forward of a marked MSHR without ``RREC_AO``
   * - ``a_fwd_ao``
     - ``pst_l2_mshr_sva``
     - A forward whose ``RREC_AO`` is not the OR of the walk result's flag
       and the MSHR's mark
   * - ``a_marked_closed``
     - ``pst_l2_mshr_sva``
     - A marked MSHR that is open to merges or holds a pending fill
   * - ``a_no_marked_merge``
     - ``pst_l2_mshr_sva``
     - A merge of a marked miss or into a marked MSHR
   * - ``a_walk_no_marked_fill``
     - ``pst_walk_sva``
     - An S1WC, S2WC or NTLB fill from a marked walk context
   * - ``a_walk_marked_answer``
     - ``pst_walk_sva``
     - A walk result whose ``RREC_AO`` is not set exactly for a marked
       context
   * - ``a_walk_mark_stales``
     - ``pst_walk_sva``
     - A descriptor that marks a busy walk context without making it stale
   * - ``a_walk_marked_nocache``
     - ``pst_walk_sva``
     - A walk-cache hit used by the step engine for a context that was
       marked before it captured the answer

``pst_l1tlb_sva`` is bound in the L1 unit testbench and in the two-core
top-level build, ``pst_l2_mark_sva`` and ``pst_l2_mshr_sva`` in the slice
testbenches, ``pst_l2_mark_sva`` also at the top level, and
``pst_walk_sva`` in the walker testbench and at the top level.

Walk cancellation
-----------------

A test flushes a core's lookup ports through the testbench's flush driver,
which pulses ``lk_flush_valid`` of one core for one cycle with a port mask,
in the next cycle or in a chosen one. Several cores can flush in one cycle,
a mask of 0 can be driven with the valid high, and a mask can be driven with
the valid low. The scoreboard applies the rule of the interface
specification (section Flushes) in each flush cycle. It first checks the
responses of that cycle against their lookups, then cancels every lookup of
a masked port that is still open, and only then records the lookups
accepted in that cycle. A cancelled lookup frees its ID at once, so the
lookup driver takes the IDs of a port flushed in the next cycle as free and
can reuse one in the flush cycle itself. Any later response with the ID of
a cancelled lookup fails, unless a new lookup with that ID is open, in which
case the response is checked against the new lookup. Every response must
also come at least two cycles after its lookup's acceptance and never with
the internal status ``CANCELLED``. A cancelled lookup counts as done for the
tests' waits and is left out of the open-lookup checks at the end of a test.
The answer-time monitor closes the cancelled lookups and widens the bound of
every other open lookup by one invalidation for each flush with a mask,
including the lookups accepted in the flush cycle.

The AXI model logs every AR and AW handshake with its cycle, so a test can
check when a cancelled walk stopped reading.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``top_flush_smoke``, ``top2_flush_smoke``
     - A hit flushed one cycle after its acceptance must be cancelled, and
       lookups after it and after a flush of idle ports are answered.
   * - ``top_flush_offsets``, ``top2_flush_offsets``
     - Five kinds of data lookup in a nested context: a hit, an L1 miss
       that hits the L2 (warmed by core 1), a cold walk, a store merged into
       a load's miss to a page whose D bit is clear (so the store replays),
       and a load that finds the DTLB miss queue full behind eight walks.
       A first trial times the lookup without a flush. The flush then comes
       at offsets from 0 (the acceptance cycle) to two cycles past that
       time, every offset up to 40 and over the last ten cycles and every
       third offset between, once with the lookup's ID reused by a hit in
       the flush cycle and once in the next cycle. A lookup flushed in cycle 1 must be
       cancelled, a lookup accepted in the flush cycle must be answered, and
       a hit must be answered in cycle 2, also when that is the flush cycle.
       The lookup with the reused ID and the other lookups of the core must
       be answered, and a later lookup of the page must return its
       translation. After a cancelled walk or L2 hit the AXI port must see
       no address handshake from 17 cycles after the flush, except the
       write of an exclusive pair whose read was on the bus by then. The
       check is skipped when the reused ID's page had left the L1, because
       that lookup may read memory itself.
   * - ``top_flush_refetch``, ``top2_flush_refetch``
     - A cold walk flushed 3 cycles after acceptance and at half its answer
       time, followed by a lookup of the same page accepted 0 to 10 cycles
       after the flush, on the flushed port and on the other data port. The
       flushed lookup must be cancelled and the new one answered with its
       translation, so a miss that joins a cancelling walk is caught. Then a
       walk of core 0 that core 1 joins one cycle later is flushed on core 0
       2, 5 and 20 cycles after acceptance and at half the answer time, and
       core 1's lookup must be answered.
   * - ``top_flush_masks``, ``top2_flush_masks``
     - Every mask 0 to 7 and a mask driven with ``lk_flush_valid`` low, each
       once all three ports of core 0 hold a miss, eight flushes in consecutive cycles,
       a flush of an idle core, flushes of up to four cores in one cycle
       and a flush of every core while ``rst_n`` is low followed by a
       lookup. Unmasked ports, the valid-low mask and the idle core must
       cancel nothing, and each busy mask must cancel something.
   * - ``top_random_flush``, ``top2_random_flush``
     - The random test with ``+flush_rate=6``: in each cycle, with a chance
       of 6 in 1,000, one core (or, one time in four, up to every core) is
       flushed with a random mask from 0 to 7. The mask bit of a port with
       an open error-page lookup is cleared, because a ``TIMEOUT`` lookup
       stays open for thousands of cycles and would almost always be
       cancelled, leaving too few for the error-page check. The test prints
       the flushes and cancelled lookups and fails when either count is
       zero.
   * - ``top_cancel_merge_cores``, ``top2_cancel_merge_cores``
     - Misses of one page from two cores in one context, with the flushing
       core's miss first or second, 1 or 24 cycles apart, flushed 3 or 60
       cycles later on each of the three ports. The flushed lookup must be
       cancelled and the other core's lookup answered as the model allows.
       The page must then be answered again on the flushed port, and a
       burst of fresh misses on every port of both cores must be answered.
   * - ``top_cancel_park_full``, ``top2_cancel_park_full``
     - The eight MSHRs of one slice are kept busy on 300-cycle memory,
       further misses of the same slice are parked behind them, and either
       parked misses or MSHR holders are flushed. Every lookup that is not
       cancelled must be answered and the cancelled pages answered later.
       ``CANCEL_COUNT`` must rise by at least the flushed MSHR holders and
       by no more than the cancelled lookups, and a burst of fresh misses on
       every port must be answered.
   * - ``top_cancel_result_cycle``, ``top2_cancel_result_cycle``
     - One flush per trial, from 9 cycles before to 13 cycles after the
       response to the walk's last read, failing unless every offset from
       -6 to 12 is reached, so that one trial meets the MSHR's result
       cycle. A cancelled walk must hand no access to the bus after cycle
       16. When the flush comes no later than that response, the next
       lookup of the page must read its guest leaf again.
   * - ``top_cancel_ad_pair``
     - A store walk that makes three exclusive pairs (access flag, A, D) is
       flushed at every second cycle across them. No access of a cancelled
       walk may reach the bus after cycle 16, and the bits in memory must
       match the exclusive writes answered EXOKAY, in the order access flag,
       A, D. The sweep must flush at least once while an exclusive read is
       open, after a read is answered but before its write, and while a
       write's response is open.
   * - ``top_cancel_timeout``, ``top2_cancel_timeout``
     - A flush swept across the expiry of a 300-cycle walk timeout on a
       stalled guest leaf. A walk that answers must raise ``COUNT4`` alone,
       a cancelled one exactly one of ``COUNT4`` and ``CANCEL_COUNT``, and
       ``IRQ_STATUS`` bit 4 must follow ``COUNT4``.
   * - ``top_perf_flush``
     - The walk-throughput load of ``top_perf_walk`` on every core but core
       0, whose tables lie in a physical range of their own. Core 0 misses
       on every port and is flushed 24 times while its table reads are in
       flight. The test prints ``PERF flush stop``, the cycles from each
       flush to the last address handshake in core 0's range, and fails
       above 16. ``CANCEL_COUNT`` must be non-zero and no more than the
       cancelled lookups, and a burst of fresh misses on core 0 must be
       answered.

The units have tests of their own for cancellation. Their guides give the
details (L1 TLB, Crossbar and L2 slices, Walker, section Verification).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - Stimulus and checks
   * - ``l1_flush_hit``, ``l1_flush_miss``, ``l1_flush_replay``,
       ``l1_flush_kill``, ``l1_flush_masks``, ``l1_flush_random`` and their
       ``_itlb`` forms
     - A flush at every cycle offset from a hit, a miss across its notice
       and fill, and a replay, with the ID reused in the flush cycle and the
       next, flushes in the notice, fill and late fill kill cycles, masks and
       random traffic. The orphan vector's rise and fall and the freeing of
       an orphaned entry on its answer are checked cycle by cycle.
   * - ``l2slice_cancel_s2``, ``l2slice_cancel_waiter``,
       ``l2slice_cancel_withdraw``, ``l2slice_cancel_walk``,
       ``l2slice_cancel_park``, ``l2slice_cancel_offset``,
       ``l2slice_cancel_refetch``, ``l2slice_cancel_random``
     - Dead lookups at S2, dead waiters beside live ones and after a fault
       of another class, a withdrawn walk request, a cancelled walk answered
       with every kind of result, a full park queue with dead entries, the
       orphan bit reaching the slice around the walk result, and a live miss
       of the key in each of the 10 cycles around a cancel.
   * - ``walk_cancel_phases``, ``walk_cancel_cross``, ``walk_cancel_timeout``,
       ``walk_cancel_all``, ``walk_cancel_orphan``, ``walk2_cancel_phases``,
       ``walk2_cancel_all``
     - A cancel in every phase of a walk context, a cancel crossing the
       result, a cancel with a timeout expiry, every context cancelled at
       once (``PERF walk_cancel_stop_cycles``, target 13) and a cancel with
       the read port stalled.
   * - ``csr_cancel_count``, ``csr_cancel_count_2c``, ``ras_*``
     - ``CANCEL_COUNT`` counting, saturation and the subtract on write with
       walker pulses from 4 cycles before to 4 after the write, with no
       interrupt and no log entry.

Seed sweeps
-----------

``scripts/seed_sweep.sh`` runs chosen top-level tests on more seeds, outside
CI. You give it the number of seeds, the first seed and optionally the test
names, and it runs each test with ``+seed`` and the Verilator seed replaced,
and with ``+cycles`` replaced by ``PST_SWEEP_CYCLES`` when that is set. It
builds through ``scripts/run_tests.sh`` in ``PST_TEST_DIR`` when a testbench
is not yet built there, runs ``PST_JOBS`` simulations at once and lists every
failing run with its command line. For example,
``PST_TEST_DIR=/tmp/sweep PST_SWEEP_CYCLES=40000 scripts/seed_sweep.sh 10 1001``
runs the randomized and race tests of its default list on seeds 1001 to 1010.

The RTL before the no-fill rule on the L2 tag passed 1,103 sweep runs on
seeds from 3001, every one with the Verilator seed equal to ``+seed``:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Test
     - Runs
     - Length
   * - ``top2_random``, ``top2_random_b``, ``top2_random_c``
     - 154 each
     - 40,000 cycles (20,000 for the first four seeds), 1,574 to 27,992
       answers per run
   * - ``top2_race_global``, ``top2_l2_fill_window``
     - 152 each
     - the test's own length
   * - ``top_race_global``, ``top_sdn_mid_walk``, ``top_inv_storm``
     - 105 each
     - the test's own length
   * - ``top2_wc_inv_sweep``
     - 22
     - the test's own length

The full-size random tests, ``top2_random_d`` and the other tests of the
default list were not swept. Neither sweep has been repeated on the RTL with
the no-fill rule.

A second sweep ran the same RTL on seeds from 7001, which no earlier run had
used, again with the Verilator seed equal to ``+seed``. Every run passed:

.. list-table::
   :header-rows: 1
   :widths: 30 16 14 40

   * - Test
     - Seeds
     - Runs
     - Length
   * - ``top2_random``
     - 7001 to 7102
     - 102
     - 40,000 cycles, 6,289 to 21,785 answers per run
   * - ``top2_race_global``, ``top2_l2_fill_window``
     - 7001 to 7152
     - 152 each
     - the test's own length
   * - ``top2_wc_inv_sweep``
     - 7001 to 7008
     - 8
     - the test's own length
   * - ``top_race_global``, ``top_sdn_mid_walk``, ``top_inv_storm``
     - 7001 to 7048
     - 48 each
     - the test's own length
   * - ``top_sdn_ctx_switch``
     - 7001 to 7018
     - 18
     - the test's own length

That is 576 runs. They were started in batches of one or two simulations at
once, each batch in its own ``PST_TEST_DIR`` with links to the two
testbenches already built, for example:

.. code-block:: sh

   PST_TEST_DIR=build/two3 PST_JOBS=1 PST_SWEEP_CYCLES=40000 \
     scripts/seed_sweep.sh 100 7003 top2_random
   PST_TEST_DIR=build/two2 PST_JOBS=1 \
     scripts/seed_sweep.sh 150 7003 top2_race_global top2_l2_fill_window
   PST_TEST_DIR=build/full2 PST_JOBS=1 \
     scripts/seed_sweep.sh 45 7004 top_race_global top_sdn_mid_walk top_inv_storm

The other batches gave ``COUNT FIRST_SEED`` as ``2 7001`` for the four
two-core tests (with ``PST_SWEEP_CYCLES=40000``), ``3 7001`` for the four
full-size tests, ``15 7004`` for ``top_sdn_ctx_switch`` and ``6 7003`` for
``top2_wc_inv_sweep`` (with ``PST_JOBS=2``). The sweep
again left out the full-size random tests, ``top2_random_b`` to
``top2_random_d``, ``top_s2_ipa_table`` and ``top_s2_ipa_block``, and it ran
``top2_wc_inv_sweep`` and ``top_sdn_ctx_switch`` on far fewer seeds than the
other tests because their runs are the longest of the list.

To look at a failing run, you can add ``+trace_from=N`` and ``+trace_to=M`` to
its command line. The top-level scoreboard then prints every accepted lookup
with its context, every response and every invalidation accepted or
completed in scoreboard cycles ``N`` to ``M``, with the simulation time.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - ``c_l1_hit_port<n>``
     - Lookup port ``n`` answers a lookup with a translation two cycles after
       accepting it, with the same ID. Ports 6 to 23 exist in the full-size
       build only.
   * - ``c_miss_merge``
     - A lookup that got no answer two cycles after acceptance matches the
       page and context of a miss request that its TLB had already sent and
       that has had no fill yet, and the TLB sends no new request for that
       page in that cycle.
   * - ``c_fill_epoch_drop``
     - A TLB receives a translation fill whose epoch differs from the
       shootdown unit's epoch, and then sends a miss request with the same
       miss-queue ID and page within 64 cycles.
   * - ``c_status_*``, ``c_size_*``, ``c_cause_*``
     - Any lookup port returns that status, that page size with a
       translation, or that cause with a fault or error.
   * - ``c_fault_stage2``, ``c_fault_table``
     - Any lookup port returns a fault of stage 2, or a fault on a table
       access.
   * - ``c_inv_*``
     - The shootdown broadcast carries a descriptor of that type.
   * - ``c_batch_multi``
     - A batch starts with more than one descriptor.
   * - ``c_batch_eight``
     - A batch of eight descriptors, one from every core of the full-size
       build, is broadcast.
   * - ``c_old_fill_gate``
     - An accepted invalidation waits outside any batch while a unit reports
       an old fill, so the next batch is held back.
   * - ``c_excl_exokay``, ``c_excl_okay``
     - An exclusive write is answered EXOKAY, or OKAY (exclusivity lost).
   * - ``c_read_slverr``, ``c_read_decerr``
     - A read response carries SLVERR or DECERR.
   * - ``c_walk_timeout``
     - The walker returns an error with the timeout cause to a slice.
   * - ``c_apb_error``
     - An APB transfer completes with PSLVERR.
   * - ``c_err_irq``
     - The error interrupt rises.
   * - ``c_reset_mid_traffic``
     - Reset is asserted while a lookup or an invalidation is outstanding.
   * - ``c_flush_kill_s2``, ``c_flush_replay``
     - A flush kills a lookup in L1 stage 2, or a replay.
   * - ``c_flush_slot_wait``, ``c_flush_slot_answer``,
       ``c_flush_slot_replay``, ``c_flush_slot_in_flight``,
       ``c_flush_slot_sent``
     - A flush frees a pending slot in that state.
   * - ``c_cancel_merge_cores``
     - A flush cancels a lookup whose miss is merged with a lookup of
       another core.
   * - ``c_cancel_park_full``
     - A flush arrives while a slice's park queue is full.
   * - ``c_cancel_orphan_at_result``
     - An orphan bit reaches a slice in the cycle its MSHR takes the walk
       result.
   * - ``c_cancel_live_miss_s3``
     - A live miss reaches S3 with the key of a cancelling MSHR.
   * - ``c_cancel_withdraw``
     - A slice withdraws a walk request.
   * - ``c_cancel_walk_update_wait``, ``c_cancel_walk_expired``
     - A cancel reaches a walk context that waits for an update, or one that
       has expired.
   * - ``c_cancel_walk_result``
     - A cancel crosses a walk result.
   * - ``c_lookup_after_reset``, ``c_inv_after_reset``
     - A lookup or an invalidation is accepted at the end of the first cycle
       after reset ends, which is the second rising edge of ``clk`` with
       ``rst_n`` high. The ready flops leave reset at the first one.

Note that ``c_miss_merge`` and ``c_fill_epoch_drop`` are inferred from port
traffic. ``c_miss_merge`` sees a lookup that joins a request already sent. Two
lookups that miss on one page in the same cycle, as in the ``top_merge_*``
tests, merge before any request leaves, and no cover point shows that case
yet. A request that is re-sent after failing its check against a fill also
carries the same page, so ``c_fill_epoch_drop`` additionally requires the fill
to be older than the current epoch.

Coverage measurement
--------------------

``make ci`` runs the tests once, built with ``--coverage-line
--coverage-user --coverage-expr`` (``PST_COVERAGE=1``), except the full-size
top-level build, which counts cover points only (``--coverage-user``), because
its line and expression instrumentation takes about 30 processor-minutes to
compile. Its tests therefore add to the cover points but not to the line,
branch and expression figures. ``make coverage``
(``scripts/coverage.sh``) then merges the data of the passing tests with
``verilator_coverage``. Run alone, ``make coverage`` runs the tests itself
first. A failing test contributes nothing. The report covers ``rtl/*.v``
only. Testbench code, checkers and the include files are left out. The run
fails when a build or a test fails (tests listed in ``dv/known_failures.txt``
are reported but do not fail it), when its test run does not hold exactly the
selected tests, when a file of ``rtl/pst_full.f`` has no coverage data, when
the total line or branch coverage is under 90%, or when a cover point is
unhit. Expression coverage is reported per file but is not a pass condition.
You can pass a name filter to measure a subset, for example
``scripts/coverage.sh top2_``. A subset will normally leave cover points
unhit.

Verilator counts a point for every statement block, every ``if`` and its
``else`` (also when the ``else`` is implicit), every ``else if`` arm, both
arms of a ``?:`` inside a procedural block, and every ``case`` item including
``default``. Expression points cover the terms of each condition and of each
continuous assignment that holds an operator. Points from all instances,
parameter sets and tests are added up by source position.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Metric
     - Definition
   * - Line
     - A source line that lies in the span of at least one point. It is
       covered when every point spanning it was hit at least once.
   * - Branch
     - Every ``if``, ``else`` and ``else if`` arm, every ``?:`` arm in
       procedural code and every ``case`` item, that is every point except a
       plain statement block. It is covered when it was taken at least once.
   * - Expression
     - Every term combination that Verilator instruments in a condition or a
       continuous assignment. It is covered when it was seen at least once.

A continuous assignment without an operator carries no expression point.
Those are measured only by toggle coverage (``PST_COVERAGE_TOGGLE=1``), which
CI does not run. Code in a generate branch that no built parameter set
elaborates has no points at all.

Exclusions are listed in ``dv/coverage_waivers.txt``, each with the file, the
lines or a pattern, and a reason. An excluded point leaves both the hit count
and the total. The list holds one exclusion, the ``default`` arm of the phase
case in ``rtl/pst_walk_ctl.v``, which no phase value reaches.

Results
-------

The figures below come from a ``.ci/run`` of an earlier tree on eight cores,
over its 161 tests, all of which passed. That run came before the
unreachable walker control logic was removed, before the fill-window join
and before the three-cycle walk-cache lookup, and the table has not been
measured again file by file. This tree holds more tests, one of them a
listed known failure. The totals and lowest files of a later CI run on the
RTL of this tree (eight cores, ``PST_JOBS=4``) are given in Known issues and
check results, section Check results. The arbiter tests (``rr_arb_*``) were
added after that run, and their coverage has not been measured.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - File
     - Lines
     - Branches
     - Expressions
   * - ``rtl/pst_adupd.v``
     - 123/124 (99.2%)
     - 57/58 (98.3%)
     - 78/80 (97.5%)
   * - ``rtl/pst_axi.v``
     - 123/123 (100%)
     - 58/58 (100%)
     - 120/120 (100%)
   * - ``rtl/pst_csr.v``
     - 130/130 (100%)
     - 125/125 (100%)
     - 459/459 (100%)
   * - ``rtl/pst_l1_array.v``
     - 118/119 (99.2%)
     - 33/34 (97.1%)
     - 102/102 (100%)
   * - ``rtl/pst_l1_errcnt.v``
     - 16/16 (100%)
     - 10/10 (100%)
     - 6/6 (100%)
   * - ``rtl/pst_l1_missq.v``
     - 80/80 (100%)
     - 30/30 (100%)
     - 43/44 (97.7%)
   * - ``rtl/pst_l1_slots.v``
     - 214/214 (100%)
     - 83/83 (100%)
     - 100/103 (97.1%)
   * - ``rtl/pst_l1tlb.v``
     - 188/188 (100%)
     - 43/43 (100%)
     - 95/96 (99.0%)
   * - ``rtl/pst_l2_check.v``
     - 15/15 (100%)
     - 3/3 (100%)
     - 16/16 (100%)
   * - ``rtl/pst_l2_inv.v``
     - 98/98 (100%)
     - 48/48 (100%)
     - 75/75 (100%)
   * - ``rtl/pst_l2_mshr.v``
     - 169/170 (99.4%)
     - 74/75 (98.7%)
     - 141/142 (99.3%)
   * - ``rtl/pst_l2slice.v``
     - 227/230 (98.7%)
     - 92/96 (95.8%)
     - 219/231 (94.8%)
   * - ``rtl/pst_pwc.v``
     - 116/117 (99.1%)
     - 50/51 (98.0%)
     - 95/95 (100%)
   * - ``rtl/pst_pwc_store.v``
     - 65/65 (100%)
     - 23/23 (100%)
     - 40/40 (100%)
   * - ``rtl/pst_ras.v``
     - 84/84 (100%)
     - 23/23 (100%)
     - 37/39 (94.9%)
   * - ``rtl/pst_rr_arb.v``
     - 20/20 (100%)
     - 11/11 (100%)
     - 4/4 (100%)
   * - ``rtl/pst_sdn.v``
     - 92/92 (100%)
     - 40/40 (100%)
     - 117/117 (100%)
   * - ``rtl/pst_sram_1p.v``
     - 4/4 (100%)
     - 4/4 (100%)
     - none
   * - ``rtl/pst_top.v``
     - 2/2 (100%)
     - 4/4 (100%)
     - 4/4 (100%)
   * - ``rtl/pst_walk.v``
     - 135/135 (100%)
     - 41/41 (100%)
     - 5/5 (100%)
   * - ``rtl/pst_walk_arb.v``
     - 6/6 (100%)
     - 5/5 (100%)
     - 27/27 (100%)
   * - ``rtl/pst_walk_chk.v``
     - 50/50 (100%)
     - 19/19 (100%)
     - 55/55 (100%)
   * - ``rtl/pst_walk_ctl.v``
     - 253/255 (99.2%)
     - 111/113 (98.2%)
     - 305/322 (94.7%)
   * - ``rtl/pst_walk_out.v``
     - 51/51 (100%)
     - 6/6 (100%)
     - 44/44 (100%)
   * - ``rtl/pst_walk_step.v``
     - 307/307 (100%)
     - 76/76 (100%)
     - 123/124 (99.2%)
   * - ``rtl/pst_xbar.v``
     - 174/175 (99.4%)
     - 55/56 (98.2%)
     - 64/64 (100%)
   * - Total
     - 2860/2870 (99.7%)
     - 1124/1135 (99.0%)
     - 2374/2414 (98.3%)

Every file is above the 90% aim. The lowest expression figure is that of
``rtl/pst_walk_ctl.v`` (94.7%). Of its 17 unhit points, 2 need a walk of over
1,048,575 cycles, 8 need a read and an update answer for one context in one
cycle, and 1 is reached only at eight walkers by a case the two-walker build
cannot make. The other 6 lay in control logic that no input reaches, which
was removed after this run (Design review, row 34). Known issues and
check results, section Verification, lists 11 unhit points of the three
kinds above.

All 65 cover points were hit, ``c_old_fill_gate`` among them (27 times).

Formal proofs
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Property
     - Proof and checker
     - Depth
   * - The shootdown unit completes every command exactly once, gates old
       fills and advances the epoch once per batch
     - ``formal/sdn``, ``pst_sdn_sva``
     - unbounded (abc pdr)
   * - No fill from a walk older than a covering invalidation is written once
       the descriptor has been broadcast, on ``pst_sdn`` with abstract
       walker, slice, crossbar and L1 agents
     - ``formal/nostale``, ``pst_nostale_sva`` in every top-level test
     - unbounded (abc pdr)
   * - No walk result comes without a waiting request, and every accepted
       request gets at most one result, on ``pst_walk`` with two walk
       contexts and one or two slices
     - ``formal/walk`` (tasks ``owned_one``, ``once_one``, ``owned_two``,
       ``once_two``), ``pst_walk_once_sva`` in the walker and top-level tests
     - unbounded (k-induction, depth 8)
   * - Every accepted walk request is answered within ``WALK_TIMEOUT +
       T_end`` cycles (twice that after a descriptor that stales the walk),
       at a walk limit of 16
     - ``formal/walk`` (tasks ``bound_one``, ``bound_two``),
       ``pst_walk_once_sva``
     - unbounded (k-induction, depth 8)
   * - Every request the crossbar takes reaches the slice its hash selects
       once, in the next cycle, with its whole payload, and at most one per
       slice per cycle, on ``pst_xbar`` with two cores and two slices
     - ``formal/xbar`` (task deliver), ``pst_xbar_once_sva``
     - unbounded (k-induction, depth 4)
   * - A slice input queue never holds more than ``SLICE_INQ_DEPTH``
       requests, and every other TLB passes a waiting request at most once
     - ``formal/xbar`` (task credit)
     - unbounded (abc pdr)
   * - A waiting request is taken within 13 cycles, assuming the slice frees
       an input-queue entry at least once every 3 cycles while it holds one
     - ``formal/xbar`` (task fair)
     - unbounded (abc pdr)
   * - Each return notice comes from a waiting return, a slice's returns
       arrive in the order announced, a cancelled return gives no fill, a
       notice follows within 8 cycles and no credit is returned twice
     - ``formal/xbar`` (task order), ``pst_xbar_once_sva``
     - unbounded (abc pdr)
   * - Each fill carries the record the slice gave for that TLB and ID
     - ``formal/xbar`` (task record)
     - unbounded (abc pdr)
   * - One open MSHR per key, no waiter on a free MSHR and one walk at a time
       per MSHR, on ``pst_l2_mshr`` with two MSHRs, two waiters and two park
       slots
     - ``formal/mshr`` (task own), ``pst_l2_mshr_sva``
     - unbounded (abc pdr)
   * - Every request is answered once and held in exactly one place until
       then, and a parked request is kept whole
     - ``formal/mshr`` (task once), ``pst_l2_mshr_sva``
     - unbounded (k-induction, depth 12)
   * - A waiter gets only its own page's result, and a fault reaches only the
       waiters of the walk's access type and privilege
     - ``formal/mshr`` (task page)
     - unbounded (k-induction, depth 6)
   * - An MSHR walks within 7 cycles, holds a fault within 7 and a
       translation within 13, walks at most twice, is busy at most ``M``
       (37) cycles and answers every miss it takes within ``M``, with a
       walker that takes a request within 2 cycles and answers within 2
     - ``formal/mshr`` (task bound), ``pst_l2_mshr_sva``
     - unbounded (k-induction, depth 5, with abc pdr beside it)

The crossbar and MSHR proofs vary only a few bits of each key, ID and record
(for example VPN bit 0 for the crossbar's slice choice, and one bit each of
the VMID, the VPN, the source and the ID for the MSHRs), because the units move
the other bits without deciding on them. The
8-cycle return bound and the 13-cycle request bound are derived from the
rules in Crossbar and L2 slices, section Crossbar, because the specification
gives only the round-robin order.

Mutation table
--------------

The mutation table ``dv/mutants.tsv`` holds deliberate test bugs. Each row is
a one-line fault in one RTL file, given as the line's old text, its new text
and the test that must catch it. ``scripts/mutants.py run`` applies a row to a
copy of ``rtl/``, ``dv/`` and ``formal/``, never to the product, builds the
copy and runs the named test on it. The row is killed when the test fails, by
a check, an assertion or the testbench's cycle watchdog. A build error or a
wall-clock time-out is no kill. Each named test must first pass on an
unmutated copy, or its rows count for nothing.

Rows 1 to 30 were drawn once with ``shuf`` (seed 20261220), half in control
logic. Rows 31 to 77 (row 37 has since been taken out) were placed with
``scripts/mutants.py place``, each on a chosen line where a slip is likely
(a compare, a handshake term, an age or epoch test, a counter bound or a
reset value), so that every RTL file with control
logic has at least two rows and ``pst_l2_mshr.v``, ``pst_walk_ctl.v``,
``pst_l1_missq.v``, ``pst_l1_slots.v`` and ``pst_sdn.v`` at least four.
``pst_top.v`` holds only wiring and has none. A section line in the table
separates the placed rows from the drawn ones, and every new text comes from
the script's fixed operator list. The table was committed before any row ran,
a row leaves it only if it does not build or its line is gone, and later draws
only add rows.

The test of a row is either a test name from a ``tests.txt`` file or a
SymbiYosys proof, written ``formal:<folder>/<file>.sby`` with an optional
``:<task>``. A proof that fails kills the row and a proof that passes lets it
survive. An error, an undecided proof or a time-out is neither, and the run
reports it as ``proof-error``, ``proof-unknown`` or ``timeout``. The witness
converter of the installed SymbiYosys can stop with an error after an engine
has found a counterexample, as it did after ``abc pdr`` failed row 76 in the
``bound`` task of ``formal/mshr/pst_mshr.sby`` while that task ran ``abc pdr``
alone. When the log shows that the engine failed the property, the script
counts that verdict and says so in its output.

A row that survives gets a stronger test, a new test case, an equivalence
proof under ``dv/eqy/`` (``row<id>.eqy`` for eqy, ``row<id>.sby`` for a
SymbiYosys miter), or a waiver with its reason in
``dv/mutants_survivors.txt``. At most two rows may be waived, and none is
waived now.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Rows
   * - ``make mutants``
     - Rows 1 to 30, the drawn rows, in CI (``MUTANTS_CI_ROWS`` in the
       ``Makefile``)
   * - ``make mutants-all``
     - The whole table, outside CI

You can also run chosen rows with ``scripts/mutants.py run --rows 31-67``,
and select further with ``--origin placed``, ``--unit l2slice`` and
``--jobs``. Each run writes ``build/mutants/results.tsv`` with the status and
the processor seconds of every row and baseline, and prints the total.

Placed rows
~~~~~~~~~~~

The verdicts below are those of the run of rows 31 to 77 on this tree's RTL
given under Processor time, which were the same as in the earlier run on the
tree before the clear of every matching L2 way and the no-fill rule on the
L2 tag. Row 48 was run again alone with its new test. The first check that
failed is named for each killed row where the earlier run recorded it.

.. list-table::
   :header-rows: 1
   :widths: 6 18 22 54

   * - Row
     - File
     - Test
     - Result
   * - 31
     - ``pst_l2_mshr.v``
     - ``l2slice_starve``
     - Killed, ``a_park_reserves`` of ``pst_l2slice_sva``
   * - 32
     - ``pst_l2_mshr.v``
     - ``l2slice_random``
     - Killed, ``a_replay_open`` of ``pst_l2_mshr_sva``
   * - 33
     - ``pst_l2_mshr.v``
     - ``l2slice_random``
     - Killed, ``a_waiter_count`` of ``pst_l2slice_sva``
   * - 34
     - ``pst_l2_mshr.v``
     - ``l2slice_random``
     - Killed, ``a_open_held`` of ``pst_l2_mshr_sva``
   * - 35
     - ``pst_walk_ctl.v``
     - ``walk_modes``
     - Killed, ``a_rd_one`` of ``pst_walk_sva``
   * - 36
     - ``pst_walk_ctl.v``
     - ``walk_timeout``
     - Killed, ``a_once_bound`` of ``pst_walk_once_sva``
   * - 37
     - ``pst_walk_ctl.v``
     - ``walk_random_s1``
     - Left the table: its line (the S1WAIT answer compare) was removed with
       the unreachable walker control logic. It was killed before, by a
       wrong fault record at cycle 13
   * - 38
     - ``pst_walk_ctl.v``
     - ``walk_stale_timeout`` (written for this row)
     - Killed, a second result for an MSHR that no longer waits, at cycle 812.
       It survived ``walk_stale_ends_s1``, where no stale walk ends in an
       error
   * - 39
     - ``pst_l1_missq.v``
     - ``l1tlb_dtlb_random``
     - Killed, a lookup open for 3,000 cycles at cycle 3,007
   * - 40
     - ``pst_l1_missq.v``
     - ``l1tlb_dtlb_random``
     - Killed, wrong translation at cycle 81
   * - 41
     - ``pst_l1_missq.v``
     - ``l1tlb_dtlb_random``
     - Killed, a miss-queue ID reused while open at cycle 22
   * - 42
     - ``pst_l1_missq.v``
     - ``l1tlb_dtlb_random``
     - Killed, ``a_mreq_hold`` of ``pst_l1tlb_sva``
   * - 43
     - ``pst_l1_slots.v``
     - ``l1tlb_dtlb_random``
     - Killed, wrong translation at cycle 24
   * - 44
     - ``pst_l1_slots.v``
     - ``l1tlb_dtlb_random``
     - Killed, ready low in the first cycle after reset
   * - 45
     - ``pst_l1_slots.v``
     - ``l1tlb_dtlb_random``
     - Killed, a fill answer not sent in the cycle after the fill (cycle 19)
   * - 46
     - ``pst_sdn.v``
     - ``sdn_directed``
     - Killed, ``a_done_bound`` of ``pst_sdn_sva`` (command older than 48
       cycles)
   * - 47
     - ``pst_sdn.v``
     - ``sdn_directed``
     - Killed, ``a_epoch_advance`` of ``pst_sdn_sva``
   * - 48
     - ``pst_rr_arb.v``
     - ``rr_arb_random`` (written for this row)
     - Killed by ``rr_arb_random`` in 8 processor-seconds, with its baseline
       passing (``scripts/mutants.py run --rows 48 --jobs 1``). The row
       makes the arbiter fixed-priority. It survived ``l2slice_starve``, its
       test in the run of rows 31 to 77, and was waived until the arbiter
       testbench was written
   * - 49
     - ``pst_rr_arb.v``
     - ``l2slice_random``
     - Killed, ``a_walk_unique`` of ``pst_l2slice_sva``
   * - 50
     - ``pst_walk_arb.v``
     - ``walk_modes``
     - Killed, an error result where a translation was expected, at cycle 14
   * - 51
     - ``pst_walk_arb.v``
     - ``walk_modes``
     - Killed, the testbench's cycle watchdog
   * - 52
     - ``pst_l1_errcnt.v``
     - ``l1tlb_dtlb_errcount``
     - Killed, 2,015 corrupt entries counted against 7 at cycle 204
   * - 53
     - ``pst_l1_errcnt.v``
     - ``l1tlb_dtlb_errcount``
     - Killed, ``a_ras_count`` of ``pst_l1tlb_sva``
   * - 54
     - ``pst_l2_check.v``
     - ``l2slice_shared_root`` (written for this row)
     - Killed, wrong translation at cycle 294. It survived ``l2slice_random``,
       where every context has its own root
   * - 55
     - ``pst_l2_check.v``
     - ``l2slice_random``
     - Killed, the random run reaches no hit (cycle 30,086). The row forces
       the hit check to fail, because the check itself moved into the
       shared permission function, where row 77 mutates it
   * - 56
     - ``pst_walk_chk.v``
     - ``walk_modes``
     - Killed, wrong status at cycle 80
   * - 57
     - ``pst_walk_chk.v``
     - ``walk_faults``
     - Survived, proved equivalent by ``dv/eqy/row57.eqy``
   * - 58
     - ``pst_walk_out.v``
     - ``walk_batch_epoch`` (written for this row)
     - Killed, a result with the next epoch during a batch, at cycle 76. It
       survived ``walk_stale_global`` and ``walk_random_s1``, whose batches
       rarely span a result
   * - 59
     - ``pst_walk_out.v``
     - ``walk_modes``
     - Killed, more than one result in a cycle at cycle 221
   * - 60
     - ``pst_pwc_store.v``
     - ``pwc_s1``
     - Killed, an unexpected error event at cycle 82
   * - 61
     - ``pst_l1tlb.v``
     - ``l1tlb_dtlb_random``
     - Killed, a lookup open for 3,000 cycles at cycle 3,007
   * - 62
     - ``pst_adupd.v``
     - ``axi_adupd_s1``
     - Killed, the testbench's drain watchdog at cycle 40,001
   * - 63
     - ``pst_ras.v``
     - ``ras_s1``
     - Killed, wrong ``IRQ_STATUS`` at cycle 2
   * - 64
     - ``pst_l2_inv.v``
     - ``l2slice_sweep``
     - Killed, stale translation at cycle 3,013
   * - 65
     - ``pst_pwc.v``
     - ``pwc_s1``
     - Killed, live entries disagree with the arrays at cycle 76
   * - 66
     - ``pst_sram_1p.v``
     - ``l2slice_random``
     - Killed, a hit on a splintered entry at cycle 195
   * - 67
     - ``pst_sram_1p.v``
     - ``l2slice_random``
     - Killed, a hit on a splintered entry at cycle 176
   * - 68
     - ``pst_walk_out.v``
     - ``formal:walk/pst_walk.sby:bound_one``
     - Killed, invariant ``a_walk_held`` at step 17 (dropped result)
   * - 69
     - ``pst_walk_ctl.v``
     - ``formal:walk/pst_walk.sby:once_one``
     - Killed, ``a_walk_once`` at step 24 (duplicated result)
   * - 70
     - ``pst_walk_ctl.v``
     - ``formal:walk/pst_walk.sby:bound_one``
     - Killed, invariant ``a_walk_late`` at step 52 (result held forever)
   * - 71
     - ``pst_l2_mshr.v``
     - ``l2slice_starve``
     - Killed, ``a_open_held`` of ``pst_l2_mshr_sva`` at cycle 175
   * - 72
     - ``pst_l2_mshr.v``
     - ``l2slice_starve``
     - Killed, ``a_held_once`` of ``pst_l2_mshr_sva`` at cycle 1,675
   * - 73
     - ``pst_l2_mshr.v``
     - ``l2slice_starve``
     - Killed, ``a_park_bound`` of ``pst_l2slice_sva`` at cycle 79,195
   * - 74
     - ``pst_l2_mshr.v``
     - ``formal:mshr/pst_mshr.sby:once``
     - Killed (waiter not set, dropped answer)
   * - 75
     - ``pst_l2_mshr.v``
     - ``formal:mshr/pst_mshr.sby:once``
     - Killed (forward request held on, duplicated answer)
   * - 76
     - ``pst_l2_mshr.v``
     - ``formal:mshr/pst_mshr.sby:bound``
     - Killed. In the run of rows 31 to 77, when the ``bound`` task ran
       ``abc pdr`` alone, the engine failed the bound at frame 15 (the MSHR
       never requests its walk and the answer is held forever). The task
       now runs k-induction beside ``abc pdr``. The CI run of this tree's
       RTL also kills the row, but which engine failed it there was not
       recorded
   * - 77
     - ``pst_access.vh``
     - ``l2slice_random``
     - Killed, a hit returned although the request fails its permission check
       (cycle 882)

Rows 68 to 70 and 74 to 76 are the dropped, duplicated and held results
that the walker and MSHR proofs must catch, and each names the task that
runs it. A test that names a proof file without a task runs every task of
the file and is killed if any fails.

Processor time
~~~~~~~~~~~~~~

The figures below were measured with a warm shared ccache on a loaded machine,
with the processor time of every build, simulation and proof charged to its
row or baseline.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Rows
     - Processor time
     - Command
   * - 1 to 30, with 15 baselines and the proofs of rows 16 and 28, on a
       tree before the unreachable walker control logic was removed, before
       the fill-window join and before the three-cycle walk-cache lookup
     - 25.4 minutes (rows 15.6, baselines 4.9, proofs 4.9)
     - ``scripts/mutants.py run --rows 1-30 --jobs 2``
   * - 31 to 77, with 19 baselines and the proof of row 57, on the tree
       before the clear of every matching L2 way and the no-fill rule on
       the L2 tag
     - 25.9 minutes (rows 17.6, baselines 7.4, proof 0.8): 44 killed, row
       57 proved equivalent, row 48 survived ``l2slice_starve`` (waived at
       the time)
     - ``scripts/mutants.py run --rows 31-77 --jobs 3``
   * - 31 to 77, with 19 baselines and the proof of row 57, on this tree's
       RTL before the arbiter testbench, beside a layout and a synthesis run
     - 86.7 minutes (rows 54.4, baselines 30.4, proof 2.0): 44 killed, row
       57 proved equivalent, row 48 survived ``l2slice_starve``
     - ``scripts/mutants.py run --rows 31-77 --jobs 2``
   * - 48 with ``rr_arb_random``, on this tree
     - 8 seconds for the row, which was killed. The baseline passed
     - ``scripts/mutants.py run --rows 48 --jobs 1``

By the first two runs the whole table costs at most 51.3 processor-minutes,
less where the two halves share a baseline. That sum predates the move of
row 48 to ``rr_arb_random``, and ``make mutants-all`` was not timed as one
run.
The placed rows cost 1 to 86 processor-seconds each, apart from the two
walker rows of 101 and 141 seconds and row 57 (162 seconds with its proof).
CI runs rows 1 to 30. Rows 68 to 76 ran in CI until a two-core run of
``make mutants`` with them took 75.0 processor-minutes (baselines 22.2, rows
42.8 and equivalence proofs 10.0), because their baselines repeat the walker
and MSHR proofs of ``make formal``. They now run in ``make mutants-all``.

Answer time, stalled memory and error counts
--------------------------------------------

Every top-level test runs with the answer-time monitor
(``dv/tb/pst_tb_bound.svh``). It records each accepted lookup by port and
ID, and fails the test when a lookup is answered later than the bound of the
specification (section Answer time) or is still open when the test ends. The
bound is ``T_L1 + R_L1 * T_L2`` with the fetch or data value of ``T_L1``,
computed from the ``WALK_TIMEOUT`` value in force while the lookup is open.
Each invalidation command that is in progress at acceptance or accepted while
the lookup is open adds one ``T_walk`` to every walk counted in ``W`` and one
L2 request to ``R_L1``. Every L1 entry that the injectors have corrupted since
the last reset also adds one L2 request to ``R_L1``, because the monitor
cannot see which of them are cleared under the lookup. For a data lookup,
each of those invalidations and corrupt entries also adds ``9 * T_L2`` to
``T_L1``, one free-entry round of the DTLB miss queue. No bound applies while
``WALK_TIMEOUT`` is 0. The plusarg ``+no_bound_check`` turns the checks off
and keeps the report.

The bound is loose. With the full build and ``WALK_TIMEOUT`` at 1,000,
``top_bound_stress`` printed ``T_L2`` as 170,724 cycles and the bound of a
data lookup as 12,292,333 cycles on earlier RTL. A later run, still before
the three-cycle walk-cache lookup, printed a data-lookup bound of
12,299,893 cycles, and its ``T_L2`` was not recorded. Neither figure has
been recorded from a run of this tree. Both bounds are longer than any test
run (at most 2,000,000 cycles), so the monitor can fail a test only on a
lookup that is still open at its end. A lookup that stays open for 100,000
cycles fails the test earlier, in the top-level testbench's stall check.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``top_bound_stress``
     - Every lookup port of every core misses the L2 for 12,000 cycles, on
       pages whose guest leaf is not present and on mapped pages (one in
       four with its leaf read 100 cycles slower), with 60-cycle memory,
       half of the address handshakes delayed and ``WALK_TIMEOUT`` at 1,000,
       which shortens the bound. One lookup per core is started a few
       cycles ahead of the others. The monitor checks every answer, and the
       worst answer time is printed as a ``PERF`` line. The plusargs
       ``+cycles`` and ``+walk_limit`` change the length and the limit. At
       1,000 cycles every walk of this test ends in ``TIMEOUT``.
   * - ``top_bound_stress_b``
     - The same with ``WALK_TIMEOUT`` at 2,000, at which most walks end in a
       translation or a fault and a few reach the limit.
   * - ``top_slow_read``
     - ``WALK_TIMEOUT`` at 0, and the guest leaf read behind one fetch and
       one load of core 0 held for 9,000 cycles. Both must be answered with
       their translation after the read, with no assertion failure, so no
       L1 checker may limit the answer time there.
   * - ``top_sdn_ctx_switch``
     - Core 0 switches between two PCIDs of one VMID by shadow writes and a
       commit, 32 times, with 200 lookups on its three ports, 40 on the other
       core and 30-cycle memory. In each switch the other core edits a page of
       the outgoing or the incoming context and issues an INVLPG or a PCID
       flush for it, accepted from three cycles before to four cycles after
       the commit's access phase. The reference model checks every
       response, and once both are done the edited page must give the new
       translation on the other core and, for the incoming context, on core
       0. The test fails unless some commands were accepted before and after
       the commit cycle and each of the four cases (INVLPG or PCID flush, of
       the outgoing or the incoming context) was accepted in it at least
       once.
   * - ``top_axi_stall``
     - ``ARREADY`` and ``AWREADY`` are held low for twice the walk limit plus
       500 cycles with one walk per core waiting at the read address channel,
       and again once an update pair's exclusive read is out, so that its
       write waits. Each walk must end once with ``TIMEOUT`` within 200
       cycles of the limit, ``COUNT4`` must count each, a held address
       transfer must keep its valid and payload, the late responses must
       change nothing, and later walks of the same context and a lookup on
       every port must return the current translation.
   * - ``top_ras_count``
     - Single-bit flips in chosen entries: several DTLB and ITLB entries of
       every core found by one hit per TLB in one cycle, several 4 KiB L2
       entries of one set found by one read, and nested TLB entries found by
       four walks. ``COUNT0``, ``COUNT1`` and ``COUNT2`` must equal the number
       of corrupt entries. The cycle in which an L1 hit's errors set
       ``IRQ_STATUS`` is then measured on ``err_irq``, and one lookup per core
       finds four corrupt DTLB entries on consecutive cycles while ``COUNT0``
       is cleared and read between them. The read and the final value must
       follow the counting rule of the specification (section RAS). The
       injector skips an entry whose parity already fails, because a flipped
       page bit can make a corrupt entry carry the page of a later flip, and a
       second flip in it would cancel in the parity.

Interface rules
---------------

The ``top2_spec_*`` tests each check a group of rules of the interface
specification against its exact figure, for rules that the other top-level
tests reach only in passing or not at all. They run on the two-core build, and
``top_spec_reset``, ``top_spec_errlog``, ``top_spec_ras_sdn`` and
``top_spec_inv_wrap`` run the same tests on the full build. The reference
model checks every response as well.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks
   * - ``top2_spec_reset``
     - The TLBs and walk caches of a nested and a host context are warmed,
       every writable register is given a value other than its reset value,
       and an APB error sets the log, a counter and ``err_irq``. Eight
       mappings are then edited without an invalidation: guest leaves, one
       stage-2 leaf, and one guest and one host table pointer. Reset is
       asserted in the access phase of an APB write while walks, hits and
       invalidations are in flight. While ``rst_n`` is low every output that
       the specification (section Reset) names must be low. In the first
       cycle after reset every lookup and invalidation port must accept, and
       an APB read of ``ID`` started in that cycle must complete in two
       cycles. Every register must then read its reset value from the
       register map, the log and counters included, and every edited page
       must return its new translation on the fetch and data ports.
   * - ``top2_spec_bus_errors``
     - SLVERR or DECERR is returned on six accesses: the exclusive write of a
       guest A pair and of a stage-2 AF pair (injected once the exclusive
       read has been answered EXOKAY), the exclusive read of a host AF pair,
       and the walk reads of the stage-2 leaf of a guest table page, of a
       host table descriptor and of a guest root entry with stage 2 off. Each
       lookup must end in ``BUS_ERROR`` with the error record of the
       specification, ``COUNT3`` must rise by exactly one, the log must hold
       class 3, the walker as source and the descriptor address, and the bit
       of the failed pair must stay clear. Once the errors are removed, every
       page must translate and its bits must be set.
   * - ``top2_spec_pairs``
     - With every pair on one guest leaf lost, ``RETRY_LIMIT`` values of 0, 1
       and 3 must end in ``RETRY`` after exactly ``RETRY_LIMIT + 1``
       exclusive reads and writes. With a limit of 2 and two lost pairs, the
       third pair must succeed. An exclusive read answered OKAY must end in
       ``NO_EXCL`` after one exclusive read and no write. Each error must
       count once in ``COUNT5`` and log the descriptor address. A bus monitor
       checks every pair of the test, including loads and stores on every
       port with 30% of the pairs lost. The exclusive write must carry the ID
       and address of its exclusive read and may be presented only after
       that read was answered EXOKAY, and no read may use the ID until the
       write response.
   * - ``top2_spec_errlog``
     - Two reserved invalidation codes are sent, 8 from the last core with
       the address, PCID and VMID of a cached page, then 15 from core 0. Both
       must complete and count in ``COUNT7``. The log must hold the first,
       with the shootdown unit as source, the issuing core and the whole
       ``inv_req_addr``, and the second must set overflow. Neither may
       change anything, so lookups of the page on every port of both cores
       must still hit in cycle 2 without a memory read. The test also checks
       that a write of 0 to ``ERRLOG_CLEAR`` keeps the log, that an unmapped
       APB read logs its ``PADDR`` with core 0, that a walk timeout logs the
       page of the walk's VA, that writes answered with PSLVERR leave
       ``MODE``, ``GROOT_LO`` and ``PCID`` unchanged, and that a write of 0
       or of a reserved bit to ``COMMIT`` leaves the active context, which a
       write of 1 then replaces. A read with ``PPROT`` 111 and ``PSTRB`` 0
       and a write with ``PPROT`` 111 must complete without error. Finally
       every core sends a reserved command in the same cycle, and
       ``COUNT7`` must count each once while the log holds one of them, with
       its own core and address, and the overflow bit set.
   * - ``top2_spec_inv_wrap``
     - In each of twelve rounds one page is remapped, seven INVLPGs of
       another VMID complete, so the epoch wraps, and then the INVLPG of the
       page is sent. Meanwhile the fetch and data 0 ports look up the page
       and the data 1 ports walk 256 other pages with 40-cycle memory. After
       each ``inv_done`` a lookup on every port must return the new PA, and
       every INVLPG must complete within 48 cycles.
   * - ``top2_spec_timeout_restart``
     - With ``WALK_TIMEOUT`` at 1,000 and 4-cycle memory, a guest leaf is
       changed between the walk's read of it and its exclusive read, and the
       new attempt stalls. The ``TIMEOUT`` must come no earlier than 1,000
       cycles after acceptance and earlier than 1,000 cycles after the
       change, because a changed descriptor does not restart the count. A
       second walk is made stale by an INVLPG while a read is held for 400
       cycles, and its read again is held for 500 cycles. It must return its
       translation, which it can do within the limit only if the
       invalidation restarted the count.
   * - ``top2_spec_irq_timing``
     - With an APB error and a reserved command pending, each write of
       ``IRQ_ENABLE`` that changes the interrupt must move ``err_irq``
       exactly at the second clock edge after the access phase of the write,
       and an ``IRQ_STATUS`` write that clears the last enabled class exactly
       at the third edge, as the ``err_irq`` port description states.
   * - ``top2_spec_ras_sdn``
     - One page at a time is loaded into every ITLB, DTLB, the L2 and the
       nested TLB, and one bit is flipped in each of its entries. In the
       first round no invalidation follows, every lookup port reads the page
       12 times, and ``COUNT0``, ``COUNT1`` and ``COUNT2`` must each rise by
       exactly the number of corrupt entries. In the six later rounds the page
       is remapped and an INVLPG, a PCID flush or a stage-2 by-IPA
       invalidation is sent, with the lookups starting 0 to 10 cycles later,
       so that the invalidation clears some corrupt entries before a lookup
       finds them. Each counter may then rise by at most the number of
       corrupt entries, and after ``inv_done`` every port must return the new
       PA. The reference model checks that no translation is built from a
       corrupt entry.
   * - ``top2_spec_backpressure``
     - A fetch with ``lk_req_write`` set must translate a read-only
       executable page and fault with ``PERM_EXEC`` on a writable NX page.
       Then ``ARREADY``, ``AWREADY`` and ``WREADY`` are each high in one
       cycle in twenty at random, reads take 5 to 50 cycles and 20% of the
       pairs are lost, while every port sends 16 loads, stores or fetches to
       24 pages. Every lookup must translate, the pair monitor of
       ``top2_spec_pairs`` checks every pair, and the hold assertions of
       ``pst_top_sva`` check every held transfer.

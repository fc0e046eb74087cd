Walker
======

``pst_walk`` runs ``NUM_WALKERS`` page-table walks at once. Each walk context
holds one walk, and all contexts share one step engine. A context waits for
one thing at a time (a walk-cache answer, a memory read or an update), so the
waits of different contexts overlap while the shared logic serves one
context per cycle in each of its stages. The engine issues at most one S1WC
lookup, one stage-2 lookup, one memory read and one descriptor check per
cycle.

The unit is split into six files, with the control state of the contexts
apart from their data:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``rtl/pst_walk.v``
     - Request and attempt data of every context, broadcast match, the
       payloads of lookups, reads and updates, and the other instances
   * - ``rtl/pst_walk_ctl.v``
     - Phase of every context, the arbiters of the contended resources, the
       valid registers of lookups, reads and updates, update and fill flags,
       stale marking, cancel flags and timeout
   * - ``rtl/pst_walk_out.v``
     - Result, fill and error-event registers, epoch, ``inv_ack`` and
       ``old_fill``
   * - ``rtl/pst_walk_step.v``
     - The step engine: one event of one context per cycle
   * - ``rtl/pst_walk_chk.v``
     - Guest and host descriptor decode and checks
   * - ``rtl/pst_walk_arb.v``
     - Round-robin arbiter, one instance per contended resource

Ports
-----

The port list is fixed by the instance in ``pst_top``, and the timing of
each interface is given in Unit interfaces.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Interface
     - Ports
     - Peer
   * - Walk requests and results
     - ``wreq_valid``, ``wreq_ready``, ``wreq``, ``wrsp_valid``,
       ``wrsp_mshr``, ``wrsp_rec``
     - ``pst_l2slice``
   * - Walk cancellation
     - ``wcancel`` (``NUM_SLICES * MSHR_SLOTS`` bits, MSHR ``m`` of slice
       ``s`` at bit ``s * MSHR_SLOTS + m``), ``cancel_count``
     - ``pst_l2slice``, ``pst_ras``
   * - Walk-cache lookups
     - ``s1_lk_valid``, ``s1_lk_key``, ``s1_rsp``, ``s2_lk_valid``,
       ``s2_lk_vmid``, ``s2_lk_ipa``, ``s2_rsp``
     - ``pst_pwc``
   * - Walk-cache fills
     - ``s1_fill*``, ``s2wc_fill*``, ``ntlb_fill*``, each with its epoch
     - ``pst_pwc``
   * - Descriptor reads
     - ``rd_valid``, ``rd_ready``, ``rd_ctx``, ``rd_addr``, ``rd_rsp_*``,
       ``cancel_valid``, ``cancel_ctx``
     - ``pst_axi``
   * - Updates
     - ``ad_valid``, ``ad_ready``, ``ad_ctx``, ``ad_addr``, ``ad_expect``,
       ``ad_set``, ``ad_host``, ``ad_rsp_*``, ``stale``
     - ``pst_adupd``
   * - Invalidation
     - ``sdn_bc_*``, ``inv_ack``, ``old_fill``
     - ``pst_sdn``
   * - Control and errors
     - ``csr_walk_timeout``, ``ras_valid``, ``ras_event``
     - ``pst_csr``, ``pst_ras``

Formal wrapper
~~~~~~~~~~~~~~

Every property of the walk contract can be stated on the ports, so a formal
wrapper needs no hierarchical name inside ``pst_walk``. The ports and their
rules are those of Unit interfaces. A wrapper must keep these assumptions
about the environment:

- ``rd_rsp_valid`` names only a context whose read was taken on
  ``rd_valid`` and ``rd_ready`` and has been neither answered nor cancelled,
  and ``ad_rsp_valid`` likewise for ``ad_valid`` and ``ad_ready``.
- ``ad_rsp_status`` is ``ABORTED`` only for a context whose ``stale`` bit was
  set while its update was outstanding.
- Broadcasts are framed as the shootdown unit sends them, with no new batch
  before ``inv_ack`` and while ``old_fill`` is high.
- ``s1_rsp`` and ``s2_rsp`` belong to the lookup issued ``PWC_LAT`` cycles
  earlier. The walker tracks the owner itself, so their content is free.
- A ``wcancel`` bit rises only while its request waits for its result or in
  the cycle after the result, stays high until the result, and falls within
  two cycles of the result. No request of that slice and MSHR is taken while
  the bit is high.

``rd_ready``, ``ad_ready`` and the response data are free, and a wrapper may
hold either ready low forever.

Context life
------------

A slice request is accepted when a context is idle. The slices are served
round-robin, one request per cycle, and the lowest idle context takes it.
The context keeps the request (VPN, access type, privilege, core, MSHR ID and
the ``CTX`` snapshot) until its result leaves.

Every step of a walk passes through the same phases:

#. The context raises a request for a shared resource (S1WC lookup,
   stage-2 lookup, memory read or update) and waits for the grant.
#. The answer is captured into the context's own data register, and the
   context asks for the step engine.
#. The engine arbiter grants one context per cycle. In the next cycle the
   engine reads that context's state, checks the answer, and writes back
   the next request or the walk's outcome.

A stage-2 lookup never waits for a grant. Only the engine sends a context
to it, one per cycle, and the lookup is issued in the next cycle, so that
resource has no arbiter.

A walk begins with an S1WC lookup keyed by mode, VMID, tag ID, stage-1 root
and VPN. A hit gives the deepest cached table pointer, and the walk goes on
one level below it. In nested mode every guest table page and the final IPA
are translated by a stage-2 lookup (NTLB and S2WC together). An NTLB hit
ends the translation at once, an S2WC hit starts the stage-2 walk below the
cached level, and a miss of both starts it at the stage-2 root.

A walk-cache answer or a read response is checked two cycles after it
arrives (capture, engine grant, check and write-back), and the next request
of the context is raised in the cycle after that.

Outcome and updates
-------------------

The engine finds a fault as soon as the failing descriptor is checked, in
the order the specification gives. A fault or an error goes straight to the
result queue and writes nothing. A translation is decided only after the
final stage-2 check and the update-permission check. The context then holds
its update list as flags over stored descriptors, in this order:

#. The access flag of every stage-2 leaf read in this attempt (the four
   guest table pages, then the final IPA), or of the host leaf in host mode
#. Guest A of every level read in this attempt, from the root down
#. Guest D of the leaf, for a store

Each item is handed to ``pst_adupd`` as address, expected value and the bit
to set. ``DONE`` clears the item and the next one follows. ``CHANGED``
restarts the walk from the root, and so does ``ABORTED``, which also restarts
the walk timeout because it comes from an invalidation. ``RETRY``,
``NO_EXCL`` and ``POISON`` end the walk with the matching error.

Levels read from a cached S1WC entry are not updated again, because the
entry was filled only after its own walk set those bits. The stage-2 level
of the table page that an S1WC hit points at is not cached. When that page
needs an update and its cached stage-2 permissions lack write, you will see
the walk restart without the S1WC, so that the stage-2 fault record carries
the exact level.

Results and fills
-----------------

A finished walk waits for the result port, which sends one result per cycle
from a register, with the walker's current epoch. A translation of an
unmarked walk then enters the fill phase and sends its walk-cache fills, one
per cycle per structure:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Fill
     - Content
   * - S1WC
     - The deepest guest table pointer read in this attempt, with the next
       table's PA and IPA pages, the path signature, ``s2blk``, the
       accumulated W, U and NX, and the next table page's stage-2
       permissions
   * - S2WC
     - For each stage-2 walk read from memory, its deepest table pointer
   * - NTLB
     - Every stage-2 translation read from memory, at its leaf size

Only the deepest S1WC and S2WC entries are filled, because a later walk of
the same region hits the deepest level first. Contexts enter the fill phase
one per cycle, and each sends its S1WC fill in its first fill cycle, so the
S1WC fill has no arbiter.

Invalidations
-------------

Each broadcast descriptor marks stale every busy context for which
``pst_inv_stales_walk`` is true. The match is made in the cycle of the
descriptor, and a context that would send its result or a fill in that cycle
holds it back. The match is applied to the granted context after the result
and fill selection, to keep the broadcast port off its paths, so in such a
cycle no result or fill of that kind leaves at all. A stale context restarts
from the root when it reaches its outcome or its next update, and a stale
context in the fill phase drops its remaining fills. The ``stale`` output
carries the flags to ``pst_adupd``.

The walker takes the batch's epoch in the cycle after ``bc_last`` and pulses
``inv_ack`` in the same cycle. ``old_fill`` is high while a result or fill
register holds a translation stamped with an older epoch.

Answer-only walks
~~~~~~~~~~~~~~~~~

A walk request carries the answer-only mark in ``MREQ_MARK_LSB`` when its
MSHR was marked. The walker compares every slice's request with the
descriptor of the current cycle by ``pst_inv_marks`` and ORs the match into
that request's mark, so a request taken in the cycle of a descriptor that
retires its context is marked although it is in no context yet. The compare
runs ahead of the grant, to keep it off the grant path.

Each context keeps its mark in ``w_mark``. The flop loads the request's mark
when the context takes a request, and any later descriptor that
``pst_inv_marks`` matches with the context sets it. It survives every
restart and is cleared only when the context takes its next request. A
descriptor that marks a busy context also makes it stale, because
``pst_inv_stales_walk`` covers every context that ``pst_inv_marks`` does.

A marked walk reads and updates descriptors as any other walk does. In
``DONE`` it goes to ``IDLE`` instead of the fill phase, so it sends no S1WC,
S2WC or NTLB fill, and its result leaves with ``RREC_AO`` set. The
registered mark is enough for the fill decision, because a descriptor that
marks the walk in its ``DONE`` cycle also stales it, which holds back a
translation. An error result is not held back by a stale flag, and it can
leave in the same cycle as a marking descriptor, so its ``RREC_AO`` also
takes the match of the current cycle.

A marked walk also uses no walk-cache entry. The walk caches are keyed
without the stage-2 root, so once software has retired a context they can
hold entries made by the walks of the context that replaced it. From the
cycle after a context is marked, every S1WC and stage-2 answer that it
captures is taken as a miss, and the walk reads every descriptor from
memory through its own roots. An answer captured in the marking cycle comes
from a lookup issued before the descriptor, and the descriptor also stales
the walk, so that attempt restarts. The lookups are still issued, so a
marked walk finds and reports parity errors as any other walk does and
takes as long as a cold walk.

Cancellation
------------

A slice cancels the walk of an MSHR whose lookups have all been flushed by
raising that MSHR's bit of ``wcancel`` (Unit interfaces, section
Cancellation). The walker matches every busy context with the bit of its own
slice and MSHR ID. The match is a mux of the registered input selected by
the context's request registers, and it is used only as a select of the
phase, the valid registers and the ``w_cancel`` flag, never as an arbiter
request.

A busy context that sees its bit (``cancel_now``) is cancelled from that
cycle, and ``w_cancel`` holds the fact until its result leaves. A context in
``DONE`` whose result is granted in that cycle, or one in the fill phase, is
not cancelled, because its result has already left. The phases react as
follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Phase at the cancel
     - Action
   * - ``S1LK``, ``S2LK``, ``RDREQ``, ``ADREQ``, ``STEP``, ``STEPPING``
     - Goes to ``DONE`` at once. A lookup, read or update granted in the
       cancel cycle is not loaded into its valid register, and the step
       engine's write-back is dropped.
   * - ``S1WAIT``, ``S2WAIT``
     - Waits for its own answer, at most ``PWC_LAT + 1`` cycles, and goes to
       ``DONE`` without using it, so no later walk of the context can take an
       answer that belongs to this one.
   * - ``RDWAIT``, ``ADWAIT``, request held in the walker
     - If the port takes it in the cancel cycle, it counts as outstanding.
       Otherwise it is withdrawn and the context goes to ``DONE``. Neither
       port has seen it, so no ``cancel_valid`` is sent.
   * - ``RDWAIT``, ``ADWAIT``, request outstanding
     - Asks for the cancel port, which it shares with the expiries and where
       cancelled contexts go first. ``cancel_valid`` then drops the access as
       at a walk timeout, and the context goes to ``DONE``. A response that
       arrives first ends the wait instead.
   * - ``DONE``
     - Waits for the result port. A pending stale restart is not made.

A cancelled context is offered to no lookup, read, update or step arbiter.
Its result is ``STATUS_CANCELLED`` with every other field zero but the epoch,
and it raises no error event, also when the context had expired or had an
error record. The result port serves cancelled contexts first, and no
descriptor holds them back. After a cancelled result the other finished
walks go first for one cycle, so a stream of cancels cannot starve them. A
cancelled context goes to ``IDLE`` and sends no walk-cache fill.
``cancel_count`` pulses with every cancelled result that leaves, in the
cycle of its ``wrsp_valid``.

With every context cancelled in one cycle the last cancelled result leaves
within ``NUM_WALKERS + 2`` cycles of the rise of ``wcancel``. Each context
that has an access outstanding needs one cycle on the cancel port, which is
the longest chain, and its result leaves two cycles after its grant. A
context that waits for a walk-cache answer needs at most ``PWC_LAT + 3``
cycles. For eight contexts this is 10 cycles, inside the 13 cycles that the
walker is given. No read or update of a cancelled context is handed over
after its cancel cycle, except one taken in that cycle.

Errors and timeout
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Event
     - Result
     - RAS event (class, address)
   * - Poisoned descriptor read
     - ``BUS_ERROR``
     - ``RAS_POISON``, read address
   * - Poisoned exclusive access
     - ``BUS_ERROR``
     - ``RAS_POISON``, descriptor address
   * - Retries exhausted
     - ``RETRY``
     - ``RAS_UPDATE``, descriptor address
   * - Exclusive read answered ``OKAY``
     - ``NO_EXCL``
     - ``RAS_UPDATE``, descriptor address
   * - Walk timeout
     - ``TIMEOUT``
     - ``RAS_TIMEOUT``, request VA

The event leaves together with the result, so no event queue is needed. Its
core field is the requesting core.

Every context counts the cycles since its walk started, and the count
restarts when an invalidation restarts the walk. In the cycle after the
count reaches ``WALK_TIMEOUT`` (zero disables the check) the context is
marked expired. An expired context is no longer offered to the read and
update arbiters, and it ends with ``TIMEOUT`` in any cycle in which it waits
for memory:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Wait
     - Action at expiry
   * - ``RDREQ`` or ``ADREQ``, not yet granted
     - None, nothing has left the context
   * - Read or update held in the walker's request register
     - ``cancel_valid``, and the request is withdrawn in the next cycle
       unless the port takes it in this one
   * - Read or update taken by ``pst_axi`` or ``pst_adupd``
     - ``cancel_valid``, so that ``pst_axi`` discards the late response and
       ``pst_adupd`` drops the pair

A context does not expire in a cycle in which its own response arrives,
because that response is already being taken. Expiries are granted
round-robin, one per cycle, and the expired walk then waits for the result
port like any other. Cancelled contexts go ahead of expiries on the cancel
port and ahead of other results on the result port, so cancels can delay a
timeout result. The bound below was derived without cancels. With cancels
it has been proved only with two contexts (section Exactly-once proof). An expired context that is between two accesses first
finishes its step in progress and at most three walk-cache lookups, each
taking at most ``2 * NUM_WALKERS + PWC_LAT + 2`` cycles with its step. Its
result therefore leaves within ``9 * NUM_WALKERS + 3 * PWC_LAT + 8`` cycles
after the count reached the limit. With ``PWC_LAT`` at 3 this is
``9 * NUM_WALKERS + 17``, which is inside the ``T_end`` of the specification
(``8 * NUM_WALKERS + 32``) for up to 15 contexts. This holds
whether or not the memory port ever accepts the request, which covers a read
held for want of a free AXI ID and a read or exclusive write held by
``ARREADY`` or ``AWREADY``.

Verification
------------

The testbench in ``dv/unit/walk`` connects ``pst_walk`` to ``pst_pwc``,
``pst_adupd``, ``pst_axi`` and an AXI4 memory model with an exclusive monitor,
programmable latency, address-channel back-pressure, poison and held
responses. A table builder writes guest and host tables with every page size
on both stages, and a reference walk written from the specification gives
the expected record of every request. The checker ``pst_walk_sva`` is bound
to the unit. Besides the port rules, it checks two rules that the control
relies on in the fill phase: at most one context requests an S1WC fill in a
cycle, and no context in the fill phase is stale. It keeps its own mark per
context from the ports and checks the answer-only rules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Fails on
   * - ``a_walk_no_marked_fill``
     - An S1WC, S2WC or NTLB fill from a marked context
   * - ``a_walk_marked_answer``
     - A result whose ``RREC_AO`` is not set exactly when its context is
       marked
   * - ``a_walk_mark_stales``
     - A descriptor that marks a busy context without making it stale
   * - ``a_walk_marked_nocache``
     - A walk-cache hit that the step engine uses for a context that was
       marked before it captured the answer

The checkers also follow the cancel of every context from ``wcancel``, the
requests and the result grant:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Fails on
   * - ``a_once_cancel_owned``
     - A ``STATUS_CANCELLED`` result for a request whose ``wcancel`` bit was
       never high while it waited
   * - ``a_once_cancel_bound``
     - A request whose ``wcancel`` bit rose while it waited and that has no
       result 13 cycles after the rise
   * - ``a_walk_cancel_answer``
     - A cancelled context answered with anything but ``STATUS_CANCELLED``,
       or ``STATUS_CANCELLED`` from a context that is not cancelled
   * - ``a_walk_cancel_record``
     - A cancelled result with a field set other than status and epoch
   * - ``a_walk_cancel_no_read_valid``, ``a_walk_cancel_no_update_valid``,
       ``a_walk_cancel_no_read``, ``a_walk_cancel_no_update``
     - A read or update of a cancelled context presented or handed over
       after its cancel cycle
   * - ``a_walk_cancel_no_fill``
     - An S1WC, S2WC or NTLB fill from a cancelled context
   * - ``a_walk_cancel_no_ras``, ``a_walk_cancel_count``
     - An error event with a cancelled result, and a ``cancel_count`` that
       differs from the cancelled results

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Checks
   * - ``walk_modes``
     - Each mode, every pair of guest and stage-2 page sizes, a 1 GiB guest
       page over 4 KiB stage-2 pages
   * - ``walk_faults``
     - Every fault cause in each format and stage, the update-permission
       check with and without an S1WC hit, and that no faulting walk writes
       memory
   * - ``walk_updates``
     - A, D and AF updates, lost exclusive pairs, retries exhausted, no
       exclusive support
   * - ``walk_edit``
     - A table edit between update pairs: the faulting attempt writes
       nothing, completed A bits stay, a moved leaf is walked again
   * - ``walk_poison``
     - Poisoned descriptor and exclusive reads, no walk-cache fill
   * - ``walk_timeout``
     - Timeout on a read and on an update, cancel, later walks of the
       same context
   * - ``walk_port_timeout``
     - ``ARREADY`` and then ``AWREADY`` held low for longer than the limit
       with every context busy: each walk returns once with ``TIMEOUT``
       within the bound, held reads are withdrawn, the reserved IDs are
       freed by their late responses, which never reach the walker, and
       later walks of the same contexts are correct. The limit is 300 cycles
       for the ``ARREADY`` half and 2,000 cycles for the ``AWREADY`` half,
       because a nested walk with 60-cycle memory makes up to 24 reads of
       about 70 cycles each before its first exclusive pair
   * - ``walk_stale_global``
     - A guest INVLPG from another PCID against a walk of a global leaf, and
       the host by-VA variant, at many points of the walk. A walk that
       faults on a page mapped while it runs. Broadcasts aligned cycle by
       cycle with the end of a walk
   * - ``walk_s2ipa_s1wc``
     - A stage-2 by-IPA of a guest table page held in the S1WC, for each
       guest level and leaf size
   * - ``walk_random_s1``, ``walk_random_s2``
     - Concurrent random walks in all modes with random latency,
       back-pressure and broadcasts
   * - ``walk_reset``
     - Reset with walks in flight, outputs low in reset, a request in the
       first cycle after reset
   * - ``walk_perf``
     - Nested walk rate with 60-cycle memory and warm walk caches
   * - ``walk_vmids``
     - Two VMIDs whose stage-2 tables map the same IPA to different pages,
       walked in both orders and concurrently
   * - ``walk_ntlb_fills``
     - Every NTLB fill compared with the stage-2 tables of its VMID, for
       walks that start from an S1WC hit, at every pair of page sizes
   * - ``walk_update_stall``
     - Walks that set A, D and AF while the read and update hand-overs
       stall at random, then the update hand-over blocked past a 600-cycle
       limit: every walk ends once with ``TIMEOUT`` and one error event,
       every held update is withdrawn with one cancel, and later walks set
       the flags
   * - ``walk_abort``
     - A descriptor that stales a walk during its access-flag pair, late in
       its count: the update engine answers ``ABORTED`` once, and the walk
       translates after the limit, because ``ABORTED`` restarts the count
   * - ``walk_stale_ends_s1``, ``walk_stale_ends_s2``
     - Broadcasts that land 0 to 7 cycles after the read of each walk's
       final leaf and stale only that walk, with every result and NTLB fill
       checked
   * - ``walk_timeout_off``
     - ``WALK_TIMEOUT`` at 0 with one read held for 20,000 cycles: the walk
       translates and raises no event
   * - ``walk_mark_accept``
     - A cold nested walk with the request's mark clear and set, and one
       descriptor in every cycle from 6 cycles before to 8 cycles after the
       request's acceptance, or none, of four kinds: ``INV_S2_VMID`` and
       ``INV_GUEST_PCID`` of the walk's context, ``INV_S2_VMID`` of another
       VMID and a by-VA that only stales the walk. A second phase holds the
       request while host walks take every context, so that it is taken in
       the cycle in which a context frees. Each walk must return one
       translation, with ``RREC_AO`` set exactly when the request was marked
       or a marking descriptor came in or after the acceptance cycle. An
       answer-only walk must fill no walk cache, and any other must fill
       all three
   * - ``walk_mark_nocache``
     - Two stage-2 roots of one VMID that place one guest root value on
       different pages, with 4 KiB, 2 MiB and 1 GiB stage-2 leaves. The
       walk caches are filled through one root, and walks of the other are
       marked by their request or by ``INV_S2_VMID`` while they run. Every
       result must equal the reference walk of its own root, and each of
       the S1WC, the S2WC and the NTLB must have offered a hit to a marked
       walk
   * - ``walk_table_attrs``
     - U clear and NX set in every guest table descriptor, and guest table
       pages inside one 2 MiB or 1 GiB stage-2 block
   * - ``walk_cancel_phases``
     - A cancel in each phase of a walk: stage-1 and stage-2 walk-cache
       wait, read granted in the cancel cycle, read held on ``rd_valid``,
       read outstanding, step wait, step, update held on ``ad_valid``,
       exclusive pair with its write not queued and queued, and a result
       waiting behind a stale restart. Each walk must return
       ``STATUS_CANCELLED`` with no fill, no error event and the expected
       number of ``cancel_valid`` pulses. The late read beat is dropped, a
       pair whose write was not queued sets no A bit, a queued write sets it,
       and later walks are correct
   * - ``walk_cancel_cross``
     - A cancel that rises in the cycle the result is granted, in the result
       cycle, in the cycle after it and in the fill phase, for nested and
       host walks: each returns its translation and fills the walk caches
   * - ``walk_cancel_timeout``
     - A cancel in the cycle in which a walk waiting on a read expires, and
       one after an expiry between two accesses: ``STATUS_CANCELLED`` and no
       timeout event
   * - ``walk_cancel_all``
     - Every context cancelled in the same cycle, 40 times at different
       points of cold nested and host walks, once with ``ARREADY`` held
       low. Prints the longest time from the rise of ``wcancel`` to a
       cancelled result and the hand-overs after a cancel
   * - ``walk_cancel_orphan``
     - A read held with ``rd_ready`` low and cancelled, then a read taken by
       ``pst_axi`` while ``ARREADY`` is low and cancelled: its ID stays
       reserved, its late beat is dropped, and the next walk of the same
       context translates correctly
   * - ``walk2_cancel_phases``, ``walk2_cancel_all``
     - The tests of the same names with two contexts
   * - ``walk2_modes``, ``walk2_updates``, ``walk2_timeout``,
       ``walk2_port_timeout``, ``walk2_stale_global``, ``walk2_random``,
       ``walk2_reset``, ``walk2_update_stall``, ``walk2_abort``,
       ``walk2_stale_ends``, ``walk2_timeout_off``
     - The tests of the same names above, on a second build of the
       testbench with ``NUM_WALKERS=2``, as in the reduced layout build

Every test also checks that no result other than an error or a cancelled
result leaves the walker in the cycle after a descriptor that stales its
walk. The cancel tests place a cancel in a phase by raising ``wcancel`` in
the first cycle in which the testbench sees the walk's context in that
phase. They read the phase and the update engine's state for that purpose
only, and take the expected results from the reference walk and the
cancellation rules. The testbench
can stall the read and update hand-overs between transfers, because
``pst_adupd`` never holds back a context the walker offers, so the walker's
held-update and update-timeout paths are reached only through that stall.

Exactly-once proof
~~~~~~~~~~~~~~~~~~

``formal/walk/pst_walk.sby`` (one slice) and ``pst_walk_two.sby`` (two
slices) prove with SymbiYosys, without a depth bound, that the walker
gives no result without a waiting request and at most one result per
request, that it answers every request within the bound of the
specification, and that a marked walk fills no walk cache and uses no
walk-cache hit. The harness
``pst_walk_formal.sv`` builds ``pst_walk`` with two walk contexts and one or
two slices. The memory port and the update engine answer after any number of
cycles or never, and the walk caches answer in their fixed ``PWC_LAT``
cycles with free content. The harness takes ``PWC_LAT`` from
``pst_defs.vh``. The other inputs keep the contracts of Unit interfaces:

* The slice never reuses an MSHR ID that waits for its result.
* The memory port answers only a read that it accepted and that was not
  cancelled, and the update engine answers only an update in the same way.
  ``ABORTED`` comes only for a context whose ``stale`` output was high while
  its update was outstanding.
* Broadcasts are framed as ``pst_sdn`` sends them, in batches of one or two
  descriptors. A batch starts only after the walker's ``inv_ack`` for the
  previous one and while ``old_fill`` was low in the two cycles before.
* ``wcancel`` follows the rule of section Formal wrapper, on MSHR IDs 0
  and 1 of each slice, and is free otherwise.
* Reset may be asserted in any cycle, and ``csr_walk_timeout`` is 16.

The walk limit of 16 lets a walk read descriptors, make updates and meet
``CHANGED``, ``ABORTED`` and a cancelled read before it expires. A limit of
4 would be too short, because the earliest read request of a walk comes two
cycles after its count reaches 4. Every walk would then end by timeout or by
a stage-2 fault from an NTLB hit, and the proofs would never use the memory
port or the update engine.

To keep the state space small, the harness drives only the input bits that
steer a walk and ties the others to zero:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Input
     - Free bits
   * - ``wreq``
     - MSHR ID bit 0 (IDs 0 and 1), VPN bits 0 and 18, access type, user,
       core bit 0, mode, VMID bit 0, tag ID bit 0, bit 0 of each root and
       the mark bit, 14 bits in all
   * - ``rd_rsp_data``
     - Bits 11:0, 13, 21, 48 and 63, which reach every flag, a misaligned
       large leaf, a reserved bit and NX
   * - ``s1_rsp``
     - Hit, level, ``s2blk``, W, U, NX and the stage-2 permissions
   * - ``s2_rsp``
     - NTLB hit, size, permissions and memory-type bit 0, S2WC hit and level
   * - ``sdn_bc_desc``
     - Type, page bits 0 and 18, tag ID bit 0 and VMID bit 0

Every register also starts at zero before the first reset
(``setundef -init -zero``), so the power-up value of a data register that
has no reset is not covered. Values that earlier walks leave in such a
register across a reset in mid-walk are covered.

Properties
^^^^^^^^^^

Each task asserts its own property and the four invariants below:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Task
     - Property
   * - ``owned_one``, ``owned_two``
     - ``a_walk_owned``: every result names a slice and MSHR ID whose
       request waits for its result
   * - ``once_one``, ``once_two``
     - ``a_walk_once``: at most one result per cycle, and no second result
       for a request
   * - ``bound_one``, ``bound_two``
     - ``a_walk_bound``: one request, picked freely at its acceptance, is
       answered within the bound below
   * - ``cancel_one``, ``cancel_two``
     - ``a_walk_cancel_bound``: the watched request, if its ``wcancel`` bit
       rises while it waits, is answered within 13 cycles of the rise. With
       it ``a_walk_cancel_owned``, ``a_walk_cancel_no_handover``,
       ``a_walk_cancel_no_fill``, ``a_walk_cancel_no_ras`` and
       ``a_walk_cancel_count``, the properties of the same names in section
       Verification
   * - ``fill_one``, ``fill_two``
     - ``a_walk_no_marked_fill``: no S1WC, S2WC or NTLB fill from a marked
       context, and ``a_walk_marked_nocache``: the step engine uses no
       walk-cache hit that a context captured after it was marked. The
       walk-cache answers are free, so every hit that a marked walk could
       be offered is covered. The harness follows the mark of every context
       from the ports, and the invariant ``a_walk_mark`` states that the
       walker's ``w_mark`` of every busy context equals it and that no
       marked context is in the fill phase

The answer bound is the one of the specification (section Walk timeout). A
request is answered within ``WALK_TIMEOUT + T_end`` cycles of its acceptance,
where ``T_end = 8 * NUM_WALKERS + 32``. A descriptor that makes the walk
stale in a later cycle extends this to ``2 * (WALK_TIMEOUT + T_end)`` cycles
from the last such descriptor. With the proof's limit of 16 and two contexts
these are 64 and 128 cycles. ``pst_walk_once_sva`` uses the same figures.

None of the three properties is inductive on the ports alone, because the
ports do not show how far a walk has got. The harness therefore reads
internal signals of ``pst_walk``: the phase, timer, expired and stale flags
of each context and the lookup, read, update and step registers in
``pst_walk_ctl``, the request fields, step event and stage-2 target of each
context in ``pst_walk``, and the result register in ``pst_walk_out``. With
them it states five invariants, which every task asserts and proves together
with its property, so none of them is assumed:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Statement
   * - ``a_walk_track``
     - A context in ``S1WAIT`` or ``S2WAIT`` has exactly one lookup in
       flight, and any other context none. A context in ``STEPPING`` is the
       one the step engine holds. A context in ``RDWAIT`` or ``ADWAIT`` has
       exactly one read or update, either held in the walker or taken and
       not yet answered, and any other context none. An update taken or
       outstanding while its context was stale finds the context still
       stale. At most one context is in ``S2LK``, and phases, slices and
       held context numbers are in range.
   * - ``a_walk_late``
     - A busy context is marked expired exactly when its timer is past the
       limit, and an expired context is in each phase no later than a
       timer value set for that phase (see below).
   * - ``a_walk_owner``
     - Every busy context and a valid result register hold a request that
       waits for its result and has not had one, and no two busy contexts
       hold the same request.
   * - ``a_walk_held``
     - The watched request stays in the context that took it (same slice,
       MSHR ID, mode, VMID, tag ID and VPN) until its result is in the result
       register. The cycles left of its allowance plus its context's timer
       are at least ``WALK_TIMEOUT + T_end``, or twice that while the walk
       is stale.
   * - ``a_walk_cancel_track``
     - The cancel flag of every context equals the one the harness follows
       from the ports, a cancelled context is in ``S1WAIT``, ``S2WAIT``,
       ``RDWAIT``, ``ADWAIT`` or ``DONE`` and holds no read or update in
       the walker, and a cancelled context or result register belongs to a
       request whose bit was seen. A watched request whose cancel counts
       down is in the result register, or its context is cancelled and has
       at least the cycles left that its phase needs (2 in ``DONE``, 4 on a
       read or update, 3 after its walk-cache answer).

The phase limits of ``a_walk_late`` follow the longest path of an expired
walk: a leaf read answered just before its timeout is granted, its step,
the final stage-2 lookup, a restart without the S1WC, one stage-1 and one
stage-2 lookup, and the timeout in ``RDREQ``. With two contexts each
arbiter wait takes up to two cycles and each lookup ``PWC_LAT + 1``, so an
expired walk leaves ``DONE`` by timer ``WALK_TIMEOUT + 25 + 3 * PWC_LAT``.
Its result is then in the result register ``26 + 3 * PWC_LAT`` cycles after
the count reached the limit. For two contexts that is the figure
``9 * NUM_WALKERS + 3 * PWC_LAT + 8`` of the section Errors and timeout.

Engines
^^^^^^^

Every proof task runs two engines. ``smtbmc yices`` tries to prove the
properties by k-induction at depth 8: it checks the first 8 cycles after reset, and
that 8 cycles in which every assertion holds are always followed by a cycle
in which they hold. ``abc pdr -l`` runs alongside, because a depth of 8
cannot reach a broken answer bound, and pdr turns a design that breaks a
property into a counterexample trace instead of a failed induction step.
The ``-l`` turns off the anytime schedule that SymbiYosys gives pdr, with
which the deep traces of planted bugs took longer to find. Since the cancel
invariant was added, the k-induction step fails at depth 8 on
``a_walk_cancel_track`` in every task, and pdr proves each task. ``make formal``
stops a proof file after 3,000 processor-seconds of all its engines, or after
5,400 s of wall-clock time, and counts a task that fails, ends undecided,
stops with an error or runs out of time as a failure, and names the
properties that the task asserts.

The harness reads hierarchical names, so the scripts read all sources with
``read_slang``. That front end leaves the context arrays as memories, which
``memory_map`` turns into registers, and it reads out-of-range part-selects
as undefined bits, which the scripts map with ``techmap`` and replace with
free values (``setundef -anyseq``) so that pdr can take the design.

``reach_one`` (``mode cover``, depth 24) shows that the assumptions leave
the interesting cases open. On the watched walk it reaches a read, an
update, ``CHANGED``, ``ABORTED``, a cancel, a translation result, a result
after a stale descriptor and, with ``c_walk_marked_answer``, a translation
returned with ``RREC_AO`` set. ``c_walk_cancelled``,
``c_walk_cancel_read`` and ``c_walk_cancel_cross`` reach a cancelled
result, one whose outstanding read was dropped with ``cancel_valid``, and a
cancel that rises in the cycle of a translation result.

Runs
^^^^

Run one task with ``sby -f pst_walk.sby bound_one`` (or any other task of
either file) in ``formal/walk``. ``make formal`` runs the tasks of each file
in parallel. The harness takes ``PWC_LAT`` from ``pst_defs.vh``, where it is
now 3. The times below are from tasks started one at a time with ``sby`` on
a machine shared with other jobs, on earlier RTL with the two-cycle
walk-cache lookup (``PWC_LAT`` of 2), which the three-cycle lookup replaced.
Processor time is the figure that SymbiYosys reports:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Task
     - Result
     - Wall time
     - Processor time
   * - ``owned_one``
     - Pass
     - 6 s
     - 7 s
   * - ``once_one``
     - Pass
     - 7 s
     - 8 s
   * - ``bound_one``
     - Pass
     - 7 s
     - 8 s
   * - ``reach_one``
     - Pass, every cover reached
     - 60 s
     - 60 s
   * - ``owned_two``
     - Pass
     - 9 s
     - 10 s
   * - ``once_two``
     - Pass
     - 9 s
     - 10 s
   * - ``bound_two``
     - Pass
     - 8 s
     - 9 s

With ``PWC_LAT`` at 3, as in this tree, all seven tasks passed in one run,
``reach_one`` reached every cover, and the processor times were 8 to 15
seconds for the proofs and 63 seconds for ``reach_one``. The times of each
task in that run were not recorded. That run was made on a copy of the
RTL of that time with ``PWC_LAT`` set to 3, before a later change of form to
the harness, which moved its request cut loop into a block.

The tasks ``fill_one`` and ``fill_two``, the free mark bit of the request
and the cover ``c_walk_marked_answer`` came with the answer-only mark, after
the runs above, so no times are given for them here. ``make formal`` runs
them with the other tasks of their files.

With the free ``wcancel`` input and the cancel tasks, every task of both
files was run with ``sby -f <file> -d <folder> <task>``, two tasks at a
time on a shared machine. Every proof task passed by pdr after its
k-induction step had failed, and ``reach_one`` reached every cover:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Task
     - Result
     - Wall time
     - Processor time
   * - ``cancel_one``
     - Pass (pdr)
     - 40 s
     - 49 s
   * - ``owned_one``, ``once_one``, ``bound_one``, ``fill_one``
     - Pass (pdr)
     - 76 to 100 s
     - 55 to 56 s
   * - ``cancel_two``, ``owned_two``, ``once_two``, ``bound_two``,
       ``fill_two``
     - Pass (pdr)
     - 81 to 90 s
     - 57 to 68 s
   * - ``reach_one``
     - Pass, every cover reached
     - 139 s
     - 115 s

The proofs were also run against planted bugs, each applied to a copy of the
walker RTL and never to the product. These are deliberate test bugs. The
first three are rows 68 to 70 of the mutation table, run with
``scripts/mutants.py run --rows 68-70``. The other three are not in the
table and were applied to a copy without the script. The steps and times
below were taken with the two-cycle lookup:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - File
     - Change
     - Failing task and first failing assertion
   * - ``rtl/pst_walk_out.v``, row 68
     - ``wrsp_v_q`` is loaded with 0 in place of ``done_valid``, so no
       result leaves
     - ``bound_one``, ``a_walk_held`` at step 17
   * - ``rtl/pst_walk_ctl.v``, row 69
     - ``done_take`` is 0, so a context never leaves ``DONE`` and sends its
       result again
     - ``once_one``, ``a_walk_once`` and ``a_walk_owner`` at step 24
   * - ``rtl/pst_walk_ctl.v``, row 70
     - ``done_valid`` is 0, so every finished walk is held in ``DONE``
     - ``bound_one``, ``a_walk_late`` at step 52
   * - ``rtl/pst_walk_out.v``
     - The result of MSHR ID 1 is dropped, while its context goes on
     - ``bound_one``, ``a_walk_held`` at step 16
   * - ``rtl/pst_walk_ctl.v``
     - ``done_req`` takes ``rec_error`` alone, so a result that is not an
       error is never offered to the result port
     - ``bound_one``, ``a_walk_late`` at step 113
   * - ``rtl/pst_walk_ctl.v``
     - ``done_req`` takes ``rec_error && !w_stale`` in place of
       ``rec_error || !w_stale``
     - ``bound_one``, ``a_walk_late`` at step 52

In every case the induction step fails, which alone gives no verdict, and pdr
gives the trace, in 21 to 83 seconds of processor time. The first assertion to
break is often an invariant, because the bug shows in the walker's state
before the allowance runs out. A walk held in ``DONE`` passes the phase limit
of ``a_walk_late`` at timer 47, 17 cycles before its answer bound of 64. The
limit is ``WALK_TIMEOUT + 25 + 3 * PWC_LAT``, so it is timer 50 with
``PWC_LAT`` at 3. A result that never reaches the result register breaks
``a_walk_held`` in the cycle after its context lets the request go.

The checker ``pst_walk_once_sva`` states the same properties as concurrent
assertions. It is bound to ``pst_walk`` in the walker testbench and in the
top-level testbench, and checks the bound of the specification with the
largest ``csr_walk_timeout`` in force while the request waits. A request that
waited while the limit was 0 is not checked against the bound.

The count in ``pst_walk_ctl`` runs on past the limit on purpose. If the
limit is raised during a walk, the walk must still be measured from its
start (Penstemon-TLB interface specification, section Walk timeout), and a
count held at the old limit would let the walk run longer.

Results
-------

Every test above passed in the last run of both walker builds
(``scripts/run_tests.sh walk_`` and ``scripts/run_tests.sh walk2_``, the
walker's share of ``make test``), with the three-cycle walk-cache lookup and
the cancellation. The
``walk_perf`` test builds a 64 MiB guest footprint of 4 KiB pages over a
64 MiB guest-physical window with 4 KiB stage-2 pages placed at random,
warms the walk caches with 1,500 walks and then measures 3,000 loads in
random order with a fixed 60-cycle memory latency.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - Measured
     - Measured by
   * - Nested walks per 100 cycles, warm walk caches, 60-cycle memory
     - 4
     - 5.24
     - ``make test`` (``walk_perf``)
   * - Cycles from the rise of ``wcancel`` to the last cancelled result,
       every context cancelled at once, eight contexts
     - 13
     - 10
     - ``make test`` (``walk_cancel_all``)
   * - Reads or updates handed over after the cancel cycle
     - 0
     - 0
     - ``make test`` (``walk_cancel_all``)

In ``walk_perf`` the tables are built with every A, D and AF bit already
set, so the walks make no updates. A walk that must set bits adds two memory
round trips per exclusive pair and runs slower.

The testbench was also run against planted bugs, each applied to a copy of
one RTL file and never to the product. These are deliberate test bugs. They
were run when the walk-cache lookup took two cycles and have not been run
again since:

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - File
     - Change
     - Test
     - Outcome
   * - ``rtl/pst_walk.v``
     - A finished walk is sent whatever its stale flag
     - ``walk_stale_global``
     - Caught
   * - ``rtl/pst_walk.v``
     - A result is sent in the cycle of a matching descriptor
     - ``walk_stale_global``
     - Caught
   * - ``rtl/pst_walk_step.v``
     - The path signature is not extended by deeper table pages
     - ``walk_s2ipa_s1wc``
     - Caught
   * - ``rtl/pst_walk_step.v``
     - The update-permission check never fails
     - ``walk_faults``
     - Caught
   * - ``rtl/pst_walk_chk.v``
     - Every host leaf reads as having its access flag set
     - ``walk_updates``
     - Caught

Synthesis of the walker alone at the layout build's size (``syn/synth.sh
walk``, two slices and eight contexts) gives the figures below at the slow
corner. They were measured when the walk-cache lookup took two cycles. The
third cycle adds eight flops to the walker's lookup pipelines. The
walker's figures with the three-cycle lookup, before the per-walk clears
moved into one task, are in Synthesis and layout, section Two-core build.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Cells
     - Flops
     - Worst setup slack
     - Worst path
   * - 132,834
     - 21,784
     - 303.1 ps
     - ``ad_rsp_ctx`` to ``cancel_valid``

Known limits
------------

A read that the memory port has taken into its address queue is not taken
back, even when it is not yet presented on ``ARVALID``, so it reserves an
AXI ID until its late response arrives.

A nested walk with cold walk caches makes all 24 reads, because the
stage-2 translations of a walk reach the walk caches only in its fill phase,
so a later stage-2 walk of the same walk cannot use an earlier one. With
60-cycle memory the reads of such a walk alone take 1,440 cycles. A walk
that ends with ``TIMEOUT`` fills nothing, so a ``WALK_TIMEOUT`` below the
length of a cold walk makes every later cold nested walk time out as well.
A marked walk is such a cold walk whatever the walk caches hold, so every
walk outstanding at a command that retires its context pays up to 24 reads.

The random tests never set the request's mark bit. Only ``walk_mark_accept``
and ``walk_mark_nocache`` drive it, and the proofs leave it free.

The tests do not cover an invalidation storm that keeps restarting one
walk, and the random tests end in a fault for about 60 percent of their
walks because their permissions are drawn at random.

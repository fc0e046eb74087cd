L1 TLB
======

``pst_l1tlb`` is the per-core first-level TLB. Each core has two instances,
an ITLB with 32 entries and one fetch port, and a DTLB with 48 entries and two
data ports. Both are built from the same RTL. The entries sit in a fully
associative flop array (``pst_l1_array``). A lookup takes two pipeline stages
and a hit answers in the second cycle after acceptance. Misses park in
per-port pending slots (``pst_l1_slots``, which also holds the response
registers) and are merged into an eight-entry miss queue (``pst_l1_missq``),
which sends one request per 4 KiB page and context to the crossbar. Fills are written into the array in the cycle they arrive, and every
waiting request is checked against the fill before it is answered.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - ITLB
     - DTLB
     - Meaning
   * - ``ENTRIES``
     - 32
     - 48
     - Array entries, at most 64
   * - ``NUM_PORTS``
     - 1
     - 2
     - Lookup ports, port ``p`` at bits ``[p*W +: W]`` of each bus
   * - ``IS_ITLB``
     - 1
     - 0
     - Forces every lookup to be a fetch

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Notes
   * - Identity
     - ``core_id``
     - Core number (``CORE_W`` bits), tied to a constant at the top level.
       It fills the core field of miss requests and error events, so every
       ITLB and every DTLB is the same module.
   * - Context
     - ``csr_ctx``
     - Sampled in the acceptance cycle of every lookup
   * - Lookup request
     - ``lk_req_valid``, ``lk_req_ready``, ``lk_req_id``, ``lk_req_va``,
       ``lk_req_acc``, ``lk_req_user``
     - Valid/ready per port
   * - Lookup response
     - ``lk_rsp_valid``, ``lk_rsp_id``, ``lk_rsp_status``, ``lk_rsp_pa``,
       ``lk_rsp_size``, ``lk_rsp_memtype``, ``lk_rsp_perm``,
       ``lk_rsp_fault_*``
     - Valid only. The payload is registered, and ``lk_rsp_valid`` is
       ``l1_rsp_valid_q & ~(l1_rsp_fill_q & l1_fill_kill_q)``, one gate
       after its flops, for the late fill kill of `Fills`_
   * - Flush
     - ``flush_valid``, ``flush_ports``
     - One-cycle flush of the ports whose bit is set in ``flush_ports``
       (bit ``p`` is port ``p``). The ITLB takes the core's fetch bit and
       the DTLB its data 0 and data 1 bits. Both arrive late in the cycle.
   * - Orphans
     - ``mq_orphan``
     - Registered, ``MQ_ENTRIES`` bits. Bit ``e`` is high while miss-queue
       entry ``e`` is orphaned and its accepted request is unanswered
   * - Miss request
     - ``mreq_valid``, ``mreq_ready``, ``mreq``
     - Registered ``MREQ`` record, held until accepted
   * - Fill
     - ``notice_valid``, ``notice_mqid``, ``fill_valid``, ``fill_mqid``,
       ``fill_rec``
     - Notice one cycle ahead of its fill
   * - Shootdown
     - ``sdn_bc_*``, ``inv_ack``, ``old_fill``
     - Broadcast agent
   * - Errors
     - ``ras_valid``, ``ras_event``, ``ras_count``
     - One ``RASE`` event per cycle with the number of corrupt entries it
       reports

Entries
-------

Each entry holds a tag, a data word, one parity bit and a duplicated valid
bit. A lookup hits an entry when both valid bits are set, the parity is good,
the mode and VMID match the context, the entry is global or its tag ID and
stage-1 root match the context, and the VPN matches at the entry's combined
size. The guest size is kept beside the combined size because invalidation
coverage is decided at the guest size.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Contents, low to high
   * - ``u_array.l1_tag_q[i]``
     - 103
     - mode [1:0], VMID [17:2], tag ID [29:18], stage-1 root [65:30],
       global [66], VPN [102:67]
   * - ``u_array.l1_data_q[i]``
     - 48
     - PPN [35:0], size [37:36], guest size [39:38], permissions [43:40],
       memory type [46:44], dirty [47]
   * - ``u_array.l1_par_q[i]``
     - 1
     - Even parity over the valid bit, tag and data
   * - ``u_array.l1_vld_q[i]``, ``u_array.l1_vld_dup_q[i]``
     - 1 each
     - Valid bit pair
   * - ``u_array.l1_used_q[i]``
     - 1
     - Replacement flag

These names are stable, so you can flip any bit from a testbench by
hierarchical reference (for example ``dut.u_array.l1_tag_q[5][70]``).

Replacement takes the lowest invalid entry. With no invalid entry it takes
the lowest entry whose used flag is clear. The used flag is set by every hit
and every write, and all flags except the ones being set are cleared when
every flag would be set.

Lookup pipeline
---------------

Stage 1 is the acceptance cycle. The request and the context are compared
with every entry, the merge key (full context and 4 KiB VPN) is compared with
every busy miss-queue entry and with the requests in stage 2, and the parity
and valid pair of every entry are checked. Entries that fail the check are
masked out of the hit vector. The access check is also made against every
entry in stage 1, and a second vector keeps the entries that match and pass
it. Stage 2 finds the hit as the OR of that vector, selects the hit entry's
data and registers the response. The hit therefore does not wait for the data
select before the miss routing that follows it.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Hit
     - Miss with an L2 hit
   * - 0
     - Request accepted, stage 1
     - Request accepted, stage 1
   * - 1
     - Stage 2, response registered
     - Stage 2, slot and miss-queue entry taken
   * - 2
     - Response valid
     - ``mreq_valid``
   * - 7
     -
     - ``notice_valid``
   * - 8
     -
     - ``fill_valid``, answer registered
   * - 9
     -
     - Response valid

A hit needs X for a fetch, R for a load, and W with the dirty bit set for a
store. A user access also needs U. A translation response carries zeros in
the fault fields, and a fault or error response carries zeros in
``lk_rsp_pa``, ``lk_rsp_size``, ``lk_rsp_memtype`` and ``lk_rsp_perm``, so you
can compare whole responses in a testbench. An entry that fails this check is handled
as a miss, so every fault comes from a walk.

Stage 2 drops a hit on an entry that was written or cleared at the end of the
stage-1 cycle, and such a request is handled as a miss. A hit on an entry
covered by a descriptor arriving in the stage-2 cycle is still a hit for the
miss routing, but its response is not sent and the request goes to the replay
state in its slot. The descriptor match against every entry arrives too late
in the cycle to steer the miss queue, so it only gates the response valid.
This keeps a descriptor that arrives after the stage-1 read from letting the
old translation out.

Misses
------

Every port has eight pending slots. A new request that misses takes a free
slot in stage 2, and ``lk_req_ready`` is held low unless a slot is free for
both the request in stage 2 and a new one.

.. list-table::
   :header-rows: 1

   * - Slot state
     - Meaning
   * - Free
     - Unused. A flush frees every slot of its ports.
   * - Wait
     - Waiting for the fill of one miss-queue entry
   * - Answer
     - Answered by a fill or by a parked replay hit, waiting for a free
       response cycle
   * - Replay
     - Waiting to run through the lookup again
   * - In flight
     - Replaying through the pipeline
   * - Sent
     - Answered directly by a fill in the last cycle, and held for one
       cycle so that a late fill kill can send it back to replay

A miss joins the miss-queue entry with the same key, or allocates a free one.
A new entry's request goes straight into the ``mreq`` register, so it is valid
in the cycle after stage 2. Entries that cannot be sent at once wait in send
state. They go out round robin, starting after the entry sent last, so an
entry in send state is passed by at most seven others. A new entry goes
straight out only while no entry waits. The request carries the access type
and privilege of the allocating lookup.

A slot that failed its check against a fill (see Fills) joins only an entry
of its own access type and privilege when it runs again. Without one it
allocates a new entry even if an entry of another class holds the same page,
so two entries can then hold one key. Its next L2 request is therefore made
for its own class, and its fill answers it.

A slot replays when its miss cannot wait on an entry. This happens when the
miss queue is full, when the entry it matched in stage 1 has since been freed,
when its entry is freed by a fill in the same cycle, when it fails the check
against a fill, and when its hit is dropped by a descriptor. A replay uses the
slot's own ID, address, access, privilege and the context of its acceptance
cycle. A replay that now hits is answered from stage 2. One that misses again
joins or allocates as a new miss would.

Replays run in acceptance order. Every slot records which slots were taken
before it, and only the oldest slot in replay state of the whole TLB may
replay, at most one per cycle. It takes its port's stage 1 in a cycle in which
``lk_req_ready`` is low, and only while a miss-queue entry is free and its
port has no answer waiting. The replay decision is taken from registered state
only, so the notice does not reach the stage-1 address multiplexer.

The free miss-queue entries are kept for the slots in replay or in flight. A
new miss allocates an entry only while more entries are free than such slots,
after the entries taken by lower-numbered ports in the same cycle. Otherwise
it may still join an entry, but it goes to the replay state, so an entry that
frees goes to the oldest waiting miss. In the ITLB a new miss is never held
back by this rule, because every busy entry has a slot waiting on it and the
new miss holds a slot of its own, so more entries are free than slots replay.
Orphaned entries are the exception (see `Flushes`_). They have no waiter, so
a fetch miss can wait for one of them to free.

Fills
-----

The notice selects the miss-queue entry and registers its key for the fill. In
the notice cycle the ready of every port with a slot waiting on that entry is
dropped, and so is the ready of a port whose stage-2 request may join it. The
stage-2 cycle that follows the notice therefore holds no new request on those
ports, and the first answer of the fill takes that response cycle. A replay
may still enter stage 1 in the notice cycle. If it hits, its answer is parked
in its slot in answer state, so the fill's answer still leaves in the cycle
after the fill. Further answers on the same port wait in answer state, and the
port takes no new request until they have drained, one per cycle in which
stage 2 has no hit.

A translation is accepted when ``pst_epoch_accept`` passes for its epoch, the
current epoch and the last batch, with coverage from ``pst_inv_covers_tlb`` on
the last batch's descriptor. It is written only when neither the fill nor its
miss-queue entry is answer-only (see `Answer-only requests`_). A written
translation goes over the victim entry, and every valid entry that a lookup
could hit together with it is cleared. Each waiting slot is checked against
it (access, privilege and dirty bit for a store). A slot that passes is
answered and a slot that fails replays. A dropped translation is not written
and the miss-queue entry sends its request again with the same waiting slots.

A descriptor that arrives in the fill cycle is judged against a written fill
in the next cycle, to keep it off the answer path. The verdict is registered
in ``l1_fill_kill_q``. The fill is killed when the descriptor covers it, and
also when the descriptor marks the fill's context (``pst_inv_marks``),
because the miss-queue entry takes that mark only at the end of the fill
cycle, too late to stop the write. In the cycle after a killed fill:

* The array clears the entry that the fill wrote. A lookup that read the
  entry in stage 1 of this cycle, before the clear, loses its hit in stage 2
  through the entry's changed flag, so no lookup hits it.
* The first answer of the fill, due in this response cycle, is held back by
  the gate on ``lk_rsp_valid``.
* Every slot that the fill answered goes back to replay, both the slot in
  the Sent state and the slots parked in the Answer state, and no parked
  answer drains in this cycle. The waiters then miss and ask again.

No lookup sees the entry or an answer from it, so ``inv_ack`` still follows
``sdn_bc_last`` by one cycle. A slot answered directly by a fill stays in
the Sent state for one cycle so that it can be taken back, so in the cycle
after a direct answer its port has one free slot less.

A fault or an error is never written and is delivered whatever its epoch. It
answers the slots with the access type and privilege of the miss-queue entry.
The other slots replay. A ``STATUS_CANCELLED`` answer is the answer of an
orphaned entry (see `Flushes`_). The fault address is the slot's own VA. For a stage-2
fault with the table flag clear, bits 11:0 of the fault IPA are replaced by
the slot's VA bits 11:0.

Shootdown
---------

Every descriptor on ``sdn_bc_valid`` clears the covered entries in the cycle
it arrives. The epoch in ``sdn_bc_epoch``, whether the batch is single, and
the first descriptor are taken at ``sdn_bc_first``. ``inv_ack`` is pulsed in
the cycle after ``sdn_bc_last``, because the clear is in the array by then and
stage 2 drops any hit read before it. ``old_fill`` is tied low, because fills
are written in the cycle they arrive and none is held.

Answer-only requests
--------------------

A miss whose context a descriptor retires, as ``pst_inv_marks`` decides, is
marked answer-only. It is answered as before, but its fill is never written
into the array.

Every pending slot, replays included, takes the mark by a registered
compare. The descriptor is registered, compared with the context of every
slot in the next cycle, and the mark is set at the end of that cycle. The
compare therefore never reaches the stage-1 or stage-2 hit logic. A slot that
hands its request to a miss-queue entry in that compare cycle passes the
result on, so a slot that allocates or joins an entry never loses a
descriptor of the cycle before.

A miss-queue entry compares every descriptor while it is allocated. It is
marked when a marked slot allocates it or when the descriptor of its
allocation cycle marks the allocating request, and it ORs in the mark of a
marked slot that joins it. A marked entry takes no new waiter, so a new miss
of the same key allocates an entry of its own. The one exception is a
request accepted no later than the cycle of the descriptor that marks the
entry. Its stage-1 compare saw the entry unmarked, so it can join in the
next cycle, and the slot compare of that cycle marks the request itself. The
``mreq`` record carries the entry's mark ORed with the entry's match in the
cycle in which the crossbar takes the request, in ``MREQ_MARK_LSB``. While
the request is held on ``mreq``, the mark bit can rise but never falls.

Every mark compare sits in ``pst_l1tlb``. The descriptor is registered in
``l1_mk_desc_q`` and compared in the next cycle with every slot and with the
request in stage 2 of each port. Each miss-queue entry, the entry being
allocated and the request on ``mreq`` compare the live descriptor of the
current cycle.

A fill is written only when its ``RREC_AO`` flag is clear and its miss-queue
entry is unmarked, and the epoch rule of Fills still applies to it. A marked
fill is checked against every waiting slot and answers them as an unmarked
one would. A slot that fails its check replays with its mark, and a fill
that the epoch rule drops is asked for again with the entry's mark kept. A
marked slot that replays after its entry was filled, after a fault of
another class or while it waits for a free entry therefore allocates a
marked entry, and the walk it causes writes nothing either.

Flushes
-------

A flush in cycle ``t`` cancels every lookup of a flushed port that was
accepted before ``t`` and is still unanswered at the end of ``t``. A lookup
accepted in ``t`` is in stage 1 and is served as usual, and a response that
is valid in ``t`` was registered in ``t - 1`` and stands. The flush inputs
come late in the cycle, so they only gate the D inputs of these flops of the
flushed ports:

* The response valid flops are cleared. Every response that would be
  registered in ``t`` (a stage-2 hit, a direct fill answer or a drained
  parked answer) belongs to a lookup accepted before ``t``.
* Every pending slot is freed, whatever its state. The slot that a stage-2
  request takes in ``t`` stays free too. The flush is applied after every
  other slot update, so a Sent slot is freed even when the late fill kill
  of the same cycle would send it back to replay.
* A replay in stage 1 is dropped from the stage-2 valid flop. A new lookup
  in stage 1 is not.
* The forwarded miss-queue entry of a stage-2 request is dropped, so a
  request in stage 1 never joins an entry through a flushed request.

The miss routing of stage 2 is not gated. A flushed request in stage 2
still allocates or joins a miss-queue entry, and a new entry's request
still goes into the ``mreq`` register, but the request waits in no slot.

A miss-queue entry that has no live waiter at the end of ``t`` is
orphaned. A live waiter is a waiting slot of a port that is not flushed, or
a stage-2 request of such a port that joins or allocates the entry in
``t``. The orphan flag (``u_missq.mq_orph_q``) is set at the end of ``t``
and is cleared when the entry frees. Stage 2 masks the merge vectors of its
request with the orphan flags, because a request accepted in ``t`` made its
stage-1 compare before the flag was set. A miss that matches only an
orphaned entry therefore allocates an entry of its own, and the same key can
then sit in two entries. The notice block ignores orphaned entries, so the
notice of an orphan drops no ready. In the flush cycle itself the notice
block does not know about the flush, so the notice of an entry that the
flush orphans can still drop the ready of a flushed port for one cycle.

.. list-table::
   :header-rows: 1

   * - Orphan entry state
     - Handling
   * - Send state
     - Freed in the cycle after the flush without a request, because the
       send pick skips orphans. An entry that the send pick loads into
       ``mreq`` in the flush cycle is held as below.
   * - Request in the ``mreq`` register, not yet accepted
     - Held until accepted, as the handshake demands
   * - Request accepted
     - ``mq_orphan`` bit raised, until the answer arrives

The ``mq_orphan`` bit of an entry rises in the cycle after both the flush
and the acceptance of its request, and is low from the cycle after the
entry's one answer. The answer is handled as follows:

* ``STATUS_CANCELLED`` frees the entry and writes nothing.
* A translation is written under the rules of `Fills`_ (epoch rule,
  answer-only flag and mark) and answers nobody.
* A translation that the epoch rule drops is not asked for again. The entry
  frees.
* A fault or an error answers nobody and frees the entry.

``STATUS_CANCELLED`` never reaches a lookup port. A waiting slot that meets
one, which only a fault elsewhere in the block can cause, replays as it
would after a failed check, and ``pst_l1tlb_sva`` flags the fill.

Flushes in consecutive cycles are independent. A lookup accepted in the
first flush cycle is cancelled by the second one unless it has been
answered.

Errors
------

A parity error or a mismatched valid pair is found in any cycle in which a
lookup is in stage 1, on every entry at once and whichever ports are looking
up. Every failing entry is cleared. A multi-hit is found in stage 2 and
clears every entry involved. The entries cleared by these checks in one cycle
form one vector, so an entry found by two ports, or by the parity check and a
multi-hit together, is counted once. A multi-hit entry that was already
invalid is not counted.

``pst_l1_errcnt`` registers the vector, counts its bits in the next cycle and
adds the number to a count register. Every cycle in which the register is not
zero, ``ras_valid`` is high and ``ras_count`` carries as much of the count as
``RAS_NUM_W`` bits hold, and that much is taken off the register. With at most
64 entries the whole count leaves in one event, and the register never drops
a detection. The event goes out two cycles after the detection, with class
``RAS_L1_PARITY``, core ``core_id`` and the VA of the lookup that found the
last batch (a multi-hit's port first, else the lowest-numbered port in stage
1).

Answer bound
------------

A hit is answered in cycle 2. A miss is answered within
``T_L1 + R_L1 * T_L2`` cycles, where ``T_L2`` is the L2's part of one request
as the interface specification gives it (section Answer time). ``T_L2``
counts from the first cycle of ``mreq_valid`` to ``fill_valid``. The rules
below give ``T_L1`` and ``R_L1``. They assume no invalidation and no corrupt
entry, because each dropped or killed fill, each hit dropped by a descriptor
and each entry cleared by a check can add one L2 request.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Wait
     - Bound
   * - Stage 2 to ``mreq_valid`` of a new entry
     - 1 cycle when no entry waits to be sent
   * - An entry in send state
     - At most 7 other requests leave first, so at most ``8 * H`` cycles,
       where ``H`` is the longest time that one request stays on ``mreq``
   * - L2 requests per lookup (``R_L1``)
     - 2: one into an entry of any class, then one of its own class
   * - Free miss-queue entry (DTLB only)
     - ``6 * (8 * H + T_L2 + 24)`` cycles in all. Every busy entry frees
       within ``8 * H + T_L2``. Each of the lookup's two requests may wait
       once for the entries busy when it starts to wait, and the at most 15
       older slots, each needing at most two entries, are served ahead of it
       eight at a time
   * - Replay start
     - 24 cycles per replay, for the answers of its port to drain and for
       older replays
   * - Fill to response
     - 1 cycle for the first answer of a port, at most 9 for the others,
       because a hit accepted in the fill cycle can take one response cycle
       first

An ITLB never waits for a free entry, because its eight slots equal its eight
miss-queue entries and every busy entry has a slot waiting on it. The rules
give ``T_L1 = 61 + 16 * H`` for the ITLB and
``T_L1 = 205 + 64 * H + 6 * T_L2`` for the DTLB. Because ``T_L2`` starts when
the request is first presented, ``H`` is at most ``T_L2``, and the
specification states the terms in that form.

.. list-table::
   :header-rows: 1

   * - TLB
     - ``T_L1``
     - ``R_L1``
     - Answer bound
   * - ITLB
     - ``61 + 16 * T_L2``
     - 2
     - ``61 + 18 * T_L2``
   * - DTLB
     - ``205 + 70 * T_L2``
     - 2
     - ``205 + 72 * T_L2``

A flush that does not cancel a lookup counts for it as one invalidation
(interface specification, Answer time). Orphaned entries stay busy until
their answers arrive, and each frees within ``8 * H + T_L2`` like any busy
entry, so in the ITLB a fetch miss accepted after a flush can wait that long
for a free entry, which the ITLB constants above leave out.

These figures come from the rules above and the RTL, not from a proof. The
replay-start rule counts every older slot once. A lookup whose miss-queue
entry is freed by a fill in its own stage-2 cycle replays without sending a
request, and neither that replay nor a second replay of an older slot is
counted in the constants. Each such replay costs at most one more replay
start, which is far less than the ``T_L2`` terms that ``H`` brings in.

Reset
-----

``rst_n`` clears every valid bit, used flag, slot, miss-queue entry, orphan
flag and pending event. A flush is ignored while ``rst_n`` is low. ``lk_req_ready`` is low while ``rst_n`` is low and high in the
first cycle after it rises.

Verification
------------

The testbench in ``dv/unit/l1tlb`` drives every port with random lookups on
fixed seeds and answers misses from a behavioural model of the crossbar and
slice side. The model derives page tables from a hash of the context and VPN,
with 4 KiB, 2 MiB and 1 GiB guest pages, splintered nested pages, global
pages, faults of both stages and injected errors. It answers at random
latency, withdraws some notices and edits the tables before each invalidation.
Every response is compared with the model's own walk of that request. A
translation must come from a table generation no older than the last
invalidation completed before the lookup was accepted. A store in nested mode
must only be translated after a store walk set the dirty bit. The model
sets ``RREC_AO`` on the result of every marked miss request and, in the
random tests, on 2 % of the others. It keeps every descriptor that retires a
context, and checks at every array write that no such descriptor has met
the written request since its miss-queue entry was allocated, except one of
the fill cycle itself, which must kill the fill. Every test also
measures ``H`` and ``T_L2`` (from the first cycle of ``mreq_valid`` to the
fill) and fails if a lookup that met no descriptor, dropped fill, error event
or bit flip took longer than the bound of Answer bound computed from them.

The checker ``pst_l1tlb_sva`` (bound into every instance, in this testbench
and at the top level) checks that every accepted ID is answered exactly once
unless a flush cancels it,
ready and valids in reset, the
notice and fill pairing, the miss request hold, and the acknowledgment timing.
It also checks that a new miss leaves as many free entries as slots wait to
replay and that every error event carries a count. ``pst_l1_array_sva``
checks that at most one entry is selected and that no two sound entries can
both hit one lookup. ``pst_l1_slots_sva`` numbers the slots in acceptance
order and checks that no replay passes an older slot in replay state.
``pst_l1_missq_sva`` checks that an entry in send state is passed by at most
seven others. ``pst_l1tlb_sva`` also checks the flush and the mark:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Fails on
   * - ``a_l1_no_marked_write``
     - An array write from a marked miss-queue entry or from a fill with
       ``RREC_AO`` set
   * - ``a_mreq_marked``
     - A request on ``mreq`` without the mark while its miss-queue entry is
       marked
   * - ``a_mreq_hold``
     - A held miss request that changes before acceptance. Only its mark
       bit may change, and only from 0 to 1
   * - ``a_no_cancelled_answer``
     - An answer for an ID that a flush cancelled and that has not been
       accepted again, or an answer in the cycle after the ID's acceptance
   * - ``a_no_cancel_status``
     - ``STATUS_CANCELLED`` on ``lk_rsp_status``
   * - ``a_cancel_orphan_only``
     - A ``STATUS_CANCELLED`` fill for an entry whose ``mq_orphan`` bit is
       low
   * - ``a_orphan_fall``, ``a_orphan_after_fill``
     - An ``mq_orphan`` bit that falls other than in the cycle after a fill
       of its entry, or is high in that cycle
   * - ``a_orphan_taken``
     - An ``mq_orphan`` bit that is high while its entry is not orphaned or
       its request is on ``mreq``
   * - ``a_no_orphan_join``, ``a_orphan_no_waiter``
     - A stage-2 request that joins an orphaned entry, or a slot that waits
       on one

The answer limit of ``pst_l1tlb_sva`` is the define
``PST_L1_ANSWER_BOUND``, which this testbench sets to 8,192 cycles because its
model answers every miss request in a known time. At the top level it is
left at 0 (no limit), and the answer-time monitor checks the bound of the
specification instead, because a slow memory with ``WALK_TIMEOUT`` at 0 may
hold a lookup for longer.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``l1tlb_dtlb_random``, ``l1tlb_dtlb_random_seed2``,
       ``l1tlb_itlb_random``
     - 30,000 cycles of random lookups, context switches, all eight
       invalidation types in batches of one to three, epoch drops, withdrawn
       notices and errors
   * - ``l1tlb_dtlb_random_hot``, ``l1tlb_itlb_random_hot``
     - As above with fewer pages, rare invalidations and long context
       phases, so hits and fills meet on the same port more often
   * - ``l1tlb_dtlb_faults``, ``l1tlb_itlb_faults``
     - As above, with single-bit flips in the array and a reset under traffic
       every 9,000 cycles
   * - ``l1tlb_dtlb_directed``, ``l1tlb_itlb_directed``
     - Load and store to one fresh page in one cycle, user and supervisor
       merged in both orders, miss latency with L2-hit timing, a fill during
       a hit stream, hit throughput
   * - ``l1tlb_dtlb_kill``, ``l1tlb_itlb_kill``
     - A descriptor in the stage-1 and stage-2 cycles of a hit, which must
       miss, and one cycle later, which must hit
   * - ``l1tlb_dtlb_multihit``, ``l1tlb_itlb_multihit``
     - An entry copied over a second one, which must be found, cleared and
       refetched
   * - ``l1tlb_dtlb_victim_hit``, ``l1tlb_itlb_victim_hit``
     - A lookup accepted in the cycle a fill replaces the entry it would hit,
       which must miss and be answered with its own translation
   * - ``l1tlb_dtlb_errcount``, ``l1tlb_itlb_errcount``
     - Seven corrupt entries found in one cycle on every port, one in each of
       three consecutive cycles, and a multi-hit on every port with a parity
       error in the same cycle. The sum of ``ras_count`` must equal the
       number planted (7, 3 and 3).
   * - ``l1tlb_dtlb_starve``
     - Eight held fills fill the miss queue, a miss on port 1 then waits
       for an entry while younger misses stream in on port 0, and the fills
       are released one at a time. The waiting miss must send the first miss
       request after it.
   * - ``l1tlb_dtlb_free_round``
     - A lookup parked behind eight busy miss-queue entries while a
       two-descriptor batch drops all eight fills, the same with a flipped
       parity bit masking an older replay's hit, and the batch again with one
       miss request accepted every fourth cycle. Each case is compared with
       an undisturbed twin, and the added delay must be above zero and at
       most ``9 * T_L2`` per event
   * - ``l1tlb_dtlb_classjoin``, ``l1tlb_itlb_classjoin``
     - A supervisor lookup merged behind a user lookup that faults, followed
       by a stream of user lookups to the same supervisor-only page. It must
       be translated after exactly one supervisor miss request.
   * - ``l1_mark_slots``
     - Descriptors that retire the context of pending slots and miss-queue
       entries, around the slots' replays, allocations and joins: every
       request sent for a marked slot carries the mark, and no fill of a
       marked request is written
   * - ``l1_mark_send``, ``l1_mark_send_itlb``
     - A retiring descriptor one cycle before, in and one cycle after the
       cycle in which the crossbar accepts a miss request, and an unrelated
       descriptor, on the DTLB and on the ITLB. The request must carry the
       mark when the descriptor came before or in its acceptance cycle, and
       must not when it came one cycle later. In all three cases every
       request sent again carries the mark and the fill is not written.
       After the unrelated descriptor the request is unmarked and its fill
       is written.
   * - ``l1_flush_hit``, ``l1_flush_hit_itlb``
     - A hit flushed one cycle before its acceptance, in it and one, two and
       three cycles after it, with a flush of its own port, the other port
       and both ports. Its ID is reused in the flush cycle or the next one
       whenever it is free. The hit must be cancelled exactly when it was
       accepted before the flush and answers after it, and the lookup that
       reuses the ID must hit with its own translation in two cycles.
   * - ``l1_flush_miss``, ``l1_flush_miss_itlb``
     - A miss flushed 0 to 10 cycles after its acceptance, across its miss
       request, notice, fill and response, with the orphan answered by
       ``STATUS_CANCELLED``, a translation, an answer-only translation and a
       fault. The miss must be cancelled exactly when the flush comes after
       its acceptance and before its response in cycle 9. The ``mq_orphan``
       bit must rise in the cycle after both the flush and the request's
       acceptance and fall in the cycle after the fill. Afterwards the miss
       queue must be empty, and a new lookup of the page must hit only
       after an orphan's translation. A lookup of the page accepted in the
       flush cycle on another port must send a request of its own.
   * - ``l1_flush_replay``
     - A store that joins a load's entry and fails the dirty check on the
       clean-page fill, and a miss parked on a full miss queue, with its
       port flushed at every cycle from its acceptance to one cycle after
       its answer in an undisturbed run, and its ID reused in the flush
       cycle or the next one. It must be cancelled exactly when the flush
       comes after its acceptance and before that answer.
   * - ``l1_flush_kill``, ``l1_flush_kill_itlb``
     - A held fill with two waiters on port 0 and one on the last port, with
       port 0 flushed in the notice cycle, the fill cycle and the cycle
       after the fill, with and without a late fill kill. Only the direct
       answer of a standing fill in the cycle after the fill may be given
       on port 0.
   * - ``l1_flush_masks``, ``l1_flush_masks_itlb``
     - Misses on every port flushed together, flushes of an idle port and
       with an empty mask during a miss (answered in 9 cycles, no orphan),
       flushes in two consecutive cycles over a hit stream, and three
       misses behind a slow ``mreq_ready`` flushed while one request is
       held on ``mreq``
   * - ``l1_flush_random``, ``l1_flush_random_itlb``
     - The random test with a flush of random ports in 1.2 % of cycles,
       half of the orphans answered with ``STATUS_CANCELLED`` and IDs reused
       in flush cycles. The testbench cancels every lookup that the rule
       cancels, fails on any answer to it, and requires the ``mq_orphan``
       bit of every accepted entry whose key no surviving lookup holds by
       the cycle after the flush, or the cycle after its acceptance.
   * - ``l1_fill_desc``
     - A held fill with three waiting lookups and a stream of lookups to its
       page, met by a covering descriptor one cycle before, in, and one and
       two cycles after the fill cycle, and by one that does not cover it in
       the fill cycle. A covered fill answers no waiter and is asked for
       again, no entry keeps the covered translation, and a fill that stands
       answers its first waiter in the next cycle.

The following figures are measured by ``make test`` in the directed tests.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Hit latency, cycles after acceptance
     - 2
     - 2
   * - Hits per port per cycle
     - 1
     - 1.000
   * - L2-hit miss latency, idle port
     - 9
     - 9
   * - L2-hit miss latency, hit stream on the same port
     - 9
     - 9

The random tests print the longest answer of a lookup that met no
invalidation or error, with the bound of Answer bound computed from the
``H`` and ``T_L2`` that they measured (``make test FILTER=l1tlb_``, in
cycles). They also print how many miss requests were marked, how many fills
were answer-only or killed, how many array writes were checked, and how many
marked slots joined an unmarked entry. The figures of release 1.0 were
measured before the answer-only mark and are not repeated here. Take the
current ones from that command.

Synthesis
---------

The figures below come from ``syn/synth.sh l1tlb`` (DTLB) and
``syn/synth.sh itlb`` (ITLB) at the slow corner on the unplaced netlist, on
L1 RTL from before the answer-only mark, the registered fill kill and the
flush inputs. They have not been taken again since. A
path counts as failing below 222 ps of slack, a tenth of the period, because
the netlist carries no wire delay. The netlist keeps the array, the pending
slots and the miss queue as modules of their own.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Worst slack (ps)
     - Endpoints under 222 ps
   * - DTLB, 48 entries, 2 ports
     - 112,578
     - 13,858
     - 401.0
     - 0
   * - ITLB, 32 entries, 1 port
     - 62,762
     - 8,879
     - 504.6
     - 0

The worst path of the DTLB runs from the slot states through the count of
waiting replays and the allocation in stage 2 into the miss request register.
The worst path of the ITLB runs from ``notice_mqid`` through the notice block,
the acceptance and the stage-1 port select into the error address register,
and the same path is the second worst in the DTLB (406.3 ps). In that RTL
the descriptor match reached only the response valid, the slot state and
the array clears. It now also reaches the mark compares of the miss-queue
entries, the mark bit of ``mreq`` and the fill-kill register, and the slot
compares take the registered descriptor. The flush inputs reach only the D inputs
of the slot states, the response valids, the stage-2 valid and forward
flops and the orphan flags. The orphan flags also take the stage-2 joins,
so the stage-2 routing now ends in them as well as in the miss request
register.

Corner cases
------------

A miss that reaches stage 2 in the fill cycle of its page, or in the cycle
after it, replays instead of joining. After a translation the replay hits. After
a fault or an error it misses again and pays a second miss-queue round trip.

In the DTLB, while no more entries are free than slots wait to replay, a new
miss that cannot join an entry becomes a replay itself and pays at least two
more cycles.

A lookup that failed its check against a fill of another class allocates an
entry of its own class even when an entry of the other class holds the same
page, so one TLB can then send two requests for one page.

A miss that is in stage 2 in a flush cycle of its port still allocates an
entry and sends its request, which is orphaned at once and costs one L2
request. A lookup of the same page that comes after the flush sends a
request of its own while the orphan's is outstanding.

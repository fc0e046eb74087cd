Unit interfaces
===============

This guide gives the contract at every boundary inside ``pst_top``. Field
layouts, encodings and widths are in ``rtl/include/pst_defs.vh``, and the
coverage rules of every invalidation type are the functions of
``rtl/include/pst_inv_match.vh``. The port names below are the ports of each
unit as ``pst_top`` connects them. Every unit runs on ``clk`` and resets on
``rst_n`` (active low, asynchronous), and every valid, ready, credit and
acknowledge output is low while ``rst_n`` is low.

TLB numbering
-------------

Core ``c`` owns ITLB ``2c`` and DTLB ``2c+1``. Its lookup ports are fetch
``3c``, data 0 ``3c+1`` and data 1 ``3c+2``. The DTLB's port 0 is data 0.

Packed records
--------------

.. list-table::
   :header-rows: 1

   * - record
     - fields, low to high
     - use
   * - ``CTX``
     - mode, VMID, tag ID (PCID in guest modes, ASID in host mode), stage-1
       root page, stage-2 root page
     - active context of a core, snapshot in every miss
   * - ``MREQ``
     - miss-queue ID, 4 KiB VPN, access type, user, core, ``CTX``
     - L1 miss request; also the walk request, with the MSHR ID in the
       miss-queue ID field and the core of the allocating request
   * - ``SREQ``
     - ``MREQ``, source TLB
     - crossbar to slice
   * - ``RREC``
     - status, combined size, guest size, global, page number, permissions,
       memory type, guest dirty, fault stage, fault level, cause, table-walk
       flag, fault IPA, epoch
     - walk results and fills. The status is ``STATUS_CANCELLED`` for the
       answer of a cancelled request inside the block
   * - ``INVD``
     - type, page, tag ID, VMID
     - invalidation descriptor
   * - ``RASE``
     - class, core, address
     - error event

In an ``RREC`` the page number is the base of the combined page. The guest
size is the stage-1 page size, which equals the combined size in host mode. In
host mode and with stage 2 off, the guest dirty bit is set whenever write
permission is set. For a stage-2 fault on the final access, the fault IPA
carries the page number and the L1 inserts the request's offset bits. For a
stage-2 fault on a table access, it carries the descriptor's IPA. The fault
IPA is zero for stage-1 faults and errors. The tag ID of a host-mode context
is the ASID, its VMID is zero and its stage-2 root is zero. The stage-1 root of
a context is part of every non-global tag.

L1 to crossbar
--------------

``mreq_valid`` and ``mreq_ready`` form a valid/ready handshake and the payload
is held while valid is high and ready low. A miss-queue ID is used by at most
one outstanding request of a TLB. Every accepted request gets exactly one
fill with its miss-queue ID, unless reset intervenes.

Crossbar to slice
-----------------

The crossbar picks the slice by an XOR fold of the 36-bit VPN into
``log2(NUM_SLICES)`` bits (bit groups ``[1:0]``, ``[3:2]`` and so on for four
slices). ``sreq_valid`` is a one-cycle transfer with no ready. The crossbar
holds ``SLICE_INQ_DEPTH`` credits per slice, spends one per transfer, and
the slice returns each with a one-cycle ``sreq_credit`` pulse when it frees
an input-queue entry.

Slice returns
-------------

A slice announces a return with ``ret_pre_valid`` (destination TLB and
miss-queue ID) in cycle ``c`` and presents ``ret_valid`` with the same
destination and ID and the record in cycle ``c+1``. A notice may be cancelled
by leaving ``ret_valid`` low in ``c+1``. A slice asserts ``ret_pre_valid``
only while it holds one of its ``XBAR_RET_CREDITS`` return credits, and the
crossbar returns each with a ``ret_credit`` pulse. The crossbar accepts every
announced return.

Crossbar to L1
--------------

For each TLB, ``notice_valid`` with a miss-queue ID in cycle ``d`` is followed
by ``fill_valid`` with the same ID in cycle ``d+1``, or by nothing if the
notice was cancelled. A TLB receives at most one fill per cycle. Without
contention a return announced by a slice in cycle ``c`` gives the notice in
``c+1`` and the fill in ``c+2``. The L1 drops the ready of every port that
will answer a waiter of that entry in cycle ``d``, so the fill's responses,
driven from cycle ``d+2``, never meet a hit.

Slice to walker
---------------

``wreq_valid`` and ``wreq_ready`` form a handshake per slice. The walker
answers every accepted request exactly once on ``wrsp_valid`` (one-hot by
slice) with the MSHR ID and the record. At most one response leaves per cycle,
and the slice accepts it unconditionally.

Walk caches
-----------

A lookup issued in cycle ``u`` (``s1_lk_valid`` or ``s2_lk_valid``) is
answered by ``s1_rsp`` or ``s2_rsp`` in cycle ``u + PWC_LAT``. The S1WC
answers with the deepest cached table pointer for the key. An entry of level
``L`` holds the descriptor read at level ``L``, so a walk that hits it goes
on at level ``L+1``. The stage-2 lookup answers from the NTLB and the S2WC
together. ``PWC_LAT`` is 3. Each structure selects one entry in cycle
``u+1``, the lowest hit entry of the deepest level that hit, and checks it in
cycle ``u+2``. A parity error in the selected entry gives a miss and clears
the entry. A descriptor broadcast in cycle ``t`` is in effect for every
lookup issued in cycle ``t+1`` or later, and a lookup issued in cycle ``t``
itself answers a miss in a structure that the descriptor clears. A lookup
issued in cycle ``t-1`` answers a miss in a structure whose selected entry
the descriptor clears, or a fill writes, at the end of cycle ``t``. A lookup
issued in cycle ``t-2`` can still return an entry cleared at the end of
``t``, in cycle ``t+1``, and the walker's stale marking in cycle ``t`` keeps
that answer from a fill or a result. Fills are written one per cycle per
structure under the epoch rule below.

Walker to memory port
---------------------

A walk context has at most one read outstanding. ``rd_valid`` and ``rd_ready``
form a handshake, and ``rd_rsp_valid`` returns the 64-bit descriptor with the
context number and a poison flag, with no back-pressure. ``cancel_valid``
pulses for one cycle with ``cancel_ctx`` when a walk that has a read or an
update outstanding, or held on ``rd_valid`` or ``ad_valid``, ends by timeout.
It is never raised in a cycle in which ``rd_rsp_valid`` or ``ad_rsp_valid``
names the same context. The memory port then discards the response of that
context's outstanding read, including a read taken in the cycle of the
cancel, and the update engine abandons that context's pair without a
response. A read or update of the cancelled context that is held on
``rd_valid`` or ``ad_valid`` and not taken in that cycle is withdrawn, so the
valid falls in the next cycle. A context cancelled by its slice withdraws
a held read or update the same way, without ``cancel_valid``. These are the
only cases in which the walker lowers a valid before its ready.

Walker to update engine
-----------------------

The walker hands over one descriptor at a time per context (``ad_valid``,
``ad_ready``): its address, the value the walk used, the bits to set and the
format. The update engine answers each request once with a status: done,
changed, retries exhausted, no exclusive support, poison, or aborted. It
reads ``stale`` before it issues each exclusive read and each exclusive
write, and answers aborted instead of issuing either for a stale context.

Update engine to memory port
----------------------------

An exclusive read (``xrd``) allocates an AXI ID that stays with the context
until the exclusive write's response (``xwr``) or a release (``xrel``). After
every exclusive read response the update engine issues exactly one of the
two.

Shootdown broadcast
-------------------

A batch of ``N`` descriptors is broadcast in ``N`` consecutive cycles with
``bc_valid``. The crossbar takes ``bc_valid`` alone, for the crossed bits
of `Answer-only requests`_. ``bc_first`` marks the first, ``bc_last`` the last, and
``bc_single`` is set on a batch of one. ``bc_epoch`` carries the batch's new
epoch on every descriptor and ``epoch`` is the shootdown unit's current
epoch. The L1s, the slices and the walk caches take the new epoch at the
first descriptor. The walker takes it only after the last descriptor, so that
no walk result carries the new epoch before the walker has matched every
descriptor of the batch.

Each agent pulses ``inv_ack`` exactly once per batch, in or after the cycle
of ``bc_last``, once every descriptor of the batch is in effect there. The
shootdown unit starts no batch before every acknowledgment of the previous
one has arrived, and none while any ``old_fill`` is high. ``old_fill`` is
high while a unit holds a fill of status translation whose epoch is older
than its current epoch.

Epoch rule
----------

A fill is accepted when ``pst_epoch_accept`` is true for its epoch, the
receiver's current epoch, whether the last batch held one descriptor, and
whether that descriptor covers the fill. A dropped translation is requested
again by its requester. Faults and errors are never cached and are delivered
whatever their epoch.

Answer-only requests
--------------------

A request that was outstanding when a descriptor retired its context carries
the answer-only mark. Its result is still returned to every requester that
waits for it, but it is written into no L1 entry, no L2 entry and no walk
cache, and no later miss merges into it. ``pst_inv_marks`` decides which
descriptors mark which contexts. It compares the mode, VMID and tag ID only,
so every holder of a request of one context takes the same decision for the
same descriptor.

The mark travels in the ``MREQ`` record (``MREQ_MARK_LSB``), and so in
``SREQ`` and in the walk request, and the answer-only flag of a result travels
in the ``RREC`` record (``RREC_AO_LSB``).

.. list-table::
   :header-rows: 1

   * - holder
     - how it takes the mark
   * - L1 pending slot, replays included
     - Registered compare: the descriptor is registered, compared with every
       slot's context in the next cycle, and the mark is set at the end of
       that cycle. A slot that hands its request to a miss-queue entry in
       that cycle passes the compare result on.
   * - L1 miss-queue entry
     - Compares every descriptor while it is allocated, takes the mark of
       the slot that allocates it and ORs in the mark of a marked slot that
       joins it. A marked entry takes no new waiter.
   * - Miss request on ``mreq``
     - The entry's mark ORed with the entry's match in the cycle in which
       the crossbar accepts the request.
   * - Crossbar request register, slice input queue, slice S0 to S3
     - A crossed bit, set by any ``bc_valid`` at all in a cycle in which the
       request is held there, including the cycle in which the next holder
       takes it. The crossbar has ``sdn_bc_valid`` for this alone. A request
       stays in the crossbar's register for exactly the cycle in which the
       slice takes it, so there the crossed bit is that cycle's
       ``bc_valid`` ORed into the mark, with no flop.
   * - MSHR, park and replay entry
     - Takes the request's mark ORed with its crossed bit, and compares every
       descriptor while it holds the request. A marked MSHR takes no merge
       and no fill-window join, and does not write the L2.
   * - Walk request on ``wreq``
     - The MSHR's mark ORed with the MSHR's match in the cycle in which the
       walker accepts the request.
   * - Walk context
     - Takes the request's mark, compares the descriptor of the cycle in
       which it is loaded and of every later cycle until its result leaves.
       A marked context takes every walk-cache answer captured after it is
       marked as a miss, issues no S1WC, S2WC or NTLB fill, returns its
       result with ``RREC_AO`` set, and stays marked through every restart.

A slice forwards a walk result with ``RREC_AO`` set when the result has it
set or the MSHR is marked. An L1 writes a fill only if the fill's ``RREC_AO``
is clear and its miss-queue entry is unmarked, and the epoch rule still
applies to the fills that it writes. A fill that the epoch rule drops is
asked for again with the entry's mark kept. Hits of the L1 and of the L2 are
unchanged, because the entries that they read were all written by unmarked
requests.

Cancellation
------------

A flush (``lk_flush_valid`` with ``lk_flush_ports``) cancels the lookups of
the masked ports that are outstanding at the start of its cycle (interface
specification, section Flushes). The cancellation travels down the miss path
as registered level signals, never as a credited message, so it cannot be
held up by traffic. Every signal below is low while ``rst_n`` is low.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``flush_valid``, ``flush_ports``
     - ``pst_top`` to each L1
     - The core's flush, with the ITLB taking mask bit 0 and the DTLB bits
       1 and 2 as its ports 0 and 1
   * - ``mq_orphan``
     - each L1 to every slice, ``MQ_ENTRIES`` bits per TLB
     - Registered. Bit ``e`` is high while miss-queue entry ``e`` is
       orphaned and its one request is still unanswered. ``pst_top`` packs
       the vectors of all TLBs into ``l1_orphan``, with entry ``e`` of TLB
       ``t`` at bit ``t * MQ_ENTRIES + e``.
   * - ``wcancel``
     - each slice to the walker, ``MSHR_SLOTS`` bits per slice
     - Registered. Bit ``m`` is high while MSHR ``m`` cancels its walk, and
       bits at or above ``NUM_MSHRS`` are low. In the walker, MSHR ``m`` of
       slice ``s`` is bit ``s * MSHR_SLOTS + m``.
   * - ``cancel_count``
     - walker to ``pst_ras``
     - One-cycle pulse for every ``STATUS_CANCELLED`` result that leaves the
       walker
   * - ``STATUS_CANCELLED``
     - slice and walker records
     - Status value 3 in an ``RREC``. It never reaches a lookup port.

L1 TLB
~~~~~~

In the flush cycle the L1 kills the masked ports' lookups in stage 2 and
their replays in stage 1 (a lookup accepted in the flush cycle is served), frees their pending slots whatever their state,
and keeps every response of those slots out of the response registers, so no
response of a cancelled lookup is valid from the next cycle on. A miss-queue
entry that is left with no live waiter is orphaned, and no miss joins it from
then on. Its ``mq_orphan`` bit rises in the cycle after both the flush and
the acceptance of its request on ``mreq``. An orphaned
entry whose request has not yet been presented on ``mreq`` may be freed
without sending it. A request already presented stays on ``mreq`` until it
is accepted, as the handshake requires, and is then answered as dead. The
orphan decision takes the joins of its own cycle into account, and a stage-2
request that matched an entry in stage 1 joins it only if the entry is not
orphaned by then, so no live lookup ever waits on an orphaned entry. An orphaned entry frees on its one answer, which is either
``STATUS_CANCELLED`` or a result. A translation is written under the usual
rules unless it is answer-only, and it answers nobody. Its ``mq_orphan`` bit
is low from the cycle after the answer. A ``STATUS_CANCELLED`` fill for an
entry that is not orphaned is a fault of the design, and the L1 checker
flags it.

Because the slice registers ``l1_orphan`` once, it sees a bit fall two cycles
after the answer. A new request of the same entry cannot reach the slice's S2
before the fifth cycle after that answer (allocation, ``mreq``, the crossbar
register, the input queue and S0 and S1), so a stale bit never meets the
entry's next request.

L2 slice
~~~~~~~~

The slice registers ``l1_orphan`` on arrival. A request is dead while the
registered bit of its TLB and miss-queue ID is high. The rule is a level, so
a waiter, a park entry, a queued request and a request in the pipeline are
all dead from the cycle in which the bit is seen until they are answered.

- A lookup that is dead at S2, from the input queue or from the park queue,
  is answered at once with ``STATUS_CANCELLED``, on the return credit that
  it reserved in S0, whether it hits or misses. It takes no waiter and no
  MSHR, and leaves the park queue.
- A dead head of the park queue replays without waiting for a free MSHR, so
  that it is answered.
- When an MSHR forwards a result, every dead waiter gets
  ``STATUS_CANCELLED`` instead, whatever its access type and privilege,
  and a live waiter gets the result under the usual rules. A dead waiter
  never makes the MSHR walk again.
- An MSHR whose waiters are all dead cancels, judged on its waiters after
  the merges and fill-window joins of the same cycle, so a live miss that
  merges in that cycle keeps it alive. An MSHR with no waiter never cancels.
  An MSHR that already holds its walk result cancels without a ``wcancel``
  bit: it forwards ``STATUS_CANCELLED`` to its dead waiters and drops a fill
  that has not yet been granted S0. A fill granted before the cancel is
  written, and the MSHR counts as a writer of its page until the fill's
  settle window ends, so a second MSHR never writes the page into another
  way.
- A miss that is dead at S3 sends no walk request. It is answered
  ``STATUS_CANCELLED`` as a waiter of an MSHR that is cancelled from its
  allocation, or by another path that takes no walk.
- An MSHR whose waiters are all dead and that has no result cancels. If its walk request has not
  been accepted, it withdraws the request and forwards
  ``STATUS_CANCELLED`` to each waiter at once. Otherwise it raises its
  ``wcancel`` bit and waits for the walker's one result. From the cycle
  after it cancels it takes no merge and no fill-window join, counts as an
  MSHR that does not write for the no-fill rule, and never writes the L2.
  It forwards ``STATUS_CANCELLED`` to every waiter when the result arrives,
  whatever the result is, and then frees. Its ``wcancel`` bit is low from
  the cycle in which it frees, so a new walk request of that MSHR never
  meets it.
- A withdrawn walk request is the one case in which a slice lowers
  ``wreq_valid`` before ``wreq_ready``. It falls in the cycle after the
  MSHR cancels. A request that the walker takes in the cycle in which the
  MSHR cancels is covered by ``wcancel`` from the next cycle.

Walker
~~~~~~

A busy walk context whose slice and MSHR have their ``wcancel`` bit high is
cancelled from that cycle on, and the flag holds until its result leaves.
A cancelled context is offered to no read or update arbiter. A read or
update held in the walker's request register and not taken in the cancel
cycle is withdrawn without ``cancel_valid``, because neither port has seen
it. One already taken by ``pst_axi`` or ``pst_adupd`` is dropped with
``cancel_valid`` exactly as at a walk timeout, so the orphaned-ID rule applies and ``pst_adupd`` abandons a pair
whose exclusive write it has not queued. The context sends no walk-cache
fill and returns exactly one result, ``STATUS_CANCELLED``, through the result
port, where cancelled results go ahead of the others. It then takes new
work. A context whose result has already left, including one in the fill
phase, is not cancelled and finishes as usual. A context that is both
cancelled and expired returns ``STATUS_CANCELLED`` and raises no timeout
event.

The walker's cancel results leave within 13 cycles of the rise of
``wcancel``, with every context cancelled at once. With the L1's register,
the slice's input register and the slice's cancel decision, that is cycle 16
after the flush.

Error events
------------

Each source pulses ``ras_valid`` with one ``RASE`` event per cycle at most.
The event goes to the error log. The parity sources (every L1, every slice and
the walk caches) also drive ``ras_count`` (``RAS_NUM_W`` bits), the number of
corrupt entries that the source found and has not yet reported, and
``pst_ras`` adds it to the counter of the event's class in the cycle that
``ras_valid`` is high. A source that finds more corrupt entries in one cycle
than its ``ras_count`` can report keeps the remainder in its own count
register and reports it in the following cycles, so no detection is lost and
none is counted twice. ``ras_count`` is at least one whenever ``ras_valid``
is high. The walker, the register block and the shootdown unit report one
error per event.

Slice pipeline rules
--------------------

The slice keeps these rules, which the slice pipeline model checks (see the
models guide, Slice pipeline model):

* The valid flops are read again in S2, so a clear that lands while a lookup
  is in S1 turns the lookup into a miss.
* No fill wins S0 in a cycle that carries a descriptor, and a fill's epoch is
  checked when it wins S0, not when it arrives.
* A whole-slice flush wins over a fill in the same cycle. A lookup's S2
  clear gives way to a fill of the same way in the same cycle, and skips a
  way that a fill wrote while the lookup was in S1.
* The hit epoch stays at the previous epoch until every descriptor of the
  batch has been received and is in effect, so a hit may carry an older
  epoch than the one current in S2. An older epoch only makes a receiver
  drop the fill.
* A by-VA probe never takes the S0 slot reserved for the sweep, so a sweep
  ends within its bound under any probe and lookup load.

Reset
-----

Every flop that holds control state resets on ``rst_n``. This covers states,
counters, pointers, valid and busy bits, replacement and arbiter state,
epochs and timers. Entry records, queue payloads and pipeline data are not
reset. Each of them is read only while a reset valid bit, queue count or
state says that it holds data, or is written earlier in the same walk or
request than it is read.

Every register without asynchronous reset is listed in
``rtl/reset_waivers.txt`` as module, register and the reason why its value
after reset is never used. ``make elab`` elaborates the layout build with its
hierarchy kept and fails on a register without reset that the list does not
name, and on a list entry that no longer matches a register. When you add a
register without reset, add its line, and if you cannot state the reason,
give the register a reset instead.

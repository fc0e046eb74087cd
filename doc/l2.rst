Crossbar and L2 slices
======================

The L1 misses of every core reach the shared L2 TLB through ``pst_xbar``. The
crossbar sends each miss to one of ``NUM_SLICES`` slices (``pst_l2slice``)
and carries every answer back to the TLB that asked. A slice looks the miss up
in its own 1,024 entries, answers a hit directly and sends a miss to the
walker through its MSHRs. Each slice is also a shootdown agent and runs its
own parity scrub.

Crossbar
--------

Request path
~~~~~~~~~~~~

The crossbar picks the slice of a miss by an XOR fold of its 36-bit VPN into
``log2(NUM_SLICES)`` bits. With four slices, bit 0 of the slice number is the
XOR of the even VPN bits and bit 1 the XOR of the odd ones. Each slice has a
round-robin arbiter over the ``2*NUM_CORES`` TLBs that want it, and the
winner's ``l1_mreq_ready`` is raised in the same cycle. A request is taken
only while the crossbar holds one of the slice's ``SLICE_INQ_DEPTH`` input
credits. The slice returns a credit with ``sreq_credit`` each time it removes
a request from its input queue. The request reaches the slice one cycle after
it was taken, as a registered ``sreq_valid`` pulse.

A request stays in the request register for exactly one cycle, the cycle
in which the slice takes it, so the register needs no crossed-bit flop. The
crossbar ORs that cycle's ``sdn_bc_valid`` into the mark bit of the
``MREQ`` record on ``sreq``, whatever the descriptor. It has
``sdn_bc_valid`` for this alone (see Answer-only requests below).

Return path
~~~~~~~~~~~

Each slice has ``XBAR_RET_CREDITS`` return slots in the crossbar. A slice
announces a return with ``ret_pre_valid`` and gives the record with
``ret_valid`` one cycle later. The oldest waiting return of each slice
competes for its destination TLB, and each TLB picks one slice per cycle by
round robin. A return announced in cycle ``c`` into an empty slot queue can
win in the same cycle, so the TLB sees ``notice_valid`` in ``c+1`` and
``fill_valid`` with the record in ``c+2``. A cancelled return (``ret_valid``
low after the notice) gives a notice without a fill. The slot is freed when
the fill is loaded, and ``ret_credit`` pulses in the cycle of ``fill_valid``.

``old_fill`` is high while a slot or a fill register holds a translation
whose epoch differs from ``sdn_epoch``.

L2 slice
--------

Array
~~~~~

A slice has 128 sets and eight ways, and every way is one ``pst_sram_1p``
instance. Each page size has its own ways and its own set index, so one read
probes all three sizes at once.

.. list-table::
   :header-rows: 1

   * - Ways
     - Page size
     - Set index
   * - 0 to 5
     - 4 KiB
     - VPN bits 6:0
   * - 6
     - 2 MiB
     - VPN bits 15:9
   * - 7
     - 1 GiB
     - VPN bits 24:18

The parameter ``WAYS_4K`` sets the number of 4 KiB ways. Only its default of 6
has been built and tested. Valid bits are flops, two per entry
(``l2_valid_a_q`` and ``l2_valid_b_q``). An entry is valid only when both are
set, and a pair that disagrees is treated as a corrupt entry. Reset and a
slice flush clear every pair in one cycle. The 4 KiB ways are replaced by tree
PLRU after any invalid way of the set has been used.

An entry is a 150-bit word. The whole word is covered by one even parity bit,
so every single-bit flip is detected.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - Mode
   * - 17:2
     - VMID
   * - 29:18
     - Tag ID (PCID or ASID)
   * - 65:30
     - Stage-1 root page
   * - 66
     - Global
   * - 102:67
     - VPN, aligned to the entry's size
   * - 138:103
     - Page number of the combined page
   * - 142:139
     - Permissions {user, execute, write, read}
   * - 145:143
     - Memory type
   * - 146
     - Guest dirty bit at fill
   * - 148:147
     - Guest page size
   * - 149
     - Parity

A lookup hits an entry when the mode, the VMID and the VPN at the entry's
size are equal, and either the entry is global or the tag ID and the stage-1
root are equal too. The stage-2 root is not part of the tag.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Pick one operation, drive every way's RAM address, sample the valid
       pairs
   * - S1
     - RAM read, then on the RAM output the tag compare, parity, permission
       check, probe check and the check against every filter slot
   * - S2
     - Valid-pair check, the S1 results qualified by the valid pairs and the
       filters still active, hit select, ``ret_pre_valid``, valid-bit clears
   * - S3
     - ``ret_valid`` and the record, MSHR allocation or merge, RAS event

S0 serves, from highest priority: an invalidation probe, a fill, a parked
miss, a new lookup from the input queue, a sweep or scrub read. While a sweep
or a scrub is pending, one S0 slot in eight goes to it whatever else waits,
and the first of these slots is the cycle after a filter is installed. A
filter's 128 sets are therefore read within 1,024 cycles under any lookup
load. A fill is prepared one cycle ahead of its S0 slot, and at most one
fill is written every other cycle. No fill is written in a cycle that carries
a broadcast descriptor or in the cycle after it. A fill that is ready in a
broadcast cycle still takes its S0 slot, but writes nothing and waits, so
that slot carries no operation.

Without contention, a request that arrives with ``sreq_valid`` in cycle 3
enters S0 in cycle 4 and, on a hit, raises ``ret_pre_valid`` in cycle 6. The
crossbar then gives the notice in cycle 7 and the fill in cycle 8.

At S2 an entry counts as valid only if its pair was set when the set was read
and is still set. A hit that fails the request's permission check (fetch
needs X, load needs R, store needs W and the dirty bit, a user access needs
U) is a miss, and the entry is cleared so that the walk's result replaces it.
When several ways hit, the lowest one is used. If it fails the permission
check, every way that hit is cleared. Several ways hit when a global page was
written for more than one tag ID, for example, and the walk's entry would
otherwise sit beside a higher copy with the lookup's own tag.

An S2 clear (a failed permission check, a hidden tag hit, a corrupt entry, a
probe or a sweep) applies to the entry that was read in S0. A fill can write
the same way while the read is in S1 or S2, and the clear must not remove the
new entry. A fill in the read's S1 cycle is therefore recorded per way and
blocks the clear of that way, and a fill in the read's S2 cycle takes
priority over the clear in the valid pair update. Only the global flush
takes priority over a fill.

A lookup reserves a return credit in S0 and uses it in S2, so a hit is never
late. While a walk result waits to be forwarded, one credit is kept free for
it.

Misses
~~~~~~

A miss merges into the MSHR whose key is equal (the whole context record,
roots included, and the 4 KiB VPN) while that MSHR has no accepted walk
result, or allocates a new one. The requester is recorded as a waiter. A
result that fails the epoch check leaves the MSHR open while it walks again.

Every accepted whole translation opens the MSHR's fill window, whatever its
page size (4 KiB, 2 MiB or 1 GiB), unless the MSHR is no-fill. A splintered
translation is not written and opens no window. The window lasts until two
cycles after the fill is written, so it covers every lookup that read the set
before the write. A miss of the same key that reaches S3 in the window joins
the MSHR as a waiter when all of these hold:

* the held translation carries the slice's current epoch,
* no broadcast descriptor arrives in that cycle, and
* the held translation passes the permission check that S2 applies to a hit.

The waiter is eligible at once, so the join adds no walk. A translation older
than the slice's epoch is never given to a new waiter, because the L1 would
drop it and the resent miss could join the same MSHR again. A miss that the
held translation would answer but for the epoch or a broadcast in its cycle
is parked instead, and the park queue's head does not replay into a new
MSHR while its key's window stays closed to it. Once the window ends, the
replay reads the written entry and hits, or, when the write was dropped,
misses and walks. A fill that the epoch check drops at the write closes the
window at once.

.. list-table::
   :header-rows: 1

   * - Miss in S3 in cycle ``s``, result in ``r``, fill written in ``f``
     - Outcome
   * - ``s <= r``
     - Merges before the result
   * - ``r + 1 <= s <= f + 2``
     - Joins the held translation. It parks until the window ends if the
       translation is older than the slice's epoch or a broadcast descriptor
       arrives in ``s``, and takes its own MSHR if the permission check
       fails
   * - ``s >= f + 4``
     - Read the written entry, so it hits, or fails the permission check,
       clears the way and walks

No lookup is in S3 in cycle ``f + 3``, because the fill holds S0 in cycle
``f``. Outside the window an MSHR takes no new waiter once it has an accepted
result, so the walks it makes are bounded by the access types and privileges
of the waiters it already holds.

A miss that cannot join takes its own MSHR. That MSHR is marked no-fill when
another valid MSHR of the same page tag that is not no-fill is walking, is in
its fill window, or holds a fault or an error. The page tag is the key without
the stage-2 root (mode, VMID, tag ID, stage-1 root and 4 KiB VPN), because
a 4 KiB entry takes every field of its tag except the global bit from these.
The page tag and the key are both compared at S3 with the MSHR registers. Two
misses whose contexts differ only in the stage-2 root, as when the hypervisor
moves a VM's stage-2 root between them, never merge or join. Each is answered
by a walk with its own root, and at most one of the two MSHRs writes. An MSHR
that holds a fault or an error counts until it is released, even when none of
its waiters is left to walk for. A no-fill MSHR forwards its result to its
waiters and writes nothing, so a page is written by one MSHR at a time and
never held in two ways. The page may then stay unwritten, and the next miss of
the page walks again.

A miss that cannot merge and finds no MSHR free for it is parked at the tail
of the park queue, which holds the full request. Only the head of the queue
replays. MSHRs are kept for the parked misses by count: a new lookup that
misses at S3 and cannot merge allocates only when more MSHRs are free than
misses are parked (the head's replay in flight included), and otherwise parks
behind the others.

.. list-table::
   :header-rows: 1

   * - Resource
     - Count
     - Note
   * - MSHRs
     - 8
     - One walk at a time each, ``wreq`` carries the MSHR ID in the miss-queue
       ID field
   * - Waiters
     - 16
     - Shared by all MSHRs
   * - Park queue
     - 4
     - First in, first out, full request kept

The head enters S0 at the parked-miss priority when an MSHR is free, or when
an MSHR of its key would take it as a waiter (found one cycle ahead). At S2
and S3 it is an ordinary lookup. A hit returns, a merge takes a waiter and a
miss allocates a free MSHR, and in each case the head leaves the queue. A hit
that a filter, a probe or a permission check turns into a miss allocates like
any miss. A head that entered for a merge and finds at S3 that the MSHR has
closed and none is free stays at the head and replays again.

A new lookup is taken from the input queue only when a waiter is free for it
and for every lookup already in S1 to S3, and a park slot is free for every
new lookup in flight. While the park queue is not empty, one more waiter is
kept free for the head. When the park queue is full the input queue stops,
the crossbar's credits stop returning, and the crossbar's round robin and the
L1 miss queues hold the remaining requests. Hits continue while walks are
outstanding.

Three picks are round robin, so that no MSHR or waiter waits behind a stream
of newer ones: the MSHR whose walk request is sent next, the waiter that is
forwarded next and the MSHR whose fill is written next. The forward is picked
one cycle ahead into a register. Each pick is a ``pst_rr_arb`` instance,
which grants the lowest requester at or above its pointer, else the lowest
requester, and moves the pointer past the index that its user reports as
granted. A forward that loses the return port to a
hit at S2 keeps every lookup out of S0 in the next cycle, so the forward wins
within three cycles.

The specification states the bound on a lookup's answer time in terms of
these rules (section Answer time). An MSHR walks at most ``K`` times, once
for each access type and privilege among its waiters and never more often
than it has waiters. Each walk takes at most ``W`` cycles from the walk
request to the result. The MSHR then holds a fault or an error for at most
``F + 3`` cycles while it forwards it, because it takes a cycle to enter the
result, a cycle to register the first forward and a cycle to request the
next walk. It holds a translation for at most ``F + 3 * NUM_MSHRS + 3``
cycles while it also writes the fill and takes joins in its fill window, and
only its last result can be a translation. It is therefore busy for at most
``M_s = K * (W + F + 3) + 3 * NUM_MSHRS + 3`` cycles, and a miss that merges or
allocates at S3 is answered within ``M_s`` cycles. A parked miss leaves the
queue within ``M_s + F + NUM_REPLAYS * (NUM_SLICES + 12)`` cycles and is then
answered within ``M_s``, so every miss that the MSHRs accept is answered
within ``2 * M_s + F + NUM_REPLAYS * (NUM_SLICES + 12)`` cycles of its S3
cycle. ``M_s`` is the specification's ``M``, and the answer bound lies
within the slice's term ``T_L2``, which counts ``(G + 1) * M`` and a ``C``
that exceeds ``F + NUM_REPLAYS * (NUM_SLICES + 12)`` in the full and the
layout build.
``pst_l2slice_sva`` checks the park bound and ``pst_l2_mshr_sva`` the answer
bound, the result time and the walk count, with the walk time that the
testbench guarantees (``WALK_LIMIT``, 1,000 cycles, itself checked), 16
cycles for each forward and each replay, and an allowance for every broadcast
cycle. ``pst_l2slice_sva`` also checks that a new miss never allocates an
MSHR kept for the parked misses.

Cancellation (see `Cancellation`_) keeps these bounds. A dead lookup is
answered at S2 as a hit is. A cancelled MSHR makes no further walk, waits at
most for the result of the walk it already has, and forwards to each waiter
once, so it is busy for no longer than ``M_s``. Dead answers take the return
port as hits do, and a forward that loses the port to one keeps lookups out
of S0 in the next cycle as before. Dead parked misses can only leave earlier.
A dead head leaves within ``REPLAY_LIMIT + 6`` cycles, which
``pst_l2_cancel_sva`` checks.

The filter check in S1 uses the filter slots as they are in S1. At S2 a
covered entry counts only for a filter that was active in S1 and still is,
and a lookup misses in every way when a filter was installed while it was in
S1. A lookup clears every valid way whose tag it matched but could not use
because of a filter, as the sweep would, so that the walk that follows does
not write a second copy of the page.

A walk result is accepted for MSHR ``m`` only while ``m`` waits for it. A
translation is checked against the slice's epoch with ``pst_epoch_accept``.
A dropped translation sends the walk again. An accepted translation is
forwarded to every waiter, one return per cycle, and is written into the
array unless it is splintered (guest size larger than the combined size). The
write checks the epoch rule again, because a broadcast can arrive between the
walk result and the write. A fault or an error goes only to the waiters
whose access type and privilege equal those of the walk. The MSHR then walks
again for the first remaining waiter. Every accepted request gets exactly one
return.

Shootdown
~~~~~~~~~

The slice takes the batch's epoch at ``sdn_bc_first``.

Guest INVLPG and host by-VA descriptors are queued as probes. A probe reads
the three sets of its page through the pipeline and clears, at S2, every
valid entry that ``pst_inv_covers_tlb`` covers.

Every other defined type installs one of four filters at once. A filter turns
every S2 hit that it covers into a miss and makes the background sweep read
all 128 sets, clearing covered entries. The filter stays active for three
cycles after its last set is cleared, so that no lookup that read a set just
before its clear passes S2 unchecked. A descriptor that finds no free filter
clears every valid pair of the slice in its broadcast cycle and retires every
filter the same way. Types 8 to 15 have no effect.

``inv_ack`` pulses once per batch, in the cycle after the slice finds that the
last descriptor has arrived and that every probe of the batch has cleared its
sets. Lookups that enter S0 from the cycle of ``inv_ack`` on carry the batch's
epoch. A lookup carries the epoch that was
complete when it read the array, so a hit read before a probe cleared its
entry carries the older epoch.

``old_fill`` is high while a lookup in S1 or S2, the S3 return, or an MSHR
holding a translation carries an epoch different from the slice's epoch.

Answer-only requests
~~~~~~~~~~~~~~~~~~~~

A request whose context a descriptor retired while it was outstanding
carries the answer-only mark (``MREQ_MARK_LSB``). The slice answers it but
never writes its result into the array.

A request keeps a sticky crossed bit in every input-queue slot
(``l2_inq_mark_q``). Any broadcast descriptor sets the bit of every slot,
and an arriving request loads its own mark ORed with the broadcast of its
arrival cycle. Stages S0 to S3 carry the crossed bit in the request's mark
field, and each of them ORs in the broadcast of the cycle in which it holds
the request, because the next holder takes the request at the end of that
cycle. The request that S3 presents to the MSHRs also has that cycle's
broadcast ORed in, so the MSHR or park entry that takes it takes its mark
and every crossed bit. A request that was in flight during any descriptor is
thus marked whether or not the descriptor retired its context, and it costs
one more walk. An epoch stamp cannot replace the bit, because a request sent
in the second descriptor's cycle of a batch already carries the new epoch,
and a request held in the input queue while eight batches pass sees the
3-bit epoch wrap.

Each MSHR keeps its mark in ``ms_mark_q`` and each park slot in
``rp_mark_q``. Both compare every descriptor with their request's context by
``pst_inv_marks`` while they hold it, and both take the mark of the S3
request when the MSHR is allocated or the miss is pushed into the park
queue. A walk result with ``RREC_AO`` set also marks its MSHR.

A marked MSHR closes to merges and drops its pending fill, whatever its
epoch. It never becomes a candidate for the fill write or opens a fill
window, and it forwards every result with ``RREC_AO`` set. Its waiters are
answered as with any result. The walk request carries the MSHR's mark ORed
with the MSHR's match in the cycle in which the walker takes it, and a walk
sent again after the epoch check dropped a result keeps the mark.

A marked miss merges into no MSHR and joins no fill window, because the
MSHR it met would write the result. It takes an MSHR of its own. When a
window of its key would otherwise take it, it parks until the window ends
and then reads the written entry. A marked head of the park queue never
takes the shortcut of entering S0 for an MSHR of its key.

A marked MSHR no longer counts as a writer for the no-fill rule of
`Misses`_, except for a page that it wrote before it was marked, which
counts until its settle window ends. This keeps two ways from holding one
tag while a new MSHR of the same tag may write. Hits are unchanged.

Cancellation
~~~~~~~~~~~~

A core flush orphans L1 miss-queue entries, and the slice stops the work that
only orphaned entries wait for. The slice registers ``l1_orphan`` on arrival
(``l2_orphan_q``), and a request is dead while the registered bit of its
source TLB and miss-queue ID is high. A dead request still gets exactly one
return, which is ``STATUS_CANCELLED`` with every other ``RREC`` field zero.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``l1_orphan``
     - ``2 * NUM_CORES * MQ_ENTRIES``, input
     - Bit ``t * MQ_ENTRIES + e`` is high while entry ``e`` of TLB ``t`` is
       orphaned and its request unanswered
   * - ``wcancel``
     - ``MSHR_SLOTS``, output
     - Registered. Bit ``m`` is high while MSHR ``m`` cancels its accepted
       walk, from the cycle after the cancel until the cycle in which the
       MSHR frees. Bits at or above ``NUM_MSHRS`` are low.

A lookup is dead at S2 when its bit is high in S2 or was high in S1, or when
it entered S0 as a dead replay. S2 then answers it on the return credit that
it reserved in S0, whether it hits or misses, and it takes no waiter, no MSHR
and no park slot. Its hit does not move the PLRU tree, and a way that fails
its permission check is not cleared, because no walk follows. Corrupt
entries and tags hidden by a filter are cleared and counted as for any read.
The notice is raised in the lookup's S2 cycle, as for a hit.

A dead head of the park queue replays without a free MSHR and without a free
waiter, only needing S0 and a return credit, so it leaves at S2. The head's
orphan bit is registered (``rp_head_dead_q``) and the flag is dropped in the
cycle of a pop, so it never names the next head. Entries behind a live head
wait for it, in order.

Every MSHR waiter reads its own bit. A dead waiter is eligible for any
result, whatever its access type and privilege, and its forward is replaced
by ``STATUS_CANCELLED``. An MSHR therefore never walks again for a dead
waiter. An MSHR whose waiters are all dead cancels in that cycle
(``ms_cancel_now``), unless a miss merges into it in the same cycle, in which
case the merge wins and the decision is made again in the next cycle. From the
next cycle the MSHR is closed to merges and fill-window joins, is no writer
for the no-fill rule, forwards ``STATUS_CANCELLED`` to every waiter and holds
no array write. What else it does depends on its state.

.. list-table::
   :header-rows: 1

   * - State in the cancel cycle
     - Action
   * - Walk request not taken
     - The request is withdrawn. ``wreq_valid`` falls in the next cycle,
       the MSHR takes a ``STATUS_CANCELLED`` record and forwards it.
   * - Walk request taken in the cancel cycle, or walking
     - ``wcancel[m]`` rises in the next cycle. The MSHR waits for the
       walker's one result, whatever it is, never walks again and never
       writes it.
   * - Walk result taken in the cancel cycle
     - The result is forwarded as ``STATUS_CANCELLED`` and not written.
       ``wcancel[m]`` stays low.
   * - Holding a result
     - A pending array write is dropped. A write granted in the cancel
       cycle itself still takes place.

A withdrawn walk request is the one case in which ``wreq_valid`` falls
without ``wreq_ready``. The walk request register also does not load an MSHR
that cancels in the same cycle. With the L1's register and the slice's input
register, ``wcancel`` rises in cycle 3 after the flush.

A miss of the same key that reaches S3 after the cancel cycle does not meet
the cancelled MSHR. It takes an MSHR of its own, which may write, and it is
answered with the result of its own walk. When the cancelled MSHR wrote the
page before the cancel, the miss parks until the settle window ends and then
hits the written entry, as with a marked MSHR.

Parity and scrub
~~~~~~~~~~~~~~~~

Every read checks the parity of every valid entry and the agreement of every
valid pair it touches. A corrupt entry is cleared at S2, never hits, and is
refetched by the walk that follows. The scrub reads one set every
``csr_scrub_interval`` cycles while ``csr_scrub_en`` is set, through the
sweep hardware, so every entry is checked within 128 intervals.

A read that finds corrupt entries raises one ``RAS_L2_PARITY`` event, and its
``ras_count`` is the number of corrupt entries that the read found (one for
each way whose parity or valid pair fails), so the class counter grows by
exactly that number. A read touches at most eight entries, so the count always
fits in ``RAS_NUM_W`` bits and nothing is carried to a later cycle. The
event's core is the requesting core for a lookup and zero otherwise. Its
address holds the set in bits 6:0, the way in bits 9:7 and the slice number
(input ``slice_id``) in bits 17:10, for the first corrupt way.

Fault injection
---------------

A testbench can corrupt the arrays by hierarchical reference from a slice
instance.

.. list-table::
   :header-rows: 1

   * - Name
     - Content
   * - ``g_way[w].u_ram.mem[set]``
     - Entry word of way ``w`` (behavioural RAM model)
   * - ``l2_valid_a_q[w][set]``, ``l2_valid_b_q[w][set]``
     - Valid pair of an entry
   * - ``l2_plru_q[set]``
     - PLRU tree of a set

Flip one bit per entry between reads of it. Two flips in one word cancel in
the parity and are not detected.

RAM wrapper
-----------

``pst_sram_1p`` is a one-port RAM with parameters ``DEPTH`` and ``WIDTH``.
When ``ce`` is high, ``we`` high writes ``wdata`` and ``we`` low reads, with
``rdata`` valid in the next cycle and held until the next read. There is no
write mask. ``syn/pst_sram_1p_asap7.v`` is the same module for layout. It
splits the word into ``fakeram7_128x64`` macros (three per way for the
150-bit entry, 24 per slice) and supports ``DEPTH`` 128 only.

Every way needs its own macros, because the 2 MiB and 1 GiB ways take their
own index in the same cycle and a fill writes one way without a write mask.
The ASAP7 platform offers three macros wide enough to hold a way with few
instances. Areas are the LEF footprints.

.. list-table::
   :header-rows: 1

   * - Macro
     - Footprint (um)
     - Per way
     - Per slice
     - Macro area per slice (um2)
   * - ``fakeram7_128x64``
     - 16.72 x 21.60
     - 3 side by side (192 bits)
     - 24
     - 8,668
   * - ``fakeram7_64x256``
     - 33.25 x 46.80
     - 2 stacked (64 sets each)
     - 16
     - 24,898
   * - ``fakeram7_256x256``
     - 33.25 x 84.00
     - 1 (half its words unused)
     - 8
     - 22,344

The ``fakeram7_128x64`` arrangement has the least macro area, by a factor of
about 2.6, at the cost of the most instances, so it is kept.

Verification
------------

The testbenches are in ``dv/unit/l2slice`` and ``dv/unit/xbar``. The slice
testbench drives requests from 16 TLBs, models the crossbar's credits, a
behavioural walker and the shootdown unit, and keeps its own page tables. A
broadcast edits the tables for every entry that its descriptors cover in the
same cycle. Every returned translation that the requester's epoch rule would
accept must equal the current table entry. Every fault must reach only
requests of the walk's access type and privilege, and every walk result must
reach only requests of its own key. The checkers ``pst_l2slice_sva`` and
``pst_xbar_sva`` are bound in both testbenches. ``pst_l2_dupway_sva`` keeps a
copy of the 4 KiB tags from the RAM write port and, one cycle after each 4 KiB
write, compares the written way with the other valid 4 KiB ways of that set
only. It fails when two valid ways hold the same tag (mode, VMID, tag ID,
stage-1 root, global bit and VPN). It is bound in the slice testbenches and in
the top-level testbench. The round-robin arbiter ``pst_rr_arb`` is checked on
its own in ``dv/unit/arb``.

The answer-only mark has its own checker, ``pst_l2_mark_sva`` in
``dv/sva/pst_l2_dupway_sva.sv``, bound in the slice testbenches and in the
top-level testbench. It keeps its own mark for every request, by source TLB
and miss-queue ID, and for every MSHR, from the slice's ports and the S3
decisions alone. Any broadcast marks a request on its way from ``sreq`` or
from the park queue to S3, and a descriptor that retires a request's
context marks it while it is parked or held in an MSHR.
``pst_l2_mshr_sva`` checks the MSHRs' own mark bits.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Assertion
     - Checker
     - Fails on
   * - ``a_l2_no_marked_write``
     - ``pst_l2_mark_sva``
     - An array write from an MSHR that the checker holds marked, or of a
       walk result with ``RREC_AO`` set
   * - ``a_l2_wreq_mark``
     - ``pst_l2_mark_sva``
     - A walk request taken without the mark for an MSHR that the checker
       holds marked
   * - ``a_l2_fwd_ao``
     - ``pst_l2_mark_sva``
     - A forward of a marked MSHR without ``RREC_AO``
   * - ``a_fwd_ao``
     - ``pst_l2_mshr_sva``
     - A forward whose ``RREC_AO`` differs from the OR of the walk result's
       flag and the MSHR's mark
   * - ``a_marked_closed``
     - ``pst_l2_mshr_sva``
     - A valid marked MSHR that is open to merges or holds a pending fill
   * - ``a_no_marked_merge``
     - ``pst_l2_mshr_sva``
     - A merge of a marked miss, or a merge into a marked MSHR

Cancellation has its own checker, ``pst_l2_cancel_sva`` in
``dv/sva/pst_l2_cancel_sva.sv``. It is bound to ``pst_l2slice``, reads the
slice's ports and a few MSHR registers, registers ``l1_orphan`` itself, and
is bound in the slice testbenches. It can be bound in the top-level testbench
as well, whose file list does not include it yet. Its dead-head bound counts
the replay of the head that may be in flight (3 cycles), one replay wait
(``REPLAY_LIMIT``, 16 cycles, as in the other slice checkers) and S0 to S2
(3 cycles), and two cycles more for every broadcast cycle while the head
waits.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Assertion
     - Fails on
   * - ``a_cancel_req_free``, ``a_cancel_ret_open``
     - A request accepted while its ID is open, or a return, CANCELLED
       included, to an ID with no open request
   * - ``a_cancel_only_dead``
     - A CANCELLED return to a request whose registered orphan bit is clear
   * - ``a_cancel_dead_answer``
     - A notice for a dead request followed by anything but CANCELLED
   * - ``a_cancel_s2``
     - A dead lookup in S2 that does not raise its own notice
   * - ``a_cancel_env_fresh``, ``a_cancel_env_fall``
     - A request that arrives with its orphan bit set, or a bit that falls
       while its request is open (checks of the environment)
   * - ``a_wcancel_no_wreq``, ``a_wcancel_rise``, ``a_wcancel_fall``,
       ``a_wcancel_free``, ``a_wcancel_slots``
     - ``wcancel[m]`` beside a walk request of ``m``, rising without an
       accepted walk of a cancelled MSHR, falling or high while ``m`` is
       busy or free respectively, or a bit at or above ``NUM_MSHRS``
   * - ``a_cancel_no_live``, ``a_cancel_no_merge``, ``a_cancel_no_write``
     - A live waiter in a cancelled MSHR, a merge into one, or an array
       write from one
   * - ``a_cancel_head_bound``
     - A dead park head that waits past its bound

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``l2slice_random``
     - Random lookups of six contexts (two sharing PCID 0 with different
       roots), walks with faults and bus errors, splintered pages, batches of
       every invalidation type
   * - ``l2slice_merge``
     - Two cores merged in one MSHR with different access types, a store
       fault kept from the load, a load result given to the store
   * - ``l2slice_align``
     - A lookup aligned with a by-VA broadcast from 4 cycles before to 4
       after, and a walk result aligned from 2 cycles before to 7 after with a
       by-VA broadcast and with a slice flush while every filter is busy
   * - ``l2slice_sweep``
     - A lookup offered every cycle with six back-to-back PCID flushes, every
       filter retired within 1,024 cycles
   * - ``l2slice_parity``
     - Flipped entries and valid bits found by the scrub, one event per set
       with a count equal to the corrupt entries of the set (three in one
       set), flipped page numbers under hitting lookups never returned and
       never counted twice
   * - ``l2slice_count``
     - One corrupt entry (a flipped word or a broken valid pair) read by one,
       two or four lookups, by the scrub and by a filter sweep that meet it,
       counted exactly once, then refetched and hit again
   * - ``l2slice_reset``
     - Reset three times in mid-traffic, a request in the first cycle after
       reset
   * - ``l2slice_scrub``
     - One to three valid pairs broken in every set and found by the scrub
       at intervals of 24, 9 and 2 cycles, one event per set in set order one
       interval apart, each naming the first corrupt way and the slice
       number, and counting every broken pair
   * - ``l2slice_starve``
     - Steady misses to fresh pages and to four keys that fault for every
       access type, walks of 100 to 300 cycles, every MSHR busy: the longest
       park wait and answer time against the bound computed from the longest
       walk of the run
   * - ``l2slice_replace``
     - Six pages filling one set's 4 KiB ways, then six fills into the full
       set that keep the most recently used page
   * - ``l2slice_window``
     - A second miss for a page in S3 in every cycle from before its walk
       result to after its fill window, of the same access type and of a
       store that fails the permission check: no second walk for a miss
       that can join, both misses answered with the table's translation
       within the park and answer bounds
   * - ``l2slice_global_store``
     - Two host processes load one clean global page at once and hold it in
       two ways, then a store from the owner of the higher way hits both,
       fails the dirty rule on the lower one and walks: one copy with the
       store's tag afterwards, and the next store hits it
   * - ``l2slice_s2root_dup``
     - Two loads of one page that differ only in the stage-2 root, the
       second sent 1 to 30 cycles after the first, for 4 KiB, 2 MiB and
       1 GiB pages: each walk carries its own root, at most one valid way
       holds the page at any time, and a load sent after the fill hits
   * - ``l2slice_fill_clear``, ``l2slice_fill_clear_hidden``,
       ``_corrupt``, ``_probe``, ``_sweep``
     - A clear of a set (a store failing its permission check, a hit hidden
       by a filter, a corrupt entry, an invalidation probe, the filter
       sweep) met by a fill into the cleared way at offsets around it: the
       cleared word gone, the fill in exactly one way, no page in two ways,
       and later lookups answered from the table
   * - ``l2slice_mark``
     - Descriptors at every offset from before a request's send to after
       its answer. The test fails unless descriptors met the request at all
       14 places: arriving, in the input queue, in each of S0 to S3, parked,
       in each of S0 to S3 as a replay, in an MSHR before its walk, at the
       walk request's acceptance, and in an MSHR while it walks. Every
       request is answered, a marked request's result is neither written
       nor joined, a miss crossed by a broadcast never merges into an
       unmarked MSHR, and a marked page is loaded again
   * - ``l2slice_cancel_s2``
     - A dead lookup that hits and one that misses, with the bit rising from
       the arrival to the S3 cycle: CANCELLED at S2 three cycles after
       ``sreq_valid`` while the bit is seen by S2, no walk and no PLRU change,
       and the page loaded as usual afterwards
   * - ``l2slice_cancel_waiter``
     - A dead waiter between two live ones (one walk, the live ones share
       its result), a dead load merged with a store that faults (no second
       walk), and a dead store merged with a live load (the load is walked
       for)
   * - ``l2slice_cancel_withdraw``
     - An all-dead MSHR whose walk request waits, with ``wreq_ready`` rising
       from two cycles before to two cycles after the cancel cycle or never:
       the request is withdrawn in the cycle after the cancel or taken and
       cancelled with ``wcancel``, and the request is answered CANCELLED
   * - ``l2slice_cancel_walk``
     - An all-dead MSHR whose walk is outstanding, answered with a
       translation, a fault, an error and CANCELLED: ``wcancel`` within
       three cycles of the bit, low after the MSHR frees, CANCELLED to the
       waiter, nothing written, and the next load walks again
   * - ``l2slice_cancel_park``
     - A full park queue behind eight busy MSHRs: a dead head leaves, a dead
       entry behind a live head waits, and both leave once the head dies,
       before any MSHR frees
   * - ``l2slice_cancel_offset``
     - The bit reaching the slice from six cycles before to four after the
       cycle in which the MSHR takes its walk result (offsets -2 to 3 must be
       reached): one answer each, CANCELLED exactly when the bit was seen at
       the notice, and no write after a cancel in or before the result
       cycle
   * - ``l2slice_cancel_refetch``
     - A live miss of the page of a cancelled MSHR reaching S3 from one
       cycle before to ten cycles after the cancel cycle: it is answered with
       a translation, and from the cycle after the cancel on by a walk of its
       own
   * - ``l2slice_cancel_random``
     - The random test with orphan bits raised on random open requests,
       late ones included, and a walker that answers a cancelled walk with
       CANCELLED or with its result
   * - ``l2sys_random``, ``l2sys_light``, ``l2sys_layout_random``
     - The crossbar and every slice together with a behavioural walker,
       exactly one correct fill per miss, L2-hit fill latency
   * - ``xbar_random``, ``xbar_reset``, ``xbar_light``
     - Hash, credits, round robin, notice and fill pairing, cancelled
       notices, exactly one fill per miss, ``old_fill``, reset in
       mid-traffic, uncontended latency
   * - ``xbar_layout_random``, ``xbar_layout_reset``
     - The same with two cores and two slices
   * - ``xbar_crossed``, ``xbar_layout_crossed``
     - The random crossbar test with a broadcast in 30 % of cycles and
       unmarked misses, at full size and with two cores and two slices.
       Every slice request must equal the accepted miss with the mark bit
       set exactly when ``sdn_bc_valid`` was high in its register cycle,
       and misses must have crossed a broadcast and not crossed one
   * - ``rr_arb_random``, ``rr_arb_random_seed2``, ``rr_arb_long``
     - ``pst_rr_arb`` alone at 16, 8, 5, 3, 2 and 1 requesters: every pick
       against the order given under Misses, with the grant reported in the
       same cycle, a cycle late or at any index, no held requester passed by
       more than ``N - 1`` grants while every grant is reported in its own
       cycle, and a reset in mid-traffic

.. list-table::
   :header-rows: 1

   * - Measured by ``make test``
     - Result
     - Test
   * - Slice hit, ``sreq_valid`` to ``ret_pre_valid``
     - 3 cycles
     - ``l2slice_random``
   * - L2 hit, miss taken by the crossbar to ``fill_valid``
     - 6 cycles (cycle 2 to cycle 8)
     - ``l2sys_light``
   * - Crossbar, ``ret_pre_valid`` to ``notice_valid``, uncontended
     - 1 cycle
     - ``xbar_light``
   * - Longest filter life with a lookup offered every cycle (66% of S0
       slots were lookups)
     - 377 cycles (bound 1,024)
     - ``l2slice_sweep``
   * - Longest park wait and longest answer time under steady misses, with
       all eight MSHRs busy in 85% of cycles and walks of up to 304 cycles
     - 241 and 858 cycles, within the bounds computed from that walk time
     - ``l2slice_starve``
   * - Longest wait of a dead park head, with a full park queue behind
       eight busy MSHRs, and under random traffic with orphan bits (bound
       22 cycles in ``pst_l2_cancel_sva``)
     - 4 and 5 cycles
     - ``l2slice_cancel_park``, ``l2slice_cancel_random``
   * - Walk result to fill without contention, and with a broadcast of
       another context holding the fill back
     - 2 and 4 cycles, with every second miss in between joined
     - ``l2slice_window``

The park wait and answer time of ``l2slice_starve`` were measured with the
fill-window join in its first form and have not been measured since. These
slice and MSHR changes came later:

* joins refused after a broadcast,
* the fill marks that keep an S2 clear off a newly written way,
* parking a miss whose window a broadcast has closed,
* the shared permission check in the MSHRs and in the hit check,
* the clear of every matching way after a failed permission check,
* the no-fill rule on the L2 tag.

On the RTL before the fill-window join the worst park wait
was 216 cycles.

MSHR proofs
~~~~~~~~~~~

``formal/mshr/pst_mshr.sby`` proves properties of ``pst_l2_mshr`` with two
MSHRs, two waiters and two park slots. The harness ``pst_mshr_formal.sv``
models the slice pipeline from S0 to S3 with the admission rules of
`Misses`_ and a walker that answers only the requests it has taken. It varies
one bit each of the VMID, the VPN, the source and the ID of a request, because
the MSHRs store and return the other bits without deciding on them.

.. list-table::
   :header-rows: 1
   :widths: 12 44 20 12 12

   * - Task
     - Property
     - Engine
     - Wall time
     - Processor time
   * - ``own``
     - One open MSHR per key, no waiter on a free MSHR and one walk at a
       time per MSHR, and the walk cancel rules (see below)
     - abc pdr, unbounded
     - 9 s
     - 3 s
   * - ``once``
     - Every request is answered once, by a result or by
       ``STATUS_CANCELLED``, and is held in exactly one place until then,
       a parked request is kept whole, and a forward is ``STATUS_CANCELLED``
       exactly when the request is dead
     - k-induction, depth 12
     - 7 s
     - 4 s
   * - ``page``
     - A waiter gets only its own page's result or ``STATUS_CANCELLED``,
       and a fault reaches only the waiters of the walk's access type and
       privilege
     - k-induction, depth 6
     - 7 s
     - 3 s
   * - ``bound``
     - The MSHR answer bound below
     - k-induction, depth 5, with abc pdr beside it
     - 23 s
     - 14 s
   * - ``bound_cover``
     - The longest walk phase, a second walk, a fault held for 6 cycles and
       a translation held for 11 cycles are reached under the assumptions of
       ``bound``
     - cover, depth 23
     - 23 s
     - 10 s
   * - ``cover``
     - A fault forwarded to the tracked request, and a replay that hits
     - cover, depth 20
     - 11 s
     - 5 s

The ``bound`` task proves the MSHR life ``M`` of the specification's Answer
time section for the harness's own walker and return port. The walker takes a
request within two cycles of ``wreq_valid`` and answers within two cycles of
taking it. This stands for the walker's own answer bound, which is assumed
here and checked for the walker by ``formal/walk``. A forward and a fill are
granted within two cycles of their offer, S0 is busy for at most one cycle in
a row, and no broadcast arrives, because the bound counts no invalidation. The
task ties the IDs, the context bit, the epoch and the descriptor to zero,
because the bound reads none of them, and two keys still differ in the VPN
bit. With these values the terms of ``M`` are as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Term
     - Value
     - Source
   * - ``W``
     - 7 cycles
     - Proved. An MSHR leaves the walk phase (from entering the request
       state to its result) within 7 cycles, and ``bound_cover`` reaches 7.
   * - ``F``
     - 4 cycles
     - ``NUM_WAITERS`` forwards of two cycles each
   * - ``K``
     - 2
     - Proved. An MSHR walks at most twice, once for each waiter that it
       can hold, so the two waiters cap the six kinds of the specification.
   * - ``M``
     - 37 cycles
     - ``K * (W + F + 3) + 3 * NUM_MSHRS + 3``

Without a depth bound, ``bound`` proves that an MSHR holds a fault or an
error for at most ``F + 3`` (7) cycles and a translation for at most
``F + 3 * NUM_MSHRS + 3`` (13) cycles, walks at most ``K`` times, stays busy
for at most ``M`` cycles, and forwards every miss that merges or allocates at
S3 within ``M`` (37) cycles of its S3 cycle. The limits are proved by
k-induction together with invariants that make them inductive at depth 5.
Each invariant is an assertion of the task, so it is proved by the same
induction:

* Every wait counter of the environment stays within its limit and is zero
  while nothing is offered, and a walk is outstanding exactly while its MSHR
  waits for the result, for one or two cycles.
* The two MSHRs never both wait to send a walk while the walk request
  register is empty.
* An MSHR that walks holds a waiter of the walk's access type and privilege
  and nothing to write, and an MSHR that holds a fault still has a waiter of
  that kind or forwarded one in the last cycle.
* From its second walk on, an MSHR is closed to merges and its waiters are of
  the walk's kind, at most one of them while it walks, and all of them are
  eligible once the result is held.
* The time since an MSHR was allocated is at most the sum of its finished
  phases and the phase it is in, and no waiter has waited longer than its
  MSHR has been allocated.
* An MSHR waits at most 2 cycles of its walk phase for the walk request
  register, and the walker takes the request by walk phase 4.
* A fill waits until result phase 5 (``3 * NUM_MSHRS - 1``) at most and is
  offered in every cycle after the first, except the cycle after a fill
  grant. A fill that still waits in result phase 3 was passed by the fill of
  the other MSHR. After such a late grant, the other MSHR can start a new
  walk phase no earlier than 2 cycles, and a new result phase no earlier
  than 5 cycles, after the grant.
* A waiter becomes eligible at its S3 cycle or at the MSHR's result,
  whichever is later. It joins a translation no later than 3 cycles after
  the fill grant, and it never joins a fault.
* An eligible waiter is forwarded within ``F`` cycles. From its second cycle
  a forward is offered. From its third cycle the offer is its own, and every
  other eligible waiter became eligible at least 3 cycles after it. No two
  waiters share an S3 cycle.

The harness also drives the MSHRs' orphan bits (``NUM_CORES`` 1, so 16
bits) and models the slice's dead answer at S2 and its dead replay, which
needs no free waiter. The bits of other requests are free, except that a bit does not fall while a
waiter of its ID is held. The
bit of the tracked request rises only while the request is open (or in the
cycle in which it enters S0), stays high until its answer, and has fallen
before the next request of its ID enters. The walker may return
``STATUS_CANCELLED`` only while the MSHR's ``wcancel`` bit is high. Under
these assumptions ``once`` proves that the tracked request is answered once,
held in one place until then, and answered ``STATUS_CANCELLED`` exactly when
its bit is high, with the invariant that a cancelled MSHR is valid and holds
the tracked request only while it is dead. ``page`` excludes
``STATUS_CANCELLED`` answers from its page and fault rules. ``own`` adds that
``wcancel[m]`` is high only for a valid cancelled MSHR, never beside a walk
request of ``m`` and, while ``m`` walks, only for a walk the walker has taken,
and that no merge goes into and no array write comes from a cancelled MSHR.
The ``bound`` task ties the orphan bits low, as it ties the other inputs that
the bound does not read, and asserts that no cancel state is set, so the MSHR
life with cancellation is not proved. The script maps the waiter arrays to
flops (``memory_map``), because a collected memory cell would join the
forward pick's read with the orphan reads of every waiter into a false
loop.

This covers only the MSHRs' part of the answer time. The park wait and the
slice's answer bound, which build on ``M``, are checked in simulation by
``pst_l2slice_sva`` and ``pst_l2_mshr_sva``.

Run one task with ``sby -f pst_mshr.sby bound`` (or any other task) in
``formal/mshr``. ``make formal`` runs the tasks of the file in parallel. The
times above were measured with ``/usr/bin/time`` around
``sby -f pst_mshr.sby <task>``, one task at a time, on a machine shared with
other jobs (load average about 10 on 8 cores), and count the SymbiYosys
process and the solvers that it waited for. ``make formal`` has not been run
on this version. An earlier harness without the orphan bits took 200 s wall
and 184 s of processor time for ``bound`` when it was proved by abc pdr
alone.

The base case of ``bound`` covers 5 cycles after reset, which ends before
an MSHR can first be released. For this reason abc pdr runs beside the
induction and turns a design that breaks a limit later into a failed task
(a deliberate test bug that makes a finished MSHR without waiters walk
again instead of leaving first breaks a limit in cycle 12).
When the limits hold, the induction decides first and SymbiYosys stops pdr.
A failed ``abc pdr`` task ends as ERROR without a trace, because the witness
conversion stops, so run the same harness in ``bmc`` mode to see the trace.

Corner cases
------------

A corrupt entry that is never read again stays until the scrub reaches it.
Parity detects single-bit flips only. A miss that arrives after a fault or
error of its page's MSHR walks again in its own MSHR, which does not write
the array while the first may. A miss whose context differs from a writing
MSHR's only in the stage-2 root also walks in its own MSHR, and its
translation is not written, so the array keeps the one made with the older
stage-2 root. Once ``INV_S2_VMID`` has retired the older root, that MSHR is
marked and writes nothing either, and the page is written by a later miss. A
global page filled from two contexts with different tag IDs is held in two
ways with different tags, and a lookup that hits both uses the lower way.

Penstemon-TLB interface specification
=====================================

Penstemon-TLB (``pst_top``) translates the virtual addresses of up to eight
cores into host physical addresses. Each core has three lookup ports and one
invalidation port. Translations come from per-core L1 TLBs, a shared L2 TLB
and a pool of nested page-table walkers, which read guest and host tables in
memory through one AXI4 master and set accessed, dirty and access-flag bits
with exclusive read and write pairs. Software programs the per-core contexts
and the error reporting through an APB4 slave.

This document specifies everything you can observe at the ports and
registers of ``pst_top``. The encodings quoted here are the localparams of
``rtl/include/pst_defs.vh``, the register offsets are those of
``rtl/include/pst_csr_map.vh``, and the invalidation coverage is the set of
functions in ``rtl/include/pst_inv_match.vh``. The microarchitecture is
described in the architecture guide.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 22 40

   * - Parameter
     - Full build
     - Layout build
     - Legal values
     - Meaning
   * - ``NUM_CORES``
     - 8
     - 2
     - 2 to 8
     - Cores, each with three lookup ports and one invalidation port
   * - ``NUM_SLICES``
     - 4
     - 2
     - 2 or 4
     - L2 TLB slices
   * - ``NUM_WALKERS``
     - 8
     - 8
     - 2 to 8
     - Walk contexts that run concurrently

The upper limits come from the core, slice and walk-context ID widths of
``rtl/include/pst_defs.vh``. ``pst_top`` does not check its parameters, so
you must keep them within these values. The top-level tests run the full and
the layout build, and the walker's own tests also run two walk contexts.

The layout build is the same RTL elaborated with ``NUM_CORES=2`` and
``NUM_SLICES=2``. ``make synth`` synthesizes it as one design and times
it, and ``make pnr`` lays out its units one by one at reduced sizes. In the tables below
``NUM_PORTS`` is ``3 x NUM_CORES``.

Ports
-----

All ports are synchronous to ``clk``. A transfer on a valid/ready port takes
place in a cycle in which valid and ready are both high, and cycle numbers in
this document count that handshake cycle as cycle 0.

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock of the block (450 MHz target on ASAP7)
   * - ``rst_n``
     - in
     - 1
     - Active-low reset. It may be asserted asynchronously and must be
       released synchronously to ``clk``.

Lookup ports
~~~~~~~~~~~~

Core ``c`` owns three lookup ports: fetch at port ``3c``, data 0 at ``3c+1``
and data 1 at ``3c+2``. Each lookup signal is a flat bus that holds one field
per port, and the field of port ``p`` for a signal of width ``W`` is
``[p*W +: W]``. For example, the VA of core 2's data 1 port (port 8) is
``lk_req_va[431:384]``.

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``lk_req_valid``
     - in
     - 1 per port
     - Lookup request valid
   * - ``lk_req_ready``
     - out
     - 1 per port
     - The port can accept a request
   * - ``lk_req_id``
     - in
     - 4 per port
     - Request ID, returned with the response
   * - ``lk_req_va``
     - in
     - 48 per port
     - Virtual address (the guest VA in the guest modes)
   * - ``lk_req_write``
     - in
     - 1 per port
     - 1 for a store, 0 for a load. Ignored on a fetch port, which always
       performs a fetch.
   * - ``lk_req_user``
     - in
     - 1 per port
     - 1 for user privilege, 0 for supervisor
   * - ``lk_rsp_valid``
     - out
     - 1 per port
     - Response valid, one cycle per response
   * - ``lk_rsp_id``
     - out
     - 4 per port
     - ID of the request answered
   * - ``lk_rsp_status``
     - out
     - 2 per port
     - ``STATUS_OK`` (0), ``STATUS_FAULT`` (1) or ``STATUS_ERROR`` (2)
   * - ``lk_rsp_pa``
     - out
     - 48 per port
     - Host physical address of the access
   * - ``lk_rsp_size``
     - out
     - 2 per port
     - Page size of the translation: ``SIZE_4K`` (0), ``SIZE_2M`` (1),
       ``SIZE_1G`` (2)
   * - ``lk_rsp_memtype``
     - out
     - 3 per port
     - Memory type (see `Memory types`_)
   * - ``lk_rsp_perm``
     - out
     - 4 per port
     - Permissions of the translation, bit 0 read, bit 1 write, bit 2
       execute, bit 3 user
   * - ``lk_rsp_fault_stage``
     - out
     - 1 per port
     - Fault stage, 0 for stage 1, 1 for stage 2
   * - ``lk_rsp_fault_level``
     - out
     - 2 per port
     - Table level of the failing descriptor (0 is the root)
   * - ``lk_rsp_fault_cause``
     - out
     - 4 per port
     - Fault or error cause (see `Causes`_)
   * - ``lk_rsp_fault_table``
     - out
     - 1 per port
     - Set for a stage-2 fault on a guest table access
   * - ``lk_rsp_fault_gva``
     - out
     - 48 per port
     - VA of the request
   * - ``lk_rsp_fault_ipa``
     - out
     - 48 per port
     - IPA of a stage-2 fault

The translation fields (``pa``, ``size``, ``memtype`` and ``perm``) carry
meaning only with status OK, and the fault fields only with status FAULT or
ERROR.

Flush ports
~~~~~~~~~~~

Core ``c`` owns flush port ``c``. The port mask of core ``c`` sits at
``lk_flush_ports[3c +: 3]``, so bit ``p`` of ``lk_flush_ports`` stands for
lookup port ``p``.

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``lk_flush_valid``
     - in
     - 1 per core
     - One-cycle flush of the core's lookup ports set in its mask. It has no
       ready and no completion.
   * - ``lk_flush_ports``
     - in
     - 3 per core
     - Ports flushed: bit 0 fetch, bit 1 data 0, bit 2 data 1. Ignored
       while ``lk_flush_valid`` is low.

Invalidation ports
~~~~~~~~~~~~~~~~~~

Core ``c`` owns invalidation port ``c``, and each field of it sits at
``[c*W +: W]``.

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``inv_req_valid``
     - in
     - 1 per core
     - Invalidation command valid
   * - ``inv_req_ready``
     - out
     - 1 per core
     - The port can accept a command
   * - ``inv_req_type``
     - in
     - 4 per core
     - Invalidation type (see `Invalidation types`_)
   * - ``inv_req_addr``
     - in
     - 48 per core
     - VA for the by-VA types, IPA for the stage-2 by-IPA type. Only bits
       47:12 are used.
   * - ``inv_req_tagid``
     - in
     - 12 per core
     - PCID for the guest types, ASID for the host types
   * - ``inv_req_vmid``
     - in
     - 16 per core
     - VMID for the guest and stage-2 types
   * - ``inv_done``
     - out
     - 1 per core
     - One-cycle completion pulse

APB4 slave
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_psel``
     - in
     - 1
     - Select
   * - ``apb_penable``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite``
     - in
     - 1
     - 1 for a write
   * - ``apb_paddr``
     - in
     - 12
     - Byte address
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Write strobes, which must be ``4'hF`` on a write
   * - ``apb_pprot``
     - in
     - 3
     - Protection. Bit 0 must be 1 (privileged). Bits 1 and 2 are ignored.
   * - ``apb_prdata``
     - out
     - 32
     - Read data, valid in the access phase of a read without error
   * - ``apb_pready``
     - out
     - 1
     - High in each access phase outside reset, so a transfer takes two
       cycles
   * - ``apb_pslverr``
     - out
     - 1
     - Error response, valid in the access phase (see `Register errors`_)

AXI4 master
~~~~~~~~~~~

The block reads 8-byte descriptors and writes them back only by exclusive
pairs. It drives the constant values given in the table.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Value or description
   * - ``m_axi_arid``
     - out
     - 4
     - Read ID, one of 16
   * - ``m_axi_araddr``
     - out
     - 48
     - Descriptor address, 8-byte aligned
   * - ``m_axi_arlen``
     - out
     - 8
     - 0 (one beat)
   * - ``m_axi_arsize``
     - out
     - 3
     - 3 (8 bytes)
   * - ``m_axi_arburst``
     - out
     - 2
     - 1 (INCR)
   * - ``m_axi_arlock``
     - out
     - 1
     - 1 for the exclusive read of an update pair, 0 for a walk read
   * - ``m_axi_arcache``
     - out
     - 4
     - ``4'b0011`` (normal, non-cacheable, bufferable)
   * - ``m_axi_arprot``
     - out
     - 3
     - ``3'b001`` (privileged, secure, data)
   * - ``m_axi_arvalid``
     - out
     - 1
     - Read address valid
   * - ``m_axi_arready``
     - in
     - 1
     - Read address ready
   * - ``m_axi_rid``
     - in
     - 4
     - Read data ID
   * - ``m_axi_rdata``
     - in
     - 128
     - Read data. The descriptor is taken from bits 63:0 when address bit
       3 is 0 and from bits 127:64 when it is 1.
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response (see `Memory responses`_)
   * - ``m_axi_rlast``
     - in
     - 1
     - Must be 1, because each read is a single beat
   * - ``m_axi_rvalid``
     - in
     - 1
     - Read data valid
   * - ``m_axi_rready``
     - out
     - 1
     - Read data ready
   * - ``m_axi_awid``
     - out
     - 4
     - The ID of the pair's exclusive read
   * - ``m_axi_awaddr``
     - out
     - 48
     - The address of the pair's exclusive read
   * - ``m_axi_awlen``
     - out
     - 8
     - 0
   * - ``m_axi_awsize``
     - out
     - 3
     - 3
   * - ``m_axi_awburst``
     - out
     - 2
     - 1 (INCR)
   * - ``m_axi_awlock``
     - out
     - 1
     - 1, because all writes are exclusive
   * - ``m_axi_awcache``
     - out
     - 4
     - ``4'b0011``
   * - ``m_axi_awprot``
     - out
     - 3
     - ``3'b001``
   * - ``m_axi_awvalid``
     - out
     - 1
     - Write address valid
   * - ``m_axi_awready``
     - in
     - 1
     - Write address ready
   * - ``m_axi_wdata``
     - out
     - 128
     - The descriptor in the lane selected by address bit 3. The other
       lane carries no meaning.
   * - ``m_axi_wstrb``
     - out
     - 16
     - ``16'h00FF`` when address bit 3 is 0, ``16'hFF00`` when it is 1
   * - ``m_axi_wlast``
     - out
     - 1
     - 1
   * - ``m_axi_wvalid``
     - out
     - 1
     - Write data valid
   * - ``m_axi_wready``
     - in
     - 1
     - Write data ready
   * - ``m_axi_bid``
     - in
     - 4
     - Write response ID
   * - ``m_axi_bresp``
     - in
     - 2
     - Write response (see `Memory responses`_)
   * - ``m_axi_bvalid``
     - in
     - 1
     - Write response valid
   * - ``m_axi_bready``
     - out
     - 1
     - Write response ready

Interrupt
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``err_irq``
     - out
     - 1
     - Level interrupt, the OR over classes of ``IRQ_STATUS`` AND
       ``IRQ_ENABLE``. It is driven from a flop, so it follows the two
       registers one cycle later. An ``IRQ_ENABLE`` write holds from the
       clock edge that ends its access phase, so ``err_irq`` follows it at
       the second edge after the access phase. An ``IRQ_STATUS`` write
       clears its bits one edge later than that, so ``err_irq`` falls at the
       third edge.

Contexts
--------

Each core has a mode and a set of context registers (see `Registers`_). The
mode selects the table formats and which registers form the core's active
context.

.. list-table::
   :header-rows: 1
   :widths: 8 18 40 12 22

   * - Mode
     - Name
     - Translation
     - Tag ID
     - Roots used
   * - 0
     - host native
     - One stage in the host format
     - ASID
     - host root (the context uses VMID 0 and no stage-2 root, whatever
       its VMID and stage-2 root registers hold)
   * - 1
     - guest nested
     - x86-64 guest tables, then stage 2 in the host format under the VMID
     - PCID
     - guest root (an IPA), stage-2 root
   * - 2
     - guest, stage 2 off
     - x86-64 guest tables only, with each IPA used as the PA
     - PCID
     - guest root (a PA)
   * - 3
     - reserved
     - Cannot be written
     -
     -

A lookup uses the context that is active in the cycle it is accepted, and
that snapshot stays with the request until it is answered, through any walk it
causes. A context write never changes the context of a request that was
accepted before the write took effect (see `Mode write and commit`_). Because
the stage-2 root is in no tag, such a request of a guest nested context can
still be answered from an entry made through a stage-2 root committed after
it (see `Moving a stage-2 root`_), and a guest request of a VM whose VMID is
reused from an entry of the new VM (see `Reusing a VMID`_).

Each cached translation is tagged with its mode, VMID, tag ID, stage-1 root
page, global flag and VPN at the entry's page size. A lookup hits an entry
only if the mode and VMID are equal, and for a non-global entry the tag ID and
the stage-1 root page must be equal too. A global entry matches any tag ID and
any root. Two processes that share one PCID under one VMID but use different
roots therefore never see each other's non-global translations, on one core
or on two.

Lookups
-------

Handshake and ordering
~~~~~~~~~~~~~~~~~~~~~~

A request is accepted in a cycle in which ``lk_req_valid`` and
``lk_req_ready`` are both high. You must hold the request fields stable while
valid is high and ready is low. You must not reuse an ID on a port while a
request with that ID is outstanding there, and you can have up to 16
requests outstanding per port.

Every accepted request gets exactly one response on its own port, unless a
flush cancels it first (see `Flushes`_). A response
is a single cycle of ``lk_rsp_valid`` and is never back-pressured, so the
requester must always take it. Responses to different IDs return in any
order. A port drops ready when it cannot accept a request, for example when
its pending misses fill the port's resources or when it frees a response
slot for a miss that is about to be answered.

Access check
~~~~~~~~~~~~

A fetch needs execute permission, a load read permission and a store write
permission, and a user access also needs the user bit. A supervisor access
may use user pages (there is no SMEP or SMAP) and a supervisor store obeys
write permission (CR0.WP is set).

A lookup that hits an L1 entry and passes the access check is answered in
cycle 2. A hit that fails the access check, or a store that hits an entry
whose guest dirty bit was clear when the entry was filled, is handled as a
miss and causes a walk. A fault therefore always comes from a walk that applied
the checks of `Walk checks and fault order`_ to the current tables.

Response
~~~~~~~~

A translation returns ``lk_rsp_pa`` as the combined page base ORed with the
VA's offset within a page of the combined size (``lk_rsp_size``). The
permissions and memory type are those of the combined entry (see
`Combining the stages`_).

Each response is the result of the request's own VA, access type and
privilege. Requests to one page are merged inside the block, and a request
whose own check fails against a merged result is walked again as its own
miss, so merging changes only the latency of a response, never its content.

Answer time
~~~~~~~~~~~

Every accepted lookup is answered within a bound set by the walks ahead of
it. A lookup that hits the L1 is answered in cycle 2. A lookup that misses the
L1 waits behind the misses ahead of it at the crossbar and in its slice, each
of which holds an MSHR for at most a number of walks, and then, if it misses
the L2 as well, for its own MSHR. This holds whether it then hits the L2 or
not, and the L2-hit latency of `Performance targets`_ applies only without
other miss traffic. Misses wait for an MSHR in the order in which they were
parked, so a newer miss never takes an MSHR that an older parked miss
needs.

The bound uses these terms.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Term
     - Meaning
     - Value
   * - ``T_L1``
     - The L1 TLB's part: from acceptance to the miss request at the
       crossbar and from the fill to the response, including the wait behind
       the TLB's other misses
     - ``61 + 16 * T_L2`` for a fetch lookup, ``205 + 70 * T_L2`` for a
       data lookup
   * - ``R_L1``
     - L2 requests that one lookup can need, counting a request sent again
       after a merged fill failed its own check
     - 2
   * - ``T_walk``
     - Longest walk, from its acceptance at the walker to its result at the
       slice (see `Walk timeout`_)
     - ``WALK_TIMEOUT + T_end``, with ``T_end`` as `Walk timeout`_ gives
       it
   * - ``W``
     - Longest time from an MSHR's walk request to its result. Walk
       requests are taken round robin over the MSHRs of a slice and over the
       slices at the walker.
     - ``(ceil(NUM_SLICES * NUM_MSHRS / NUM_WALKERS) + 1) * T_walk +
       2 * NUM_SLICES * NUM_MSHRS``
   * - ``K``
     - Walks that one MSHR can make. A fault or an error answers only the
       waiters of the walk's access type and privilege, and the MSHR walks
       again for the others. After its first accepted result an MSHR takes
       new waiters only in its fill window, and only those that its
       translation already answers.
     - 6 (three access types, two privileges)
   * - ``F``
     - Cycles to pass one walk result to every waiter, one waiter at a time
       in round-robin order, each waiting for a return slot in the crossbar
     - ``NUM_WAITERS * (NUM_SLICES + 4)``
   * - ``M``
     - Longest time an MSHR stays busy, fills included. Each walk result
       takes three cycles outside ``W`` and ``F`` (entering the result state,
       registering the first forward and requesting the next walk). The fill
       window takes joins until two cycles after the fill, and the last
       joined waiter's forward and the release add one cycle more.
     - ``K * (W + F + 3) + 3 * NUM_MSHRS + 3``
   * - ``A``
     - Misses that can be ahead of the lookup in its slice: one from each
       other TLB granted by the crossbar's round robin, the input queue, the
       pipeline and the parked misses
     - ``2 * NUM_CORES - 1 + SLICE_INQ_DEPTH + 3 + NUM_REPLAYS``
   * - ``G``
     - MSHR generations ahead of the lookup. While misses are parked, every
       MSHR that frees goes to the oldest of them.
     - ``ceil((A + 1) / NUM_MSHRS)``
   * - ``C``
     - Fixed pipeline and crossbar cycles, and the slice's input and replay
       slots of the misses ahead
     - ``(A + 1) * (NUM_SLICES + 12) + 12``

The L2's part of one request is ``T_L2 = (G + 1) * M + C``, and a lookup that
misses the L1 is answered within ``T_L1 + R_L1 * T_L2`` cycles of its
acceptance, which is ``61 + 18 * T_L2`` for a fetch lookup and
``205 + 72 * T_L2`` for a data lookup. ``T_L2`` counts from the first cycle in
which the request is presented to the crossbar, so it also bounds the time
that a TLB's miss request waits there. ``T_L1`` is that large because a
lookup can wait behind the other requests of its own TLB, which leave one at
a time. A miss that is parked leaves the park queue within
``M + F + NUM_REPLAYS * (NUM_SLICES + 12)`` cycles, because ``NUM_REPLAYS``
does not exceed ``NUM_MSHRS``, every MSHR that is busy when it parks frees
within ``M``, and the head may then wait for the return slots of up to
``NUM_WAITERS`` forwards.

With the full build (``NUM_MSHRS`` 8, ``NUM_WAITERS`` 16, ``NUM_REPLAYS`` 4,
``SLICE_INQ_DEPTH`` 4), ``W`` is ``5 * T_walk + 64``, ``A`` is 26 and ``G``
is 4. With the layout build ``W`` is ``3 * T_walk + 32``, ``A`` is 14 and
``G`` is 2.

The bound holds while ``WALK_TIMEOUT`` is not zero, because only then does
`Walk timeout`_ bound ``T_walk``. While it is zero no bound applies, and a
lookup can wait as long as the memory takes to answer the reads of its own
walk and of the walks ahead of it.

The bound above counts no invalidation and no corrupt L1 entry. Each of them
widens the bound of a lookup by the allowances below. An invalidation counts
for a lookup when it is accepted at any core's invalidation port before the
lookup is answered and is not yet complete when the lookup is accepted. A
corrupt L1 entry counts when it is found in that time. Both count whether or
not they act on the lookup's own walk, fill or hit.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Event
     - Term widened
     - Allowance per event
   * - Invalidation
     - Every walk counted in ``W``
     - One more ``T_walk``
   * - Invalidation or corrupt L1 entry
     - ``R_L1``
     - One more L2 request
   * - Invalidation or corrupt DTLB entry, data lookup only
     - ``T_L1``
     - ``9 * T_L2``
   * - Flush of any core
     - The three terms above, the third for fetch lookups too
     - As for one invalidation

A flush counts for a lookup that it does not cancel when it arrives between
the lookup's acceptance and its response. A cancelled miss keeps its L1
miss-queue entry and its slice resources until the cancellation reaches
them, and its answers inside the block take return slots, which the
allowance of one invalidation covers. A cancelled fetch miss leaves an
ITLB entry with no waiter, so a fetch lookup can then wait for a free
entry as a data lookup does.

An invalidation can restart a walk or make a slice drop a walk result, and it
can make the L1 TLB drop a fill or a hit of the lookup, which then needs one
more L2 request. The same holds for a corrupt entry cleared under the lookup.
The third allowance is one more round of waiting for a free miss-queue entry,
which only a data lookup can need, because a fetch lookup never waits for an
entry. A dropped fill leaves its miss-queue entry busy until its request has been
sent again and answered, and a corrupt entry that masks the hit of an older
waiting lookup makes that lookup take one more entry. Every busy entry then
frees after at most eight miss requests have waited at the crossbar and one
L2 request has been answered, which takes at most ``9 * T_L2``.

For example, a data lookup that is open while two invalidations are accepted
and one DTLB entry is found corrupt is answered within
``205 + 97 * T_L2 + 5 * T_L2``, where ``T_L2`` is computed with ``W`` widened
by two ``T_walk`` per walk.

Flushes
~~~~~~~

A core flushes its pipeline by pulsing ``lk_flush_valid`` for one cycle with
a mask of its lookup ports. The flush takes effect in its own cycle, which
this section calls cycle 0. Every lookup that was accepted on a masked port
before cycle 0 and has not been answered by the end of cycle 0 is cancelled:

- it gets no response from cycle 1 on, and
- its ID is free on its port at once, so a lookup accepted in cycle 0 or
  later may reuse it.

A lookup accepted in cycle 0 or later is served as usual, and so is every
lookup of a port whose mask bit is clear. A response in cycle 0 answers a
lookup accepted before the flush, and you must take it as usual. Flushes
in consecutive cycles are legal, and a flush of a port with nothing
outstanding changes nothing. While ``rst_n`` is low the flush is ignored.

The block stops the work that only cancelled lookups need. A walk whose
every requester is a cancelled lookup is cancelled, and so is a walk
request that has not started. Lookups of other ports or cores that merged
with a cancelled lookup keep their walk and are answered as usual. A
cancelled walk:

- hands no descriptor read or exclusive pair to the memory port after
  cycle 16, whatever the load,
- ends within 16 cycles of the flush, and its walk context then takes new
  work. The accesses that it handed to the memory port before then follow
  the orphaned-ID rule of `Walk timeout`_, so their IDs stay reserved until
  their responses return, and this orphaned-ID wait is the only part of the
  walk that lasts longer,
- writes no L1, L2 or walk-cache entry, and
- sets no A, D or AF bit except by exclusive pairs whose write it had
  queued for the bus before it was cancelled.

A cancelled walk raises no RAS class. A walk that the cancellation reaches
at the walker counts once in ``CANCEL_COUNT`` (see `RAS`_). A walk request
that is withdrawn before a walker context takes it is not counted. Which of
the two happens depends on timing inside the block, so a flush raises
``CANCEL_COUNT`` by at most the number of walks that serve only the lookups
it cancels. A walk whose result has already left its walk context when the cancel
reaches it is not cancelled. It counts as a finished walk, fills the walk
caches as usual, and its translation may still be written into the L2 and
the L1 although every lookup that waited for it is cancelled.

Translation formats
-------------------

Both formats have four levels, numbered 0 (the root) to 3. Each level
indexes nine address bits: level 0 bits 47:39, level 1 bits 38:30, level 2
bits 29:21 and level 3 bits 20:12. A descriptor is 64 bits, and its address is
the table base plus eight times the index. The root registers hold bits 47:12
of the root table address.

Guest format
~~~~~~~~~~~~

Guest tables follow x86-64 four-level paging with NX enabled and PCIDs taken
from the PCID register.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Bits
     - Name
     - Use
   * - 0
     - P
     - Present. When it is 0 all other bits are ignored.
   * - 1
     - R/W
     - Writable, ANDed over all levels of the walk
   * - 2
     - U/S
     - User, ANDed over all levels of the walk
   * - 3
     - PWT
     - Write-through, leaf only
   * - 4
     - PCD
     - Cache disable, leaf only
   * - 5
     - A
     - Accessed, set by the block
   * - 6
     - D
     - Dirty, leaf only, set by the block
   * - 7
     - PS
     - Page size at levels 1 and 2. PAT at level 3, ignored.
   * - 8
     - G
     - Global, leaf only
   * - 11:9
     - ignored
     -
   * - 12
     - PAT
     - In a 2 MiB or 1 GiB leaf, ignored
   * - 47:12
     - address
     - Next table, or page base at the leaf's size
   * - 51:48
     - reserved
     - Must be 0 in a present entry
   * - 62:52
     - ignored
     -
   * - 63
     - NX
     - No execute, ORed over all levels of the walk

A leaf is an entry with PS set at level 1 (1 GiB page) or level 2 (2 MiB
page), or any present entry at level 3 (4 KiB page). The following give
cause ``RESERVED``: bits 51:48 set in any present entry, PS set at level 0,
bits 29:13 set in a 1 GiB leaf and bits 20:13 set in a 2 MiB leaf.

The permissions of a guest leaf are read always, write equal to the AND of
R/W over all levels, user equal to the AND of U/S over all levels, and
execute equal to the inverse of the OR of NX over all levels. The memory type
is UC when the leaf's PCD is set, else WT when its PWT is set, else WB, and
the PAT bits are ignored.

Host format
~~~~~~~~~~~

Host tables serve stage 1 in host native mode and stage 2 in guest nested
mode.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Bits
     - Name
     - Use
   * - 0
     - valid
     - When it is 0 all other bits are ignored
   * - 1
     - table/page
     - At levels 0 to 2, 1 is a table and 0 a block. At level 3, 1 is a
       page. See below for the reserved cases.
   * - 2
     - R
     - Read, leaf only
   * - 3
     - W
     - Write, leaf only
   * - 4
     - X
     - Execute, leaf only
   * - 5
     - U
     - User, leaf only, stage 1 only (ignored in stage 2)
   * - 6
     - G
     - Global, leaf only, stage 1 only (ignored in stage 2)
   * - 9:7
     - memory type
     - Leaf only. 0 device, 1 UC, 2 WC, 3 WT, 4 WB.
   * - 10
     - AF
     - Access flag, leaf only, set by the block
   * - 11
     - reserved
     - Must be 0
   * - 47:12
     - address
     - Next table, or output address at the leaf's size
   * - 63:48
     - reserved
     - Must be 0

Bits 2 to 10 are ignored in a table descriptor. A block at level 1 maps
1 GiB and a block at level 2 maps 2 MiB. The following give cause
``RESERVED`` in a valid descriptor: bit 1 clear at level 0 or level 3, bit 11
set, any of bits 63:48 set, a leaf memory type of 5 to 7, output-address bits
29:12 set in a level-1 block and bits 20:12 set in a level-2 block. A clear
access flag is never a fault.

Memory types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Code
     - Name
     - Note
   * - 0
     - ``MT_DEVICE``
     - Most restrictive
   * - 1
     - ``MT_UC``
     -
   * - 2
     - ``MT_WC``
     -
   * - 3
     - ``MT_WT``
     -
   * - 4
     - ``MT_WB``
     - Least restrictive

Nested walks
~~~~~~~~~~~~

In guest nested mode the guest root and each guest table pointer are IPAs.
Each is translated through stage 2 from the stage-2 root before the guest
descriptor is read, and the leaf's IPA (the guest page base plus the VA's
offset within the guest page) is translated last. With stage 2 off, guest
addresses are used as PAs and no stage-2 check applies.

A guest table read needs stage-2 read permission on the table page. Setting A
or D in a guest descriptor needs stage-2 write permission on its table page,
and that is checked before any update of the attempt is written.

Walk checks and fault order
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A walk applies its checks in this order and reports the first that fails.

#. For each guest level, the stage-2 translation of the table page: at each
   stage-2 level ``NOT_PRESENT`` then ``RESERVED``, and at the stage-2 leaf
   ``PERM_READ``. These are stage-2 faults with the table flag set.
#. The guest descriptor of that level: ``NOT_PRESENT``, then ``RESERVED``.
#. At the guest leaf: ``PERM_USER``, then ``PERM_WRITE`` for a store,
   ``PERM_EXEC`` for a fetch or ``PERM_READ`` for a load. These are stage-1
   faults.
#. The stage-2 walk of the final IPA (``NOT_PRESENT`` then ``RESERVED`` at
   each level), then its permission check against the access: ``PERM_READ``,
   ``PERM_WRITE`` or ``PERM_EXEC``. The user bit is not checked in stage 2.
#. The update-permission check. A guest descriptor that needs A or D set on
   a table page without stage-2 write permission gives ``PERM_WRITE`` in
   stage 2 with the table flag set, the IPA of that guest descriptor and the
   level of the stage-2 leaf that maps its table page.
#. The updates (see `Accessed, dirty and access-flag updates`_).

A stage-1 fault therefore always takes priority over a stage-2 fault of the
final IPA. A host native walk applies steps 2, 3 and 6 to host descriptors,
and a walk with stage 2 off applies the same steps to guest descriptors.

Combining the stages
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 24 32 28

   * - Field
     - Host native
     - Guest nested
     - Stage 2 off
   * - size
     - host leaf size
     - smaller of the guest and stage-2 sizes
     - guest leaf size
   * - PA
     - host leaf output
     - stage-2 translation of the IPA
     - the IPA
   * - read
     - host R
     - stage-2 R
     - 1
   * - write
     - host W
     - guest write AND stage-2 W
     - guest write
   * - execute
     - host X
     - guest execute AND stage-2 X
     - guest execute
   * - user
     - host U
     - guest user
     - guest user
   * - memory type
     - host memory type
     - the more restrictive (smaller code) of the two
     - guest memory type
   * - global
     - host G
     - guest G
     - guest G
   * - dirty
     - equal to write
     - guest D at fill
     - guest D at fill

A combined entry also records the guest page size beside the combined size,
and a guest by-VA invalidation removes every fragment of a large guest page
that is backed by smaller stage-2 pages.

Faults and errors
-----------------

Fault record
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Value
   * - stage
     - 0 for stage 1 (the guest, or the host tables in host native mode), 1
       for stage 2
   * - level
     - Level of the descriptor whose check failed. For a stage-2 fault it is
       the stage-2 level.
   * - cause
     - See `Causes`_
   * - table
     - 1 for a stage-2 fault on a guest table access or on the
       update-permission check, else 0
   * - gva
     - The full VA of the request
   * - ipa
     - For a stage-2 fault on the final access, the IPA of the access (page
       plus the VA's offset). For a stage-2 fault with the table flag set,
       the IPA of the guest descriptor. Zero otherwise.

An error record has stage 0, level 0, table flag 0, IPA 0 and gva equal to
the request's VA.

Causes
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 10 62

   * - Code
     - Cause
     - Status
     - Raised when
   * - 0
     - ``CAUSE_NONE``
     - OK
     - The lookup returned a translation
   * - 1
     - ``CAUSE_NOT_PRESENT``
     - FAULT
     - A guest descriptor with P clear or a host descriptor with valid clear
       was read
   * - 2
     - ``CAUSE_RESERVED``
     - FAULT
     - A present descriptor has a reserved bit or encoding set (see the
       format sections)
   * - 3
     - ``CAUSE_PERM_READ``
     - FAULT
     - A load found no read permission at the host or stage-2 leaf, or a
       guest table page has no stage-2 read permission
   * - 4
     - ``CAUSE_PERM_WRITE``
     - FAULT
     - A store found no write permission in stage 1 or stage 2, or the
       update-permission check failed
   * - 5
     - ``CAUSE_PERM_EXEC``
     - FAULT
     - A fetch found no execute permission in stage 1 or stage 2
   * - 6
     - ``CAUSE_PERM_USER``
     - FAULT
     - A user access reached a stage-1 leaf whose user permission is clear
   * - 8
     - ``CAUSE_BUS_ERROR``
     - ERROR
     - A walk read or an exclusive access of the walk got SLVERR or DECERR
   * - 9
     - ``CAUSE_TIMEOUT``
     - ERROR
     - The walk ran for ``WALK_TIMEOUT`` cycles (see `Walk timeout`_)
   * - 10
     - ``CAUSE_RETRY``
     - ERROR
     - One update pair lost exclusivity ``RETRY_LIMIT`` times in a row after
       its first try
   * - 11
     - ``CAUSE_NO_EXCL``
     - ERROR
     - An exclusive read was answered OKAY instead of EXOKAY

Codes 7 and 12 to 15 are never returned. Faults and errors are never cached,
so a later lookup of the same page walks again. A walk that ends in an error
caches nothing and returns nothing it read.

Accessed, dirty and access-flag updates
---------------------------------------

A walk can take several attempts. An attempt reads the descriptors it needs,
applies the checks of `Walk checks and fault order`_, and writes nothing if
it finds a fault. An attempt that finds no fault makes one exclusive pair for
each descriptor in its update list, in this order:

#. The access flag of every host leaf the attempt read whose AF is clear.
   In host native mode that is the host leaf, and in guest nested mode each
   stage-2 leaf read, including those that map guest table pages. The order
   among these is free.
#. The A bit of each guest descriptor the attempt read whose A is clear,
   from the root down to the leaf.
#. The D bit of the guest leaf, for a store whose leaf D is clear.

A pair is an exclusive read of the descriptor, a compare with the value the
attempt used (ignoring A and D in a guest descriptor, AF in a host
descriptor), and an exclusive write of the value just read with the bit set.
The block never clears a bit and never writes a descriptor in any other way.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event during a pair
     - Outcome
   * - Exclusive read answered EXOKAY and the compare matches
     - The exclusive write is issued
   * - Exclusive write answered EXOKAY
     - The pair is done, and the next pair starts
   * - Exclusive write answered OKAY (exclusivity lost)
     - The pair is tried again. After ``RETRY_LIMIT`` further losses the
       walk ends with error ``RETRY``.
   * - The compare does not match (the table was edited)
     - No write is issued, and the walk starts a new attempt from the root
   * - Exclusive read answered OKAY
     - No write is issued, and the walk ends with error ``NO_EXCL``
   * - SLVERR or DECERR on the read or the write
     - The walk ends with error ``BUS_ERROR``
   * - The walk is made stale by an invalidation
     - No further exclusive read or write is issued, and the walk starts a
       new attempt from the root at once

A walk returns a translation, and fills any cache, only after all pairs of
its attempt have succeeded. Bits set by the completed pairs of an attempt that
is later restarted stay set, and the new attempt does not set them again
because it reads them as set.

Because D is written last, a D bit is set only by an attempt whose
other pairs all succeeded. The only way D can be set while the request that caused
it gets a fault is a race between the final pair and an invalidation: the
final pair succeeds, an invalidation then marks the walk stale, and the
restarted attempt finds a fault in the edited tables.

Memory access
-------------

Memory responses
~~~~~~~~~~~~~~~~

Reads are single 8-byte beats, and writes are single exclusive 8-byte beats.
The block keeps at most one transaction outstanding per ID, up to 16 in all,
so the memory may answer different IDs in any order. An exclusive pair uses
one ID for its read and write, and that ID stays allocated until the write
response, or until the read response if no write follows. The exclusive
write is issued only after the exclusive read's response, to the same
address. W may be presented before, with or after its AW.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Transaction
     - Response
     - Outcome
   * - Walk read
     - OKAY
     - The descriptor is used
   * - Walk read
     - SLVERR or DECERR
     - Poisoned read, error ``BUS_ERROR`` and RAS class 3
   * - Exclusive read
     - EXOKAY
     - The pair goes on
   * - Exclusive read
     - OKAY
     - Error ``NO_EXCL`` and RAS class 5
   * - Exclusive write
     - EXOKAY
     - The pair succeeded
   * - Exclusive write
     - OKAY
     - Exclusivity lost, the pair is retried
   * - Exclusive read or write
     - SLVERR or DECERR
     - Error ``BUS_ERROR`` and RAS class 3

The memory must support exclusive access. Without it, a walk that needs an
update ends with ``NO_EXCL``.

Walk timeout
~~~~~~~~~~~~

``WALK_TIMEOUT`` gives the longest a walk may run, in cycles, and 0 disables
the limit. The count starts when the walk starts and starts again whenever an
invalidation restarts the walk, so the limit catches stuck memory or
updates and never an invalidation storm. A restart caused by a changed
descriptor does not restart the count.

Once the count has reached ``WALK_TIMEOUT``, the walk issues no further
descriptor read or exclusive pair. It ends with error ``TIMEOUT`` and RAS
class 4 as soon as it waits for memory, which covers a read or pair that is
still queued inside the block, one that waits for a free AXI ID or for
``ARREADY`` or ``AWREADY``, and one whose response is outstanding. A walk that
reaches the limit between two accesses ends at its next one. The walker
returns the result of an expired walk within ``T_end = 8 * NUM_WALKERS + 32``
cycles after the count reached the limit, plus ``NUM_WALKERS`` cycles for
every flush in that time, because the results of cancelled walks leave
first. Without flushes no walk therefore takes longer than
``WALK_TIMEOUT + T_end`` cycles from its start at the walker to its result.

You can check this at the walker's slice port. A walk request is answered
within ``WALK_TIMEOUT + T_end`` cycles of the cycle in which the walker
accepts it. A broadcast descriptor that makes the walk stale (see
`Coverage`_) in a later cycle lets the current attempt run to its outcome
before the walk starts again, so the request is then answered within
``2 * (WALK_TIMEOUT + T_end)`` cycles of the last such descriptor. If
``WALK_TIMEOUT`` is written while the request waits, the largest value in
force since its acceptance applies, and a request that waited while it was 0
has no bound.

A request that has not yet been given an AXI ID is withdrawn and never
appears on the bus. A request that holds an ID is already queued for the bus
or presented on it, and because an AXI master must not lower ``ARVALID`` or
``AWVALID`` before the handshake, it follows the orphaned-ID rule:

- The request is presented until it is accepted, and the transfer completes
  normally. An exclusive write that already holds its slot therefore still
  sets its bit if the memory answers ``EXOKAY``. An exclusive pair whose read
  has been answered but whose write has not been queued is dropped, and its
  ID is freed.
- Its ID stays reserved from the request until its response returns, so the
  ID is never reused while that transaction is open.
- The late response is discarded. It never reaches the walk, nor a later
  walk on the same walker context, and it raises no error event.

An expired walk returns exactly one result, and its context takes a new walk
as soon as the result has left. While orphaned IDs are reserved, fewer IDs
are free for other walks.

Invalidation
------------

Handshake
~~~~~~~~~

A command is accepted in a cycle in which ``inv_req_valid`` and
``inv_req_ready`` are both high, and you must hold the command fields stable
while valid is high and ready is low. Each core has at most one command
outstanding. ``inv_req_ready`` is low from the cycle after acceptance up to
and including the cycle in which ``inv_done`` pulses for that command, and
``inv_done`` pulses for exactly one cycle once per accepted command.

Once ``inv_done`` has pulsed, no lookup on any port of any core that is
accepted in a later cycle returns a translation built from an entry that the
command covers. That includes translations from walks that were in flight
when the command arrived. A lookup accepted up to and including the cycle of
``inv_done`` may return either the old or the new translation.

Invalidation types
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 24 14 14 14 26

   * - Code
     - Type
     - addr
     - tagid
     - vmid
     - Use
   * - 0
     - ``INV_GUEST_VA``
     - VA
     - PCID
     - VMID
     - Guest INVLPG
   * - 1
     - ``INV_GUEST_PCID``
     -
     - PCID
     - VMID
     - Guest flush of one PCID, sparing global pages
   * - 2
     - ``INV_GUEST_GLOBAL``
     -
     -
     - VMID
     - Guest flush of everything, global pages included
   * - 3
     - ``INV_GUEST_ALL``
     -
     -
     - VMID
     - Guest flush of every PCID, sparing global pages
   * - 4
     - ``INV_HOST_VA``
     - VA
     - ASID
     -
     - Host invalidation by VA
   * - 5
     - ``INV_HOST_ASID``
     -
     - ASID
     -
     - Host flush of one ASID, sparing global pages
   * - 6
     - ``INV_S2_IPA``
     - IPA
     -
     - VMID
     - Stage-2 invalidation by IPA
   * - 7
     - ``INV_S2_VMID``
     -
     -
     - VMID
     - Stage-2 flush of one VMID

A field left blank is ignored. Codes 8 to 15 are reserved. A reserved code
completes with ``inv_done`` like any other command, has no effect, and raises
RAS class 7.

Coverage
~~~~~~~~

"Guest" below means an entry or walk of mode 1 or 2, "nested" one of mode 1
only, and "host" one of mode 0. The page of an L1 or L2 entry is its guest
page, so a by-VA type removes all fragments of the guest page. No type
compares the stage-1 root.

.. list-table::
   :header-rows: 1
   :widths: 6 22 22 16 14 20

   * - Code
     - L1 and L2 entries
     - Stage-1 walk cache
     - Stage-2 walk cache
     - Nested TLB
     - Walks in flight made stale
   * - 0
     - Guest, VMID, PCID equal or global, guest page holds the VA
     - Guest, VMID and PCID
     - none
     - none
     - Guest, VMID, and either the PCID equal or the VA in the same 1 GiB
       region
   * - 1
     - Guest, VMID and PCID, not global
     - Guest, VMID and PCID
     - none
     - none
     - Guest, VMID and PCID
   * - 2
     - Guest, VMID
     - Guest, VMID
     - none
     - none
     - Guest, VMID
   * - 3
     - Guest, VMID, not global
     - Guest, VMID
     - none
     - none
     - Guest, VMID
   * - 4
     - Host, ASID equal or global, page holds the VA
     - Host, ASID
     - none
     - none
     - Host, and either the ASID equal or the VA in the same 1 GiB region
   * - 5
     - Host, ASID, not global
     - Host, ASID
     - none
     - none
     - Host, ASID
   * - 6
     - Nested, VMID
     - Nested, VMID, and the IPA page is the entry's next table, or is on
       its path signature, or the entry's path uses a stage-2 block
     - VMID, the region the entry maps holds the IPA
     - VMID, the page holds the IPA
     - Nested, VMID
   * - 7
     - Guest, VMID
     - Guest, VMID
     - VMID
     - VMID
     - Guest, VMID

A stale walk returns nothing from its current attempt and starts again from
the root with its original context. The walk caches and the stale rule remove
more than a type strictly needs, and the block may always remove more
entries than the table lists. A removed entry costs only a walk.

Lookups outstanding at a command
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A type that retires a whole context also makes the lookups of that context
answer-only. Every lookup of a marked context that is still outstanding when
the block broadcasts the command's descriptor, which happens between the
command's acceptance and its ``inv_done``, is still answered. Nothing is
cached from it. No L1, L2 or walk-cache entry is written from its walks,
including walks that an invalidation restarts and L2 requests that its L1
sends again, and no later miss merges with it or joins its result. The next
miss of the page walks again, so a miss that was outstanding during a
marking command costs one more walk.

A walk that runs for an answer-only lookup uses no walk-cache entry either.
A walk in flight at the broadcast restarts, and from then on every table
descriptor is read from memory through the lookup's own roots, so the walk
takes as long as a walk with cold walk caches (up to 24 reads in mode 1).
The result of such a walk is therefore made through the lookup's own roots
alone, never from a mix of entries made through two stage-2 roots or two
VMs' tables. The lookup can still hit, on a replay in its L1 or on an L2
lookup made after the command, an entry that another request of the same tag
wrote, as `Moving a stage-2 root`_ and `Reusing a VMID`_ describe.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Type
     - Outstanding lookups made answer-only
   * - 1
     - ``INV_GUEST_PCID``
     - Guest, VMID and PCID equal
   * - 2
     - ``INV_GUEST_GLOBAL``
     - Guest, VMID equal
   * - 3
     - ``INV_GUEST_ALL``
     - Guest, VMID equal
   * - 5
     - ``INV_HOST_ASID``
     - Host, ASID equal
   * - 7
     - ``INV_S2_VMID``
     - Guest, VMID equal

The by-VA and by-IPA types (codes 0, 4 and 6) and the reserved codes mark
nothing. The epoch rule and the stale walks of `Coverage`_ keep their covered
translations out. The mark compares only the mode, VMID and tag ID, and never
the VA or a root, so it can also mark lookups whose translations the command
does not cover. A miss that is passing between units inside the block can
also be marked by a descriptor of any type. Such a lookup costs the same one
walk.

Where requests meet
-------------------

The table gives the outcome, or states that the order is free, wherever two
requests meet on one address or resource. "Allowed" means a translation built
from a table state that was current at some time between the request's
acceptance and its response, and not from an entry covered by an invalidation
that completed before the request was accepted.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Two lookups of one page in one cycle, on two ports or two cores
     - Each gets the response of its own access, in any order. Misses may
       merge into one walk.
   * - Lookup and fill of one page in the same cycle
     - The lookup may hit the new entry or miss. A miss merges with or starts
       a request, and either way the response is allowed.
   * - Merged misses of different access type or privilege
     - Each waiting request is checked against the result with its own
       access type, privilege and, for a store, the dirty bit. A fault answers
       only requests with the walk's access type and privilege. The others
       are walked again, each as its own miss.
   * - Misses to one slice while every MSHR is busy
     - The misses wait in the order in which they reached the slice's park
       queue, and each MSHR that frees goes to the oldest. A newer miss
       still merges into an MSHR of the same page whose first walk is
       outstanding. Each is answered within the bound of `Answer time`_.
   * - Miss to a page whose MSHR already has its first result
     - While the MSHR's translation waits to be written, and for two cycles
       after, a miss of the same context (stage-2 root included) is answered
       with that translation and makes no walk, if the translation passes the
       miss's permission check and no invalidation has reached the slice
       since the result. After such an invalidation the miss waits for the
       write and then hits, or walks if the invalidation covered the page. A
       miss that fails the permission check, or that differs only in the
       stage-2 root, takes its own walk, whose result is returned but written
       only when no other walk of the same L2 tag can still write.
   * - Lookup and invalidation
     - A lookup accepted after the cycle of ``inv_done`` never gets a covered
       translation. One accepted earlier may get either.
   * - Two invalidations from different cores
     - Both are carried out. Commands that are waiting together may complete
       in the same cycle. The order of completion across cores is free.
   * - Fill and invalidation in the same cycle
     - The fill is dropped whenever the invalidation could cover it, and the
       requester asks again, so a translation from a covered walk is never
       installed once the command has completed. A fill the invalidation
       cannot cover may be installed or dropped.
   * - Mode write or commit against lookups and walks in flight
     - Lookups accepted up to and including the access-phase cycle of the
       APB write use the old context, and their walks finish with it.
       Lookups accepted from the next cycle use the new context. A guest
       nested lookup of the old context can still be answered from an entry
       made through the new stage-2 root, as `Moving a stage-2 root`_
       states, and a guest lookup of a VM whose VMID is reused from an
       entry of the new VM, as `Reusing a VMID`_ states.
   * - Stage-2 root move against lookups and walks in flight
     - A lookup accepted up to and including the cycle of the ``inv_done``
       of the ``INV_S2_VMID`` that follows the commits may be answered with
       a translation or a stage-2 fault made through either root. A walk
       that runs between the first commit and the command's broadcast may
       take some stage-2 steps through each root. A lookup outstanding at
       the command caches nothing. A lookup accepted after ``inv_done`` is
       answered through the new root only (see `Moving a stage-2 root`_).
   * - VMID reuse against lookups and walks in flight
     - A lookup accepted after the ``inv_done`` of the ``INV_S2_VMID``
       between the old VM's exit and the new VM's start never gets a
       translation made through the old VM's tables, global pages included.
       A lookup of the old VM outstanding at the command caches nothing and
       is answered through the old VM's tables or, once the new VM runs,
       from a new VM's entry that it hits, never by a walk that mixes the
       two (see `Reusing a VMID`_).
   * - Miss against an outstanding request that a command made answer-only
     - The miss never merges with that request or joins its result. It
       makes its own request, which walks unless it hits an entry written
       by another request (see `Lookups outstanding at a command`_).
   * - Table edit against a walk and its updates
     - Until software's invalidation of the edited entry completes, a walk
       may return the old or the new translation. A changed descriptor seen
       by an update pair restarts the walk, and the bits already set stay
       set (see `Accessed, dirty and access-flag updates`_).
   * - Two walks setting A on the same descriptor
     - Both pairs succeed, in either order. A later pair reads the bit set,
       writes it again, or retries when the other pair's write broke its
       exclusivity.
   * - Parity error in an entry that an invalidation is also clearing
     - The entry is removed either way and no translation is built from it.
       The RAS event may or may not be raised.
   * - Flush against a response of a masked port in the flush cycle
     - The response is given and answers a lookup accepted before the flush
       cycle. The lookup is not cancelled.
   * - Flush against a lookup accepted in the flush cycle, with the ID of a
       cancelled lookup
     - The new lookup is served as usual, and it is the only lookup that
       the ID names from cycle 1 on.
   * - Flush against a miss merged with a lookup of another port or core
     - The other lookup is answered as usual, and the walk runs on for it.
       Its translation may be cached.
   * - Flush against a walk's update pairs
     - A pair whose exclusive write was queued before the cancel completes,
       and its bit stays set. A pair whose read has been answered but whose
       write has not been queued is dropped, and the pairs after it are not
       made.
   * - Flush against a walk timeout
     - The walk ends once, with the timeout or the cancellation, and raises
       the timeout's RAS class only when it ends with the timeout.
   * - Flush against a walk's poisoned read or update failure
     - The walk ends once. When the error reaches the walk before the
       cancellation, the walk ends with the error, raises its RAS class and
       is not counted in ``CANCEL_COUNT``. Otherwise it ends cancelled and
       raises nothing. Either way the cancelled lookup gets no response.
   * - Lookup of a page whose cancelled walk is still running
     - The lookup never joins the cancelled walk. It hits, or merges with a
       live request of the page, or makes a request of its own, and it is
       answered as usual.
   * - Reset against anything
     - See `Reset`_

Registers
---------

Software reaches the registers through the APB4 slave, and the C header
``sw/pst_regs.h`` gives the same offsets, fields and reset values. The
registers are 32 bits wide at 4-byte aligned byte addresses, and bits not
listed read as 0 and are reserved.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 16 42

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x50535401``
     - [31:0] identification
   * - ``0x004``
     - ``CONFIG``
     - RO
     - ``0x00080408``
     - [7:0] ``NUM_CORES``, [15:8] ``NUM_SLICES``, [23:16]
       ``NUM_WALKERS``. The layout build reads ``0x00080202``.
   * - ``0x008``
     - ``CTRL``
     - RW
     - ``0x1``
     - [0] ``SCRUB_EN``, background scrub of the L2 slices
   * - ``0x00C``
     - ``WALK_TIMEOUT``
     - RW
     - ``0x10000``
     - [19:0] walk limit in cycles, 0 disables
   * - ``0x010``
     - ``RETRY_LIMIT``
     - RW
     - ``0x10``
     - [7:0] retries of one update pair
   * - ``0x014``
     - ``SCRUB_INTERVAL``
     - RW
     - ``0x400``
     - [15:0] cycles between scrubbed sets, 0 is reserved
   * - ``0x020``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [7:0] one bit per RAS class, set on every event of the class
   * - ``0x024``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [7:0] interrupt enable per RAS class
   * - ``0x030``
     - ``ERRLOG_INFO``
     - RO
     - 0
     - [0] valid, [1] overflow, [6:4] class, [10:8] source, [14:12] core
   * - ``0x034``
     - ``ERRLOG_ADDR_LO``
     - RO
     - 0
     - [31:0] logged address bits 31:0
   * - ``0x038``
     - ``ERRLOG_ADDR_HI``
     - RO
     - 0
     - [15:0] logged address bits 47:32
   * - ``0x03C``
     - ``ERRLOG_CLEAR``
     - WO
     -
     - [0] writing 1 clears the error log
   * - ``0x040 + 4n``
     - ``COUNTn`` (n = 0 to 7)
     - RO, write subtracts
     - 0
     - [31:0] saturating count of errors of RAS class n. Any write
       subtracts the value held in its access phase (see `RAS`_).
   * - ``0x060``
     - ``CANCEL_COUNT``
     - RO, write subtracts
     - 0
     - [31:0] saturating count of walks cancelled by flushes. Any write
       subtracts the value held in its access phase (see `RAS`_).

Core ``c`` has a block of context registers at ``0x100 + 0x40 x c``, for
``c`` below ``NUM_CORES``.

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 10 48

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - ``+0x00``
     - ``MODE``
     - RW
     - 0
     - [1:0] mode, active at once. 3 is reserved.
   * - ``+0x04``
     - ``VMID``
     - RW, shadow
     - 0
     - [15:0]
   * - ``+0x08``
     - ``PCID``
     - RW, shadow
     - 0
     - [11:0]
   * - ``+0x0C``
     - ``ASID``
     - RW, shadow
     - 0
     - [11:0]
   * - ``+0x10``
     - ``GROOT_LO``
     - RW, shadow
     - 0
     - [31:12] guest root bits 31:12. Bits 11:0 are reserved.
   * - ``+0x14``
     - ``GROOT_HI``
     - RW, shadow
     - 0
     - [15:0] guest root bits 47:32
   * - ``+0x18``
     - ``HROOT_LO``
     - RW, shadow
     - 0
     - [31:12] host root bits 31:12
   * - ``+0x1C``
     - ``HROOT_HI``
     - RW, shadow
     - 0
     - [15:0] host root bits 47:32
   * - ``+0x20``
     - ``S2ROOT_LO``
     - RW, shadow
     - 0
     - [31:12] stage-2 root bits 31:12
   * - ``+0x24``
     - ``S2ROOT_HI``
     - RW, shadow
     - 0
     - [15:0] stage-2 root bits 47:32
   * - ``+0x28``
     - ``COMMIT``
     - WO
     -
     - [0] writing 1 copies all shadow fields into the active context

A write-only register reads as 0. Writing 0 to ``COMMIT`` or
``ERRLOG_CLEAR`` completes without effect.

Mode write and commit
~~~~~~~~~~~~~~~~~~~~~

``VMID``, ``PCID``, ``ASID`` and the three roots are shadow registers. A write
changes only the shadow value, and a read returns it. A write of 1 to
``COMMIT`` copies all six shadow fields into the core's active context in one
cycle, so a lookup never sees a new tag with an old root. ``MODE`` has no
shadow and its write takes effect directly. A mode write or a commit affects
the lookups accepted from the cycle after the access phase of its APB
transfer. Both active and shadow fields are 0 after reset, so each core
starts in host native mode with ASID 0 and host root 0.

Moving a stage-2 root
~~~~~~~~~~~~~~~~~~~~~

The stage-2 root is in no tag, and the stage-2 walk cache and the nested TLB
are keyed by the VMID alone, so a translation made through a VM's old
stage-2 root would match guest nested lookups (mode 1) under the new root. A
lookup also keeps the root of its acceptance cycle through every walk it
causes, including a walk that an invalidation restarts and a request that an
L1 sends again after a dropped fill. ``INV_S2_VMID`` keeps such walks from
caching anything (see `Lookups outstanding at a command`_), so you move a
root as follows:

1. Commit the new root on every core that uses the VMID. Write ``S2ROOT_LO``
   and ``S2ROOT_HI`` and write 1 to ``COMMIT``, on a core that runs the VM or
   as part of a core's switch into it. A core that left the VM by a mode
   write still holds the old root in its active context, and a mode write
   back to mode 1 does not change it, so that core needs the commit as well.
   A core that runs another VM is given the new root at its next switch
   into this one. The order of the commits across cores is free.
2. Once the APB transfer of the last commit has completed, issue
   ``INV_S2_VMID`` for the VMID on any core and wait for its ``inv_done``.

You need not edit or clear the old tables, and no lookup has to stop. After
that ``inv_done``:

- no lookup accepted in a later cycle returns a translation made through the
  old root, and
- no L1, L2 or walk-cache entry made through the old root is left for a
  lookup to hit, and none is written later.

A lookup accepted up to and including the cycle of ``inv_done``, and so every
lookup that was outstanding at the command, may be answered with a
translation or a stage-2 fault made through either root. Because the
stage-2 walk cache and the nested TLB are keyed by the VMID alone, a walk
that runs between the first commit and the broadcast of the command may also
take some of its stage-2 steps through each root, and its lookup may be
answered with that result. A lookup accepted after ``inv_done`` is answered
through the new root only. The command also makes the VMID's outstanding
lookups in mode 2 answer-only, although they use no stage-2 root, and each
of them costs one more walk as well.

The walks of lookups that were outstanding at the command keep the old root,
so they can still read the old stage-2 tables, and set access flags in them,
after ``inv_done`` until those lookups are answered. The block reports no
outstanding lookups, so you must track them by your own request IDs. Once every
lookup that was outstanding at the command has been answered, the block
reads no table through the old root, apart from the reads and exclusive
writes that walks ended with ``TIMEOUT`` still have on the bus (see
`Walk timeout`_). Reuse the old table pages only then, and if RAS class 4
counted a walk timeout during the move, only after the memory has answered
those accesses.

Reusing a VMID
~~~~~~~~~~~~~~

A VMID is given to another VM in a fixed order:

1. Every core that runs the old VM with the VMID leaves it, by a mode write
   to host native mode or by a commit of a guest context of another VMID.
   A core that only runs other contexts needs no step.
2. Once the APB transfer of the last of these writes has completed, issue
   ``INV_S2_VMID`` for the VMID on any core and wait for its ``inv_done``.
3. Only then start the new VM by committing its context with the reused
   VMID on every core that runs it. A core that left the old VM by a mode
   write still holds the old VM's VMID and roots in its active context, so
   write the guest mode on that core only after the commit.

Type 7 removes the entries of both guest modes and makes every outstanding
guest lookup of the VMID answer-only, whatever its PCID and roots. After
that ``inv_done`` no lookup accepted in a later cycle returns a translation
made through the old VM's tables, global translations included, and no entry
made through them is left for a lookup to hit or written later.

A lookup of the old VM that is outstanding at the command is answered with a
translation or a fault made through the old VM's tables or, once the new VM
runs, from an entry of the new VM that it hits on a later L1 or L2 lookup.
It is never answered by a walk that mixes the two VMs' tables. Note that a
core normally discards such answers, because it flushes its pipeline when it
leaves a VM. The block itself does not discard them.

The walks of the old VM's outstanding lookups can still read its tables (in
mode 1 through its stage-2 root, in mode 2 from the guest tables that its
walks start from) until those lookups are answered. The old VM's table pages
may be reused under the conditions of `Moving a stage-2 root`_.

Reusing a PCID or an ASID
~~~~~~~~~~~~~~~~~~~~~~~~~

A PCID or an ASID is given to another address space by a commit and a flush.
Commit the new context on every core that runs the old address space, then
issue the flush (``INV_GUEST_PCID`` for the PCID, ``INV_GUEST_ALL`` or
``INV_GUEST_GLOBAL`` for every PCID of the VMID, or ``INV_HOST_ASID`` for
the ASID) and wait for its ``inv_done``. The lookups of the old address
space that are outstanding at the command are answered but cache nothing.
After ``inv_done`` no lookup accepted in a later cycle returns a translation
of the old address space that the flush covers, and none is written later.
Global translations stay as `Coverage`_ gives for the type, so
``INV_GUEST_PCID``, ``INV_GUEST_ALL`` and ``INV_HOST_ASID`` keep the global
pages that were cached before the command.

Register errors
~~~~~~~~~~~~~~~

A transfer returns ``PSLVERR`` and changes nothing when it is any of these:

- a read or write of an unmapped address, including one whose bits 1:0 are
  not 0 and a context block of a core at or above ``NUM_CORES``
- a write to ``ID``, ``CONFIG``, ``ERRLOG_INFO``, ``ERRLOG_ADDR_LO`` or
  ``ERRLOG_ADDR_HI``
- a write that sets a reserved bit, or writes a reserved value (``MODE`` 3,
  ``SCRUB_INTERVAL`` 0, a root LO with any of bits 11:0 set)
- a write with ``PSTRB`` other than ``4'hF``
- any access with ``PPROT[0]`` equal to 0

Each such transfer raises RAS class 6 with the address of the transfer. The
read data of a failed read carries no meaning.

RAS
---

The block checks parity on every use of an L1, L2 or walk-cache entry. An
entry with bad parity is removed and the lookup or walk goes on as on a miss,
so a single flipped bit never gives a wrong translation. Each L2 slice also
scrubs one set every ``SCRUB_INTERVAL`` cycles while ``SCRUB_EN`` is set.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Class
     - Event
     - Logged address
   * - 0
     - L1 parity error corrected
     - The VA of the lookup
   * - 1
     - L2 parity error corrected
     - Diagnostic, as given in the L2 guide, Parity and scrub
   * - 2
     - Walk-cache parity error corrected
     - Diagnostic, as given in the walk-cache guide, Parity
   * - 3
     - Poisoned read (SLVERR or DECERR)
     - The address of the failing access
   * - 4
     - Walk timeout
     - The VA of the walk
   * - 5
     - Update failure (``RETRY`` or ``NO_EXCL``)
     - The descriptor address
   * - 6
     - APB error
     - ``PADDR`` of the transfer (core field 0)
   * - 7
     - Reserved invalidation type
     - ``inv_req_addr`` of the command (core field the issuing core)

Each event sets the ``IRQ_STATUS`` bit of its class, and every error counts
once in the class's ``COUNTn`` register, which saturates at ``0xFFFFFFFF``.
A parity error counts once per corrupt entry found, so a lookup that finds
bad entries in two structures counts two. Errors that arrive in the same
cycle are all counted.

A ``COUNTn`` read returns every error that set its ``IRQ_STATUS`` bit at
least one cycle before the read's access phase, so after you read
``IRQ_STATUS``, any later read of ``COUNTn`` includes the errors that the
status showed. A write to ``COUNTn`` subtracts exactly the value that the
counter held in the write's access phase. An error that was not yet in that
value stays counted, so no error is lost to a clear. Errors lost while the
counter was saturated are not recovered.

``CANCEL_COUNT`` counts every walk that a flush cancelled (see
`Flushes`_), with the same saturation and subtract rules as ``COUNTn``. A
read whose access phase is 18 or more cycles after a flush includes every
walk that the flush cancelled. A cancellation is not an error, so it sets no ``IRQ_STATUS`` bit
and leaves the error log alone.

The error log keeps the first event (class, source, core and address) until
you clear it, and any event that arrives while the log is valid sets the
overflow bit instead. Several errors found in one cycle set the overflow bit
as well, because the log keeps one of them. The source
field is 0 for an L1, 1 for an L2 slice, 2 for the walk caches, 3 for the
walker, 4 for the register block and 5 for the shootdown unit.

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low:

- ``lk_req_ready``, ``lk_rsp_valid``, ``inv_req_ready``, ``inv_done``,
  ``apb_pready`` and ``err_irq`` are low
- the AXI valids (``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``)
  are low, and so are ``m_axi_rready`` and ``m_axi_bready``
- the registers return to their reset values, the error log and counters
  are cleared, and all valid bits of the TLB and walk-cache arrays are
  cleared

No port accepts a transfer while the block is in reset, and
``lk_flush_valid`` is ignored. A reset in
mid-traffic abandons all outstanding lookups, invalidations, APB transfers
and AXI transactions without a response or completion, so you must reset the
AXI slave and the requesters together with the block.

The first cycle after reset is the cycle that begins with the first rising
edge of ``clk`` at which ``rst_n`` is high. In that cycle the lookup and
invalidation ports are ready, and an APB setup phase may start.

Performance targets
-------------------

The top-level tests under ``make test`` measure each target and print it as
a ``PERF`` line. The figures below are the targets, not results.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Measure
     - Target
     - Conditions
   * - L1 hit latency and rate
     - Response in cycle 2, one per port per cycle
     - All ports requesting in each cycle, all lookups hitting
   * - L2-hit fill latency
     - Response by cycle 9
     - An L1 miss that hits the L2 with no other miss traffic, measured
       with the port otherwise idle and with a hit accepted on the port every
       cycle
   * - Nested walk throughput
     - At least 4 walks completed per 100 cycles
     - Guest nested mode. Each memory read is answered 60 cycles after its
       address handshake without back-pressure. The walk caches are warm. The
       guest touches a 64 MiB footprint of 4 KiB pages in random order,
       backed by a 64 MiB guest-physical window whose 4 KiB host pages are
       placed at random. All A bits and access flags in the tables are
       set in advance, so the measured walks issue no updates. Hits continue at
       full rate on the other ports.
   * - Single-page invalidation latency
     - ``inv_done`` within 48 cycles
     - A by-VA command, counted from the first cycle of its
       ``inv_req_valid`` as cycle 0. All lookup ports of all cores request in
       each cycle and walks are in flight. The same bound holds for each of
       eight commands issued by eight cores in one cycle.
   * - Flush stop
     - No memory access of a cancelled walk after cycle 16
     - Counted from the flush cycle as cycle 0, to the last address
       handshake of a read or exclusive pair of a walk that serves only
       cancelled lookups, under the load of the walk-throughput target on
       the other cores. The memory takes every address at once.

A core has three lookup ports, so the required load of four lookups per
cycle per core is measured as all lookup ports busy in each cycle. The other
invalidation types also complete in bounded time, but no figure is specified
for them.

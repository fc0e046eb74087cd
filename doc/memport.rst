Update engine and memory port
=============================

The walker reaches memory through two units. ``pst_axi`` is the AXI4 master.
It owns the 16 AXI IDs, issues every read and exclusive write, and routes the
responses back by ID. ``pst_adupd`` sets the A, D and AF bits that a walk
needs, with one exclusive read and write pair per walk context. Pairs of
different contexts run at the same time and share the memory port with the
walker's own reads. The boundary contracts are in the unit-interface guide.

Update engine
-------------

Each walk context has its own pair state in ``pst_adupd``. The walker hands
over one descriptor at a time per context (address, the value the walk used,
the bits to set and the format), and ``walk_ready`` is high when the
addressed context is idle. The engine then works through these steps:

#. If the context is stale, answer ``ABORTED``. Otherwise issue the
   exclusive read.
#. Check the read response, in the order of the table below. A pair that
   fails a check is released and answered.
#. If the context is stale now, release the pair and answer ``ABORTED``.
   Otherwise issue the exclusive write of the read value with the bits set.
#. Check the write response. ``EXOKAY`` answers ``DONE``. ``OKAY`` means that
   exclusivity was lost, and the pair starts again at step 1 unless
   ``RETRY_LIMIT`` retries have already been made, in which case it answers
   ``RETRY``. ``SLVERR`` or ``DECERR`` answers ``POISON``.

.. list-table:: Exclusive read checks, first match wins
   :header-rows: 1
   :widths: 40 20 40

   * - Read response
     - Answer
     - Note
   * - ``SLVERR`` or ``DECERR``
     - ``POISON``
     - Checked first because the data of an error beat means nothing
   * - ``OKAY``
     - ``NO_EXCL``
     - The memory has no exclusive monitor for the address
   * - ``EXOKAY``, data differs from the walk's value outside the ignored bits
     - ``CHANGED``
     - Guest format ignores bits 5 (A) and 6 (D), host format bit 10 (AF)
   * - ``EXOKAY``, data matches
     - none
     - The pair goes on to the write

The stale flag is sampled in the cycle that would issue the exclusive read or
write, so a stale context issues neither. Exclusive reads and writes of
different contexts are each granted round-robin, one per cycle. Releases and
answers leave from registers, one of each per cycle, and are picked
round-robin as well.

A cancel (``cancel_valid`` with ``cancel_ctx``) returns the context to idle
at once, with no answer and no release. ``pst_axi`` sees the same cancel and
frees or discards the ID of the pair itself. An answer or a release that
leaves in the same cycle as its context's cancel is already on the wire and
must be ignored by the walker.

Memory port
-----------

``pst_axi`` keeps a table with one row per AXI ID: busy, exclusive, context,
lane (address bit 3), discard and the state of an exclusive pair (read out,
held, write out). A request takes the lowest free ID. ``rd_ready`` and
``xrd_ready`` fall when no ID is free or when the two-entry read address
queue is full. When walker reads and exclusive reads compete, the port
alternates between them. Note that ``rd_ready`` depends on ``xrd_valid`` and
``xrd_ready`` on ``rd_valid`` in the same cycle, so neither valid may depend
on a ready.

.. list-table:: Fixed transfer attributes
   :header-rows: 1
   :widths: 30 20 50

   * - Signal
     - Value
     - Meaning
   * - ``ARLEN``, ``AWLEN``
     - 0
     - One beat
   * - ``ARSIZE``, ``AWSIZE``
     - 3
     - 8 bytes
   * - ``ARBURST``, ``AWBURST``
     - ``INCR``
     -
   * - ``ARLOCK``
     - 1 for exclusive reads
     -
   * - ``AWLOCK``
     - 1
     - Every write is the second half of an exclusive pair
   * - ``ARCACHE``, ``AWCACHE``
     - ``4'b0011``
     - Normal, non-cacheable, bufferable
   * - ``ARPROT``, ``AWPROT``
     - ``3'b001``
     - Privileged, secure, data
   * - ``WSTRB``
     - ``16'h00FF`` or ``16'hFF00``
     - Lower or upper 8 bytes, chosen by address bit 3
   * - ``RREADY``, ``BREADY``
     - 1 out of reset
     - Responses are never back-pressured

Address bits 2:0 of every request are driven as zero. ``WDATA`` carries the
descriptor in both 64-bit lanes. An exclusive write needs the context's held
ID, so it can only follow that pair's read response. The write address and
data each sit in a one-entry slot, and ``xwr_ready`` is high while both slots
are empty.

Each R beat is routed by the ID table in the cycle it arrives and leaves on
``rd_rsp`` or ``xrd_rsp`` in the next cycle. A walker read frees its ID with
the beat. The poison flag is ``RRESP[1]``. An exclusive read keeps its ID,
which the update engine then ends with ``xwr`` or ``xrel``. Each B beat
leaves on ``xwr_rsp`` in the next cycle and frees its ID.

Cancel
~~~~~~

A cancel of context ``c`` in cycle ``t`` acts on every ID of ``c`` as
follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - ID state at ``t``
     - Action
   * - Walker read or exclusive read outstanding
     - Marked discard. The ID stays busy until its late R beat, which is
       dropped.
   * - Exclusive pair held (read answered, no write yet)
     - Freed at once
   * - Exclusive write outstanding
     - Marked discard. The ID stays busy until the B beat, which is dropped.
   * - Exclusive read or write handed over in cycle ``t``
     - Dropped. A read still takes an ID, marked discard. A write is not
       issued and its ID is freed.
   * - Walker read handed over in cycle ``t``
     - Dropped. It still takes an ID, marked discard, because the walker
       withdraws a read only while it is not yet taken.

A beat that arrives in cycle ``t`` for context ``c`` is dropped as well. A
read still in the two-entry address queue is not taken back, because the
entry at its head is already presented on ``ARVALID``. It goes out in order,
and its late beat is dropped by the discard mark.

Reset
-----

While ``rst_n`` is low every valid and ready of both units is low, and so are
``RREADY`` and ``BREADY``. All readies and ``RREADY``, ``BREADY`` rise in the
second cycle after reset ends, because they come from a register that leaves
reset low. A reset abandons every pair and every ID, so the AXI slave must be
reset with the block.

Timing
------

Each unit was synthesized alone and timed at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 30 20 15 35

   * - Command
     - Cells
     - Flops
     - Worst setup slack
   * - ``syn/synth.sh axi``
     - 3,184
     - 447
     - 782.5 ps (``xrd_valid`` to ``rd_ready``)
   * - ``syn/synth.sh adupd``
     - 9,762
     - 1,573
     - 318.1 ps (``walk_stale`` to ``xwr_data``)

Verification
------------

The testbench in ``dv/unit/axi`` runs both units against the shared AXI4
memory model ``dv/tb/pst_tb_axi_mem.sv``. The model answers out of order
across IDs with random latency (some reads take several hundred cycles),
applies random back-pressure on every channel, and keeps an exclusive
monitor per ID. Words marked before reset select the special answers:
``SLVERR`` or ``DECERR`` on every access or on writes only (fixed per word),
``OKAY`` to exclusive reads, or a contended word, whose reservation is lost
right after the exclusive read in half of the pairs. A background agent also
edits descriptors under traffic.

Eight walk contexts issue reads and updates at random, raise the stale flag
at random, and cancel slow reads and some updates. Two reference models run
beside the units: one of the memory port (ID allocation, request order, lane
selection, routing, cancel and discard) and one of the update engine, which
predicts every exclusive write and every answer from the responses it sees.
The test also checks quiet outputs in reset, resets in mid-traffic, drains to
verify that every ID is free at the end, and fails unless every answer
status, a late discarded beat and a retried pair occurred.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Run
   * - ``axi_adupd_s1``, ``axi_adupd_s2``
     - 20,000 cycles, seeds 1 and 2
   * - ``axi_adupd_s3``
     - 40,000 cycles, seed 3

The checkers ``dv/sva/pst_axi_sva.sv`` and ``dv/sva/pst_adupd_sva.sv`` are
bound in this testbench. They check that valids are held and payloads stable
until ready, the fixed attributes, that responses come only on IDs in use,
that an ID carries one transaction at a time, that an exclusive write
follows its read's response to the same address, that every exclusive write
handed over finds its context's held pair, that a context has one walker
read outstanding and gets a read response only while one is outstanding and
not cancelled, that a context has one update request at a time, and that a
stale context issues nothing.

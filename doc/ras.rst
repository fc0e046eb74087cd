Error reporting
===============

``pst_ras`` gathers the error events of every unit, counts them per class,
keeps the first one in a log, and drives the error interrupt. It also counts
the walks that flushes cancel. The registers that show this state
(``IRQ_STATUS``, ``IRQ_ENABLE``, ``ERRLOG_*``, ``COUNTn`` and
``CANCEL_COUNT``) are decoded in ``pst_csr``, and the classes and the meaning
of each logged address are given in the interface specification, section
RAS.

Sources
-------

Each source can send one ``RASE`` event per cycle, so ``pst_ras`` takes up to
``2 x NUM_CORES + NUM_SLICES + 4`` events in one cycle. The source field of
the log comes from the input that carried the event.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Input
     - Source code
     - Unit
   * - ``l1_valid``, ``l1_event``
     - 0
     - Every ITLB and DTLB
   * - ``slice_valid``, ``slice_event``
     - 1
     - Every L2 slice
   * - ``pwc_valid``, ``pwc_event``
     - 2
     - Walk caches
   * - ``walk_valid``, ``walk_event``
     - 3
     - Walker
   * - ``csr_valid``, ``csr_event``
     - 4
     - Register block
   * - ``sdn_valid``, ``sdn_event``
     - 5
     - Shootdown unit

Counters
--------

The parity sources (every L1, every slice and the walk caches) send with each
event a count of the corrupt entries it reports, on ``l1_count``,
``slice_count`` and ``pwc_count`` (``RAS_NUM_W`` bits each, at least 1 with
a valid event). An event of the walker, the register block or the shootdown
unit counts one error.

In the cycle of the events, the counts of each class are added, and the
per-class sums are registered. In the next cycle each sum is added to its
32-bit counter, which saturates at ``0xFFFFFFFF``. An error that reaches
``pst_ras`` in cycle ``e`` is therefore in the counter from cycle ``e + 2``
on, one cycle after its ``irq_status`` bit.

A ``csr_count_clear`` pulse in cycle ``t`` loads the counter with the errors
of cycles ``t - 2`` and ``t - 1`` (the last two registered sums), and the
errors of cycle ``t`` are added in the cycle after as usual. The clear
therefore removes exactly the value that the counter held in cycle
``t - 1``, which is the access phase of the ``COUNTn`` write, and every
error is counted either in that value or after the clear.

Cancelled walks
---------------

The walker pulses its ``cancel_count`` output for one cycle for every
``STATUS_CANCELLED`` result that it returns. ``pst_ras`` takes the pulse on
``walk_cancel`` and counts it in a 32-bit counter of its own, which it drives
to ``pst_csr`` on ``cancel_count`` for the ``CANCEL_COUNT`` register. The
pulse passes the same two registers as an error, so a pulse in cycle ``e`` is
in the counter from cycle ``e + 2`` on. The counter saturates at
``0xFFFFFFFF``.

A ``csr_cancel_clear`` pulse in cycle ``t`` loads the counter with the pulses
of cycles ``t - 2`` and ``t - 1``, exactly as a ``csr_count_clear`` pulse
does for ``COUNTn``. A write to ``CANCEL_COUNT`` therefore subtracts the value
held in its access phase, and a cancellation in any cycle around the write
is counted once, either in that value or after it.

A cancellation is not an error. The pulse sets no ``irq_status`` bit, adds
to no ``COUNTn`` register and leaves the log alone.

Interrupt
---------

``irq_status`` sets the bit of every class that had an event in a cycle,
in the next cycle. A ``csr_irq_clear`` pulse clears its bits, and an event of
the same class in the same cycle wins, so no event is lost to a clear.
``err_irq`` is registered from ``irq_status`` and ``csr_irq_enable``, one
cycle after the status.

Log
---

When the log is empty, the events of a cycle are logged in the next cycle.
If that cycle held more than one event, or one event with a count above 1,
the one at the lowest input position is logged (L1 0 first, the shootdown
unit last) and the overflow bit is set.
While the log is valid, any further event sets the overflow bit and leaves
the logged fields as they are. A ``csr_log_clear`` pulse empties the log and
clears the overflow bit. Events in the same cycle as the clear are logged as
if the log had been empty.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Contents
   * - ``log_valid``, ``log_overflow``
     - Log holds an event, and more events arrived since
   * - ``log_class``, ``log_src``, ``log_core``
     - Class, source code and core of the logged event
   * - ``log_addr``
     - 48-bit address of the logged event

Reset
-----

Reset clears the counters, ``CANCEL_COUNT`` included, the status, the log
and ``err_irq``.

Verification
------------

The testbench in ``dv/unit/ras`` first drives directed bursts and compares
the counters with expected values written into the test. The bursts are
several sources with counts of up to 255 in one cycle, a clear pulse in the
fourth cycle of a six-cycle burst, and a clear pulse in the cycle after a
burst. It then drives random events with
random counts on every input at a sparse and at a dense rate, with random
clear pulses for the status, the log and the counters and random enable
changes. A reference checks every output
in every cycle: the counters, the status and interrupt, and the log, whose
first entry must be one of the events of its cycle with the matching source
code. It loads the counters close to the top through the hierarchy to reach
saturation, resets the block in mid-traffic, and fails unless saturation,
overflow, several log captures and the interrupt occurred.

The same reference checks the cancel counter in every cycle. Random cancel
pulses and clears run through all phases, and directed cases compare the
counter with values written into the test: six pulses in nine cycles, a
clear in the fourth cycle of seven pulses, a clear against pulses in its own
cycle and the two before it, a clear followed by a pulse, saturation from
three below the top, and a clear of the saturated counter. After 40 pulses
with every interrupt enabled, the status, the interrupt, the log and the
error counters must still be clear. The test fails unless the cancel counter
saturated and was cleared at least ten times.

The path from an APB write of ``CANCEL_COUNT`` to the clear is tested
together with ``pst_csr`` by ``csr_cancel_count`` (see the register block
guide, Verification).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Run
   * - ``ras_s1``, ``ras_s2``
     - Eight cores and four slices, seeds 1 and 2
   * - ``ras_2c_s3``
     - Two cores and two slices, seed 3

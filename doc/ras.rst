Error reporting
===============

``pst_ras`` gathers the error events of every unit, counts them per class,
keeps the first one in a log, and drives the error interrupt. The registers
that show this state (``IRQ_STATUS``, ``IRQ_ENABLE``, ``ERRLOG_*`` and
``COUNTn``) are decoded in ``pst_csr``, and the classes and the meaning of
each logged address are given in ``doc/interface.rst``.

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

In the cycle of the events, the events of each class are counted, and the
per-class counts are registered. In the next cycle each count is added to its
32-bit counter, which saturates at ``0xFFFFFFFF``. A ``COUNTn`` read
therefore shows the events up to two cycles before the read. A clear pulse
on ``csr_count_clear`` sets its counter to zero and discards the count
registered in that cycle, so the counter afterwards holds the events from
the cycle of the clear on.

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
If that cycle held more than one event, the one at the lowest input position
is logged (L1 0 first, the shootdown unit last) and the overflow bit is set.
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

Reset clears the counters, the status, the log and ``err_irq``.

Verification
------------

The testbench in ``dv/unit/ras`` drives random events on every input at a
sparse and at a dense rate, with random clear pulses for the status, the log
and the counters and random enable changes. A reference checks every output
in every cycle: the counters, the status and interrupt, and the log, whose
first entry must be one of the events of its cycle with the matching source
code. It loads the counters close to the top through the hierarchy to reach
saturation, resets the block in mid-traffic, and fails unless saturation,
overflow, several log captures and the interrupt occurred.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Run
   * - ``ras_s1``, ``ras_s2``
     - Eight cores and four slices, seeds 1 and 2
   * - ``ras_2c_s3``
     - Two cores and two slices, seed 3

Register block
==============

``pst_csr`` is the APB4 slave of the block. It holds the per-core contexts,
the global configuration and the interrupt enables, and it reads the status,
the error log and the counters from ``pst_ras``. The register map, the access
types, the reset values and the error cases are those of the Registers
section of the Penstemon-TLB interface specification. The C header
``sw/pst_regs.h`` gives the same offsets, field masks, shifts and reset
values for software.

APB timing
----------

Every transfer takes two cycles, a setup phase and an access phase with
``apb_pready`` high. ``apb_pready`` is a flop that is low in reset and high
from the first clock edge after reset, so a setup phase can start in the
first cycle after reset. The address decode, ``apb_pslverr`` and
``apb_prdata`` are combinational from the access-phase signals. A write
takes effect at the clock edge that ends its access phase, and a read
returns 0 when it fails.

A failing transfer changes no register and sends no clear pulse. It raises
one RAS event of class 6 in the next cycle, with core field 0 and
``PADDR`` in the address field.

Outputs to the other units
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Port
     - Width
     - Description
   * - ``csr_core_ctx``
     - ``CTX_W`` per core
     - Active context of each core, built from the active registers
   * - ``csr_walk_timeout``
     - 20
     - ``WALK_TIMEOUT``
   * - ``csr_retry_limit``
     - 8
     - ``RETRY_LIMIT``
   * - ``csr_scrub_interval``, ``csr_scrub_en``
     - 16, 1
     - ``SCRUB_INTERVAL`` and ``CTRL.SCRUB_EN``
   * - ``csr_irq_enable``
     - 8
     - ``IRQ_ENABLE``
   * - ``csr_irq_clear``
     - 8
     - One-cycle pulse of the bits written to ``IRQ_STATUS``
   * - ``csr_log_clear``
     - 1
     - One-cycle pulse when 1 is written to ``ERRLOG_CLEAR``
   * - ``csr_count_clear``
     - 8
     - One-cycle pulse for the ``COUNTn`` register written
   * - ``csr_cancel_clear``
     - 1
     - One-cycle pulse for a write to ``CANCEL_COUNT``
   * - ``csr_ras_valid``, ``csr_ras_event``
     - 1, ``RASE_W``
     - APB error event

The clear pulses come from flops and are high in the cycle after the access
phase, so ``pst_ras`` has applied them before the access phase of the next
transfer.

Counters
--------

``COUNTn`` and ``CANCEL_COUNT`` read the counters of ``pst_ras``. Any write
with full strobes subtracts the value that the counter held in the write's
access phase, whatever the write data, and a read returns every event that
reached ``pst_ras`` at least two cycles before the access phase. To read and
clear a counter without losing an event, you read it and then write any
value to it. The events that arrive between the two transfers stay counted.

.. code-block:: c

   cancelled = base[PST_REG_CANCEL_COUNT / 4];
   base[PST_REG_CANCEL_COUNT / 4] = 0;

Contexts
--------

The context record of a core is formed from its active registers as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Field
     - Host native (0)
     - Guest nested (1)
     - Stage 2 off (2)
   * - VMID
     - 0
     - ``VMID``
     - ``VMID``
   * - Tag ID
     - ``ASID``
     - ``PCID``
     - ``PCID``
   * - Stage-1 root page
     - host root
     - guest root
     - guest root
   * - Stage-2 root page
     - 0
     - stage-2 root
     - 0

``MODE`` is written straight into the active state. The other six fields are
written into shadow registers, and a write of 1 to ``COMMIT`` copies all six
into the active registers at the same clock edge. The record changes only at
that edge, so a lookup never sees a new tag with an old root. For example, to
move core 2 to a new guest process with a new root and PCID, you write the
shadow registers and then commit:

.. code-block:: c

   base[PST_CORE_REG(2, PST_CORE_GROOT_LO) / 4] = PST_ROOT_LO(root);
   base[PST_CORE_REG(2, PST_CORE_GROOT_HI) / 4] = PST_ROOT_HI(root);
   base[PST_CORE_REG(2, PST_CORE_PCID) / 4] = pcid;
   base[PST_CORE_REG(2, PST_CORE_COMMIT) / 4] = PST_COMMIT_BIT;

Lookups accepted from the cycle after the commit's access phase use the new
context. Note that a read of a shadow register returns the shadow value, not
the active one.

Verification
------------

The testbench ``dv/unit/csr/tb_csr.sv`` drives APB transfers and compares
every transfer, every context record and every output with a register model
written from the specification. The records and outputs are compared in
every cycle, so a mixed context or a late mode write fails at once. The APB4
checker ``pst_apb_sva`` is bound to ``pst_csr`` in every test.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``csr_directed``
     - Reset values of every register, with the ``pst_ras`` inputs at two
       different sets of values. Writes and reads of every unmapped word
       address and of 64 misaligned addresses. Writes to the five read-only
       registers. A reserved bit or value in every register that has one, on
       every core. Partial strobes and unprivileged writes and reads of every
       mapped register. Shadow writes with and without a commit on random
       cores. A reset in mid-traffic and a transfer in the first cycle after
       it. Each error case is followed by a full read-back.
   * - ``csr_random``
     - 3,000 random transfers, legal and illegal, with the ``pst_ras``
       inputs changed at random
   * - ``csr_all_2c``
     - Both of the above with two cores, two slices and two walkers
   * - ``csr_cancel_count``, ``csr_cancel_count_2c``
     - ``pst_csr`` and ``pst_ras`` together, with eight and with two cores,
       against walker pulses driven at random and in planned cycles

In each test of ``tb_csr`` the clear pulses and the APB error event must
appear in exactly the cycle after the access phase, and nowhere else. The
directed test also reads ``CANCEL_COUNT`` at four driven values, writes it
with several data values, and writes it with partial strobes and without
privilege.

The testbench ``dv/unit/csr/tb_cancel_count.sv`` connects ``pst_csr`` to
``pst_ras`` as the top level does and keeps its own count of the walker
pulses. Every read of ``CANCEL_COUNT`` must return the pulses from the
cycle before the last write's access phase up to two cycles before the
read's access phase, saturated at ``0xFFFFFFFF``. The test covers the cases
below.

- Counting under random pulses, and a read in the first cycle after reset.
- One pulse at each offset from four cycles before to four cycles after the
  access phase of a write. A pulse up to two cycles before the access phase
  is subtracted with the value, and any later one stays counted.
- 5,000 random reads and writes under pulses in half of the cycles and in
  every cycle.
- Saturation from a counter loaded close to the top through the hierarchy,
  and writes under pulses after it.
- A reset in mid-traffic.
- At the end, with every interrupt enabled, ``IRQ_STATUS``, ``ERRLOG_INFO``
  and every ``COUNTn`` must read 0, and ``err_irq`` must never have risen.

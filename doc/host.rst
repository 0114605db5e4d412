ipk_host
========

ipk_host is the register port of the block. An AXI4-Lite front end
(``ipk_host_axil``) turns bus transfers into single register accesses, and the
register block behind it holds every register that software writes: the global
control and interrupt registers, the ring registers, the context windows and
the key command. Registers that the scheduler or the key store own (ring
pointers, ring state, key slot metadata) are read through from those units.
The register map itself, with every reset value and access type, is given in
the interface specification, so it is not repeated here.

Front end
---------

AW, W and AR each have a one-entry holding register, so the address and data
of a write can arrive in either order and in different cycles. A write is
performed once both halves are held and the B register is free, and a read once
the address is held and the R register is free. When a write and a read are
both ready in the same cycle they alternate, so neither channel can starve the
other. Responses stay in their registers until ``bready`` or ``rready`` is
seen, which gives full back-pressure on B and R.

Every ready is gated with the unit's reset input, which comes from the reset
synchronizer, so no transfer is taken in reset and an access offered in the
first cycle after release is taken at the end of that cycle.
Responses are always OKAY. A read of an unmapped address returns 0, and a write
with a partial strobe, a write to a read-only register and a write to an
unmapped address are ignored.

Ports
-----

.. csv-table:: ipk_host ports besides the register port
   :header: "Port", "Dir", "Type", "Use"
   :widths: 22, 6, 20, 50

   "fetch_enable_o", "out", "logic", "CTRL.ENABLE"
   "ring_cfg_o", "out", "ring_cfg_t [16]", "Ring base, queue base, size, context, priority, weight, enable, tail, queue head"
   "ring_abort_o", "out", "logic [16]", "One-cycle pulse for a RING_CTRL.ABORT write outside the error state"
   "ring_reset_o", "out", "logic [16]", "One-cycle pulse for a RING_CTRL.RESET write"
   "ring_state_i", "in", "ring_state_t [16]", "Head, queue tail, BUSY, ABORTING, RESETTING, ERROR and ERR_CAUSE from ipk_sched"
   "ring_irq_i", "in", "logic [16]", "Set pulses for IRQ_STATUS"
   "ring_reset_done_i", "in", "logic [16]", "Ring reset finished: clear ENABLE, TAIL, CQ_HEAD and the ring's IRQ_STATUS bit. RESETTING is still 1 in this cycle"
   "err_valid_i, err_i", "in", "err_capture_t", "Error capture event"
   "sched_idle_i, core_busy_i", "in", "logic", "STATUS.IDLE and STATUS.CORE_BUSY"
   "windows_o", "out", "dma_window_t [16]", "Context windows, base and exclusive limit"
   "key_zeroize_valid_o, key_zeroize_o", "out", "key_zeroize_t", "Zeroize one slot or all, in the cycle that performs the KEY_CMD write"
   "key_meta_i", "in", "key_meta_t [32]", "Slot metadata for the KEY_META view"
   "key_sweep_i, ent_fail_i", "in", "logic", "STATUS.SWEEP and STATUS.ENT_FAIL"
   "irq_o", "out", "logic", "Registered OR of IRQ_STATUS and IRQ_ENABLE"

Details
-------

An interrupt set pulse and a W1C clear of the same bit in one cycle leave the
bit set. The error capture takes a new event in the cycle that software writes
1 to ERR_INFO.VALID, so no event is lost across the re-arm.

The KEY_META view is built from the metadata fields only. No key word is wired
into the read multiplexer, and the key store has no port that could carry one
here.

An ABORT write clears ENABLE in the same cycle that the abort pulse leaves, so
the scheduler never sees an aborted ring that is still enabled. A RING_CTRL
write with ABORT set and ENABLE set still clears ENABLE.

A RING_CFG write also takes RING_TAIL and RING_CQ_HEAD modulo the new entry
count. Without it a ring made smaller could keep a tail or queue head that
RING_HEAD never reaches, and the scheduler would fetch past the tail and
overwrite records that software has not read. For example, with RING_CQ_HEAD
at 0x800 and SIZE 12, a write of SIZE 8 leaves RING_CQ_HEAD at 0x000.
RING_HEAD and RING_CQ_TAIL belong to the scheduler, which masks them with the
ring's current size itself, so all four pointers follow the new size as the
interface specification gives.

Verification
------------

``make test-host-regs`` runs a SystemVerilog testbench with a register model
written from the interface specification. It checks the reset value of every
register of every ring and context, random full writes with the masks and
clamps of the specification, partial strobes, read-only and unmapped accesses,
W1C with a set in the clearing cycle, interrupt masking, error capture and
re-arm, key commands, the configuration lock, abort and ring reset handling,
long back-pressure on B and R, random AW and W order, reset in the middle of a
write and an access in the first cycle after each reset.

``make formal-host`` proves the interrupt, pointer and configuration rules of
this unit with ABC's PDR at two rings, and the same rules are concurrent
assertions at the end of ``ipk_host.sv``. The fetch and completion rules of
the rings are checked in the top-level tests by assertions bound to the
scheduler's ports. The formal document lists both sets.

CI runs these targets in ``make test`` and ``make formal``, and all of them
passed in the clean-clone CI run that the README reports.

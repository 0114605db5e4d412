Key slots (ipk_keys)
====================

ipk_keys holds the 32 key slots. The key words sit in one 512 x 64 single-port
RAM behind ``ipk_ram_1p``, one 16-word row a slot with words 0 to 8 in use, and
the slot metadata sits in flip-flops. The scheduler reserves a slot when it
dispatches a writer, the writer core fills it and commits it, and reader cores
fetch it word by word. The host zeroizes slots. No output other than a core's
own read answer ever carries key bits.

Slot state
----------

.. csv-table:: Metadata of one slot
   :header: "Field", "Bits", "Description"
   :widths: 14, 6, 60

   "valid", "1", "Slot holds a committed key"
   "pending", "1", "A writer is dispatched and has not committed"
   "owner", "4", "Context of the writer"
   "curve", "8", "ROM curve ID of the writer's job"
   "usage", "2", "Sign and ECDH permission"
   "generation", "8", "Counts every change, modulo 256"
   "writer_live", "1", "A writer holds the slot (internal)"
   "writer", "2", "Core of that writer (internal)"

``meta_o`` shows the first six fields and nothing else, so the register view of
a slot cannot contain key material.

Ports
-----

.. csv-table:: Ports
   :header: "Port", "Dir", "Type", "Description"
   :widths: 20, 5, 18, 50

   "req_valid_i, req_ready_o", "", "[4]", "Core request handshake, one per core"
   "req_i", "in", "key_req_t [4]", "Core request"
   "rsp_valid_o", "out", "[4]", "Answer strobe, two cycles after the request is taken"
   "rsp_o", "out", "key_rsp_t [4]", "Answer, all zero unless rsp_valid_o"
   "reserve_valid_i, reserve_ready_o", "", "", "Scheduler request handshake"
   "reserve_i", "in", "key_reserve_t", "Reservation, or a wipe for a failed writer"
   "grant_valid_o", "out", "", "Grant strobe, one cycle after a reservation is taken"
   "grant_denied_o", "out", "", "Reservation refused"
   "grant_generation_o", "out", "8", "Generation of the slot after the reservation"
   "zeroize_valid_i", "in", "", "Host zeroize, a one-cycle pulse that needs no grant"
   "zeroize_i", "in", "key_zeroize_t", "One slot, or all"
   "meta_o", "out", "key_meta_t [32]", "Metadata of every slot"
   "sweep_o", "out", "", "A zeroize or reset sweep is running (STATUS.SWEEP)"

Operations
----------

Every request is checked against the slot's metadata in the cycle it is taken.

.. csv-table:: Requests
   :header: "Request", "From", "Allowed when", "Effect"
   :widths: 12, 10, 40, 40

   "Reserve", "scheduler", "slot empty, or owned by the same context", "valid 0, pending 1, owner, curve and usage from the request, writer set, generation + 1"
   "Write", "core", "pending, the core is the writer, owner matches, word 0 to 8", "word written"
   "Commit", "core", "pending and the core is the writer", "valid 1, pending 0, generation + 1"
   "Wipe", "scheduler", "the named core is the slot's writer", "metadata cleared, generation + 1, row swept"
   "Read", "core", "valid, not pending, owner, curve and generation match, usage allowed, word 0 to 8", "word returned"
   "Zeroize", "host", "always", "metadata cleared, generation + 1, row swept"

A refused request changes nothing. A refused reservation leaves the slot's key
and metadata exactly as they were. A core answer carries ``denied`` for any
refused request and data 0. A read whose generation differs from the slot's
also carries ``stale``. The reader passes the generation the scheduler saw at
dispatch, so every word is checked against it, not only the last one. A
zeroize between two words of a read therefore makes the later words stale and
the job ends KEY_POLICY.

The scheduler wipes the slot of every writer that reserved it and then failed,
whether or not the key had been committed, for example when a check on the
core fails, the write of Q fails or the job is discarded. The wipe names the
writer's core, and it is ignored once the slot has been zeroized or taken by
another writer. A core has no wipe request. A core whose writer job fails
simply does not commit, and the slot stays pending until the scheduler's wipe.
The core request has three operations (read, write and commit), and a request
with the fourth code of its two-bit field is refused and changes nothing.

A reservation is never refused for a slot that is empty when it is taken, so
a writer whose reservation waited through a zeroize and its sweep gets the
empty slot once the sweep ends. An assertion checks this.

The reservation rule here is the one the slot itself enforces. A writer for a
slot that is pending for its own context is never sent by the scheduler, which
holds it until the slot is no longer pending. Keys are matched on the curve ID
alone, so every loaded curve would share ID 0. The scheduler therefore ends
every slot job on a loaded curve with KEY_POLICY at the descriptor check, and
no such job reaches ipk_keys.

Arbitration and timing
----------------------

One request is taken a cycle. The scheduler wins over the cores, and the cores
are served round-robin, starting after the last core served. Every ready
output is low while a sweep runs and during reset. A core answer comes exactly
two cycles after its request is taken (one cycle for the RAM, one for the
answer register), and a grant comes one cycle after the reservation.

A zeroize pulse takes effect at the next clock edge. A request taken in the
same cycle still sees the old metadata, and the zeroize is applied on top of
it. For example, a commit and a zeroize of the same slot in one cycle leave the
slot empty with its generation raised by two.

Sweeps
------

Reset, a zeroize and a wipe each mark slots for the sweep. The sweep writes
zeros to the whole 16-word row of the lowest marked slot, one word a cycle,
then picks the next. A mark set while a sweep runs joins it, so zeroize
commands are never lost. Reset marks all 32 slots, and the reset sweep takes
544 cycles (17 a slot). That figure is counted from the RTL. test-keys checks
only that a reset sweep and a sweep of all slots each last at least 512
cycles. ``sweep_o`` is high while a slot marked by reset or zeroize
remains. A wipe sweeps its row without raising ``sweep_o``, but requests still
wait for it.

Jobs to abort
-------------

ipk_keys does not track jobs. The scheduler sees the same zeroize pulse and
aborts every job that holds the named slots, and a reader that slips past it
fails on the generation check. A slot's generation changes on every reserve,
commit, wipe and zeroize, so any job that recorded an older generation is
stale.

Key material
------------

The metadata outputs are built field by field from the state registers, and
no state register holds key bits. A key word read for a core passes through
two registers: the RAM's own read register, which keeps it until the next
read of the RAM, and the answer register, which holds it only in the cycle of
its answer and is zero in every other cycle. The answer register is reloaded
every cycle, with zero when no read answer is due, so a key word never waits
there for the next request. The assertions at the end of the module check that
a core port carries nonzero data only with its own answer, that the answer
register is zero whenever no answer is valid, that a refused or stale answer
has zero data, and that the RAM is written with nonzero data only by a
permitted core write. ``make test-top-key-watch`` fails on any register that
holds a key word in any cycle, so it finds the answer register in the cycle of
each answer, and it is a listed known issue.

Verification
------------

``make test-keys`` (dv/keys) runs the unit against a model of the slot rules written in
the testbench. The model predicts every answer, every grant and the whole
metadata view in every cycle. Directed sequences cover requests raised in the
first cycle after reset (they wait for the reset sweep), a key load right
after the sweep, refusal of another context with the slot unchanged, reads
and writes of a pending slot, a request with the unused operation code from
the writer (refused, the slot stays pending), replacement by the same context,
scheduler wipes of a failed and of a committed writer, a zeroize before each of the nine words of a
read, zeroize of all slots, and a zeroize merged into the reset sweep. Four
random core agents, the scheduler and random zeroizes then run for 50,000
cycles with a reset in the middle.

``make formal-keys`` proves at two slots and two cores, with no bound on the
depth, that no slot is granted or written while a sweep runs, that a sweep
writes only empty slots, and that a reader gets a word only under the
generation it names and only if the word has not been written since the slot
reached that generation (see the formal document). The sweep and generation rules are
also concurrent assertions at the end of ``ipk_keys.sv``. The generation wraps
after 256 changes, so a reader that held a generation for 256 changes of its
slot would match again. ipk_keys cannot see that, and it relies on the
scheduler aborting every job that holds a zeroized slot.

CI runs these targets in ``make test`` and ``make formal``, and all of them
passed in the clean-clone CI run that the README reports.

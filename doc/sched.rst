ipk_sched
=========

ipk_sched moves jobs from the descriptor rings to the cores and their results
back to memory. It has five parts: the ring arbiter (``ipk_sched_arb``), the
front end that fetches, checks and stages one job at a time
(``ipk_sched_front``), the job table in ``ipk_sched`` itself with its
dispatcher (``ipk_sched_dispatch``), the ring pointers and ring states
(``ipk_sched_ring``), and the completion writer (``ipk_sched_comp``). The front
end decodes the descriptor in ``ipk_sched_decode``, works out the block lengths
and checks every range against the context window in ``ipk_sched_range``, and
reads the ROM curve tables from ``ipk_sched_rom``. The front end owns the read
side of ipk_dma and the completion writer owns the write side, so a result
write never waits behind a fetch.

Job flow
--------

#. The arbiter picks a ring that may fetch (the rules are in the interface
   specification) whenever the front end is free and at least one staging bank
   is free and has no job-table entry.
#. The front end checks the ring and its completion queue against the
   context window, reads the 64-byte descriptor, checks its fields and, for a
   loaded curve, reads and checks the table header. It then checks the curve
   table, operand and result ranges against the window. Nothing but the
   descriptor and the header is read before every range has passed.
#. The front end claims a free bank, preferring a core with both banks free,
   writes the job word, streams the curve table (from the curve ROM or from
   memory) and the operand block into the bank, and hands the job to the
   table entry of that bank. ROM table words pass through a holding register,
   so the ROM lookup and the stage write are in separate cycles.
#. The dispatcher scans the table one entry a cycle and hands a staged job
   whose ring order and key-slot rules allow it to the dispatch pipe of its
   core (`Dispatch`_). The pipe writes the size word, which carries the slot's
   generation count at dispatch, and sends dispatch. The core queues the job
   behind its running one, so a saturated core starts the next job as soon as
   the done of the previous one has been taken.
#. A done from a core marks the entry finished. The completion writer reads
   the result out of the bank, writes it, waits for the write response,
   releases the bank, writes the 16-byte completion record and waits for its
   response. Then the ring's completion tail advances and its interrupt pulse
   leaves for ipk_host.

Descriptor checks
-----------------

``ipk_sched_decode`` checks the descriptor fields in the cycle after the last
descriptor word arrives, and the header of a loaded curve table in the cycle
its word arrives, both as plain logic on the words in hand. The rules are those
of the interface specification. One of them depends on the curve form: ECDSA_SIGN
and ECDSA_VERIFY need a short-Weierstrass curve and EDDSA_VERIFY needs a twisted
Edwards curve. On a ROM curve the form follows from the ID (edwards25519 is the
only Edwards curve in the ROM), so a mismatch is one more BAD_DESCRIPTOR of the
field check. On a loaded curve the form is the header's FIELD, which is known
only when the header has been read, so the mismatch gives BAD_DESCRIPTOR after
the header rules. A loaded header with FIELD 3 and an ECDSA job on it ends with
CURVE_INVALID, for example.

EDDSA_VERIFY has no digest and no result, so DIGEST_BITS and RESULT_ADDR must
be zero, and it names no slot and takes no KEY_IN_SLOT. COFACTORED (flag bit 3)
is allowed on EDDSA_VERIFY only and reaches the core in the flag byte of the
staged job word. Its operand block of 2 wn + 4 wp words runs past the operand
area on a nine-word curve (see the staging document).

A job that fails before it holds a bank (bad descriptor, bounds, key policy on
a loaded curve, a failed descriptor or header read) goes straight to the
completion writer through the early port. A job whose curve table or operand
read fails while it is being staged is finished in its entry and its bank is
released without a dispatch. If that job names a key slot, it first passes
through the dispatcher like any other, because the slot rules come before
those reads in the order of checks. A reader can therefore still end with
KEY_POLICY, and a writer reserves its slot and then has it wiped, exactly as if
the read had failed on the core.

Job table
---------

There is one entry per staging bank, eight in all, indexed by core and bank.

.. csv-table:: Entry states
   :header: "State", "Entered by", "Left by"
   :widths: 14, 40, 40

   "EMPTY", "reset, retire by the completion writer", "claim by the front end"
   "STAGING", "claim", "staged handoff"
   "STAGED", "staged handoff with status OK, or with a staging read failure on a job that names a slot", "dispatch, abort, zeroize, discard, slot check"
   "DISPATCHED", "dispatch transfer", "done from the core"
   "DONE", "done, or a status given before dispatch", "taken by the completion writer"
   "WRITING", "taken by the completion writer", "retire"

Each entry keeps its ring, descriptor index, tag, context, operation, slot,
result address and word counts. The dispatcher keeps an age matrix over the
entries, in which a job that becomes STAGED is younger than every job already
staged, because the front end stages one job at a time. The matrix orders
jobs of one ring at dispatch. We do not use a sequence count for this, because
a job can wait behind its slot while other rings stage hundreds of jobs past
it, and the count would wrap.

Dispatch
--------

The scan visits one entry a cycle and moves on every cycle, so it comes back
to each entry every eight cycles. An entry may go when it is staged and not
marked for a kill or discard, no older job of its ring is staged, and its slot
rules do not make it wait. At the scan, such an entry is handed to the pipe of
its core if that pipe is idle and the core has dispatch ready high. A writer
also needs the reservation pipe, which holds one writer at a time.

.. csv-table:: Dispatch pipes
   :header: "Pipe", "States", "Waits for"
   :widths: 16, 30, 50

   "Core pipe (one a core)", "idle, reserve, size, dispatch", "the reservation pipe's answer, stage_wr_ready of its core, dispatch_ready of its core"
   "Reservation pipe", "idle, request, grant", "ipk_keys taking the reservation (after any wipe of the completion writer), then the grant one cycle later"

A pipe that waits stops only its own core, and the reservation pipe stops only
the next writer. Entries that a pipe holds stay STAGED until the dispatch
transfer, so they still keep later jobs of their ring back. A staged job whose
core pipe is taken by the other bank of that core waits for it, because a core
queues one job at a time.

The bound follows from the scan period. Count from the first cycle in which a
job may go, its core pipe is idle, and its core has dispatch_ready and
stage_wr_ready high and keeps them high. A job that is not a writer is
dispatched within 10 cycles (eight for the scan, one for the size word and one
for the dispatch transfer). A writer, with the reservation pipe idle and
ipk_keys ready to take its request, is dispatched within 12 cycles, because the
request and the grant take one cycle each. Other cores, other banks and jobs
waiting for slots or sweeps do not lengthen either figure. The assertions at
the end of ``ipk_sched_dispatch`` check both bounds in every simulation, and
``make formal-sched`` proves them for a scan of four entries (6 and 8 cycles).

A job whose staging read failed still goes through the scan, because the slot
rules come first. A reader of that kind is finished at the scan, and a writer
goes through the reservation pipe alone and is finished when its grant comes.

Key slots
---------

The dispatcher applies the slot rules of the interface specification at
dispatch, using the metadata that ipk_keys shows. A job naming a slot waits
while a sweep runs. A reader waits while its slot is pending or a writer of
the slot holds it back (below), and then needs a valid slot of its own context,
curve and usage. A writer waits while its own
context has the slot pending or a reader of the slot that a pipe holds or a
core runs is not yet done, ends with KEY_POLICY if another context owns it, and
otherwise asks ipk_keys to reserve the slot. ipk_keys repeats the owner check
when it takes the reservation and can deny it, which also gives KEY_POLICY. The
generation count that the reservation returns goes into the size word.

A staged writer with no older staged job in its ring holds back every reader of
its slot that has not been dispatched yet. The dispatcher works this out for all
eight entries every cycle, from the same age matrix that keeps ring order,
so the hold starts in the first cycle the writer is staged and not when the scan
first reaches it. A reader that the dispatcher took just before that cycle still
finishes its dispatch. Of the readers, the writer then waits only for those
already taken or dispatched, and a steady stream of signing jobs from other rings cannot
starve it.

The hold lasts until the writer's entry is retired. A writer that a pipe or the
reservation pipe holds, one that is dispatched, and one that reserved its slot
and is DONE or WRITING all hold back every reader of the slot, whatever its ring
or context. ipk_sched gives the dispatcher the DONE and WRITING states of every
entry for this. We need the last two states, because the slot becomes valid at
the writer's commit, shortly before its done, while the completion writer can
still fail the write of Q and wipe the slot. The reader then sees the wiped slot
and ends with KEY_POLICY, and after a writer that ended OK it runs with the new
key. A writer that never got its reservation (slot rules or a denied grant)
holds readers only while it waits at the head of its ring. A second writer of
the slot waits for a held, dispatched or ending writer in the same way, because
the completion writer wipes a slot by the core of its job, and on the same core
that wipe would hit the second writer's reservation. Two writers that only wait
at dispatch do not hold each other, so they cannot deadlock. Assertions at the
end of ``ipk_sched_dispatch`` check that no reader and no second writer is
dispatched while a writer of its slot is held, running or ending after its
reservation.

We only let a staged writer hold readers back once it is at the head of its
ring, because a reader ahead of it in its own ring has to be dispatched first.
With that rule the waits cannot form a cycle. A held reader waits for the
writer, and the writer waits only for dispatched jobs (running readers, or
another writer that made the slot pending), which finish without waiting for
anything staged. The completion writer drains DONE entries without regard to
staged jobs, so a writer that has left the core always reaches its retire. A held reader keeps
its bank, but the other bank of that core stays usable, and a writer staged on
the same core is dispatched to it as usual.

The completion writer asks ipk_keys to wipe the slot of a writer that had
reserved it and then ends with any status but OK, including a failed write of
Q, or is discarded by a ring reset or ring error before its record. The wipe is
sent before the record, so software that sees the record also sees the empty
slot. The cores never wipe a slot themselves, so every wipe comes from here.
ipk_keys ignores a wipe when the slot no longer belongs to that writer, so the
wipe of a writer whose slot was zeroized in the meantime changes nothing.
Reservations and wipes share one port to ipk_keys, and a wipe goes first.

A zeroize command is seen by ipk_sched in the same cycle as ipk_keys sees it.
The outcome for each job follows the zeroize table of the interface
specification. Staged readers of a cleared slot are finished in their entry with
KEY_POLICY, and readers held by a pipe or dispatched get a kill with KEY_POLICY.
The front end keeps a mask of the slots zeroized since it took its job, so a
reader that is still being fetched or staged ends with KEY_POLICY at its staged
handoff. A writer that ipk_keys has not yet given a reservation holds no copy
of the slot, so it stays staged. This includes a writer in the reservation
pipe whose request ipk_keys has not taken, because no request is taken while a
wipe or sweep runs. The request stays asserted (ipk_keys requires a request to
stay stable until it is taken) and is taken once the sweep has ended, and only
that writer's core waits for it. A writer whose request is taken in the
zeroize cycle or earlier has made the slot pending and gets a kill with
KEY_POLICY, and its slot is wiped after its done as for any other failed
writer. The scan does not hand over a job whose slot is cleared in that cycle,
and from the next cycle the sweep holds it. An assertion in ``ipk_sched.sv``
checks that a zeroize leaves a staged writer whose request ipk_keys has not
taken staged, unkilled and with its status unchanged, and one in
``ipk_keys.sv`` checks that a reservation of an empty slot is always granted.

An abort or discard of a job that a pipe holds also gives it a kill rather
than finishing its entry, because the pipe is by then committed to dispatching
it.

Abort, ring reset and ring error
--------------------------------

An abort ends every job of the ring whose status is not final with ABORTED.
Staged entries are finished in place, dispatched entries get a kill, and the
job in the front end is finished at its next step. A read command that the
front end has offered to ipk_dma is always issued and drained to its last
beat first, because ipk_dma returns the data of all commands in one stream and
a beat left behind would be taken as the start of the next command. Entries that are done or writing keep their status, so a
result write in progress completes with OK. ABORTING stays set until the ring
has no fetched job left without a record.

A ring reset and a ring error both discard the ring's jobs. Every entry of the
ring is marked, staged entries are released, dispatched ones are killed, and
the completion writer retires them without a record. A result write that has
started finishes its bursts. The reset completes once the ring has no job left,
and then clears the ring pointers and the error state. In the same edge
``ring_reset_done_o`` is raised for one cycle, and ipk_host clears ENABLE,
RING_TAIL and RING_CQ_HEAD on it. The ring still shows RESETTING and stays
blocked for fetch in that cycle, so both units leave the reset on the same edge
and a register write in that cycle is ignored, as every write to a resetting
ring is.

The completion writer looks at the discard whenever it is about to start a
record command, so a job discarded in an earlier cycle, or in the cycle of
that decision, is retired without a record. A writer discarded there has its
slot wiped first. A record command that has already been offered to ipk_dma
cannot be withdrawn, because a command must stay stable until it is taken.
Such a record is written and not counted, and the same holds for a result
write. To keep both ahead of the reset's register response,
``write_pending_o`` is high from the first cycle of a result or record
command until ipk_dma has taken the write's last beat, and ipk_host holds the
response of a RING_CTRL write with RESET set until it has seen a cycle with
the reset at the scheduler and ``write_pending_o`` low. ipk_dma takes no beat
of a burst before the burst's address is on the bus, so a result or record
that is still written has every address on the bus before the response. For
example, a reset that reaches the scheduler in the first cycle of a record
command is answered two cycles after ipk_dma takes the record's second beat,
and a reset with no write in progress is answered one cycle after it reaches
the scheduler. Both signals are registered or decoded from registers, so no new
path crosses a unit boundary between two timed ports.

A ring may be granted a fetch in the same cycle as its discard, when the
completion writer's failed record raises a ring error. A ring reset cannot do
this, because ipk_host clears ENABLE on the edge on which the reset pulse
leaves. Blocking the grant in that cycle would put the error path in front of
the fetch arbiter, whose
path from the ring configuration is already the worst setup path of the
``ipk_sched`` layout. The front end therefore also
takes each discard one cycle late, which discards a job granted in the discard
cycle. That job still issues its descriptor read, so RING_HEAD moves by one,
and it ends without a record.

Error capture
-------------

The front end reports a ring whose descriptor ring or completion queue lies
outside the window, and the completion writer reports failed records and every
job that ends with a status other than OK, SIG_INVALID or ABORTED when its
record is written. ADDR is the start of the failing range for a BOUNDS found
at the descriptor check, and the start of the first failing burst, as ipk_dma
reports it, for BUS_ERROR and for a failed address recheck.

Verification
------------

``make test-sched-arb`` drives the arbiter with random requests, priorities
and weights and checks every grant against a model of the arbitration rules,
and in runs where every ring of one level always requests it checks that each
ring's share of the grants stays within one round of WEIGHT over the sum of the
weights.

``make test-sched`` runs ipk_sched against testbench models of the bus manager
with memory and error injection, the key store and four cores with random run
times and random back-pressure on every core channel. The cores compute a
result from the staged operands, and the testbench checks the result in memory
against the same function of the operands it wrote, so both the staging and
the result paths are checked. Every completion record is matched to its
descriptor by index and tag, with the expected status. At every dispatch the
core model also checks the staged bank: the job word against the descriptor,
the size word, and the curve table word by word, against memory for a loaded
curve and against a table that the testbench lays out from its own curve ROM
instance for a ROM curve, and the whole operand block against the words it
wrote. The phases are these:

* traffic from two contexts on three rings with four busy cores,
* strict priority and weighted round-robin fetch order,
* a range outside the window that is never read,
* BAD_DESCRIPTOR and KEY_POLICY at the descriptor check,
* SLVERR on an operand read and on a result write,
* a failing completion write and the ring reset after it,
* a ring abort with jobs in every state,
* a key generation followed by two signatures on its slot in one ring,
* a key load from another context on an owned slot,
* a key generation behind a stream of 24 readers of its slot from two other
  rings (every reader staged after the writer must be dispatched after it,
  every reader dispatched before it must be done first, and the writer must be
  dispatched within 64 cycles of the last of those finishing),
* a key generation with an ECDH on its slot staged behind it in its ring and a
  signature fetched from another ring of its context once the slot is pending,
  with the write of Q answered OK and then with an error (the readers end OK
  and then KEY_POLICY, and their records come after the writer's),
* a zeroize during a running signature,
* a zeroize of one slot and then of all slots, with a key generation and a
  signature staged behind a running signature on that slot (the signatures end
  with KEY_POLICY, and the key generation must be dispatched after the sweep
  has ended and complete with OK, leaving its slot valid),
* a verification for an idle core staged while core 0 refuses the size word of
  its staged job (it must be dispatched within 10 cycles of being staged),
* a key generation whose reservation the key store holds back when a zeroize
  of its slot arrives, and in a second round a zeroize of all slots (it must be
  dispatched after the sweep, complete with OK and leave its slot valid). With
  the real key store the hold is a sweep of another slot in the cycle the
  dispatcher takes the writer,
* the same with the writer's request held behind the completion writer's wipe
  of a failed key load's slot (testbench key store only),
* a zeroize while a reader of the slot is in the front end behind a key
  generation of that slot staged in its ring (the reader ends with KEY_POLICY,
  and the key generation runs after the sweep and leaves its slot valid),
* the start gap of saturated cores,
* a ring reset with jobs in flight,
* a key load whose operand read fails and a key generation whose Q write fails
  (both wipe their slot),
* a reader of a foreign slot whose read also fails (KEY_POLICY wins),
* a ring reset and a ring abort in the cycle in which the front end hands a job
  of that ring to the job table, and a ring reset in the cycle in which the
  completion writer takes a finished job of that ring (each job must be
  discarded, or end ABORTED, with no second record),
* a ring reset in the first cycle of the record command of a point
  multiplication and of a key generation (the record is written before the
  reset is answered and is not counted, and the key generation keeps its
  key), a ring reset during a key generation's Q write (no record, and the
  slot is wiped), and a ring reset and a ring error in the cycle in which the
  ring is granted a fetch (no record),
* a ring reset of an idle ring and of a ring whose jobs are on the cores, with
  ENABLE left set through the reset, as RESET with ENABLE once left it, so
  that the done cycle still offers the ring with an old RING_TAIL ahead of the
  cleared RING_HEAD (RESETTING must read 1 in the done cycle, the pointers must
  be 0, and the ring must not be granted or fetch a descriptor then or after),
* a completion write that fails during a ring abort,
* two key writers of one empty slot waiting at dispatch together, from two
  contexts and from two rings of one context,
* RING_TAIL written back to RING_HEAD and then behind it,
* a reset in mid-traffic with new work in the first cycle after it,
* twisted Edwards descriptors: ECDSA on edwards25519 and on loaded FIELD 2
  tables, EDDSA_VERIFY on P-256, B-283 and loaded FIELD 0 and FIELD 1 tables
  (BAD_DESCRIPTOR, with no job reaching a core), FIELD 3 and WP 1 headers
  (CURVE_INVALID ranks first), EDDSA_VERIFY with DIGEST_BITS 1 or 256, a
  RESULT_ADDR, KEY_IN_SLOT, a SLOT, USAGE_SIGN or a reserved flag bit, and
  COFACTORED on POINT_MUL, ECDH and ECDSA_VERIFY (BAD_DESCRIPTOR); then
  EDDSA_VERIFY, POINT_MUL and ECDH on edwards25519 and on loaded Edwards tables
  of 2, 3 and 9 words, the two nine-word EDDSA_VERIFY blocks of 54 words staged
  whole, and a key generation and a key load on edwards25519 whose slots serve
  edwards25519 ECDH and end with KEY_POLICY for P-256, P-224 and a loaded curve.

In every phase a monitor checks that no reader of a slot is dispatched between
the dispatch of a writer of that slot and the retire of the writer's entry.
The testbench's register model clears ENABLE, RING_TAIL and CQ_HEAD on the
edge that ends a ring's ``ring_reset_done_o`` pulse, as ipk_host does, and
checks that RESETTING reads 1 in every done cycle.
Another monitor answers every ring reset as ipk_host does, from
``write_pending_o``, and checks that no record command or beat of the ring,
and in ``make test-sched-units`` no record address on the AXI write address
channel, comes after that answer until the reset ends.

``make test-sched-units`` runs the same phases with the real ipk_dma in front
of an AXI memory model and the real ipk_keys, whose slots the core model reads,
writes and commits through the key store's core ports. Like ipk_core, the core
model leaves the slot of a writer that fails on it pending for the completion
writer's wipe.

``make formal-sched`` proves the dispatcher's ownership, bound, ring-order,
reader-behind-writer and record properties without a bound on a harness with two cores (see the formal
document), and the same properties run as assertions in every simulation.

CI runs these targets in ``make test`` and ``make formal``, and all of them
passed in the clean-clone CI run that the README reports.

Formal proofs
=============

During a secret job the control of a core must depend only on the curve and
the operation. We prove this on a miter of two copies of the core that see the
same public inputs and their own secrets. An assertion compares the two
control traces in every cycle after reset. If any secret can steer a control,
address, write-enable or select signal, the solver finds two secrets and an
input sequence under which the copies differ.

The other proofs cover the ownership, ordering and handshake rules of the key
slots, the register block and its AXI4-Lite port, the bus manager and the
scheduler's dispatcher, and the equivalence of the mutants that no test kills.
Each property is also written as a concurrent assertion in the RTL, so the
simulations check it too. ``make formal`` runs ``formal-keyind``,
``formal-keyind-sim``, ``formal-keys``, ``formal-host``, ``formal-axi``,
``formal-dma`` and ``formal-sched``. ``formal-keyind-reach`` and
``formal-keyind-planted`` run under ``make signoff``, and the mutant proofs
under ``make mutant-proofs``.

Miter
-----

A copy (``ipk_keyind_core``) is the whole ``ipk_core``: the job controller
``ipk_proto`` with its staging RAM, step tables, set-up, copy and random
engines and the scalar register, the curve ROM, and ``ipk_seq`` with the
microcode ROM, ``ipk_rf``, ``ipk_mul``, ``ipk_alu`` and ``ipk_chk``. The miter
(``ipk_keyind_miter``) drives the ports of both copies as follows.

.. csv-table:: Miter inputs
   :header: "Core port", "Public or secret", "Note"
   :widths: 34, 14, 52

   "staging write valid, bank and address", "public", "same in both copies"
   "staging write data", "secret", "own word in each copy"
   "staging reads, dispatch, kill, done ready, release", "public", ""
   "key-slot request ready, response valid, denied and stale", "public", ""
   "key-slot response data", "secret", "own word in each copy"
   "entropy valid and health flag", "public", ""
   "entropy words", "secret", "own word in each copy"

Every staged word is thus secret to begin with. Which of them are public is
decided by the controller's reads (see below), so the miter does not need the
staging layout.

The control trace of a copy (``control_t`` in ``ipk_keyind_pkg``) holds the
following.

* Core ports: staging write and read ready, read data valid, free banks,
  dispatch, kill and release ready, busy, done valid with its bank, status and
  result length, the key-slot request (valid, operation, slot, word, context,
  curve, usage, generation) and entropy ready.
* Job controller: the staging RAM's enable, write and address, the curve ROM
  address, the set-up bus valid, select and index, the sequencer call, abort
  and job secret flag, register reads and writes by the controller (valid,
  address, chunk, word enables), clear, check, close and failure inputs of
  ``ipk_chk``, the parity error, both zeroizes, and the scalar register's load
  strobes (valid, public, bank, cofactor, chunk) and blinding start.
* Sequencer: PC, call state, scalar mode, the four loop counters, the stack
  pointer, the register scoreboard, call ready, busy, done, fault, the scalar
  request and the curve mode.
* Register file: both read ports and both write ports (valid, address, chunk,
  word enables).
* Multiplier: set-up busy, request valid and ready, lead flag, modulus
  select, plain flag, destination, chunk and last beat, response valid,
  destination, chunk and last beat, the secret flag, row issue and dummy row.
  The lead flag comes from the ``MUL`` word in the microcode ROM and steers
  the row arbiter, so its equality in both copies is part of the proof.
* ALU: set-up busy, request valid and ready, operation, modulus select, both
  destinations, chunk and last beat, response valid, destination, chunk and
  last beat, and the flag valid.
* Scalar register: random-word ready, blinding busy, slot count and parity
  error.

A payload field counts only while its valid is high. Data is left out: the
set-up bus data (curve words, and the dummy-row seed, which is a random word),
the key-slot write word, staging and register data, and the share bits that
``ipk_seq`` hands to the ALU for ``SEL`` and ``SWAP``.

Environment
-----------

Reset is asserted in the first cycle and released after it. Every job is a
secret operation on a loaded two-word curve: the job word that the controller
reads names a point multiplication, ECDH, key generation, key load or
signing on ``CurveLoaded``, and the size word gives ``words_p`` and
``words_n`` of 2. The curve header and table words are otherwise free, so the
table may be a prime, binary or twisted Edwards one (FIELD 0, 1 or 2) and may
also fail its checks. An Edwards table runs its own step table, with Euler's
criterion on a and d first and the ladder that clears the cofactor, on the
same assumptions. All other
public inputs are free in every cycle, so the solver also tries kills, stage
reads, releases, refused key-slot accesses, entropy failures and new
dispatches at any time. No port rule of ``ipk_proto`` is assumed, because the
controller itself drives the scalar register, the sequencer and the check unit.

Cut points and public values
----------------------------

The proof replaces data signals with cut points, which give a free value in
each copy and cycle. A cut value covers every value that the real signal can
take, and the two copies get theirs independently, so a cut can only add
behaviour. A path from data to control through a cut is still seen as a
difference, and the worst a needless cut can do is a false counterexample. No
signal of the control trace is cut.

.. csv-table:: Cut points, own value in each copy
   :header: "Signal", "What it carries"
   :widths: 40, 60

   "ipk_rf read data", "operand words, so the 32 registers of 576 bits drop out"
   "ipk_mul row sum, carry and lookahead word", "the 64 x 256 row product"
   "ipk_mul accumulator outputs (sum, carry, carry in, reduction digit, high words)", "carry-save data of both contexts"
   "ipk_mul output stage result chunk (current_data)", "the data field of a result beat"
   "ipk_alu work buffers (work0, work1) and squarer output", "the data field of a result beat"
   "ipk_alu choice of the reduced sum (out_use_work1)", "picks between the two work buffers, data only"
   "ipk_seq zero tests of both write ports (wr0_zero, wr1_zero)", "one bit a port, the only place where result data meets the sequencer's own state"
   "ipk_proto_scalar share 1 bank and its word read", "the second share of the blinded scalar"
   "ipk_proto_scalar range verdict (range_invalid_o)", "the verdict of the shared range chains on k, computed from both key shares, the banks and n"
   "staging RAM read data (ram_rdata of ipk_proto_stage)", "every staged word, so the two RAM banks drop out"
   "ipk_chk error and status", "the check unit's verdict"

Some of these values are public, and a few values computed from secrets are
published by the job itself. For those, an assumption makes the value the same
in both copies. Such an assumption removes the pairs of runs in which the two
copies differ in the value, so it declares the value public, and we use it
only where the interface publishes the value or where the value comes from
public words alone.

.. csv-table:: Values that are the same in both copies
   :header: "Value", "When", "Why it is public"
   :widths: 28, 32, 40

   "staging read data", "in the header steps, and after a read of the set-up or of a random fill", "these read only the job word, the size word, the curve table and the moduli of a random draw"
   "register read data", "in a cofactor load of the scalar register, and on an Edwards curve in the load of h as the public scalar of the cofactor ladder, whose bit length becomes that ladder's bound", "h comes from the curve table"
   "value and modulus word of ipk_proto_derive", "when the engine's step reads them, the match of a against d on an Edwards table included", "the engine computes only from curve table words, and its registers have no reset"
   "range verdict of an operand copy (less, nonzero)", "when the copy ends", "a failed check ends the job with its status (SCALAR_INVALID, POINT_INVALID)"
   "range verdict of the scalar register", "in the cycle that the controller takes it at the end of a secret load", "a failed check ends the job with SCALAR_INVALID"
   "acceptance of a random candidate", "after its last word", "a rejected candidate is dropped and a new one drawn from fresh entropy"
   "zero test of a register stream", "in a zero-test step", "a zero point ends the job with its status, and a zero r or s draws a new nonce"
   "error and status of ipk_chk", "always", "the check unit's verdict becomes the job's status, also for the pair checks of the Edwards routines (Euler's criterion on a and d gives CURVE_INVALID, an identity after the cofactor ladder or the main ladder gives POINT_INVALID), which read only public curve words and results that the job's status publishes"

Only the operand copy reads staged secrets (the scalar of a point
multiplication, ECDH or key load, and the private key of a signature), so
there each copy keeps its own staging data and only the verdict is shared. A
masked copy of a scalar gives no verdict, and the scalar register's verdict is
shared only in the one cycle that the controller reads it, so a verdict that
reached control earlier would still be seen. At
two-word fields a value is one chunk, so the zero test of a chunk is the zero
test of the value. A redraw whose timing depended on the candidate, or a copy
whose reads depended on the value, would still be seen, because only the
verdict is shared. The requests to ``ipk_chk`` (check, close, flags valid)
stay in the control trace.

The zero flags of ``ipk_seq`` are the one data path into sequencer state. The
job's secret flag from ``ipk_proto`` holds them clear from the job word on, and
a secret call faults on a branch that reads them, so the cut checks that
claim for every possible result value. The scalar register keeps share 0,
because the slot count of the blinded scalar is the bit length of h n, which
the preparation forms in share 0. It also keeps the inversion exponents and
their parity, which steer the window addresses of ``RtInvP`` and ``RtInvN``.

After the cuts, ``keyind_cut.ys`` keeps only the input cone of the assertions,
the assumptions and the cover, and maps the microcode ROM to logic. Variable
part selects stay word-level shifts, which the SMT solvers handle far better
than the multiplexers they would become bit by bit. Any x left after that
becomes 0, as the synthesis script of the reference flow does
(``setundef -zero``). Such an x is a constant of the netlist, so it must be the
same in both copies, and a free value per copy would only give the solver two
different netlists to compare.

Inductive invariant
-------------------

The trace assertion alone is not inductive. A solver that starts from an
arbitrary state with equal traces can put different PCs, step indices or loop
counters in the two copies, and the traces then differ one cycle later. In a
key-independent design, though, the next control state of a copy is a function
of its control state, the public inputs and the public values only. So the
equality of every control flop with its twin in the other copy is an inductive
invariant, and we assert it next to the trace. These assertions make the
property stronger, never weaker, and they are proved like the trace
assertion.

.. csv-table:: Flops that are equal in both copies
   :header: "Unit", "Flops"
   :widths: 20, 80

   "ipk_proto", "control register and its parity (state, step, count, job fields, flags, key phase, done status), staging bank states with their parity and the scheduler's read grant, the copy engine's command, busy, done, slot and parity, the set-up sequencer's state and parity, the constant engine's state, the random fill's state and done"
   "ipk_seq", "call state, PC, loop counters, return stack and stack pointer with all their parity bits, issue register and its valid, beat count, settle flag, scoreboard, fault, done, and in the operand stage its valid, the compare wait and the zero-flag parity check"
   "ipk_mul", "out-of-reset flag, receive state, context order, first-word pipe valids and contexts, drain valid, both contexts' state, beat, digit and chunk counters, drain, first-ready and lead flags, row stage valids, output stage state and slot valids, set-up mode, step, busy and fold table"
   "ipk_alu", "input chunk count, the output sequencer (remaining beats, chunk, chunk count, second and square flags, both destinations), flag valid, set-up mode, decode and configured flags and chunk counts"
   "ipk_chk", "curve mode"
   "ipk_proto_scalar", "control state and its parity, inversion exponents with their word parity and borrows, the order carry and bit length of the preparation, the cofactor"

Two control words of ``ipk_proto`` carry a data bit under their parity. The
random fill keeps the running compare of a candidate (less, nonzero), which is
secret, and the constant engine keeps a shift bit, which takes the top bit of
every value word it passes, also in a load, where the value register still
holds an older or uninitialized value. The random fill's word is compared
without its two bits, the constant engine's shift bit only in a doubling from
its second word on, where it is read, and both parities with those bits taken
out. Payload flops without reset are equal only while their valid says they
hold something.

.. csv-table:: Flops that are equal while their condition holds
   :header: "Flop", "Condition"
   :widths: 45, 55

   "ipk_mul drain tag", "drain valid"
   "ipk_mul row tags of stages 1 to 3", "valid of the same stage"
   "ipk_mul product of each context", "context not idle"
   "ipk_mul result slot products", "slot valid, or the emitter is sending from that slot"
   "ipk_seq operand stage beat", "whole beat, with the b address only while the beat reads b"
   "ipk_proto_scalar share 0", "preparation in DrawT, TimesH or TimesT, where share 0 holds h n"
   "ipk_proto_scalar shift and carry", "TimesH after word 0"

The following flops hold data and are not compared: the dummy-row seed, the
key word and mask of ``ipk_proto_path``, the copy engine's previous word,
modulus word and verdict, the random fill's modulus word, the constant
engine's value and modulus, the zero flags of ``ipk_seq`` (only their parity
check is compared), share 0 outside the preparation, the blinding words, the
load carry and the share bits and pair bits of the scalar response. The scalar
response is one cycle behind the request, and the proof runs two steps of
induction, so its public windows of the exponents are equal through the
request that made them.

Facts about a single copy complete the invariant, and they are proved with it.

* A running job past its job word has its secret flag set (a job aborted at its
  job word goes to ``StFinish`` with the flag clear), so every call it makes is
  secret, and a job with the flag set runs a secret operation.
* A running job past its size word has two-word p and n.
* The blinding preparation runs only in the controller's blinding step (or in
  the cycle of an abort), so no chunk is loaded while share 0 holds h n, and
  ``StSecret`` always runs a secret step, so its load is a secret one.
* A running call has its secret flag set, so a branch on a zero flag always
  faults.
* An instruction with a window operand is a ``MUL`` (``scripts/ucasm`` refuses
  a window on any other instruction), so the pair bits of a pair-mode scalar,
  which are secret in a secret call, can reach an address only through the
  window check, which faults in a secret call.

If a data flop could steer a control flop, the induction step fails, and its
counterexample shows the path. The failures we met while writing the
invariant were states that cannot be reached (an output stage sending from a
result slot that was not valid, an issue register holding a non-``MUL``
instruction with a window bit, a job aborted at its job word with the secret
flag clear, a secret load during the preparation, a zero test of a fifteen-word
value whose chunk count wraps) and the constant engine's registers without
reset. None was a path from a secret to control.

Proof and reach check
---------------------

``make formal-keyind`` runs the SymbiYosys task ``prove``, k-induction with
smtbmc and Bitwuzla, two steps deep. The base case checks every assertion in
the first two cycles from reset, and the induction step shows that two cycles
in which they all hold are always followed by a third. Together they cover
every depth, so a pass is an unbounded proof: it covers whole jobs of every
secret operation, every slot of every ladder, and any number of jobs in a row.
The scalar response is registered, and with two steps its request lies inside
the induction window.

``make formal-keyind-reach`` runs the cover task ``reach`` to a depth of 40.
It must reach a secret job that has passed its job word, size word and header
and taken its dummy-row seed, and that starts the curve set-up, behind the 24
zeroize cycles after reset and the seven header cycles, once on any table and
once on an Edwards table (FIELD 2). This shows that the environment rules out
neither a secret job nor the Edwards form. It does not reach a
routine call: the set-up of a loaded curve alone takes several hundred cycles
(the constant engine doubles 128 times for each Montgomery constant, and the
multiplier's set-up is busy for 63 cycles), and a cover search that deep on two
whole cores is out of reach. Whole jobs are run in simulation instead (see
below).

Each task elaborates the miter, places the cut points with ``keyind_cut.ys``
and runs its engine. A time-out, an unknown result or an unreached cover fails
the target.

Simulation
----------

``make formal-keyind-sim`` runs the same assertions as concurrent SVA in
Verilator, the trace and the whole invariant, on the two whole cores with no
cut. The testbench (``ipk_keyind_tb``) stages a job on a loaded two-word prime
curve from OpenSSL (secp128r1, then secp128r2 with cofactor 4) into both
copies, with the same public words and a scalar or private key of its own in
each copy, and runs every secret operation on each curve: point
multiplication and ECDH of G, key generation, key load and signing of a random
digest. Every cycle both copies get their own entropy words and key-slot
words, and the entropy valid is random. A job passes when it ends with OK,
issued multiplier rows, the traces never differed, and the result of each copy
is that of its own scalar. OpenSSL gives the expected k G, d Q and d G, the
signature must pass OpenSSL's ECDSA verification under d G, and a generated
key must lie on the curve with n times it at infinity.

A loaded two-word twisted Edwards table follows, with point multiplication,
ECDH, key generation and key load. We build it in the testbench from the
supersingular curve v^2 = u^3 + u over a prime p = 8 n - 1 with n prime. Since
p = 7 mod 8, that curve has p + 1 = 8 n points, and its twisted Edwards form
has a = 2 (a square) and d = -2 (not a square), so the table passes Euler's
criterion and takes the general formulas. G is 8 times a random point, and the
input point of the point multiplication and ECDH is a random point with a
torsion part. The expected k P, the y of h d Q and h d G are computed by OpenSSL
on v^2 = u^3 + u through the map u = (1 + y) / (1 - y), v = u / x, and the
testbench checks its own Edwards formulas against that map before it uses the
curve.

The two copies draw from their own entropy, so a random candidate that one copy
rejects and the other accepts makes them redraw at different times. The proof
declares that verdict public, but the simulation compares the traces as they
are, so its curves must make a rejection rare. Like secp128r1, the Edwards
table has p and n less than 2^64 below a power of two (p = 2^128 - 8 r - 1 for
a random r of 64 bits), so a rejection has a probability near 2^-61 a draw. An
earlier choice of p with its top byte 0xe7 gave a redraw in one copy in ECDH
(about one draw in ten is rejected there), and that run failed the trace
assertion at the redraw, which is this effect and no key dependence.

Planted leak
------------

``make formal-keyind-planted`` applies the deliberate test bug of the
side-channel test (``dv/sca/planted_leak.patch``, a secret ``SEL`` that reads
the register picked by the key bit) to a copy of the tree and runs the task
``leak`` there, which is the ``prove`` task on the patched RTL. The target
passes only when that proof fails with an assertion of the miter and a
counterexample trace, and it fails if the proof passes, times out or ends
without a failed assertion. The counterexample is one of the induction step:
from a state in which the two copies agree, a secret ``SEL`` reads a
different register in each copy. It shows that the proof catches the leak,
but it is not a trace from reset, which the whole core would reach only after
several hundred cycles of set-up.

Results
-------

These figures come from one run of each make target of the whole-core miter
on the shared machine with a load average of about 20 to 33 on 8 cores, so the wall times are long
against the CPU times. The proof and simulation rows were run on the RTL whose
scalar register takes two cycles for each bit of its masked pass, and the
planted-leak row on an RTL whose scalar register loaded k in the clear. On
4cec876, ``make formal-keyind-planted`` failed the proof with an
induction-step counterexample, as it must, and the test plan gives no times for
that run.

.. csv-table:: Runs of the proof, the simulation and the planted leak
   :header: "Target and step", "Result", "Wall time", "CPU time"
   :widths: 34, 36, 15, 15

   "``make formal-keyind``", "PASS", "55 min 11 s", "9 min 49 s"
   "``prove``, elaboration and cut points", "", "16 min 51 s", ""
   "``prove``, base case and induction step in parallel (Bitwuzla)", "both pass", "38 min 19 s", ""
   "``make formal-keyind-sim``", "10 passed, 0 failed", "20 min 22 s", "4 min 40 s"
   "``make formal-keyind-planted``", "proof fails: induction step on the trace assertion, with a counterexample", "17 min 11 s", "8 min 56 s"

In the planted run both copies issue the secret ``SEL``, and the key bit makes
copy a read one register and copy b another on read port 0, so the trace
assertion fails. In the simulation a job on secp128r1, whose a is p - 3, takes
about 62,000 cycles (64,000 for a signature), and a job on secp128r2, whose a
is not, about 108,000.

``make formal-keyind-reach`` reached its cover in step 34, after 5 min 28 s of
elaboration and 5 min 1 s of cover search, but smtbmc was still writing the
trace of the cover 17 minutes later, when the run was stopped. On 0bd0468 it
ended with PASS (cover reached in step 34) after about 26 minutes of wall time,
three tests sharing the machine with it (``make signoff``).

With the Edwards form in the core, ``make formal-keyind`` first failed its
induction step on the constant engine's parity: the new match flag of
``ipk_proto_derive`` (a against d) was neither held equal nor read from public
words. It is computed only from curve table words, so the miter now holds it
equal and lets the value word of the match step be the same in both copies.
The load of h as the public scalar of the cofactor ladder needs its own shared
read. Without it the induction step fails on the controller's copy of the
bit length of h, which bounds that ladder, because the register read data is a
free cut in each copy. The runs below are on the tree of 2cb5cf3 (the proof and
the reach check) and f0634c4 (the simulation), at a load average of 16 to 22 on
8 cores.

.. csv-table:: Runs with the Edwards RTL
   :header: "Target and step", "Result", "Wall time", "CPU time"
   :widths: 34, 36, 15, 15

   "``make formal-keyind``", "PASS", "13 min 27 s", "7 min 51 s"
   "``prove``, elaboration and cut points", "", "3 min 17 s", ""
   "``prove``, base case (Bitwuzla)", "pass", "28 s", ""
   "``prove``, induction step (Bitwuzla)", "pass", "10 min 11 s", ""
   "the same proof without the shared read of h as a scalar", "induction step fails on ``ctrl_q.cofactor_bits``", "", ""
   "``make formal-keyind-sim``", "14 passed, 0 failed", "4 min 5 s", ""
   "``make formal-keyind-reach``", "PASS, both covers in step 34", "29 min 41 s", "21 min 27 s"
   "``reach``, elaboration and cut points", "", "3 min 14 s", ""
   "``reach``, cover search", "both covers reached", "3 min 44 s", ""
   "``reach``, writing the cover trace", "", "22 min 42 s", ""

In the simulation a job on the Edwards table takes about 43,300 cycles for a
point multiplication and 43,900 for ECDH, key generation and key load, which
run the cofactor ladder first. The main ladder runs bitlen(h n) + 128 = 256
slots on the general formulas, because a is 2. The jobs on secp128r1 and secp128r2 took the same cycle counts as before.

Runs of the partial-core miter
------------------------------

The proof was first built on a smaller miter, in which a copy was ``ipk_core``
without ``ipk_proto`` and the curve ROM, and the signals of ``ipk_proto`` were
inputs of the miter. That miter is not in the repository, but its runs chose
the engine and the word-level shifts of the present one. Its reach task ran one
fixed job (``KEYIND_FIXED_JOB``). A two-word binary curve was set up in the
first two cycles after reset, the ladder was called in the third, and every
other valid stayed low. Every select of a ladder follows a product, and the
multiplier takes no product until its set-up after the start of the curve has
finished, so the first select came in cycle 70 after reset. Without the fixed
job, and with the shifts mapped to multiplexers, the cover search reached only
step 34 after 20 minutes.

The figures below come from one run of each make target of that miter on the
RTL of 8213d6e, on the shared machine with a load average between 8 and 22 on
8 cores. The ``prove`` and ``reach`` tasks ran in parallel, each with its own
elaboration, in one target that held both.

.. csv-table:: Runs of the proof, the reach check, the simulation and the planted leak
   :header: "Target and step", "Result", "Wall time"
   :widths: 40, 40, 20

   "``make formal-keyind``", "passes", "33 min 49 s"
   "``prove``, elaboration and cut points", "", "4 min 57 s"
   "``prove``, k-induction (Bitwuzla)", "PASS, base case and induction step", "3 min 23 s"
   "``reach``, elaboration and cut points", "", "5 min 8 s"
   "``reach``, cover search (Yices)", "PASS, first binary ladder select in step 70", "28 min 40 s"
   "``make formal-keyind-sim``", "24 passed, 0 failed", "5 min 15 s"
   "``make formal-keyind-planted`` with Yices", "no verdict: the check of step 68 had run for 15 minutes when it was stopped", ""
   "the same model, smtbmc with Bitwuzla run by hand on steps 68 and 69", "counterexample in step 68, on the trace assertion", "7 min 38 s"

A second run used an RTL whose scalar register holds a registered set-up
word (four flops between the subtraction and the inversion exponent), which the
invariant holds equal in both copies. At a load average of 25 to 46 on 8 cores
the ``prove`` task passed in about two minutes. The ``reach`` task with Yices
hit its 40-minute time-out while checking step 70, and the same task with
Bitwuzla reached the first binary ladder select in step 70 after 37 min 35 s,
which is why the reach task uses Bitwuzla with a time-out of 4,000 seconds.
With the multiplier request's lead flag in the trace and the contexts' lead
flags in the invariant, ``make JOBS=1 formal-keyind`` passed on that miter in
9 min 4 s of wall time and 262 s of CPU time. The reach task was not run on
that RTL.

On that miter the proof itself decided in about eight minutes, and the reach
check made the target long. Its cover search slowed from a few seconds a step
to about 45 seconds a step near step 70.

Engine trials on the same miter, with the shifts mapped to bit-level
multiplexers, gave 10 min 48 s for the ``prove`` task with Yices and
3 min 32 s with Bitwuzla. Leaving the shifts at word level halved the time per
step of the cover search. On the trace assertion alone, without the invariant,
ABC's PDR timed out at 1,200 seconds in frame 2.

Limits
------

The proof covers secret jobs on loaded two-word curves of every form, twisted
Edwards included. The ROM curves (edwards25519 among them) and values of
several chunks are checked in simulation only (the control-trace hash and the
constant-time tests of the test plan). The values of the table of public values
are shared by assumption, as stated there, and a path from any other secret to
control is still found. Verification jobs, EdDSA verification included, are
public and are not part of the proof. The reach check stops at the start of the
curve set-up, and whole jobs with their assertions run only in
``make formal-keyind-sim``, whose curves must make a rejected random draw rare
(see Simulation).

Key slots
---------

``make formal-keys`` proves ``ipk_keys`` at two slots and two cores. The
harness (``formal/keys/ipk_keys_check.sv``) drives every input freely in every
cycle, reset included after the first cycle, and assumes only that slot and
core numbers are in range. The key RAM wrapper is replaced by
``formal/keys/ipk_ram_1p_free.sv``, whose read data is a free input of the
harness. The harness lets the solver pick one word of one slot, holds that
choice for the whole run, keeps the value last written to that word, and ties
the read data to it in the cycle after a read of that word. Every other read
returns a free value, so the macro itself is not part of the proof.

.. csv-table:: Key-slot properties
   :header: "Property", "How the harness states it"
   :widths: 40, 60

   "No slot is granted or written during a sweep", "While a sweep is marked, no reservation or core request is taken and only the sweep writes the RAM. In the cycle after a sweep was marked, no slot has newly become valid or pending."
   "A sweep never clears a live key", "The sweep writes only rows of slots that are neither valid nor pending."
   "A cleared slot is refilled only over a swept row", "A reservation taken for the tracked slot after a reset, zeroize or wipe of it finds the tracked word at 0."
   "A reader never sees a slot whose generation changed", "A read is served only when it names the slot's current generation and the tracked word has not been written since the slot reached that generation. A write and a generation step at one edge count as covered by the new generation."
   "Answers reach the right core", "Every read taken is answered to its own core two cycles later. A stale read is denied with zero data, and a permitted read of the tracked word carries the value the word had when the read was taken."

Two slots are enough because every property speaks about one slot (the
tracked one, or the one being swept), and the slots meet only in the
arbitration, the RAM port and the sweep, which takes the lowest marked slot
next. Two slots are the smallest size at which a sweep of one slot runs while
the other is requested and a mark joins a running sweep of another slot. Two
cores give the round-robin and the routing of answers. The row of 16 words,
the 64-bit word and the 8-bit generation are the real ones, so the reset
sweep of two slots takes 33 cycles.

The ``prove`` task runs ABC's PDR, so a pass is unbounded. The ``reach`` task
(smtbmc with Bitwuzla, depth 48) must reach two covers, or the target fails: a
sweep started by a zeroize of a slot that held a key, with a reservation and a
core request waiting (step 39), and a read under the generation of an earlier
permitted read of the tracked slot that is answered stale because the slot
moved on (step 40).

Concurrent assertions at the end of ``ipk_keys.sv`` state the sweep rules,
the generation rule and the stale answer for all 32 slots, so ``make
test-keys`` and every top-level test check them in simulation. For the
generation rule a flag per slot follows the row writes since the slot's
generation last moved. The zero word at a new reservation and the value of a
permitted answer need the word's value, so only the proof states them, and
the model of ``test-keys`` predicts the data of every answer.

The proof leaves out the RAM macro, and it does not see the jobs that hold a
generation. The generation wraps after 256 changes, so a reader that held one
for 256 changes of its slot would match again. The scheduler aborts every job
that holds a zeroized slot, which keeps readers from waiting that long, but
that is not proved.

Register block and rings
------------------------

``make formal-host`` proves ``ipk_host`` with its AXI4-Lite front end at two
rings. The harness (``formal/host/ipk_host_check.sv``) leaves the AXI4-Lite
inputs and every input from the scheduler, the key store and the entropy
source free in every cycle.

The ring pointers live in two places. ``ipk_host`` holds the registers that
software writes (``RING_TAIL``, ``RING_CQ_HEAD``, the ring configuration and
``IRQ_STATUS``), and ``ipk_sched`` holds ``RING_HEAD`` and ``RING_CQ_TAIL``,
fetches descriptors and writes records. So the proof covers what ``ipk_host``
guarantees at its own ports, and the fetch and completion rules are checked
in simulation only (next section).

.. csv-table:: Register block properties
   :header: "Property", "How the harness states it"
   :widths: 40, 60

   "An interrupt bit is never lost against a clear", "A set pulse gives a set bit in the next cycle, a set bit falls only after a W1C write of 1 to it or the end of a ring reset, and a clear bit rises only after a set pulse."
   "The interrupt output follows the status", "``irq_o`` equals the OR of the enabled status bits of the cycle before."
   "Software pointers stay inside the ring", "``RING_TAIL`` and ``RING_CQ_HEAD`` are always below 2^SIZE."
   "Pointers move only when told", "``RING_TAIL`` and ``RING_CQ_HEAD`` change only by a write to them or to ``RING_CFG`` of their ring, or at the end of a ring reset, which leaves them at 0 and the ring disabled."
   "A ring in reset takes no write", "While ``RESETTING`` is 1, every stored field of the ring keeps its value and no abort or reset pulse leaves."
   "The scheduler's view of a ring is stable", "Base addresses, size, context, priority and weight do not change in the cycle after the ring was enabled or busy."
   "An abort stops the ring", "An abort pulse leaves the ring disabled and never follows a cycle in which the ring was in error, aborting or in reset."
   "A reset stops the ring", "A reset pulse leaves the ring disabled, whatever else the ``RING_CTRL`` write set."

Two rings are enough because the ring registers of different rings share only
the address decode and the ``IRQ_STATUS`` and ``IRQ_ENABLE`` words, and two
rings show that a write or a set pulse for one ring leaves the other alone.

A ``RING_CFG`` write takes both software pointers modulo the new E. The proof
found that rule missing. With ``RING_CQ_HEAD`` at 0x800 and ``SIZE`` 12, a
write of ``SIZE`` 8 to the idle, disabled ring would leave ``RING_CQ_HEAD`` at
0x800, outside the 256-entry ring. The scheduler's room check
((``RING_HEAD`` + 1) mod E differs from ``RING_CQ_HEAD``) can then never stop a
fetch, and a ``RING_TAIL`` left outside the ring in the same way is never
reached by ``RING_HEAD``, so the ring would fetch each descriptor again on
every pass.

The ``prove`` task runs ABC's PDR, so a pass is unbounded. The ``reach`` task
(smtbmc with Bitwuzla, depth 16) must reach, for each ring, a set pulse and a
W1C clear of the same bit in one cycle (step 4) and a ``RING_CFG`` write that
shrinks the ring over a pointer outside the new size (step 8).

The same properties are concurrent assertions at the end of ``ipk_host.sv``,
run by ``make test-host-regs`` and every top-level test, with the reset rule
narrowed there to the two pointers and ``ENABLE``. The front end's own
AXI4-Lite rules are not among the proved properties.

Ring fetch and completion, checked in simulation
-------------------------------------------------

``formal/host/ipk_ring_bind.sv`` is bound into ``ipk_sched`` in the
top-level test build and watches only the scheduler's ports. It identifies a
descriptor fetch as an accepted read command of eight words at ``RING_BASE +
64 RING_HEAD`` with the ring's context, and a record write as an accepted
write command of two words at ``RING_CQ_BASE + 16 RING_CQ_TAIL``. For every
ring it asserts the following.

* A descriptor is fetched only while ``RING_HEAD`` differs from
  ``RING_TAIL``, and ``RING_HEAD`` then advances by exactly one modulo E.
* ``RING_HEAD`` moves only after a descriptor fetch or at the end of a ring
  reset.
* All four pointers are below E while the ring is enabled or busy.
* ``RING_CQ_TAIL`` moves only by one modulo E, after its record was written,
  and together with the ring's interrupt pulse.
* Since reset or the last ring reset, the ring has never written more records
  than it fetched descriptors, and when it is idle with no error in that time,
  the two counts are equal.

Together these say that each descriptor between ``RING_HEAD`` and
``RING_TAIL`` is fetched exactly once and has one completion record. They are
not proved, since no harness of the scheduler was written. The counts do not
tell which job a record belongs to, so a second record for one job together
with a lost record of another would pass them. The engine model of the
top-level tests matches every record to an open job by ``INDEX`` and checks
its ``TAG``, which catches that case. Note that a job's own operand read that
happened to have the length, context and address of the ring's next
descriptor would be taken for a fetch. No test places operands there.

When ``SIZE`` shrinks, the scheduler takes ``RING_HEAD`` and
``RING_CQ_TAIL`` modulo the new E in the next cycle. The bound checks do not
count that step as a fetch or a record, and assert that it happens only on a
ring that is neither busy nor in reset. ``test-top-irq`` shrinks a ring of 64
entries after ten jobs and runs three more jobs across its new wrap.

Planted faults
--------------

Each property was checked against a deliberate test bug applied to a copy of
the RTL outside the repository, and the ``prove`` task of ``formal-keys`` or
``formal-host`` was run on each copy. These copies are not part of the project.
Each run failed with a counterexample.

.. csv-table:: Deliberate test bugs and the assertion that failed
   :header: "Unit", "Fault", "Failing assertion"
   :widths: 12, 48, 40

   "ipk_keys", "a reservation is taken during a sweep", "no grant or write during a sweep (step 3)"
   "ipk_keys", "a read ignores the generation check", "read only under its generation (step 38)"
   "ipk_keys", "a commit leaves the generation as it was", "read only under its generation (step 93)"
   "ipk_keys", "a zeroize leaves the metadata as it was", "sweep writes only empty slots (step 38)"
   "ipk_keys_sweep", "a row ends after 15 words", "cleared slot refilled only over a swept row (step 50)"
   "ipk_host", "a clear wins over a set in the same cycle", "interrupt set never lost (step 3)"
   "ipk_host", "a ``RING_CFG`` write leaves the pointers as they were (the fault the proof found)", "pointers inside the ring (step 12)"
   "ipk_host", "``RING_CFG`` is written while the ring is enabled or busy", "configuration stable (step 9)"
   "ipk_host", "ring writes are taken while the ring is in reset", "no write in reset (step 5)"

Key-slot and ring runs
----------------------

These figures come from one run of each target on the RTL of 1de8e96, on the
shared machine with a load average near 20 on 8 cores, so the wall times are
well above the process times. Each target runs its ``prove`` and ``reach``
tasks in parallel, and a time-out of 1,800 seconds on either task fails it.

.. csv-table:: Runs of the key-slot and register block proofs
   :header: "Target and task", "Result", "Process time", "Wall time"
   :widths: 34, 36, 15, 15

   "``make formal-keys``", "passes", "", "6 min 2 s"
   "``prove`` (ABC PDR)", "PASS, unbounded", "3 min 44 s", "6 min 0 s"
   "``reach`` (smtbmc, Bitwuzla)", "PASS, covers in steps 39 and 40", "1 min 30 s", "4 min 25 s"
   "``make formal-host``", "passes", "", "under 30 s"
   "``prove`` (ABC PDR)", "PASS, unbounded", "9 s", "22 s"
   "``reach`` (smtbmc, Bitwuzla)", "PASS, covers in steps 4 and 8", "5 s", "9 s"

The bound ring assertions ran in these top-level tests, each on its fixed
seed, and none fired: ``make test-top-irq`` (488 passed, 0 failed),
``test-top-key-sweep`` (12854), ``test-top-abort`` (5048), ``test-top-reset``
(8720), ``test-top-bounds-bus`` (715), ``test-top-bounds-context`` (1059),
``test-top-result-order`` (2159) and ``test-top-arbitration`` (34287). The
bind is part of the top-level model, so every test on that model runs with
it. The tests on the side-channel trace model
(``test-top-trace-hash``, ``test-top-dom``, ``test-top-key-watch``,
``test-core-sign-mask`` and ``test-core-ladder-slots``) do not.

Bus manager proofs
------------------

``make formal-dma`` checks ``ipk_dma`` whole, both splitters and both engines,
against models of its two neighbours. The read harness
(``formal/dma/ipk_dma_read_check.sv``) drives the read command port and plays
an AXI4 subordinate on AR and R. The write harness
(``formal/dma/ipk_dma_write_check.sv``) drives the write command and data
ports and plays the subordinate on AW, W and B. The other half of the unit is
tied off in each. Every property is a clocked ``assert property`` of one
expression over the ports and a few model registers, and the same property is
written as concurrent SVA at the end of the RTL modules (see the last table of
this section), so the unit test and every top-level test run it too.

Environment
~~~~~~~~~~~

The models assume only what the specification lets the unit expect.

* The client holds a command, and a write beat, stable until it is taken.
  Command tags count the accepted commands from 0, so the expected tag of the
  next response is the count of finished ones. The unit carries tags as plain
  payload, so nothing is lost by fixing them. At most 15 commands are in
  flight, so no two of them share a tag.
* The subordinate answers on R only for an ID with an open burst, with RLAST on
  the burst's last beat, and holds R stable until it is taken. It gives a B only
  when both the address and the last beat of a burst have been taken, with ID 0.
  Data, RRESP and BRESP are free.
* Reset is asserted in the first cycle and is free after that, so the proofs
  cover a reset in mid-traffic as well. The models reset with the unit.
* Two contexts are open and the other fourteen windows are closed. Both open
  windows are free in every cycle, so they can shrink, grow or wrap past 2^40
  under a command. Only the bounds task restricts them (below).
* Data steers nothing in the unit, so one bit of each data word is left free
  and the others are 0.

Properties
~~~~~~~~~~

.. csv-table:: ipk_dma properties
   :header: "Task", "Property", "Kind"
   :widths: 14, 66, 20

   "read_ports", "AR is held with its whole payload until ARREADY. Every AR is a legal INCR burst of size 3 and at most 16 beats that stays in its 4 KiB page. At most eight reads are outstanding (AR taken, RLAST not yet taken), counting the AR on the bus. No AR uses an ID that still has a burst open, so R of one ID keeps its AR order and every AR gets exactly one R burst. Every R beat is taken.", "unbounded, k-induction"
   "read_order", "Each read command gets exactly one last beat, and responses come in command order (the tag of every beat is the count of finished commands). A command that passes its checks returns exactly ``words`` beats. A bounds beat is last and has ``error`` set. The client's data is held until taken.", "bounded, 12 steps"
   "write_ports", "AW and W are held with their whole payload until ready. Every AW is a legal INCR burst like AR, with AWID 0, and WSTRB is all ones. No W beat leaves before the address of its burst has been put on AW, and every W burst has exactly AWLEN + 1 beats with WLAST on the last. Each write command gets exactly one completion, in command order, held until taken.", "bounded, 12 steps"
   "bounds", "A write command that fails its window check, or has 0 or more than 128 words or a misaligned address, puts nothing on AW or W and completes with ``error`` and ``bounds`` set. Every burst put on AW lies inside its command and inside its context's window as it was in the cycle the burst was split.", "bounded, 10 steps"

In the bounds task the client has one write command in flight and takes the
next only after the completion and all data beats of the last. The AW channel
carries no tag, so this is how the harness knows which command a burst belongs
to. Windows may only narrow there (base never falls and limit never rises), so
a command that fails when it is taken still fails when the splitter checks it
one or more cycles later. Growing windows and overlapping commands are left to
the other write task and to test-dma.

Reach checks
~~~~~~~~~~~~

Each harness has cover statements that the cover tasks must reach within 20
steps, or ``make formal-dma`` fails, so an over-constrained environment
cannot pass silently.

.. csv-table:: Reach checks
   :header: "Task", "Cover"
   :widths: 16, 84

   "read_reach", "eight reads outstanding; the last beat of a good command of four or more words taken by the client; a bounds beat after beats of an earlier burst of the same command"
   "write_reach", "eight write bursts taken on AW without a B; a W burst of four or more beats finishing while its AW still waits for AWREADY; a good completion of the third command"
   "bounds_reach", "a bounds completion of a command that already sent bursts on W (the window shrank under it); the completion of a failed command of 17 to 128 words"

Size and depth
~~~~~~~~~~~~~~

The unit has no size parameters of its own, so the proofs run at full size:
40-bit addresses, eight read slots, 16-beat bursts, 128-word commands, the
32-beat write buffer and the eight-entry write queues. Only the environment is
small (two open contexts, one free data bit).

The read_ports task is unbounded. It is k-induction with smtbmc and Yices over
three steps, with helper assertions that tie the subordinate model to the read
engine's slots: a model ID is open exactly when its slot is in use, not a
bounds slot, not complete and not still on AR, the model's beat count equals
the slot's, the allocation pointer is the head pointer plus the slots in use,
and the splitter's rest is aligned and covers its remaining words. The helpers
are proved along with the properties.

The other tasks are bounded model checks from reset, to a depth of 12 cycles
for read_order and write_ports and 10 cycles for bounds. That depth reaches
several bursts outstanding, commands of several short bursts and a window that
shrinks under a command, but not eight bursts outstanding (the reach checks
need 14 steps for eight reads) and not a full 16-beat write burst, which needs
about 36 cycles from its command. Each further step takes about twice as long
as the one before. In a trial on the shared machine, read_order spent 70 s on
step 13 and was stopped after 2 min 20 s on step 14, so a depth of 16 would
take far longer than the five minutes a task may use in CI. We wrote induction helpers for the write engine (each
route entry and buffered beat numbered by its burst, the tag order along the
track and response queues), but neither Yices nor Bitwuzla finished the
induction step within 10 minutes on the shared machine, so the write proofs
stay bounded. An unbounded write proof is open work.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

Data values are not followed through the read buffer, so the proofs do not
show that a beat carries the data of its own address. test-dma checks that
against its memory model with reordered and interleaved R. Error flags and
``error_addr`` are checked only on bounds beats. Progress is not proved, so a
unit that stops answering would pass these tasks, and the cycle watchdogs of
the tests cover that. The read splitter's window rule is not proved, only the
write side's.

Results
~~~~~~~

These figures come from one run of ``make JOBS=1 formal-dma`` on the shared
machine at a load average near 27 on 8 cores, with SymbiYosys running one task
at a time. The whole target took 3 min 29 s of wall time and 1 min 48 s of
solver and Yosys CPU time.

.. csv-table:: Run of make formal-dma
   :header: "Task", "Result"
   :widths: 25, 75

   "read_ports", "PASS, base case and induction step"
   "read_order", "PASS to step 12"
   "read_reach", "PASS, covers in steps 11, 13 and 14"
   "write_ports", "PASS to step 12"
   "write_reach", "PASS, covers in steps 11, 13 and 14"
   "bounds", "PASS to step 10"
   "bounds_reach", "PASS, covers in steps 7 and 10"

``make formal-axi`` passes in about 10 s, the PDR proof in 5 s of CPU time and
the reach task in 2 s.

Planted faults
~~~~~~~~~~~~~~

Each property family was checked against one deliberate test bug, applied to
a copy of the RTL outside the repository and run with the task named. These
bugs are not in the product. The read port bug was run with read_order, which
checks the port assertions of read_ports as well, because the base case of the
induction task covers only three cycles.

.. csv-table:: Deliberate test bugs and the tasks that must fail on them
   :header: "Family", "Bug", "Task", "Result"
   :widths: 16, 44, 14, 26

   "read ports", "``ipk_dma_rd``: AR may be reloaded while it waits (``ar_free`` tied high)", "read_order", "FAIL in step 7, AR held and stable"
   "read order", "``ipk_dma_rd``: every burst's final beat is marked last, not only the command's", "read_order", "FAIL in step 10, exactly ``words`` beats"
   "write bursts", "``ipk_dma_wr``: a buffered beat is marked last only at the end of the command", "write_ports", "FAIL in step 7, AWLEN + 1 beats"
   "bounds", "``ipk_dma_split``: the whole-command check is dropped (``split_bounds`` loaded with 0)", "bounds", "FAIL in step 6, failed command puts nothing on AW"
   "AXI4-Lite", "``ipk_host_axil``: B dropped without BREADY", "formal-axi prove", "FAIL in step 6, B held and stable"
   "AXI4-Lite", "``ipk_host_axil``: a register write taken while B is still pending", "formal-axi prove", "FAIL in step 7, B held and stable"

The FIFO copy
~~~~~~~~~~~~~

The harness helpers look into the engine's queues, and yosys-slang cannot
refer to an unpacked array that it maps to a memory. ``make formal-dma``
therefore builds the unit with a copy of ``ipk_fifo`` in which the entry array
is one packed array. The make rule makes the copy with ``sed`` and checks that
the declaration is the only line that differs.

Register port proof
-------------------

``make formal-axi`` checks the AXI4-Lite subordinate ``ipk_host_axil`` against
a manager that holds AW, W and AR with their payload until they are taken
(``formal/axi/ipk_host_axil_check.sv``). The register block's response is free
in every cycle. The proof is unbounded, with ABC's PDR.

* No ready or valid is raised while the port is in reset.
* B and R are held with their payload until BREADY or RREADY.
* At most two writes and two reads are taken and not yet answered, and B and R
  come only for a taken request.
* Each register access is exactly one held request, a write with exactly one
  AW and one W, and carries that request's address, data and strobes.
* BRESP, RRESP and RDATA are those the register block returned for the access.

The reach task finds B and R taken in one cycle with SLVERR, and two writes
and two reads open at once, within 12 steps.

SVA in simulation
-----------------

Each property above is also concurrent SVA at the end of its RTL module, with
small counters and order records of its own under ``ifndef SYNTHESIS``. They
run in test-dma, in the host unit test and in every top-level test. The
properties about the client and the bus neighbours are assertions there, so a
testbench that breaks a port rule fails too. The bounds property is split in
three in simulation: a failed command becomes one bounds burst that ends it
(``ipk_dma_split``), a bounds burst puts nothing on AW and every other burst
reaches AW unchanged in the next cycle (``ipk_dma_wr``), and every W burst has
exactly AWLEN + 1 beats.

.. csv-table:: Where each property is asserted in the RTL
   :header: "Property", "Module"
   :widths: 60, 40

   "AR held and stable, legal AR burst, eight reads outstanding, no AR on an open ID, R taken, R only for an open ID", "ipk_dma_rd"
   "AW and W held and stable, legal AW burst, W only after its AW, AWLEN + 1 beats, B only when owed, bounds burst makes no AW", "ipk_dma_wr"
   "failed command ends in one bounds burst, a bounds burst is last, bursts inside the window", "ipk_dma_split"
   "one response a command in command order, exactly ``words`` beats, bounds beat last", "ipk_dma"
   "AXI4-Lite manager rules, B and R held and stable, one access and one response a request", "ipk_host_axil"

Scheduler dispatcher
--------------------

``make formal-sched`` proves the dispatch rules of ``ipk_sched_dispatch``
without a bound, with ABC's PDR, on a harness (``formal/sched``) of two cores,
so four job-table entries, two live rings and four key slots. The whole
``ipk_sched`` with its front end, DMA streams and completion writer is too
large to give the solver, so the harness replaces the neighbours of the
dispatcher with abstract ones. It assumes the following.

* The job table holds each entry empty, staged, dispatched or ending (done or
  writing its completion). At most one
  entry becomes staged in a cycle, as the front end stages one job at a time,
  and its job fields (ring, context, slot, writer, operation, usage, a staging
  failure) are free and then fixed until the entry empties. A staged entry
  leaves through the dispatcher's events, or through an abort, discard or
  zeroize at any time, which ends it in place when the dispatcher does not hold
  it and otherwise marks it for a kill or discard, as ``ipk_sched`` does. An
  entry that ends or a dispatched entry whose done comes is ending, and an
  ending entry empties at any time, when its completion is retired.
* The key slot metadata, the sweep flag, the zeroize hits, the wipe request
  and every ready of the cores and the key store are free in every cycle. The
  key store answers a reservation exactly one cycle after it takes it, with a
  free denial and generation.
* Reset is asserted in the first cycle only.

Each property is an immediate assertion over harness registers. The harness
works out ring order and the slot rules itself, from the text of the scheduler
document and an age record of its own, and not from the dispatcher's signals.

.. csv-table:: Dispatcher properties
   :header: "Property", "Assertion"
   :widths: 30, 70

   "One owner per core and bank", "A size word or dispatch goes to a core only for a staged entry of that bank that the dispatcher holds. A size word never shares a cycle with a front-end write to that core. A reservation on the key port is never overtaken by a wipe."
   "Bound", "A staged job that may go, whose core has dispatch_ready and stage_wr_ready high and whose core pipe is free, is dispatched within entries + 2 cycles (6 here, 10 in the design), a writer within entries + 4 (8 here, 12 in the design) with the key store ready."
   "Ring order", "No job is dispatched while an older job of its ring is staged."
   "Reader or writer behind writer", "No reader or other writer of a slot is dispatched from the cycle after the key store takes the reservation of a writer of that slot until the writer's entry is retired, or its grant is denied."
   "No job without a record", "Every entry the dispatcher takes stays staged and held until it is dispatched, fails its slot rules or is finished. A kill or discard mark does not take it away."

The cover task (smtbmc with Yices, depth 24) reaches a writer's dispatch, a
reader's dispatch, a dispatch in the last cycle of each bound, a zeroize
in the cycle a reservation is taken, and the dispatch of a reader and of a
writer that waited behind a writer of its slot after the writer is retired, so
neither the bound nor the other assertions hold vacuously. Both tasks must
report PASS. On the loaded machine ``make formal-sched`` passed with the proof
in 79 s of wall time (28 s of process time) and the cover run in 8 s.

The same properties run in every simulation as concurrent SVA at the end of
``ipk_sched_dispatch`` (bound, ring order, pipe ownership, no reader or second
writer dispatched while a writer of its slot is held, running or ending after
its reservation)
and of
``ipk_sched`` (an abort, discard or zeroize finishes a staged entry in place
or marks a held or running one for a kill).

Deliberate test bugs, each applied by hand to a copy of
``ipk_sched_dispatch.sv`` in a scratch folder and proved with the same harness,
all fail as they should:

.. csv-table:: Planted faults of the dispatcher (deliberate test bugs)
   :header: "Property", "Fault", "Result"
   :widths: 22, 48, 30

   "One owner", "dispatch sends the other bank in the dispatch state", "PDR counterexample on the owner assertion"
   "Bound", "the scan stops while any core pipe is busy", "PDR counterexample, and smtbmc BMC at depth 20, on the bound assertion"
   "Ring order", "a newly staged job counts no staged job as older", "PDR counterexample on the ring-order assertion"
   "No job without a record", "the dispatch pipe goes idle without a dispatch transfer", "PDR counterexample on the held-entry assertion"

Mutant equivalence proofs
-------------------------

A mutant that no test kills is either a gap in the tests or a fault that
cannot change what the block does. For the second kind, ``make mutant-proofs``
proves the equivalence with a tool, and ``make mutants`` runs those proofs
before the mutant runs. Each proof rebuilds its mutant from the row of
``dv/mutants.tsv`` with ``formal/mutants/mutate``, so a proof fails when its
row does not match the RTL.

.. csv-table:: Mutant proofs
   :header: "Row", "Target", "Method"
   :widths: 8, 32, 60

   "5", "``mutant-proof-keys-stale``", "SymbiYosys miter of ``ipk_keys``, key RAM one black box whose inputs must be equal in both copies"
   "10", "``mutant-proof-alu-square``", "SymbiYosys miter of ``ipk_alu``, squarer one black box whose inputs must be equal in both copies"
   "15", "``mutant-proof-mul-older``", "SymbiYosys lemma on the original ``ipk_mul``, then a miter of original and mutant"
   "22", "``mutant-proof-scalar-borrow``", "SymbiYosys miter of ``ipk_proto_scalar`` behind the real ``ipk_proto_setup``"
   "32", "``mutant-proof-random-abort``", "SymbiYosys miter of ``ipk_proto_random``"
   "40", "``mutant-proof-scalar-stage``", "SymbiYosys miter of ``ipk_proto_scalar`` with a free set-up bus"
   "43", "``mutant-proof-chk-compare``", "SymbiYosys miter of ``ipk_chk``"

A miter holds the original and the mutant side by side, both renamed so that
one design can hold them, with every input shared and every output compared
in every cycle after reset. The comparison alone is not inductive, so the miter
also asserts that every flop of one copy equals its twin in the other, except
for the mutated flop, whose own assertion says when the two may differ. These
extra assertions are proved like the comparison. Each miter is proved by
k-induction with smtbmc and Bitwuzla, and a cover task must reach the case in
which the mutated value would be read, so an assumption that leaves nothing to
check fails the target.

The free inputs of a miter can reach states that the design never sees, for
example a word count above nine in the scalar register's mode. There an
indexed read past the end of a vector gives x, and the solver would let the
two copies resolve that x differently. We make such a read give 0 in both
copies (``shiftx_zero.v`` and ``setundef -zero``), because the two copies are
the same netlist there. A part-select write at a variable offset is a left
shift of the written word into the wide vector, so the map shifts at the wider
of its input and output widths and the word arrives whole.

Row 40 sets the stage word of the scalar register's set-up (``stage_word_q``)
to ones on a clear or a zeroize instead of zeros. The stage word is read only in
the cycle after a stage flag is set, and the set-up word that sets the flag
writes the stage word in the same cycle, so the cleared value is never read.
That holds for any order of set-up words, so the miter drives the set-up bus
freely instead of through ``ipk_proto_setup``. It asserts every other flop
equal and the two stage words equal whenever a stage flag is set. A copy in
which the stage word takes the inverted difference (a real difference) fails
the miter in the induction step.

Row 43 sets the result bit of a signature compare to one after its first flags
(phase 0, Z with Z). The second flags (X with r Z) overwrite that bit, and a
close before them fails with the check's status in either copy, because a
compare passes only in phase 2. The miter therefore asserts that the check
states are equal except for that bit, which may differ only in phase 1 of a
signature compare, and that each parity bit matches its own state. A copy in
which the result of phase 1 is forced to one instead (a real difference) fails
the miter in the induction step.

Row 22 sets the reset value of ``borrow_p_q`` to one. The borrow is read only
by a word of p above word 0, and ``ipk_proto_setup``, the only driver of the
set-up bus in ``ipk_proto``, sends p from word 0 upwards, and word 0 rewrites
the borrow without reading it. The miter therefore feeds both copies from one
real ``ipk_proto_setup`` with free inputs, which can only add behaviour to
what ``ipk_proto`` does. The invariant says that the two borrows differ only
while the set-up is not in its p phase above word 0. A copy with the fault
moved to the clear value instead (a real difference) fails the miter in step
5.

Row 15 sets ``older`` of ``ipk_mul`` to one on a zeroize. We prove it in two
steps. The ``lemma`` task proves with ABC's PDR, on the original with every
block and with no input assumptions, that the issue arbiter reads ``older``
only when it was written after the last zeroize. The arbiter reads it when
both contexts offer a row and the two rows are alike in lead and chain bits.
The ``miter`` task takes that lemma as an assumption on the original copy. Because the lemma holds in every
reachable state of the original, the assumption removes no real behaviour.
The miter cuts the outputs of the set-up, the dummy-row generator, the row,
the accumulator, the output stage and the two first-digit trees
(``ipk_mul_older_cut.ys``). A cut gives a free value in each copy. The miter
asserts that the inputs of every cut block are equal in both copies in every
cycle and assumes that its outputs are. While the inputs are equal, the real
block gives equal outputs in both copies, so the assumption is sound, and a
difference that reaches a cut block fails the assertion on its inputs. Flops
without reset start with the same value in both copies. A copy in which the
arbiter's choice of ``older`` is inverted (a real difference) fails the miter
in step 3, on the assertion about ``older``.

.. csv-table:: Runs of the mutant proofs (load average 20 to 30 on 8 cores)
   :header: "Target and task", "Result", "Time"
   :widths: 40, 36, 24

   "``make JOBS=1 mutant-proof-mul-older``, ``lemma`` (abc pdr)", "PASS", "97 s of process time"
   "the same, ``miter`` (k-induction, depth 1)", "PASS", "169 s of process time"
   "the same, ``miter_reach``", "PASS, older read after a zeroize in step 3", "172 s of process time"
   "``make mutant-proof-scalar-borrow``, ``miter`` (k-induction, depth 2)", "PASS", "217 s of process time"
   "the same, ``reach``", "PASS, word 1 of p in step 6", "48 s of process time"
   "``make JOBS=1 mutant-proof-scalar-borrow``, both tasks in turn", "PASS", "224 s of wall time"
   "``make JOBS=1 mutant-proof-random-abort``, both tasks in turn", "PASS", "5 s of wall time"
   "``make JOBS=2 mutant-proof-keys-stale``, miter and reach", "PASS", "28 s of CPU time"
   "``make JOBS=2 mutant-proof-alu-square``, miter and reach", "PASS", "64 s of CPU time"
   "``make JOBS=1 mutant-proof-scalar-stage``, miter (k-induction, depth 2) and ``reach``", "PASS, the stage words differ in step 2", "2 min 9 s of wall time and 97 s of process time for both"
   "``make JOBS=1 mutant-proof-chk-compare``, miter (k-induction, depth 1)", "PASS", "1 s of process time"
   "the same, ``reach``", "PASS, the two result bits differ under a close or flags in step 3", "1 s of process time"

The ``mutant-proof-scalar-borrow`` rows of the table ran on an RTL whose
scalar register had neither the masked preparation nor the two-cycle masked
pass. The miter holds the four flops of the masked preparation equal in both
copies, and with them it took 6 min 6 s of process time on the loaded
machine. It also holds the cross-term and verdict registers of the two-cycle
pass equal, and on that RTL ``make JOBS=1 mutant-proof-scalar-borrow`` passed
both tasks in 333 s (miter) and 343 s (reach, word 1 of p in step 6) of
process time, 33 min 49 s of wall time at a load average near 33.

Rows 5 and 10 are proved with miters because eqy, which partitioned the whole
unit and proved every partition by SAT although the two designs differ in one
line, took 879 s and 1,340 s of wall time on them.

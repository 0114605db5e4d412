Formal proof of key-independent control
=======================================

During a secret job the control of a core must depend only on the curve and
the operation. We prove this on a miter of two copies of the core that see the
same public inputs and their own secrets. An assertion compares the two
control traces in every cycle after reset. If any secret can steer a control,
address, write-enable or select signal, the solver finds two secrets and an
input sequence under which the copies differ.

Miter
-----

A copy (``ipk_keyind_core``) is ``ipk_core`` without its job controller
(``ipk_proto``) and curve ROM. It holds the real ``ipk_seq`` with the microcode
ROM, ``ipk_rf``, ``ipk_mul`` (set-up, row sequencing, dummy rows, output
stage), ``ipk_alu``, ``ipk_chk`` and the scalar register ``ipk_proto_scalar``.
The signals that ``ipk_proto`` would drive become inputs of the miter
(``ipk_keyind_miter``), split as follows.

.. csv-table:: Miter inputs
   :header: "Input", "Public or secret", "Note"
   :widths: 30, 14, 56

   "curve set-up bus (mode, moduli, seed, start)", "public", "same in both copies"
   "sequencer call, abort", "public", "every call has the secret flag set"
   "register reads and writes by the job controller", "public", "address, chunk and word enables"
   "register write data", "secret", "own value in each copy"
   "checks, failure and parity inputs of ipk_chk, zeroize", "public", ""
   "scalar loads (valid, bank, chunk, public flag), blinding start", "public", ""
   "scalar load data", "secret", "same in both copies only for a public load (cofactor)"
   "scalar load masks", "secret", "own value in each copy"
   "random words of the blinding preparation", "secret", "their valid is public"

The control trace of a copy (``control_t`` in ``ipk_keyind_pkg``) holds the
following.

* Sequencer: PC, call state, scalar mode, the four loop counters, the stack
  pointer, the register scoreboard, call ready, busy, done, fault, the scalar
  request and the curve mode.
* Register file: both read ports and both write ports (valid, address, chunk,
  word enables).
* Multiplier: set-up busy, request valid and ready, modulus select, plain
  flag, destination, chunk and last beat, response valid, destination, chunk
  and last beat, the secret flag, row issue and dummy row.
* ALU: set-up busy, request valid and ready, operation, modulus select, both
  destinations, chunk and last beat, response valid, destination, chunk and
  last beat, and the flag valid.
* Scalar register: random-word ready, blinding busy, slot count and parity
  error.

A payload field counts only while its valid is high. The multiplier's output
stage keeps the destination of its last result in a register without reset,
so the field differs between the copies after reset until the first result,
while no unit reads it.

The verdict of ``ipk_chk`` is left out. It depends on the data by design (a
point that is not on the curve must fail), and in ``ipk_core`` only the job
controller reads it. The share bits that ``ipk_seq`` hands to the ALU for
``SEL`` and ``SWAP`` are data, and so are all operand and result words.

Environment
-----------

Reset is asserted in the first cycle and released after it. Every write of the
curve mode sets ``words_p`` and ``words_n`` to 2, and every call has the secret
flag set, as every call of a secret job does. Two port rules of the job
controller hold as well:

* A cofactor load is a public load. ``ipk_proto`` sets the public flag for
  every step that is not the secret scalar, so a cofactor chunk is the same in
  both copies.
* No chunk is loaded while the blinding preparation runs.
  ``ipk_proto_scalar`` asserts this in simulation. Without the rule a secret
  load during the preparation would enter the h n that it forms in share 0,
  and through it the slot count.

All other inputs are free in every cycle, so the solver also tries aborts,
zeroizes, set-up writes, scalar loads and new calls at any time and in any
order.

Cut points
----------

The proof replaces data signals with cut points, which give a free value in
each copy and cycle. A cut value covers every value that the real signal can
take, and the two copies get theirs independently, so a cut can only add
behaviour. A path from data to control through a cut is still seen as a
difference, and the worst a needless cut can do is a false counterexample. No
signal of the control trace is cut.

.. csv-table:: Cut points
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
   "ipk_proto_scalar chunk reads of the blinding (blind_chunk, mask_chunk)", "the addend and the mask of a secret load"

The zero flags are the one data path into sequencer state. A secret call
clears them and faults on a branch that reads them, and the cut checks that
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
arbitrary state with equal traces can put different PCs or loop counters in
the two copies, and the traces then differ one cycle later. In a
key-independent design, though, the next control state of a copy is a function
of its control state, the public inputs and the cut values only. So the
equality of every control flop with its twin in the other copy is an inductive
invariant, and we assert it next to the trace. These assertions make the
property stronger, never weaker, and they are proved like the trace
assertion.

.. csv-table:: Flops that are equal in both copies
   :header: "Unit", "Flops"
   :widths: 20, 80

   "ipk_seq", "call state, PC, loop counters, return stack and stack pointer with all their parity bits, issue register and its valid, beat count, settle flag, scoreboard, fault, done, and in the operand stage its valid, the compare wait and the zero-flag parity check"
   "ipk_mul", "out-of-reset flag, receive state, context order, first-word pipe valids and contexts, drain valid, both contexts' state, beat, digit and chunk counters, drain and first-ready flags, row stage valids, output stage state and slot valids, set-up mode, step, busy and fold table"
   "ipk_alu", "input chunk count, the output sequencer (remaining beats, chunk, chunk count, second and square flags, both destinations), flag valid, set-up mode, decode and configured flags and chunk counts"
   "ipk_chk", "curve mode"
   "ipk_proto_scalar", "control state and its parity, inversion exponents with their word parity and borrows, the order carry and bit length of the preparation, the cofactor"

Payload flops without reset are equal only while their valid says they hold
something.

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

The following flops hold data and are not compared. The zero flags of
``ipk_seq`` follow host writes of secret values (only their parity check is
compared). Share 0 outside the preparation, the blinding words, the load carry
and the share bits and pair bits of the scalar response hold secrets. The
scalar response is one cycle behind the request, and the proof runs two steps
of induction, so its public windows of the exponents are equal through the
request that made them.

Two facts about a single copy complete the invariant. A running call has its
secret flag set, so a branch on a zero flag always faults. An instruction with
a window operand is a ``MUL`` (``scripts/ucasm`` refuses a window on any other
instruction), so the pair bits of a pair-mode scalar, which are secret in a
secret call, can reach an address only through the window check, which faults
in a secret call.

If a data flop could steer a control flop, the induction step fails, and its
counterexample shows the path. Both failures we met while writing the
invariant were states that cannot be reached: an output stage sending from a
result slot that was not valid, and an issue register holding a non-``MUL``
instruction with a window bit, whose b address (taken with the pair bits)
stayed in the operand stage. The slot condition and the window fact above
remove them. Neither was a path from data to control.

Proof and reach check
---------------------

``make formal-keyind`` runs two SymbiYosys tasks in parallel. Each elaborates
the miter, places the cut points with ``keyind_cut.ys`` and runs its engine.

* ``prove`` is k-induction with smtbmc and Bitwuzla, two steps deep. The base
  case checks every assertion in the first two cycles from reset, and the
  induction step shows that two cycles in which they all hold are always
  followed by a third. Together they cover every depth, so a pass is an
  unbounded proof and every slot of every ladder is covered, the prime ladder
  included. The scalar response is registered, and with two steps its request
  lies inside the induction window. We have not tried a single step.
* ``reach`` is a cover task with smtbmc and Yices to a depth of 100. It must
  reach the first masked select of ``RtLadderBinary`` in the miter, which shows
  that the assumptions leave the ladder reachable and the proof is not vacuous.

The reach task runs one fixed job (``KEYIND_FIXED_JOB``). A two-word binary
curve is set up in the first two cycles after reset, the ladder is called in
the third, and every other valid stays low. These assumptions only remove
behaviour, so a select reached there is reachable in the full miter as well.
Every select of a ladder follows a product, and the multiplier takes no
product until its 64-cycle set-up after the start of the curve has finished,
so the first select comes late, in cycle 70 after reset. On the full miter,
with the shifts still mapped to multiplexers, the cover search had reached
only step 34 after 20 minutes.

A time-out, an unknown result or an unreached cover fails the target.

Results
-------

These figures come from one run of each make target on the RTL of 8213d6e,
on the shared machine with a load average between 8 and 22 on 8 cores. The
``prove`` and ``reach`` tasks ran in parallel, each with its own elaboration.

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

So the proof itself decides in about eight minutes, and the reach check is
what makes the target long. Its cover search slows from a few seconds a step
to about 45 seconds a step near step 70.

We also tried engines on the way there, on the same miter with the shifts
mapped to bit-level multiplexers as before. The prove task took 10 min 48 s
with Yices and 3 min 32 s with Bitwuzla. Leaving the shifts at word level
halved the time per step of the cover search. In an earlier run, on the trace
assertion alone before the invariant was written, ABC's PDR timed out at
1,200 seconds in frame 2.

Simulation
----------

``make formal-keyind-sim`` runs the same assertions as concurrent SVA in
Verilator, the trace and the whole invariant, on the real register file and
multiplier with no cut. The testbench sets up random two-word prime and binary
fields, fills every register with its own random data in each copy, blinds
and loads the scalar with new random words and masks in each copy, and calls
the secret routines (``RtLadderPrime``, ``RtAffineP``, ``RtSignR`` and
``RtSignS``, or ``RtLadderBinary`` and ``RtYRecovery``) with a few slots
each. A call passes when it ends without a fault, issued multiplier rows where
the routine has products, and the traces never differed. The run ends with 24
calls passed and none failed.

Planted leak
------------

``make formal-keyind-planted`` applies the deliberate test bug of the
side-channel test (``dv/sca/planted_leak.patch``, a secret ``SEL`` that reads
the register picked by the key bit) to a copy of the tree and runs the
``leak`` task there. It is a bounded check of the same assertions with smtbmc
and Bitwuzla, on the fixed job of the reach check, from step 68 to step 76. In
the reach trace the select is issued in step 67 and sits in the operand stage
in step 68, so the planted bug changes a read address or the operand stage by
step 68. The multiplier takes the product
before it only after its set-up, so no select can come much earlier, and
each check of an earlier step costs minutes. The target passes when the check
fails with a counterexample trace. The task used Yices until the run in the table
above, and the target has not been run to its verdict with Bitwuzla yet.

Limits
------

The job controller is outside the miter, so staging, key-slot requests, the
entropy port of the core and the order of calls within a job are not proved
here. The simulation tests of the control trace cover them (see the test
plan).

Mutant equivalence proofs
-------------------------

A mutant that no test kills is either a gap in the tests or a fault that
cannot change what the block does. For the second kind, ``make mutant-proofs``
proves the equivalence with a tool, and ``make mutants`` runs those proofs
before the mutant runs. Each proof rebuilds its mutant from the row of
``dv/mutants.tsv`` with ``formal/mutants/mutate``, so a proof fails when its
row no longer matches the RTL.

.. csv-table:: Mutant proofs
   :header: "Row", "Target", "Method"
   :widths: 8, 32, 60

   "5", "``mutant-proof-keys-stale``", "eqy on ``ipk_keys``, key RAM a black box in both designs"
   "10", "``mutant-proof-alu-square``", "eqy on ``ipk_alu``, squarer a black box in both designs"
   "15", "``mutant-proof-mul-older``", "SymbiYosys lemma on the original ``ipk_mul``, then a miter of original and mutant"
   "22", "``mutant-proof-scalar-borrow``", "SymbiYosys miter of ``ipk_proto_scalar`` behind the real ``ipk_proto_setup``"
   "32", "``mutant-proof-random-abort``", "SymbiYosys miter of ``ipk_proto_random``"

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
the same netlist there.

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
only when it was written after the last zeroize. The ``miter`` task takes that
lemma as an assumption on the original copy. Because the lemma holds in every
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

   "``make JOBS=2 mutant-proof-mul-older``, ``lemma`` (abc pdr)", "PASS", "109 s of process time"
   "the same, ``miter`` (k-induction, depth 1)", "PASS", "192 s of process time"
   "the same, ``miter_reach``", "PASS, older read after a zeroize in step 3", "115 s of process time"
   "``make mutant-proof-scalar-borrow``, ``miter`` (k-induction, depth 2)", "PASS", "217 s of process time"
   "the same, ``reach``", "PASS, word 1 of p in step 6", "48 s of process time"
   "``make JOBS=1 mutant-proof-scalar-borrow``, both tasks in turn", "PASS", "224 s of wall time"
   "``make JOBS=1 mutant-proof-random-abort``, both tasks in turn", "PASS", "5 s of wall time"
   "``make JOBS=1 mutant-proof-keys-stale``", "PASS, 1,233 partitions", "879 s of wall time"
   "``make JOBS=1 mutant-proof-alu-square``", "PASS", "1,340 s of wall time"

The two eqy proofs run one small SAT job per partition, and on the loaded
machine they took far longer than the SymbiYosys miters. Their CPU time was
not measured.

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
flag set, as every call of a secret job does. All other inputs are free in
every cycle, so the solver also tries aborts, zeroizes, set-up writes, scalar
loads and new calls at any time and in any order.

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

After the cuts, ``keyind_cut.ys`` keeps only the input cone of the assertion,
the assumptions and the covers, and maps the microcode ROM to logic. The
front end turns a variable part select into a shift by a 34-bit signed
amount, so the script maps these shifts itself and removes their out-of-range
x inputs as synthesis does. Any x left after that becomes 0, as the
synthesis script of the reference flow does (``setundef -zero``). Such an x
is a constant of the netlist, so it must be the same in both copies, and a
free value per copy would only give the solver two different netlists to
compare.

Proof and reach check
---------------------

``make formal-keyind`` elaborates the miter and places the cut points with
Yosys, then runs two SymbiYosys tasks on the result, each with a time-out of
1,200 seconds.

* ``prove`` runs ABC's PDR engine. A pass is an unbounded proof: the
  assertion holds in every reachable state of the miter, at any depth after
  reset, so every slot of every ladder is covered, not only the first.
* ``reach`` is a cover task with smtbmc and Yices to a depth of 64. It must
  reach the first masked select of ``RtLadderBinary`` and its third select,
  which starts the second slot, so a whole binary ladder slot lies inside the
  explored depth. The simulation below gives the first binary slot about 50
  cycles after the call. A prime slot takes several hundred cycles and has no cover
  here.

A time-out or an unknown result fails the target.

Results
-------

These figures come from one run of each target's steps on a copy of the
committed tree, on the shared machine with a load average near 40 on 8 cores.
Neither task decides yet, so ``make formal-keyind`` and
``make formal-keyind-planted`` both fail (dv/known_issues.txt).

.. csv-table:: Run of the proof, the reach check and the planted leak
   :header: "Step", "Result"
   :widths: 40, 60

   "Yosys, ``keyind_cut.ys``", "4 minutes"
   "SymbiYosys model and AIG", "5 minutes, 11,558 inputs, 6,432 flops, 198,690 AND nodes"
   "``prove`` (PDR)", "time-out at 1,200 seconds, PDR in frame 2"
   "``reach`` (smtbmc, Yices)", "time-out at 1,200 seconds at step 30 of 64, no cover reached"
   "``prove`` on the planted leak", "time-out at 1,200 seconds, PDR in frame 2"

To see how deep a bounded proof would get, we also ran ABC's ``bmc3`` by
hand on the AIG that SymbiYosys wrote. It had checked step 4 after 72
seconds, step 5 after 270 and step 6 after 762 seconds, with no
counterexample in the proof or in the planted copy, so a
bounded proof to the end of the first binary slot (about 55 cycles after
reset) is out of reach as well. The cost is in the unsatisfiable steps, since
the cover search gets much deeper in the same time. A run on a copy with the
sequencer's zero tests tied to 0 was just as slow, so the zero flags are not
the cause. We have not found it yet.

Simulation
----------

``make formal-keyind-sim`` runs the same assertion as concurrent SVA in
Verilator, on the real register file and multiplier with no cut. The
testbench sets up random two-word prime and binary fields, fills every
register with its own random data in each copy, blinds and loads the scalar
with new random words and masks in each copy, and calls the secret routines
(``RtLadderPrime``, ``RtAffineP``, ``RtSignR`` and ``RtSignS``, or
``RtLadderBinary`` and ``RtYRecovery``) with a few slots each. A call passes
when it ends without a fault, issued multiplier rows where the routine has
products, and the traces never differed. The run ends with 24 calls passed and
none failed.

Planted leak
------------

``make formal-keyind-planted`` applies the deliberate test bug of the
side-channel test (``dv/sca/planted_leak.patch``, a secret ``SEL`` that reads
the register picked by the key bit) to a copy of the tree and runs the
``prove`` task there. The target passes when the proof fails with a
counterexample trace.

Limits
------

The job controller is outside the miter, so staging, key-slot requests, the
entropy port of the core and the order of calls within a job are not proved
here. The simulation tests of the control trace cover them (see the test
plan).

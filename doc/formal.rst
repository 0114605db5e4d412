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
every cycle, so the solver also tries aborts, zeroizes, set-up writes and new
calls at any time.

Cut points
----------

The proof replaces the outputs of the wide data paths with cut points, which
give a free value in each copy and cycle. A cut value can only differ more
between the copies than the real one, so a path from data to control through
a cut is still seen, and no control signal is cut.

.. csv-table:: Cut points
   :header: "Signal", "Reason"
   :widths: 40, 60

   "ipk_rf read data", "operand data only, and 32 registers of 576 bits in each copy"
   "ipk_mul row sum, carry and lookahead word", "the 64 x 256 row multiplier, data only"
   "ipk_mul accumulator outputs (sum, carry, carry in, reduction digit, high words)", "carry-save data of both contexts"
   "ipk_alu squarer output", "the binary squaring and its folds, data only"

The row's valid and tag pipeline, the row sequencing of both contexts, the
output stage and the ALU's adders and compare stay as they are.

Depth and run time
------------------

``make formal`` first elaborates the miter and places the cut points with
Yosys (``formal/keyind/keyind_cut.ys``). SymbiYosys then runs two tasks side by
side on the result, each with a time-out of 420 seconds.

* ``prove`` is the bounded proof with smtbmc and Bitwuzla, to a depth of 24
  cycles after reset.
* ``reach`` is a cover task that must reach, within the same depth, a masked
  select (``SEL``) of the first slot of ``RtLadderBinary`` going to the ALU.
  It shows that the depth gets past the set-up, the call and the prologue of
  the ladder into the slot.

A time-out or an unknown result fails the target. In the simulation below, the
first slot of a two-word binary ladder ends 51 cycles after the call and a slot
takes about 42 cycles, so a whole slot would need a depth of about 55. A prime
ladder slot takes several hundred cycles.

The depth of 24 is not yet decided. On a shared machine with a load average
near 30 on 8 cores, the elaboration took about 2 minutes, the two tasks timed
out after 7 minutes (``make formal-keyind``, 9 minutes 19 seconds in all), and
the proof had checked steps 0 to 5 with no counterexample. The target fails
and is listed in dv/known_issues.txt.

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
the register picked by the key bit) to a copy of the tree and runs the proof
there. The target passes when the proof fails. On the loaded machine it timed
out in the same way as the proof itself, at step 6 of 24, so the proof has not
yet shown that it can fail (listed in dv/known_issues.txt).

Limits
------

The job controller is outside the miter, so staging, key-slot requests, the
entropy port of the core and the order of calls within a job are not proved
here. The simulation tests of the control trace cover them (see the test
plan).

Test plan
=========

Every test runs under ``make test`` in Verilator with assertions on, from a
random initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``)
and on fixed seeds. Each test checks its own results and ends with a line
"N passed, N failed". Expected values come from OpenSSL libcrypto or from our
own C++ bignum and polynomial code written from the math, never from the RTL.
Curve parameters are read from OpenSSL's built-in curves at run time.

The top-level tests drive ``ipk_top`` from a C++ harness. It is the register
driver on the AXI4-Lite port, a memory model on the AXI4 port and an entropy
source, and it records the activity trace (per-cycle Hamming distance of every
register and the set of registers written) and the control trace. The memory
model adds random latency and backpressure on every channel, reorders
responses across IDs, injects SLVERR and DECERR at chosen ranges, and checks
the rules of the memory port in doc/interface.rst. The transaction-level model
in dv/model predicts each job's status, result, completion record, ring
pointers and interrupt status from doc/interface.rst. Where the interface
leaves an order free, the model accepts every allowed order.

The State column says whether a test exists in the repository ("exists") or is
planned only ("plan"). The list is updated as tests land.

Unit tests
----------

.. csv-table:: Unit tests
   :header: "Test", "Drives", "Checks", "Cover points", "State"
   :widths: 16, 28, 32, 24, 7

   "test-fifo", "ipk_fifo with random push and pop, reset in mid-traffic", "Order and contents against a queue model, flags", "full, empty, push and pop at full, reset with data", "exists"
   "test-rf", "ipk_rf with random traffic on both read and both write ports, zeroize", "Every read against a word model, one-cycle read latency, zeroize", "both ports writing one element, word enables, zeroize under traffic", "exists"
   "test-seq", "ipk_seq with model units, routines on OpenSSL curves, parity fault injection", "Routine results against OpenSSL, scoreboard stalls, call and return, fault stops issue, issue trace identical for two scalar share values", "each routine, each stall cause, fault in PC, stack and counters", "exists"
   "test-seq-ucode", "The microcode assembler on the committed sources", "The committed microcode ROM equals the assembler output", "every source file", "exists"
   "test-model", "The reference model alone", "Model predictions against OpenSSL for signatures valid and tampered, the sum-at-infinity constructions, range and point cases, point multiplication", "each status the model can predict", "exists"
   "test-regs", "The register header compiled with gcc -Wall -Werror, the package and the staging localparams", "Every offset, field mask and reset value of include/ipk_regs.h, the descriptor and completion layouts, and the opcode, curve and status codes of the header and of ipk_pkg, against the tables of doc/interface.rst and doc/staging.rst", "every table row", "exists"
   "test-host-regs", "Register block alone, AW before W and W before AW, backpressure on B and R", "Reset value and access type of every register, masks, SIZE and WEIGHT clamps, W1C, unmapped reads, writes to read-only registers, partial strobes ignored, writes ignored while a ring is enabled, busy, aborting or resetting, an access in the first cycle after reset", "every register, every access type, each ignore rule", "plan"
   "test-dma", "ipk_dma against a memory model with random latency", "INCR size 3, at most 16 beats, no 4 KiB crossing, at most eight reads outstanding, data order per command, SLVERR and DECERR marking, every beat drained after an error, bounds refusal before any address, reset in mid-traffic", "8 reads outstanding, 4 KiB split, error on first and last beat, refusal at both window edges", "plan"
   "test-keys", "ipk_keys with writer, reader and zeroize requests", "Owner check before PENDING with the slot unchanged on refusal, PENDING ordering, generation check on a zeroize during a read, no grant during a sweep, zeroize merge, reset and an access in the first cycle after reset", "zeroize in every word of a read, zeroize during reset sweep, writer fail wipe", "plan"
   "test-rng", "ipk_rng with random entropy gaps and health failures", "Buffer discarded on failure, ENT_FAIL clears only after refill, nonces in [1, n - 1] for each ROM curve's n, round-robin service of four cores, backpressure on the entropy port", "failure with full buffer, failure during a draw, rejection of a candidate", "plan"
   "test-mul-prime", "ipk_mul, random and directed products mod p and mod n, 2 to 9 words, plain mode", "Products against OpenSSL BIGNUM", "each word count, operands 0, 1, p - 1, both moduli", "plan"
   "test-mul-binary", "ipk_mul, binary products on B-233, B-283 and the polynomials of sect131r1, sect193r1, sect239k1 and sect571r1, x^232 times x^232 on B-233", "Products against our own polynomial code and OpenSSL BN_GF2m_mod_mul", "each polynomial, each digit dependency", "plan"
   "test-mul-binary-mont", "ipk_mul in FieldBinaryMont on x^233 + x^159 + 1 and other polynomials outside the fast-path rule", "Carry-less Montgomery products against our own polynomial code", "trinomial and pentanomial", "plan"
   "test-mul-throughput", "ipk_mul with two interleaved product streams, secret mode", "One four-word product every eight cycles, a row issued in every cycle of secret mode, dummy rows never reach a result", "prime and binary interleave, secret on and off", "plan"
   "test-alu-prime", "ipk_alu, modular add, subtract, double and compare mod p and mod n at 1 to 3 chunks", "Results against OpenSSL BIGNUM", "edge operands, sums exactly p, each word count", "plan"
   "test-alu-binary", "ipk_alu, XOR and squaring in GF(2^m)", "Results against OpenSSL BN_GF2m_mod_sqr and our own polynomial code", "each ROM polynomial, sect571r1 squaring", "plan"
   "test-alu-masked", "ipk_alu, masked select and swap from two shares", "Results, and identical timing and control for both select values", "all four share pairs", "plan"
   "test-alu-zeroize", "ipk_alu zeroize after a job", "No state left after zeroize", "zeroize during an operation", "plan"
   "test-curve-rom", "The curve ROM generator", "Committed ROM equals a fresh generation from OpenSSL, derived constants checked independently", "each ROM curve, each item", "plan"
   "test-sched", "ipk_sched with ipk_dma and ipk_keys and a model of four cores with random run times", "Priority and weights, window refusal before any access, SLVERR on operand read and result write, failing completion write, abort in every job state, ring reset, KEY_GEN then ECDSA_SIGN on one slot, reset in mid-traffic", "each bank state at abort, each ring state, every status the scheduler sets", "plan"
   "test-core-verify", "One core through its staging port, P-256 and P-224 verifications", "Status against OpenSSL for valid and tampered signatures, range and point checks, sum at infinity, cycles of one P-256 verification", "each check step failing", "plan"
   "test-core-b233-slot", "One core running a B-233 point multiplication", "Every ladder slot takes 48 cycles and the multiplier issues a row in each cycle of the scalar phase", "first, middle and last slot", "plan"
   "test-core-sign-mask", "One core signing with a known key, a monitor on the multiplier operands", "No product takes d unmasked, and no product pairs r with d unmasked, and the signature verifies in OpenSSL", "slot key and memory key", "plan"
   "test-core-fault", "One core with parity faults forced in sequencer and controller state", "FAULT, no result in the result area, core state cleared", "fault in each protected register", "plan"

Top-level tests
---------------

.. csv-table:: Top-level tests
   :header: "Test", "Drives", "Checks", "Cover points", "State"
   :widths: 16, 28, 32, 24, 7

   "test-top-verify", "P-256 and P-224 verifications of OpenSSL signatures, valid and with e, r, s or Q altered, digests shorter and longer than n", "OK or SIG_INVALID as OpenSSL decides, records against the model", "each curve, digest shorter, equal, longer", "plan"
   "test-top-verify-ranges", "r and s at 0, 1, n - 1 and n, Q off the curve, a coordinate of p or more, the all-zero point, binary x = 0", "SIG_INVALID or POINT_INVALID per the check order", "each value on each ROM curve", "plan"
   "test-top-sum-infinity", "Q = G, e = 1, r = n - 1, s = 1 on P-256 and the matching B-233 construction", "SIG_INVALID, in agreement with OpenSSL", "prime and binary", "plan"
   "test-top-joint-doubling", "Verifications where the joint addition meets equal points (Q = G and chosen u1, u2)", "Status against OpenSSL", "doubling inside the addition on prime and binary curves", "plan"
   "test-top-verify-cofactor", "OpenSSL-signed verifications on loaded sect233k1, secp128r2 and c2pnb208w1, accepted and tampered", "Status against OpenSSL", "x(R) = r + j n for each j", "plan"
   "test-top-sign", "ECDSA_SIGN on every ROM curve with slot and memory keys, and on loaded curves with memory keys", "Every signature passes OpenSSL verification", "each curve, each key source, redrawn nonce", "plan"
   "test-top-ecdh", "ECDH on every ROM curve with slot and memory keys, and on loaded curves", "Shared x against OpenSSL ECDH", "each curve, each key source", "plan"
   "test-top-kp", "POINT_MUL with k at 1, n - 1, n, 0, random values and values with long runs of leading zeros", "kP against OpenSSL, SCALAR_INVALID for 0 and n", "each edge scalar on each ROM curve", "plan"
   "test-top-kp-thesis", "POINT_MUL with k = 0x2cc on B-233 (SCA Resistant Implementation of the Montgomery kP-Algorithm, section 4.3.1)", "kP against OpenSSL", "small key", "plan"
   "test-top-kp-cofactor", "POINT_MUL and ECDH on B-233 and B-283 points with an order-two component over many seeds, and the point with x = 0", "Results against OpenSSL, POINT_INVALID for x = 0", "both cofactor curves", "plan"
   "test-top-keygen-sign", "KEY_GEN to a slot and ECDSA_SIGN with that slot back to back in one ring", "The signature verifies in OpenSSL against the returned Q", "sign fetched while the slot is PENDING", "plan"
   "test-top-key-policy", "Slot use with wrong owner, usage or curve, KEY_GEN and KEY_LOAD on a loaded curve, KEY_IN_SLOT with a loaded curve, a KEY_LOAD from context 2 on a slot of context 1", "KEY_POLICY, slot metadata and a later signature of context 1 unchanged", "each refusal cause", "plan"
   "test-top-key-sweep", "KEY_LOAD in the first cycles after reset, zeroize during a slot read, zeroize with a signing job staged", "The loaded key survives the sweep, KEY_POLICY for the others, no signature or shared secret released", "zeroize against each job state", "plan"
   "test-top-loaded-curves", "Loaded prime curves of 2 to 9 words, binary trinomials and pentanomials on both reduction paths, tables breaking each acceptance rule", "Results against OpenSSL, CURVE_INVALID for each broken rule", "each rule, fast path and FieldBinaryMont", "plan"
   "test-top-curve-switch", "Back-to-back jobs on one core alternating ROM and loaded curves of both field types", "Every result against OpenSSL", "each pair of field types", "plan"
   "test-top-result-order", "A nine-word signature with s outside the window, SLVERR on the second result burst, abort between result bursts, a failing KEY_GEN, a failing completion write", "BOUNDS with nothing written, BUS_ERROR, OK after abort, slot left empty, ring error with interrupt", "each case", "plan"
   "test-top-bounds-bus", "Every range of every operation outside the window, SLVERR and DECERR on descriptor, curve header, table body, operand, result and completion accesses", "Status, ERR_INFO capture, nothing written outside the window, ring error cause", "each range, each access kind", "plan"
   "test-top-abort", "RING_CTRL.ABORT under traffic with jobs waiting, staged, running and writing results", "ABORTED or the job's own status, one record each, RING_HEAD unchanged, ENABLE cleared, untouched descriptors run after re-enable", "abort in each job state", "plan"
   "test-top-ring-reset", "RING_CTRL.RESET under traffic and from the error state", "No record for discarded jobs, pointers 0, PHASE 1 on the next pass, other rings unaffected", "reset with each job state present", "plan"
   "test-top-reset", "rst_ni in mid-traffic at random cycles, an access in the first cycle after release", "No port accepts a transfer during reset, no manager valid, reset values read at once, key jobs wait for the sweep, later traffic against the model", "reset during fetch, staging, run, result write and completion write", "plan"
   "test-top-entropy-fail", "ent_health_fail_i raised during secret jobs and verifications", "ENTROPY_FAIL for secret jobs, verification unaffected, ENT_FAIL clears after refill and secret jobs then pass", "failure before, during and after the scalar phase", "plan"
   "test-top-irq", "Completions with IRQ_ENABLE masks, W1C clears, a clear in the same cycle as a completion", "irq_o follows IRQ_STATUS and IRQ_ENABLE, set wins over clear", "each ring, race cycle", "plan"
   "test-top-arbitration", "Rings of several priorities and weights, all kept full", "Strict priority, fetch shares per weight", "each priority level, weights 1 and 15", "plan"
   "test-top-random-mix", "Random operations over 16 rings and two contexts with four cores busy, backpressure on every channel", "Every record, result, pointer and interrupt against the model", "every opcode with every curve, completion out of ring order", "plan"
   "test-top-no-key-leak", "Key generation, key load and signing traffic with known or returned keys", "No 64-bit word of any private key, and no 32-bit window of one, on any register read data or DMA write beat", "slot and memory keys", "plan"
   "test-top-verify-cycles", "P-256 verifications from two contexts keeping four cores busy", "Cycles per job from its first descriptor read to the write response of its completion record, at most 80,000", "worst job over the run", "plan"
   "test-top-const-time", "Secret jobs on each ROM curve with different scalars and points and the same entropy words", "Core time identical for every scalar and point of one operation and curve", "each secret operation on each ROM curve", "plan"
   "test-top-ladder-length", "Point multiplications on each ROM curve", "The ladder runs bitlen(h n) + 64 rw slots, counted from the control trace (448, 416, 426 and 539 for P-256, P-224, B-233 and B-283)", "each ROM curve", "plan"
   "test-top-trace-hash", "Each secret operation on each ROM curve with 64 random scalars and fixed entropy", "Control-trace hashes equal across the 64 scalars", "each secret operation on each ROM curve", "plan"
   "test-top-dom", "Point multiplications on B-233, B-283, P-224 and P-256 with random scalars, activity trace recorded", "Difference-of-means test over the ladder slots, no key candidate at 85% correctness or more", "each ROM curve", "plan"

Side-channel checks
-------------------

The control trace of a cycle is the set of control, address, write-enable and
select signals of every core, that is everything but data. test-top-trace-hash
hashes the trace of a whole secret job and repeats the job with 64 random
scalars. The entropy model returns the same words each time, so any difference
between hashes comes from the scalar, and one difference fails the test.

test-top-dom runs the difference-of-means test of SCA Resistant Implementation
of the Montgomery kP-Algorithm, section 4.2, on the simulated activity trace in
place of a power trace. The trace is cut into ladder slots, each point of the
mean slot classifies every slot as a key bit, and each resulting key candidate
is compared with the scalar the ladder actually processed (the blinded
scalar). A candidate of 85% correctness or more on any of the four ROM curves
fails the test.

test-top-no-key-leak compares every register read and every DMA write beat
with every private key the test created or loaded. Keys made by KEY_GEN are not
known to the harness, so the test repeats its key generations with KEY_LOAD of
keys it chose.

The same property is proved on a two-copy miter of one core at two-word fields
(``make formal``, plan). The two copies get the same public inputs and
different scalars, and the proof shows that the control outputs stay equal up
to a stated depth.

Cycle targets
-------------

.. csv-table:: Targets and the tests that measure them
   :header: "Target", "Figure", "Measured by", "State"
   :widths: 36, 20, 20, 7

   "P-256 verification per job, DMA included, two contexts, four cores busy", "80,000 cycles at most", "test-top-verify-cycles", "plan"
   "B-233 ladder slot with the multiplier busy in every cycle", "48 cycles", "test-core-b233-slot", "plan"
   "Secret-scalar operation time independent of scalar and point", "one count per operation and curve", "test-top-const-time", "plan"
   "Difference-of-means key candidates, B-233, B-283, P-224, P-256", "below 85% correctness", "test-top-dom", "plan"

At 80 MHz the first target gives 4,000 P-256 verifications per second from
four cores. A missed target is a failing check and goes into
dv/known_issues.txt with its measured figure.

Corner cases
------------

.. csv-table:: Corner cases of the requirements
   :header: "Case", "Tests"
   :widths: 40, 40

   "Scalars 1, n - 1 and n, long runs of leading zeros", "test-top-kp, test-top-const-time"
   "Intermediate doubling inside the joint addition", "test-top-joint-doubling"
   "Sum at infinity in verification", "test-top-sum-infinity"
   "Entropy health failure mid-job", "test-top-entropy-fail, test-rng"
   "Curve change between back-to-back jobs on one core", "test-top-curve-switch"
   "Abort under traffic", "test-top-abort, test-sched"
   "Reset under traffic and an access in the first cycle after reset", "test-top-reset, test-host-regs, test-keys, test-dma, test-fifo"
   "Backpressure on every channel", "test-top-random-mix, test-dma, test-host-regs"
   "Small key 0x2cc on B-233", "test-top-kp-thesis"
   "Every row of the design review", "doc/design_review.rst names the test for each row"

Coverage and mutants
--------------------

``make mutants`` applies the one-line faults of the mutant table to copies of
the RTL and runs each against the test named in its row. A unit's mutants join
CI once its own tests pass. ``make coverage`` is planned. It will collect line
and branch coverage over the unit and top-level tests with a goal of 90%, give
a reason for every exclusion, and report the cover points of the tables above.

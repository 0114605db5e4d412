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
pointers and interrupt status from doc/interface.rst. It decides a verification
itself, with the range checks, the joint sum u1 G + u2 Q from OpenSSL's point
arithmetic, the rule for a sum at infinity and the compare of x mod n with r.
The tests test-model, test-top-sum-infinity, test-top-verify-cofactor,
test-top-loaded-curves, test-top-loaded-wide and test-top-loaded-wide-nine also
check that this verdict equals OpenSSL's ECDSA_do_verify. Where the interface leaves an order free, the
model accepts every allowed order. The harness also checks that no port is
active while the block is in reset.

The State column gives one of three states. "passes" means the test is in
``make test``, or in ``make signoff`` for the tests of `Where the tests run`_,
and passes. "fails, known issue" means it is in ``make test``,
fails, and is listed with its reason in dv/known_issues.txt. "plan" means the
test does not exist yet. The states below are those of the last full run of
``make test``.

A failing check prints a line "FAIL name (figures)", and its name is the text
ahead of the parentheses. The known-issue line of a failing test gives the
names of the checks that fail in it, in double quotes, for example
``test-seq-b233-slot "bladder routine within 48 cycles a slot"``. The summary
of ``make test`` and ``make signoff`` reports such a test KNOWN only when its
log ends with the line "N passed, N failed", has one FAIL line for each failure
that line counts, and the checks that fail are exactly those listed. Any other
failing check, a test that did not build, and a missing or cut-off log are
reported as FAIL, so the other checks of a listed test keep their weight.

Unit tests
----------

.. csv-table:: Unit tests
   :header: "Test", "Drives", "Checks", "Cover points", "State"
   :widths: 16, 28, 32, 24, 7

   "test-fifo", "ipk_fifo of depth 5 with random push, pop and clear, reset in mid-traffic", "Count, flags and head data against a queue model in every cycle, empty during reset", "full, empty, clear, reset with data", "passes"
   "test-rf", "ipk_rf with every input through a flop, random traffic on both read and both write ports, zeroize and reset", "Every read against a word model, one-cycle read latency, the old value on a read in the writing cycle, word enables, zeroize", "word enables one at a time, zeroize and reset under traffic, a request in the first cycle after reset", "passes"
   "test-seq", "ipk_seq with model units, routines on OpenSSL prime curves (P-224 to P-521, secp256k1, brainpoolP256r1) and binary curves (sect163r2, B-233, sect233k1, B-283, sect571r1), parity fault injection", "Routine results against OpenSSL, scoreboard stalls, an independent operand hazard monitor, fault stops every unit request, equal control traces for secret runs with new shares, keys and data, a secret call of a routine that branches on public bits faults, abort in the middle of a call", "each routine, five fault targets, secret flag held exactly in secret calls", "passes"
   "test-seq-units", "The test-seq testbench on the real ipk_rf, ipk_mul and ipk_alu, with a shorter list of routines on P-256, P-384, P-521, secp256k1, sect163r2, B-233 and B-283", "Routine results against OpenSSL, every unit result against the testbench's own arithmetic, equal control traces of secret calls, fault injection, abort in the middle of a call, routine lengths printed", "prime and binary ladders, inversions, joint multiplication, y-recovery", "passes"
   "test-seq-ucode", "The microcode assembler on the committed sources", "The committed microcode ROM equals the assembler output", "every source file", "passes"
   "test-seq-b233-slot", "RtLadderBinary on B-233 in secret mode on the real ipk_rf, ipk_mul and ipk_alu, with a slot monitor on the sequencer's loop counter", "Result against OpenSSL, every ladder slot at most 48 cycles, the routine within 48 cycles a slot, a multiplier row issued in every cycle of the ladder", "every slot of one ladder", "fails, known issue"
   "test-model", "The reference model alone", "Model predictions against OpenSSL and against affine arithmetic written in the test, for signatures valid and tampered, the sum-at-infinity constructions, range and point cases and point multiplication, and the job rules (layouts, check order, bounds, bus errors, key slots)", "each status the model can predict", "passes"
   "test-regs", "The register header compiled with gcc -Wall -Werror, the package and the staging localparams", "Every offset, field mask and reset value of include/ipk_regs.h, the descriptor and completion layouts, and the opcode, curve and status codes of the header and of ipk_pkg, against the tables of doc/interface.rst and doc/staging.rst", "every table row", "passes"
   "test-host-regs", "ipk_host alone, with random AW and W order and long backpressure on B and R", "Reset value of every register of every ring and context, random full writes with masks and clamps, partial strobes, read-only and unmapped accesses, W1C, interrupt masking, error capture and re-arm, key commands, the configuration lock, abort and ring reset handling, the response of a ring reset held one cycle past a pending result or record write of 1 to 12 cycles, reset in the middle of a write, an access in the first cycle after reset", "every register, every access type, a completion in the clearing cycle", "passes"
   "test-dma", "ipk_dma against an AXI memory model with random ready, valid and latency on every channel, read data of different IDs out of order and interleaved, SLVERR and DECERR on fixed lines", "Bursts and data against the testbench's own model of the window and split rules, INCR size 3, at most 16 beats, no 4 KiB crossing, at most eight reads outstanding, error and bounds marking, every handshake low in reset", "both window edges, empty windows, address wrap past 2^40, misaligned and zero-length commands, a window shrinking under a read and a write, eight reads outstanding, errors on the first and last beat, reset in mid-traffic with commands in the first cycle after it", "passes"
   "test-keys", "ipk_keys with directed sequences, then four random core agents, the scheduler and random zeroizes for 50,000 cycles", "Every answer, grant and the whole metadata view in every cycle against a model of the slot rules, no key data without an answer", "requests in the first cycle after reset waiting for the sweep, refusal of another context with the slot unchanged, reads and writes of a pending slot, the unused op code refused, scheduler wipes of failed and committed writers, a zeroize before each of the nine words of a read, zeroize merged into the sweep, reset in mid-traffic", "passes"
   "test-rng", "ipk_rng with numbered source words, random entropy gaps, health failures of 1 to 40 cycles and four cores", "Every word a core receives is a live pair, no pair is served twice, source order per core, the failure state in every cycle against a refill of 16 source words, fair service of four cores, the entropy port stalls on a full buffer", "60 health failures under random traffic, full buffer, reset in mid-traffic with the source and cores active in the first cycle after it, a reset with the health flag high before, during and after it", "passes"
   "test-mul-prime", "ipk_mul on prime fields and orders of 2 to 9 words (secp128r1 to secp521r1 and a made-up seven-word odd modulus), random products with random gaps, plain products", "Products against OpenSSL BIGNUM, lone latency and stream interval printed", "each word count, operands 0, 1 and p - 1 in every pair, both moduli", "passes"
   "test-mul-binary", "ipk_mul on fast-path binary fields of 2 to 9 words (sect113r1 to sect571r1 and four made-up trinomials, x^233 + x^159 + 1 among them) and their orders, x^232 times x^232 on B-233", "Products against OpenSSL BN_GF2m_mod_mul, x^232 times x^232 also against x^231 + x^146 + x^72", "each word count, a low part of two chunks (x^575 + x^260 + 1)", "passes"
   "test-mul-binary-mont", "ipk_mul in FieldBinaryMont on B-233's polynomial, x^233 + x^159 + 1 and one polynomial per word count", "Carry-less Montgomery products against OpenSSL BN_GF2m_mod_mul with the inverse of x^(64 w)", "trinomials and pentanomials, 2 to 9 words", "passes"
   "test-mul-throughput", "ipk_mul with field and order products interleaved back to back on P-256 and B-233, and a 3,000-cycle secret-mode stretch with random traffic", "P-256 stream interval against its target with secret mode off and on, a row issued in every secret-mode cycle, dummy rows between real rows and none outside secret mode", "prime and binary interleave, secret mode on and off", "passes"
   "test-mul-latency", "Lone products on P-256 and B-233, secret mode off and on", "Lone latency against the targets in doc/multiplier.rst", "both fields, secret mode on and off", "passes"
   "test-mul-control", "ipk_mul with plain products on P-256, B-233 and P-521, zeroize and reset at several points of a product, and 150 mixed products on each of five fields with secret mode toggling and random zeroize pulses", "No result after a zeroize, every data register zero, correct products afterwards, set-up taken in the first cycle after reset, equal cycle traces for other operand values and seeds", "zeroize and reset at several points of a product, secret mode kept across reset", "passes"
   "test-alu-prime", "ipk_alu, every operation mod p and mod n on prime curves of 2 to 9 words, a made-up seven-word prime and two made-up curves with p and n of different sizes", "Results against OpenSSL BIGNUM, every result beat in the cycle that the latency table predicts, latency and issue interval against the table", "edge operands, sums exactly p, each word count", "passes"
   "test-alu-binary", "ipk_alu, every operation and squaring on binary curves (sect113r1 to sect571r1, c2tnb359v1) and polynomials at the edge of the fast-path rule of 2 to 9 words, B-233 with stray k1 and k2", "Results against OpenSSL, squares against BN_GF2m_mod_sqr_arr, result beat timing and the latency table", "each polynomial, every single-bit operand squared on the two widest polynomials", "passes"
   "test-alu-masked", "ipk_alu, one request stream with select and swap run four times with the share pairs (s0, s1), (s0, not s1), (not s0, s1) and (not s0, not s1)", "Results, and ready, result valid, address, chunk, last and flags valid equal in every cycle of the four runs", "all four share pairs", "passes"
   "test-alu-zeroize", "ipk_alu on P-224, B-233, B-283 and sect571r1, zeroize and reset in the middle of traffic", "Every data register clear after zeroize, no result beat of a dropped request, correct results right after", "zeroize and reset with a request cut between beats", "passes"
   "test-chk", "ipk_chk alone", "Every predicate, the signature compare sequence with zero to three pairs, a check that sees no compare, compare flags with no check armed, failures from ipk_proto and faults, the first status sticking, a curve-mode upset across the clear of a job giving FAULT", "reset in the middle of a check, a check in the first cycles after it", "passes"
   "test-proto-scalar", "The scalar register of ipk_proto alone", "Exponent windows of p - 2 and n - 2 against the same subtraction in the testbench, secret scalars loaded from two key shares and read bit by bit and in ladder mode, both shares after the masked pass against its steps worked in the testbench, the pass's cycle count and random words, the range verdict, public pairs, the clear, and a watch of every bank, offset and key-share word against k, t h n and k + t h n", "moduli whose low word borrows, scalars 0, 1, n - 1, n and above n", "passes"
   "test-curve-rom", "The curve ROM generator on libcrypto", "The committed ROM equals a fresh generation, every entry against openssl ecparam or, for edwards25519, the parameters of the interface specification, OpenSSL's Ed25519 and X25519 public keys of four fixed private keys and four OpenSSL Ed25519 signatures on the ROM's curve, derived constants recomputed independently", "each ROM curve, each item, no stray entries", "passes"
   "test-sched", "ipk_sched against testbench models of the bus manager with memory and error injection, the key store and four cores with random run times and backpressure", "Every record by index, tag and status, results against the staged operands, staged banks at dispatch, strict priority and weighted fetch order, ranges outside the window never read, BAD_DESCRIPTOR and KEY_POLICY at the descriptor check, SLVERR on operand read and result write, a failing completion write, abort with jobs in every state, KEY_GEN then two signatures on one slot, a key load from another context, a zeroize during a running signature, ring reset in flight, failed writers wiping their slot, readers behind a KEY_GEN whose write of Q succeeds and then fails ending OK and then KEY_POLICY with their records after the writer's, a ring reset in the first cycle of a record command (record written, a KEY_GEN keeping its key) and during a KEY_GEN's write of Q (no record, slot wiped), a ring reset and a ring error in the cycle the ring is granted a fetch (no record), no record of a reset ring on the bus after the reset's answer, no reader of a slot dispatched between a writer's dispatch and its retire in any phase, reset in mid-traffic", "each phase, new work in the first cycle after reset", "passes"
   "test-sched-units", "The test-sched phases with the real ipk_dma in front of an AXI memory model and the real ipk_keys", "As test-sched", "as test-sched", "passes"
   "test-sched, test-sched-units", "One more phase of the same bench: a ring reset of an idle ring and of a ring whose jobs are on the cores, with ENABLE left set through the reset, so that the done cycle still offers the ring with RING_TAIL ahead of the cleared RING_HEAD; then a NOP and a verification on the ring. In every phase the register model clears ENABLE, RING_TAIL and CQ_HEAD on the edge that ends the done pulse, as ipk_host does", "RESETTING 1 and RING_HEAD and CQ_TAIL 0 in the done cycle, no grant, front-end fetch or descriptor read of the ring in the 62 cycles from the reset's end, the ring idle with its pointers at 0, the next jobs recorded from index 0; RESETTING 1 in the done cycle of every ring reset of every phase", "ring reset ending while ENABLE and an old RING_TAIL are offered", "passes"
   "test-sched-arb", "The ring arbiter with random requests, priorities and weights", "Every grant against a model of the arbitration rules, each ring's share of the grants within one round of its weight over the sum of the weights", "each priority level, every ring of a level always requesting", "passes"
   "test-sched, test-sched-units", "Three more phases of the same bench: a completion write that fails on the first ABORTED record of a ring whose six point multiplications were aborted in flight, two KEY_GEN jobs for one empty slot staged while a sweep holds them at dispatch (contexts 2 and 3, then two rings of context 2), and RING_TAIL set back to RING_HEAD and then written behind it, 29 descriptors around the wrap of a 32-entry ring", "Ring error with ERR_CAUSE 2, ABORTING and BUSY clear with no other record written, RING_HEAD kept, one interrupt and one error capture, then the ring reset; one writer OK and the other KEY_POLICY with the slot holding the OK writer's key and GEN raised by two, or both OK with the second staged before the first was dispatched and dispatched only after the first's commit ended PENDING, and GEN raised by four; nothing fetched with the tail at the head, then the 29 descriptors fetched in index order from RING_HEAD with one record each", "ring error during an abort, two writers waiting together from one and two contexts, a tail behind the head", "passes"
   "test-sched, test-sched-units", "One more phase of the same bench on twisted Edwards descriptors, and a check of every staged operand block word by word in every phase", "BAD_DESCRIPTOR for ECDSA on edwards25519 and on loaded FIELD 2 tables and for EDDSA_VERIFY on P-256, B-283 and loaded FIELD 0 and 1 tables with no job reaching a core, CURVE_INVALID before the form for FIELD 3 and WP 1 headers, BAD_DESCRIPTOR for EDDSA_VERIFY with DIGEST_BITS, RESULT_ADDR, KEY_IN_SLOT, SLOT, USAGE_SIGN or a reserved flag and for COFACTORED on other operations; EDDSA_VERIFY, POINT_MUL and ECDH on edwards25519 and on loaded Edwards tables of 2, 3 and 9 words staged with their job word and whole operand block; slot keys of edwards25519 refused with KEY_POLICY on P-256, P-224 and a loaded curve", "54-word EDDSA_VERIFY operand blocks, COFACTORED in the staged job word", "passes"
   "test-core-p256", "One ipk_core through its staging port, P-256 verifications with digests of 160, 256 and 528 bits", "Status against OpenSSL ECDSA_do_verify, or against the range and curve rules for a Q that OpenSSL cannot hold, register file and scalar register zero after every job, bank released and cleared, one P-256 verification within 80,000 cycles from dispatch to done", "valid and tampered signatures, r and s at 0, n and 2^(64 wn) - 1, a coordinate of p or more, Q off the curve and (0, 0), both sums at infinity", "passes"
   "test-core-p224", "One ipk_core, P-224 verifications with digests of 256 and 384 bits, then fault, kill, back-to-back and reset cases, then kills aimed at the done of a P-224 verification and of a B-233 point multiplication, one-cycle health failures aimed at each cycle from 32 before a B-233 point multiplication's done to one after it and at a B-233 key load's last finish cycle and done, and last a stage write held off by a release clear and withdrawn. For the aimed kills a run without a kill gives the cycle in which the done is first presented, and the same job with the same random words is replayed with an ABORTED kill in each cycle from three before that cycle to one after it", "Verification status as in test-core-p256, FAULT with no result and a zeroized core for parity flips in ipk_proto, ipk_seq and ipk_chk, kill of the running and of a queued job, the next job started right after a done, stage write held off in the first cycle after reset, FAULT for a staged p or n that differs from the ROM, BAD_DESCRIPTOR for an operation not built. For the aimed kills the done stays in the cycle of the run without a kill, a kill taken before the done is presented gives ABORTED and no result words, a kill taken in the cycle of the done or after it is ignored and the done keeps OK and its result (equal to OpenSSL for the point multiplication), exactly one done in the 200 cycles after the first, a zeroized and idle core, and the next job of the bank ending OK. A health failure before the done is presented gives ENTROPY_FAIL with no result, one in the cycle of the done or after it leaves OK. The withdrawn write's bank is released and runs its next job", "flips during set-up, the inversion and the joint multiplication, a bank-state parity flip while idle, reset during the joint multiplication, a kill in the last cycle of the finish phase", "passes (498 passed, 0 failed)"
   "test-core-entropy-header", "One ipk_core, a B-233 point multiplication and a B-233 verification replayed with a one-cycle health failure in the cycle before the core leaves idle and in each of the first three header cycles, placed from the first cycle with busy_o high in a run without a failure", "Point multiplication: ENTROPY_FAIL with no result words for each header cycle, a zeroized and idle core, one done, then the next job of the bank OK in the cycle of the clean run with the result equal to OpenSSL. Verification: OK in the cycle of the clean run for all four. The point multiplication with the failure before the core leaves idle, before the job's start, OK with its result in the cycle of the clean run", "failure state held before the job word is read", "passes"
   "test-core-stage-drop", "One ipk_core, a stage write held off and withdrawn from a job that goes on, then its bank written again, and again with its bank dispatched", "The stage unit's assertions stop each run, and the test passes only when both runs stop at them", "a dropped write of a live job", "passes"
   "test-core-worst", "One ipk_core, a P-256 verification with e = r = 2^255 - 1 and s = 1, so the joint multiplication adds in 255 of 256 slots", "Status against OpenSSL, cycles from dispatch to done within 80,000", "worst-case joint multiplication", "passes"
   "test-core-sign-mask", "One core signing with a known key, a monitor on the multiplier operands", "No product takes d unmasked, and no product pairs r with d unmasked, and the signature verifies in OpenSSL", "slot key and memory key", "passes"
   "test-core-fault", "One core with parity faults forced in sequencer and controller state during every operation", "FAULT, no result in the result area, core state cleared", "fault in each protected register", "plan"
   "test-secret", "The sequencer, register file, multiplier, ALU and scalar register on P-256, P-224, B-233 and B-283, running the blinded ladders and the signing routines", "kP, r and s against OpenSSL and the signatures through ECDSA_do_verify, equal cycle counts across scalars, a multiplier row in every ladder cycle", "k = 1 and n - 1, binary points with an order-two part", "passes"
   "test-setup", "Curve set-up of one core for every ROM curve and for loaded secp128r1, secp128r2, sect131r1, sect163k1, sect233k1, prime256v1, secp256k1, secp384r1, secp521r1, sect571r1 and x^233 + x^159 + 1, loaded edwards25519 and five Edwards tables of 2 to 9 words, and the tables that each break one rule", "Derived constants against OpenSSL BIGNUM (2 d R and the a = p - 1 flag on Edwards tables), the three exponent modes, CURVE_INVALID for every broken rule, equal set-up length for two generators", "each acceptance rule of the set-up, fast path and Montgomery mode, Edwards tables, 2 and 9 words", "passes"
   "test-core-loaded", "One core, verifications on loaded secp128r1, secp128r2, brainpoolP256r1, prime256v1, secp384r1 and secp521r1, and a table with b = 0 on each", "Status against ECDSA_do_verify for valid and tampered signatures, CURVE_INVALID", "x(R) at least 2 n on secp128r2, 2 and 9 words", "passes"
   "test-core-loaded-ops-small", "One core, point multiplication, ECDH and signing on loaded secp128r1, secp128r2 and sect163k1", "Results against EC_POINT_mul, signatures through ECDSA_do_verify", "cofactors 1, 2 and 4", "passes"
   "test-core-loaded-ops-b233", "One core, the same operations and verification on loaded sect233k1 and on y^2 + xy = x^3 + 1 over x^233 + x^159 + 1", "As test-core-loaded-ops-small, and valid and tampered verifications against ECDSA_do_verify", "carry-less Montgomery mode with squarings on the multiplier", "passes"
   "test-core-loaded-ops-cofactor", "One core, verification on a 128-bit prime curve y^2 = x^3 + b with p = 12 n - 1 built in OpenSSL (cofactor 12), valid and tampered signatures", "Status against ECDSA_do_verify, one signature with x(R) = r + 8 n", "the affine compare for p of 5 n or more", "passes"
   "test-core-loaded-ops-wide", "One core, point multiplication, ECDH, signing and verification on c2pnb208w1 and on two curves built in OpenSSL whose field needs more words than the order (a prime curve with p = 6 n - 1, a binary curve over GF(2^130))", "Results against EC_POINT_mul, signatures through ECDSA_do_verify, OpenSSL signatures as they are and with s + 1", "wp > wn on prime and binary fields", "passes"
   "test-core-loaded-ops-chunks5-kp, -chunks5-sign, -chunks9-kp, -chunks9-ecdh, -chunks9-sign, -chunks9-verify", "One core on y^2 = x^3 + 1 over p = 6 n - 1 built in OpenSSL, p of 258 bits with n of 256 and p of 514 bits with n of 512, so the field needs one more 256-bit chunk than the order", "Point multiplications and ECDH against EC_POINT_mul, signatures through ECDSA_do_verify, OpenSSL signatures as they are and tampered", "k = n - 1, the affine compare", "passes"
   "test-core-loaded-ops-chunks5-compare, -chunks9-compare", "One core, verification on y^2 = x^3 + b over p = 1 mod 3 just above 2^256 and 2^512 (point count from Cornacchia, cofactor 3) with orders of four and eight words", "Status against ECDSA_do_verify for an OpenSSL signature with x(R) of r + n or more, as it is and with s + 1", "the projective compare with more field chunks than order chunks", "passes"
   "test-core-loaded-ops-chunks5-binary, -chunks9-binary, -chunks5-mont, -chunks9-mont", "One core on subfield curves y^2 + x y = x^3 + x^2 + b of degree 261 and 515 with orders of four and eight words, over a fast-path pentanomial and over its reciprocal, which runs in carry-less Montgomery mode", "Point multiplications by k and n - 1, ECDH, signatures through ECDSA_do_verify, OpenSSL signatures as they are and with s + 1", "both reduction paths with more field chunks than order chunks", "passes"
   "test-core-loaded-ops-full-words", "One core on a curve y^2 + x y = x^3 + x^2 + b over GF(2^128), b in GF(2^4), over x^128 + x^7 + x^2 + x + 1, with n odd but not prime", "Point multiplications by k and n - 1 and ECDH against EC_POINT_mul, equal lengths of the two multiplications", "two binary field words, m = 64 wp, so 2^m lies past the field words", "passes"
   "test-core-loaded-ops-switch", "One core, verifications on loaded sect131r1, secp128r1, sect233k1 and secp128r2 in that order", "Status against ECDSA_do_verify after each curve change", "binary to prime and back with fewer words", "passes"
   "test-core-loaded-ops-p521", "One core, one point multiplication on loaded secp521r1", "The point against EC_POINT_mul", "nine-word prime field", "passes"
   "test-core-loaded-ops-b571", "One core, one point multiplication and a valid and a tampered verification on loaded sect571r1", "Results against OpenSSL", "nine-word binary field", "passes"
   "test-core-secret-p256", "One core with a random-word source and a key-port model, point multiplication, ECDH, key load, key generation and signing on P-256", "Results against OpenSSL, SCALAR_INVALID and POINT_INVALID inputs, equal cycle counts across scalars, slot writes and commit, ENTROPY_FAIL, parity flips in the copy engine and the random fill, and no word of a generated d or a signing k in the scalar register, the load's mask register or the key port's word and mask registers in any cycle of its job", "k = 1, n - 1, 0 and n, an entropy failure, waits for entropy, rejected random candidates", "passes"
   "test-core-secret-p224", "As test-core-secret-p256 on P-224", "As test-core-secret-p256", "as test-core-secret-p256", "passes"
   "test-core-secret-b233", "As test-core-secret-p256 on B-233", "As test-core-secret-p256, and x = 0 rejected", "as test-core-secret-p256", "passes"
   "test-core-secret-b283", "As test-core-secret-p256 on B-283", "As test-core-secret-b233", "as test-core-secret-p256", "passes"
   "test-core-verify-b233", "One core, B-233 verifications of OpenSSL signatures, valid and tampered", "Status against ECDSA_do_verify, SIG_INVALID for a sum at infinity", "intermediate doubling, sum at infinity", "passes"
   "test-core-ladder-slots", "The trace model, point multiplications on every ROM curve", "Field products on the multiplier port, at least six a slot on B-233 and B-283, and the slot count of the blinded ladder against bitlen(h n) + 64 rw", "each ROM curve", "passes"

Nonce and key rejection sampling in ipk_proto is checked by the secret core
tests, which feed the random-word port with words that fall outside [1, n - 1]
as well as inside it.

Top-level tests
---------------

.. csv-table:: Top-level tests
   :header: "Test", "Drives", "Checks", "Cover points", "State"
   :widths: 16, 28, 32, 24, 7

   "test-top-harness", "The harness's memory model, register driver, reset check and key scanner against a C++ stand-in with the ports of ipk_top that replays scripted bursts and answers register accesses, with no design", "Each deliberately illegal transfer reported exactly once: a 4 KiB crossing, an unaligned address, 17 beats, size 2, a FIXED burst, cache 0000, prot 001, an address above 40 bits, partial write strobes, a missing WLAST, an AR address changed before ready, a ninth outstanding read, a stray write response and a register read answered SLVERR. A port ready during reset is reported, legal bursts of 1 and 16 beats are not, and a planted key is found aligned and shifted in DMA write data and as a 32-bit piece in register read data", "each bus rule, each scanner path", "passes"
   "test-top-activity-trace", "The activity trace on a small probe design with three registers of known activity, its register list made by dv/sca/trace_signals.py from the Yosys netlist of the probe", "Hamming distance and the set of registers written in every cycle against the test's own copy of the registers, combinational nets left out of the list", "200 cycles", "passes"
   "test-top-verify", "P-256 and P-224 verifications of OpenSSL signatures from two contexts, valid and with e, r, s or Q altered, digests of 160 bits, of the curve's length and of 384 bits", "OK or SIG_INVALID as OpenSSL decides, every record against the model, all four cores seen busy", "each curve, digest shorter, equal, longer", "passes"
   "test-top-verify-ranges", "r and s at 0, 1, n - 1 and n, Q off the curve, a coordinate of p (or of degree m) or more, the all-zero point, the binary point with x = 0, on every ROM curve", "SIG_INVALID or POINT_INVALID per the check order, records against the model", "each value on each ROM curve", "passes"
   "test-top-sum-infinity", "Q = G, e = 1, r = n - 1, s = 1, and r = -e/d for a random key, on P-256 and B-233", "OpenSSL rejects every case, the model predicts SIG_INVALID, records against the model", "prime and binary", "passes"
   "test-top-joint-doubling", "Verifications where the joint addition meets equal points (Q = G and chosen u1, u2)", "Status against OpenSSL", "doubling inside the addition on prime and binary curves", "plan"
   "test-top-verify-cofactor", "OpenSSL-signed verifications on loaded sect233k1, secp128r2 and c2pnb208w1 (large cofactor), each accepted and with e, r or s tampered, signatures picked so that x(R) = r + j n for every reachable j", "Status against OpenSSL and the model", "x(R) = r + j n for each j below the field bound, and a field bound above 5 n", "passes"
   "test-top-sign", "ECDSA_SIGN on every ROM curve from two contexts, with memory keys and with a slot filled by KEY_LOAD", "Every signature passes OpenSSL verification", "each ROM curve, each key source", "passes"
   "test-top-ecdh", "ECDH on every ROM curve from two contexts, with memory keys and with a slot filled by KEY_LOAD", "Shared x against the model's OpenSSL point multiplication", "each ROM curve, each key source", "passes"
   "test-top-kp", "POINT_MUL on every ROM curve with k at 1, 2, n - 1, n and 0, a 20-bit scalar and a random one", "kP against the model's OpenSSL point multiplication, SCALAR_INVALID for 0 and n", "each edge scalar on each ROM curve", "passes"
   "test-top-kp-thesis", "POINT_MUL with k = 0x2cc and G on B-233 (SCA Resistant Implementation of the Montgomery kP-Algorithm, section 4.3.1)", "kP against OpenSSL", "small key", "passes"
   "test-top-kp-cofactor", "POINT_MUL and ECDH on B-233 and B-283 points with an order-two component over many seeds, and the point with x = 0", "Results against OpenSSL, POINT_INVALID for x = 0", "both cofactor curves", "passes"
   "test-top-edwards-kp", "POINT_MUL on edwards25519 with k at 1, n - 1, n and 0, a 20-bit scalar and random ones, on G, a random point, a point with an order-8 part, the order-2 point with k = 3, an order-8 point with k = 8, the identity, a point off the curve and a y of p or more", "k P against the model, SCALAR_INVALID for 0 and n, POINT_INVALID for the identity as input or result and for the bad points, (n - 1) P equal to -P", "each edge scalar, a result with x = 0", "passes"
   "test-top-edwards-ecdh", "ECDH on edwards25519 with OpenSSL X25519 keys loaded as s / 8 from memory and from a slot, peers from OpenSSL's X25519 public u, peers of order 1, 2, 4 and 8 (also with the slot key and with d = 0), peers Q1 + T, and d at 1, n - 1 and n", "u = (1 + y) / (1 - y) of the released y equal to OpenSSL's X25519 secret, the slot's public u equal to OpenSSL's, POINT_INVALID for every small-order peer before SCALAR_INVALID, records against the model", "each small order, each key source", "passes"
   "test-top-edwards-keys", "KEY_LOAD of s / 8 for OpenSSL Ed25519 keys, of 1, n - 1, a 24-bit key, n and 0, KEY_GEN followed by ECDH with the slot, and a P-256 ECDH on an edwards25519 slot", "The returned point, encoded as in RFC 8032, equal to OpenSSL's Ed25519 public key, SCALAR_INVALID for n and 0, the shared y against a peer of known discrete log, KEY_POLICY for the wrong curve, slot metadata with curve 0x05 against the model", "each key source, curve binding", "passes"
   "test-top-edwards-eddsa", "EDDSA_VERIFY of OpenSSL Ed25519 signatures on edwards25519, honest, with the message, R, S or A tampered, S + n, and signatures made with the key's scalar carrying torsion of order 2 or 8 on R, on A and on both, each cofactorless and the torsion cases also cofactored; S at n, k at n and A off the curve; OpenSSL Ed448 signatures with torsion of order 2 on a loaded edwards448 table with COFACTORED (four keys, also tampered, in test-top-edwards-eddsa-full)", "OK or SIG_INVALID as OpenSSL's EVP verification decides for its curve, POINT_INVALID for A off the curve before the S range, records against the model", "both equations, each tampered value, torsion on R and A", "passes"
   "test-top-edwards-rules", "Loaded Edwards tables with a = 0, d = 0, a = d, a nonsquare, d a square and d = p, FIELD 3 and an Edwards header with M; ECDSA_SIGN and ECDSA_VERIFY on edwards25519 and on a loaded Edwards table, EDDSA_VERIFY on P-256, B-233 and loaded prime and binary tables, EDDSA_VERIFY with DIGEST_BITS, RESULT_ADDR, KEY_IN_SLOT, a usage bit, SLOT, flag bit 4 or CURVE_ADDR, COFACTORED on POINT_MUL and KEY_GEN, curve 0x06 and opcode 0x08, KEY_GEN on a loaded Edwards table", "CURVE_INVALID, BAD_DESCRIPTOR or KEY_POLICY as the model gives in the check order, the unbent table accepted", "each acceptance rule, each form mismatch", "passes"
   "test-top-edwards-loaded", "On a loaded Edwards curve with a = 2 and d = -2 at two words (supersingular, p = 8 n - 1, built at run time): POINT_MUL on a point with an order-8 part and with n - 1, ECDH with it and with an order-8 peer, EDDSA_VERIFY of signatures made here, valid, with torsion on R and with S + 1, both equations; edwards25519 from a table against the same job on its ROM entry, and OpenSSL Ed25519 cases on the table (four and nine words in test-top-edwards-loaded-nine, nine words only)", "Results and statuses against the model, OpenSSL's verdict on the Ed25519 cases", "two and nine words, a general a, loaded a = -1", "passes"
   "test-top-edwards-curve-change", "Back-to-back jobs in one ring whose curve changes every job: edwards25519 secret jobs and EDDSA_VERIFY next to B-233 and two-word Edwards point multiplications, P-256 verifications and P-224 ECDH, one at a time and then in a burst of 4 (16 in test-top-edwards-curve-change-full)", "Every record against the model, all four cores busy in the burst", "a curve change on one core with an Edwards job on either side", "passes"
   "test-top-edwards-abort", "Ring abort with edwards25519 secret jobs and verifications on all four cores, then three edwards25519 secret jobs each aborted alone at a random point", "ABORTED for every running job, records only for fetched descriptors, every core zeroized, jobs of another ring passing afterwards", "abort of Edwards jobs mid-run", "passes"
   "test-top-edwards-entropy", "Entropy health failure in the middle of an edwards25519 KEY_GEN, KEY_LOAD over a valid key, POINT_MUL and ECDH, with an EDDSA_VERIFY started during each failure", "ENTROPY_FAIL for each secret job, the verification unaffected, both slots left empty, KEY_GEN and POINT_MUL passing after recovery", "entropy failure during an Edwards job", "passes"
   "test-top-keygen-sign", "KEY_GEN to a slot, then ECDSA_SIGN and ECDH with that slot, back to back in one ring, on every ROM curve", "The signature verifies in OpenSSL against the returned Q, the shared x against a peer of known discrete log, every slot valid and owned by its ring's context", "sign fetched while the slot is PENDING", "passes"
   "test-top-key-writer-window", "A B-233 KEY_GEN whose write of Q gets SLVERR, with an ECDH or an ECDSA_SIGN on its slot staged behind it in ring 0 or fetched from ring 1 of the same context once the slot is PENDING, each alone on an idle engine, with the write response after the memory model's usual delay and after 600 cycles, and controls in which the write of Q succeeds. Then the same KEY_GEN with a second writer of its slot from the same context instead of the reader: a KEY_LOAD behind it in ring 0 or fetched from ring 1, and a second KEY_GEN in ring 0, the second writer with other usage bits. In two of these cases eight point multiplications from ring 2 first fill every staging bank and drain one core early, so both writers are staged and run on that core. Each writer case is followed by an ECDH on the slot with a peer t G. Last, a KEY_GEN and then a KEY_LOAD of one slot in ring 0, and the reverse, and once both records are read an ECDSA_SIGN and an ECDH on the slot, which the model predicts from the slot as it then holds it", "KEY_GEN ends BUS_ERROR, the slot goes PENDING, VALID at the commit and then empty, KEY_META empty and equal to the model's, the reader ends KEY_POLICY with RESULT_WORDS 0 and its result area unchanged, one record per descriptor; in the controls the signature verifies in OpenSSL and the shared x is x(t Q) for the returned Q. With a second writer, the KEY_GEN ends BUS_ERROR (OK in the controls) and the second writer OK, the slot goes PENDING, VALID, empty, PENDING and VALID with GEN one up at each step (no empty step in the controls), the wipe comes before the KEY_GEN's record, the second writer's reservation and its core's busy span both start after the KEY_GEN's record is answered, KEY_META equals the model's and carries the second writer's usage, the KEY_LOAD returns d G, and the ECDH gives x(t Q2) for the second writer's key and not x(t Q1) for the KEY_GEN's. The cycles of the commit, the Q burst and its response, the wipe, the fetches, the reservations, the records and the busy spans with their cores are printed. In the last two cases both writers end OK, the model's slot holds the second writer's Q, the signature passes the model's check and verifies in OpenSSL against the second writer's Q, and the shared x is x(d P) for the loaded d and the peer P, or x(t Q2) for the generated key, and not x(t Q1)", "a reader dispatched between a writer's commit and its end, a writer of the slot waiting from before the first writer's commit until its record, on another core and on the same core, a slot written by two writers before the model predicts its readers", "passes (76,455 passed, 0 failed). On a copy whose scheduler lets a second writer reserve at the first one's commit, a deliberate test bug with the new assertion taken out, it fails 46 checks, and in the one-core case the KEY_LOAD ends KEY_POLICY with its key lost. On a copy of the model that records a KEY_GEN's Q into its slot when the record is read, even after a KEY_LOAD behind it has replaced the key, it fails 2 checks in the KEY_GEN-then-KEY_LOAD case: the model's slot Q, and the model's check of the signature"
   "test-top-key-policy", "Slots 3 and 4 of context 1 used, loaded into and generated into from context 2, the owner with the wrong usage, the wrong curve and an empty slot, KEY_GEN, KEY_LOAD and KEY_IN_SLOT on a loaded curve, then the owner signing and running ECDH with its slots", "KEY_POLICY from the model for every refusal, slot metadata unchanged, slot 7 left empty, the owner's signature verifying in OpenSSL against the loaded key and its shared x exact, both predicted by the model from the key loads", "each refusal cause", "passes"
   "test-top-key-sweep", "Key loads queued while the reset sweep runs and while a zeroize-all sweep runs, a reset over loaded keys, zeroize-all while signers of four slots run and wait behind verifications, zeroize of one slot with its signer staged behind busy cores, zeroize of a B-233 slot while its KEY_LOAD runs with a second KEY_LOAD and a signer of the slot behind it in the ring, the key RAM read through the model", "No core starting a key job while SWEEP reads 1, every unnamed row zero when the reset sweep ends, the key RAM all zero after each full sweep and the zeroized slot's row zero, every status from the model's zeroize rule with each open job at the stage the bus and the cores show (result write begun, descriptor not read, read after the last done of any core, or possibly final), signers holding a cleared slot ending KEY_POLICY with nothing written, slot metadata after zeroize-all, a signer of another slot unaffected, the running writer ending KEY_POLICY with no generation for its wipe and the held writer filling the slot after the sweep", "zeroize against running, staged and waiting readers, against a running and a held writer, reset and zeroize sweeps", "passes"
   "test-top-key-zeroize-writer", "A KEY_GEN (slot 5, ring 0) and, in a second series, a KEY_LOAD (slot 12, ring 1) on B-233, staged while a zeroize-all sweep runs, then a second command written at a set cycle offset from the first: for the KEY_GEN a zeroize of the unused slot 31, whose sweep holds back any reservation, and a zeroize-all right after it, for the KEY_LOAD a zeroize of slot 12. Every run starts from reset with the same stimulus and bus timing. Short probe runs find the first offset at which the slot was already PENDING at the zeroize (a doubling search, then bisection), and full runs follow at the offset before it and at 0 to 4 and 40 cycles after it", "The slot read during the sweep shows GEN + 1 (not PENDING) or GEN + 2 (reservation counted), and the model's zeroize rule predicts the writer's status from that alone. The record (OK with Q, or KEY_POLICY), KEY_META against the model, VALID exactly when the writer ended OK, a following ECDSA_SIGN with the slot verified by OpenSSL against the returned Q or ending KEY_POLICY, no reservation during the first sweep, and no design assertion", "a writer held by the sweep or waiting for its reservation, and a PENDING writer in the dispatch pipe and on its core", "passes (11,913 passed, 0 failed), since a kill in the cycle its queued job starts lands on that job"
   "test-top-key-commit-zeroize", "A B-233 KEY_GEN into slot 1 that finds the cycle of its commit after the slot became PENDING, then three more KEY_GEN jobs into the slot with a zeroize of it aimed one cycle before the commit, at the commit and one cycle after it, each followed by a signature with the slot. The entropy port offers a word in every cycle with bit 8 clear, so every B-233 candidate is accepted at once and the runs repeat their timing", "The slot's state after every edge (read through the model and checked against KEY_META): GEN + 1 and never VALID before the commit, PENDING to empty with GEN + 2 in one edge at the commit, VALID then empty with GEN + 2 one cycle after. In all three the writer's record is KEY_POLICY with no result and nothing written, KEY_META agrees with the model, and the signature ends KEY_POLICY", "a zeroize in the cycle of a writer's commit and in the cycles on either side", "passes"
   "test-top-loaded-curves", "Verification (valid and tampered), point multiplication (random k and n - 1), ECDH and signing with memory keys on loaded secp128r1, sect131r1, sect163k1, sect233k1, secp384r1, secp521r1 and sect571r1, and on y^2 + xy = x^3 + 1 over GF(2)[x]/(x^233 + x^159 + 1) built in OpenSSL with the order of sect233k1, plus point multiplications with tables that break one acceptance rule each", "Results against OpenSSL through the model, CURVE_INVALID with nothing written for each broken rule", "2 and 9 words, cofactors 1, 2 and 4, trinomial and pentanomial, fast path and FieldBinaryMont, each rule", "passes"
   "test-top-binary-full-words", "Point multiplications by a random k and by 1, and ECDH, on four binary curves whose degree fills their words: a Koblitz curve and a curve over GF(2^4) over the first fast-path pentanomial of degree 128, x^128 + x^7 + x^2 + x + 1, and Koblitz curves of degree 192 and 256. The counts come from the traces as in test-core-loaded-ops-chunks5-binary, n is odd but not prime, and OpenSSL checks n G = O", "Status and results against OpenSSL through the model", "two binary field words, m = 64 wp", "passes"
   "test-top-binary-full-words-wide", "The same test with +degrees, a point multiplication by a random k and ECDH on a curve of each degree 320, 384, 448, 512 and 576: Koblitz curves, and curves over GF(2^7) and GF(2^9) for 448 and 576, whose Koblitz counts leave a cofactor wider than one word", "As test-top-binary-full-words", "m = 64 wp from five to nine words", "passes, in make signoff"
   "test-top-sign-order-words", "Two ECDSA signatures with memory keys, one from each context, on the quadratic twist of secp384r1 built from OpenSSL's parameters (y^2 = x^3 - 3 x - b, n = 2 (p + 1) - n of secp384r1, a prime of 385 bits, so wp is 6 and wn is 7)", "OK and RESULT_WORDS of 2 wn, r from words [0, wn) and s from [wn, 2 wn) accepted by OpenSSL against d G, guard words after each result block unchanged", "wn = wp + 1", "passes"
   "test-top-sign-field-words", "Two signatures each, as test-top-sign-order-words, on the quadratic twists of secp160r2 (n of 124 bits, cofactor of 37 bits) and sect131r2 (n of 111 bits, cofactor of 21 bits), so wp is 3 and wn is 2", "As test-top-sign-order-words", "wp = wn + 1 on a prime and a binary field", "passes"
   "test-top-mask-field-words", "On the same two twists (wp 3, wn 2), a signature, a POINT_MUL and an ECDH with a memory key, and a POINT_MUL and an ECDH on a loaded twisted Edwards curve with wp 3 and wn 2 built at run time (a = 2 and d = -2, the Edwards form of the supersingular y^2 = x^3 + x over a 150-bit p = h n - 1 with n a prime of 100 bits and h a one-word multiple of 8), each alone from reset-scripted entropy words that the testbench names before the job", "The signature's r and s equal the reference model's draw from the named words, POINT_MUL and ECDH equal OpenSSL's results through the model, or on the Edwards curve the model's own Edwards arithmetic, and each job takes exactly the random words that its masks need for max(wp, wn) words of n (t of ceil(wu / 2) + 1 words and 2 (wu + 1 + rw) + ceil(W / 12) masks with wu = 3, a count that differs from the one for wn) with a mask of k of wn words, and on Edwards ECDH one more lambda for the ladder that clears the cofactor", "blinding and mask word counts on wp > wn, the Edwards mask of k included", "passes"
   "test-top-loaded-wide", "On loaded prime curves whose field takes more 256-bit chunks than n, built in OpenSSL at run time: y^2 = x^3 + b over p = h n - 1 with p = 2 mod 3 (supersingular, p + 1 points, h a multiple of 6) with wp 5 and wn 4, point multiplication of a point outside the order-n subgroup, ECDH and signing, then verification of OpenSSL's signature as it is and with s + 1, all with memory scalars; and y^2 = x^3 + b over p = 1 mod 3 with wp 5, wn 4 and h of 4 or less (its order from p = x^2 + 3 y^2 and checked by n G = O), the two verifications only", "Statuses and results against the model, verdicts equal to OpenSSL's, signatures accepted by OpenSSL against d G, guard words after each result block unchanged, one line a job in the log", "five field words over one chunk of n, affine compare (p of 5 n or more) and projective compare (p below 5 n), a cofactor part in the multiplied point", "passes"
   "test-top-loaded-wide-nine", "As test-top-loaded-wide, every operation on a supersingular curve with wp 9 and wn 8", "As test-top-loaded-wide", "nine field words over two chunks of n", "passes"
   "test-top-sign-top-word", "Three ECDSA signatures with memory keys on a loaded curve y^2 = x^3 + b over a 128-bit p whose group has a prime order n above 2^128 (wp 2, wn 3, n the true order of G, built as for test-top-loaded-wide). Every entropy word is one even 31-bit value, so the first nonce candidate k is known and accepted, and the mask beta cancels from s. The keys are solved from k so that s is n - 1, 2^128 and a random value above 2^128", "r and s word for word against x(k G) from OpenSSL and the chosen s, word wp of s not zero, OpenSSL accepts each signature against d G, guard words unchanged", "s with a nonzero word at index wp", "passes"
   "test-top-sign-redraw", "Two runs from reset on the same entropy words, each with its own key: KEY_LOAD of d into slot 5 on B-233, a signature with the slot, then one whose digest is -r d mod n for the r of its first attempt. The testbench names the random words each signing core will take, after the entropy port has stalled full, and the model draws k, beta, t, the masks and lambda from them in the order of the interface specification", "OK, r and s word for word against the model's second attempt, OpenSSL accepts both signatures against d G, random words taken equal to the model's count for one and two attempts, the core zeroized after each signature, equal cycles of each job in the two runs and a redraw longer than one signature and shorter than two", "s = 0 in the first attempt, nonce candidates rejected", "passes"
   "test-top-sign-redraw-r", "One signature with a memory key on a loaded copy of the first OpenSSL prime curve of two to four words with cofactor 1 and b a square mod p (secp128r1), then a plain signature on the same table. After the entropy port has stalled full, the testbench takes the first nonce k0 that the model draws from the named words and loads the curve with the generator G' = k0^-1 P0, P0 = (0, sqrt(b)), formed in OpenSSL, so that x(k0 G') = 0", "OK, r and s word for word against the model's second attempt, OpenSSL accepts both signatures against d G' on the same group, random words taken equal to the model's count for two attempts and for one, the core zeroized after each signature, a redraw longer than the plain signature and shorter than two", "r = 0 in the first attempt", "passes"
   "test-top-curve-switch", "Eight kinds of job, four of each in a row and one at a time into an idle engine: P-224 verification, loaded sect131r1 and secp128r1 verifications, loaded sect571r1 and secp521r1 verifications with Q off the curve, B-233 verification and P-224 point multiplication, the core that starts each one recorded", "Every record and result against the model, and changes of field type, of curve source and between 2 and 9 words seen between back-to-back jobs on one core", "each kind of change", "fails, known issue"
   "test-top-result-order", "A B-283 signature with r inside the window and s outside, a result write across a 4 KiB page with SLVERR on the second page, a failing KEY_LOAD over a valid key, a KEY_GEN meeting an entropy failure, an abort during a result write, a completion write with SLVERR", "BOUNDS with nothing written and the error captured, BUS_ERROR, the slot left empty and a later signer failing, ENTROPY_FAIL with the slot empty, OK after the abort, ring error with its interrupt and no pointer advance, then a ring reset", "each case", "passes"
   "test-top-bounds-bus", "DECERR on an operand read, an operand block past the window, a loaded curve (secp128r2) with DECERR on the header, SLVERR in the body and the table past the window, DECERR on a descriptor fetch, a ring outside its context window", "Status, ERR_INFO and ERR_ADDR capture, TAG 0 with BUS_ERROR for a descriptor, ring error cause and nothing fetched for a ring outside its window", "each access kind", "passes"
   "test-top-bounds-context", "Jobs of context 1 with operands, result block or curve table in context 0's window, operand blocks one word past the end, one word below the start and wrapping past 2^40, and blocks exactly at both ends of the window", "BOUNDS before any access, ERR_INFO and ERR_ADDR capture of the first, no read or write in context 0's window, jobs at the edges accepted", "each range kind, each window edge", "passes"
   "test-top-abort", "RING_CTRL.ABORT on one of two rings of P-256 verifications with all four cores busy, an abort of a ring with nothing fetched, and an abort of a verification running alone followed by an ENABLE write in the cycle after the read that shows the abort over", "ABORTED or the job's own status, a record for exactly the descriptors before RING_HEAD, no fetch after the abort, ENABLE cleared, the other ring unaffected, ring 0 continuing from RING_HEAD after re-enable, the lone job ABORTED with its core zeroized (register file, scalar shares, ALU, multiplier accumulator, staging banks, read through the model), the next job passing", "abort at a random cycle under traffic, abort of a lone job, abort with nothing fetched", "passes"
   "test-top-abort-secret", "RING_CTRL.ABORT while point multiplications, ECDH and signatures of ring 0 run on every core with more waiting, then one secret job on each ROM curve aborted alone, each abort followed by an access in the cycle after the read that shows it over", "ABORTED with nothing written, records for exactly the fetched descriptors, every core zeroized, ring 1 still usable", "abort in mid-traffic and alone, every core", "passes"
   "test-top-ring-reset", "RING_CTRL.RESET under traffic and from the error state", "No record for discarded jobs, pointers 0, PHASE 1 on the next pass, other rings unaffected", "reset with each job state present", "plan"
   "test-top-reset", "rst_ni between edges in the middle of traffic, once at a random cycle, once in the cycle of the first result or record beat, once with secret jobs on every core and once with one secret job alone, a write and a read in the first cycle after release, a KEY_LOAD right after reset and a signature with it", "Every register at its reset value after power-on and after each reset, the first access taken with the key sweep shown running, no bus traffic until software sets the block up, every core's register file, scalar shares and staging banks zero and the key RAM zero after the sweep (read through the model), the loaded slot valid after the sweep, later records against the model", "reset at a random cycle, on a write beat, under secret jobs on every core and alone", "passes"
   "test-top-entropy-fail", "ent_health_fail_i raised during secret jobs and verifications", "ENTROPY_FAIL for secret jobs, verification unaffected, ENT_FAIL clears after refill and secret jobs then pass", "failure before, during and after the scalar phase", "passes"
   "test-top-reset-record", "RING_CTRL.RESET aimed at each cycle from 43 before to 4 after the completion record of a B-233 POINT_MUL and from 27 before that of a KEY_LOAD, one job a ring on rings 0 to 3 with their own offsets", "No result or record address of the ring on the bus after the RESET's write response, RING_CQ_TAIL and the queue after RESETTING clears, a writer without a written record leaves its slot empty and one with a written record keeps its key", "a reset before, in and after the record command", "passes"
   "test-top-entropy-late", "One-cycle health failures aimed at the last cycles of a B-233 POINT_MUL and KEY_GEN, with the latest cycle whose ABORT still ends the job ABORTED found by bisection", "ENTROPY_FAIL and nothing written but the record for a failure before that ABORT's cycle, the KEY_GEN's slot empty, OK with the result for a failure after the result's address", "failure before and after the status is final", "passes"
   "test-top-reset-enable", "RING_CTRL 0x5 and 0x7 on a ring whose three NOPs have their records, 0x5 with three B-233 POINT_MULs running, then two new jobs at index 0 and 1, and RING_TAIL and ENABLE writes aimed at each cycle from four before to four after the end of a reset, with RESETTING read beside them", "ENABLE 0 after the response, no descriptor read and no record of the ring after the RESET, all four pointers and RING_STATE 0 once RESETTING clears, the new jobs OK with PHASE 1 at index 0 and 1, a write ignored exactly when RESETTING reads 1 in its cycle and performed otherwise", "RESET with ENABLE idle and under jobs, a write on each side of the reset's end", "passes"
   "test-top-entropy-start", "Entropy failure states that clear at each cycle from four before to six after the start of a B-233 POINT_MUL on its core, and from one before to three after for a KEY_GEN and an ECDSA_SIGN, STATUS read in every cycle over three runs a case, and one ECDSA_VERIFY started in the failure state", "ENTROPY_FAIL with nothing written but the record when ENT_FAIL reads 1 in any cycle from the core's start on, OK with the result otherwise, the failed KEY_GEN's slot wiped and an ECDH on it KEY_POLICY, the verification's normal verdict", "a clear before, at, one and two cycles after and later than a secret job's start", "passes"
   "test-top-stage-discard", "One core, ring 1 a B-233 ECDSA_VERIFY that takes the core, ring 0 a NOP and three off-curve B-233 POINT_MULs whose second record write gets SLVERR, or an ABORT of ring 0, while index 2 is staged and its operand writes are held off by the clear of the released bank, the doorbell of index 2 moved one cycle a case", "Ring 0 in ERROR with ERR_CAUSE 2 and only the NOP's record, RESET clears it and a later job passes, and for the abort an ABORTED record for every fetched job, no assertion", "a discard and an abort in every cycle of index 2's staging", "passes"
   "test-top-reset-entropy-fail", "ent_health_fail_i and ent_valid_i high from power-on, through a reset and after it, and a reset during a secret job", "STATUS.ENT_FAIL at the flag's value in the first cycle after reset, no entropy word taken in that cycle and one in every cycle after it, the first access taken, a secret job ENTROPY_FAIL while the flag is set and OK after it clears and the buffer refills", "health failure through reset", "passes"
   "test-top-irq", "Completions with IRQ_ENABLE masks and W1C clears, plus unmapped, read-only and partial-strobe accesses and ring configuration clamps", "irq_o follows IRQ_STATUS and IRQ_ENABLE, writing 0 clears nothing, irq_o stays low with every bit masked, the register port's rules for odd accesses", "a masked bit, another ring's enable, two rings with one cleared", "passes"
   "test-top-arbitration", "Sixteen rings of NOPs in four priority levels released at once, then all sixteen at one level with weights 1 to 15 (1 and 15 both present), kept topped up for three rounds", "No fetch of a higher level after one of a lower level, each ring's share of fetches within one run of WEIGHT / (sum of WEIGHT), every grant run exactly WEIGHT fetches and in ascending ring order", "each priority level, weights 1 and 15", "passes"
   "test-top-random-mix", "Random verifications, point multiplications, ECDH, signatures, key loads with signatures from the loaded slot, verifications on loaded sect233k1 and secp384r1, point multiplications, ECDH and signatures on loaded secp384r1 and sect163k1, and descriptor or scalar faults over all sixteen rings and two contexts with random priorities and weights", "Every record, result, pointer and interrupt against the model, all four cores seen busy, STATUS.IDLE and every RING_HEAD at RING_TAIL at the end", "every opcode with every curve, ROM and loaded, completion out of ring order", "passes"
   "test-top-no-key-leak", "Key generation, key load, signing and ECDH with slot and memory keys on every ROM curve, every mapped register read again and again while the jobs run", "No 64-bit word of any private key, and no 32-bit window of one, on any register read data or DMA write beat", "slot and memory keys", "passes"
   "test-top-key-watch", "Two point multiplications each on P-256 and B-233 and two KEY_LOAD and ECDH pairs with the loaded slot on B-233, with full-length random scalars and keys, on the trace model", "No word of a scalar or key, plain or in Montgomery form mod n, at any bit offset of any register outside the staging and key RAMs, in any cycle from the first read of the job's descriptor to the write response of its record; the x coordinate of each job's point seen in a core register; every record and result against the model; all four cores busy", "point multiplication and slot ECDH, prime and binary", "fails, known issue"
   "test-top-fault", "P-256 verifications with one bit flipped, through the model's public variables, in the sequencer call state, PC, a return-stack entry, the stack pointer and loop counters 0 and 3, each at a fixed delay into the inversion or the joint multiplication, and b R mod p in the register file flipped after the check of Q", "FAULT with nothing written, the core zeroized (register file, scalar shares, ALU work registers, multiplier accumulator, staging banks), then a later job on the same core passing, with one FAULT allowed on the next job for a parity error still present when done is taken", "each sequencer register, the result check", "passes"
   "test-top-fault-proto", "The same with the flip in ipk_proto's controller, the set-up state (during set-up and idle), the copy engine command and busy, the bank state, the inversion exponent register, the scalar register's word select and the check unit state and mode, then verifications on a loaded secp128r1 table with the low bit of words_p or of field_mode flipped in the derivation's registered mode (derive_mode_q) while the set-up runs", "As test-top-fault, and for the loaded table the set-up busy in the cycle of the flip and back to idle within 8 cycles of it, before its derivation could finish", "each ipk_proto and ipk_chk register, the registered mode of a loaded set-up", "passes"
   "test-top-fault-secret", "P-256 point multiplications with a flip in the sequencer PC, loop counter 0 or the controller during the ladder, b R mod p flipped in the register file during the ladder, and an ECDH with a flip in a return-stack entry", "As test-top-fault, with the result area untouched", "the ladder, the result check before release", "passes"
   "test-top-fault-binary", "The same on the B-233 ladder: point multiplications with a flip in the sequencer PC or loop counter 0, an ECDH with a flip in a return-stack entry", "As test-top-fault-secret", "the binary ladder", "passes"
   "test-top-fault-record", "A B-233 point multiplication on ring 2 with loop counter 0 of its core flipped 6,000 cycles after it starts and ring 2's interrupt enabled, then a bad descriptor on ring 1, and a NOP and a second point multiplication on ring 2", "A record with FAULT, RESULT_WORDS 0 and its TAG, INDEX and PHASE, no write burst to the result block, irq_o rising only after the record's write response, IRQ_STATUS holding ring 2's bit alone, ERR_INFO with FAULT, ring 2 and the index and ERR_ADDR 0, the ring active without an error, the capture kept through a later error while VALID, the interrupt bit and irq_o cleared by writing 1, ERR_INFO cleared by writing 1 to VALID, the core zeroized, and the next jobs of the ring ending OK (the point multiplication against OpenSSL) and raising the interrupt again", "the record, error capture and interrupt of a FAULT job", "passes"
   "test-top-verify-cycles", "P-256 verifications from two contexts keeping four cores busy", "Cycles per job and core over the run, from the first descriptor read to the last completion response, at most 80,000; the span of each job is printed", "worst job over the run", "passes"
   "test-top-edwards-cycles", "Two POINT_MUL jobs with random scalars and points, then four honest OpenSSL Ed25519 signatures each checked by EDDSA_VERIFY cofactorless and cofactored, on edwards25519, every job alone in the block", "Every record against the model and OpenSSL's verdict, exactly one core busy span a job; the core time and the time from descriptor read to completion response are printed for the README", "both verification equations", "passes"
   "test-top-dispatch-idle", "A P-256 signature on ring 0 and a point multiplication on loaded sect571r1 (nine words) on ring 3, with seven P-256 verifications on each of rings 1 and 2 from two contexts, all rung at once", "Every record against the model; from the staging RAM and ipk_proto busy of each core, no core idle for more than 64 cycles while one of its banks holds a fully staged job it has not run; the verification interval over the run, four cores times the span from the first verification descriptor read to the last verification record response less the cores' time on the secret jobs, divided by the verifications, at most 80,000 cycles; the core, staging and start of every job printed, and the longest time a core was idle while a job waited staged behind another core's running job", "a short job staged behind a long one, both banks of every core in use", "passes"
   "test-top-const-time-p256", "POINT_MUL, ECDH, KEY_GEN and ECDSA_SIGN on P-256, 72 scalars or keys each (1, n - 1, one of 20 bits, 2, one of half length and 67 random ones) in one target per operation (-kp, -ecdh, -keygen, -sign), or 8 each in test-top-const-time-p256-short, three points, batches of four jobs at once from reset with the same entropy words (new words for each KEY_GEN and ECDSA_SIGN batch, so that keys and nonces differ)", "One core time (ipk_proto busy) and one descriptor-to-completion time for the jobs at each place in the batches of one operation", "each secret operation, edge scalars", "passes at 72 an operation on 0bd0468"
   "test-top-const-time-p224", "As test-top-const-time-p256 on P-224", "As test-top-const-time-p256", "as test-top-const-time-p256", "passes at 72 an operation on 0bd0468"
   "test-top-const-time-b283", "As test-top-const-time-p256 on B-283", "As test-top-const-time-p256", "as test-top-const-time-p256", "passes at 72 an operation on 0bd0468"
   "test-top-const-time-b233", "As test-top-const-time-p256 on B-233, with 8 scalars or keys each in the -short target", "As test-top-const-time-p256", "as test-top-const-time-p256", "passes at 72 an operation on 0bd0468"
   "test-top-const-time-ed25519", "As test-top-const-time-p256 on edwards25519 (seed 193), with KEY_LOAD of a memory key in place of ECDSA_SIGN (-keyload), which edwards25519 does not have, and an order-8 part on the third point, and with 8 scalars or keys each in the -short target", "As test-top-const-time-p256", "each secret operation on the Edwards ladder, cofactor clearing of a point outside the subgroup", "passes with 8 an operation and with 72 on each of -kp, -ecdh, -keygen and -keyload on f811ba7"
   "test-top-ladder-length", "Point multiplications on each ROM curve", "The ladder runs bitlen(h n) + 64 rw slots, counted from the control trace (448, 416, 426 and 539 for P-256, P-224, B-233 and B-283)", "each ROM curve", "passes"
   "test-top-trace-hash-p256", "POINT_MUL on P-256 of 0x2cc G and two random points in turn, repeated from reset with 64 scalars (1, n - 1 and 62 random ones, or 8 in test-top-trace-hash-p256-short) in 16 batches of four jobs at once, one on each core, the same bus timing and the same entropy words in every batch, on the trace model", "In every batch the same run length and block port hash, and on each core the same busy time and the same hash of its own control trace (see `Key-independent control`_)", "point multiplication, k = 1 and n - 1 on one core", "passes with 64 on 9db6f9d"
   "test-top-trace-hash-p224", "As test-top-trace-hash-p256 on P-224", "As test-top-trace-hash-p256", "as test-top-trace-hash-p256", "passes with 64 on 9db6f9d"
   "test-top-trace-hash-b283", "As test-top-trace-hash-p256 on B-283", "As test-top-trace-hash-p256", "as test-top-trace-hash-p256", "passes with 64 on 9db6f9d"
   "test-top-trace-hash-b233", "As test-top-trace-hash-p256 on B-233", "As test-top-trace-hash-p256", "as test-top-trace-hash-p256", "passes"
   "test-top-const-time-ed25519", "As test-top-const-time-p256 on edwards25519, with KEY_LOAD in place of ECDSA_SIGN, 8 scalars or keys each in the -short target", "As test-top-const-time-p256", "as test-top-const-time-p256", "passes with 8"
   "test-top-trace-hash-ed25519", "As test-top-trace-hash-p256 on edwards25519 (seed 192), with an order-8 part on the third point, and 8 scalars in test-top-trace-hash-ed25519-short", "As test-top-trace-hash-p256", "the Edwards ladder, k = 1 and n - 1 on one core", "passes with 8 and with 64 on 9db6f9d"
   "test-top-dom", "One point multiplication with a random scalar and point on each of B-233, B-283, P-224 and P-256, activity trace of every register recorded", "Difference-of-means test over the ladder slots on the whole block, on each unit and on each register of the core, no key candidate at 85% correctness or more", "each ROM curve, models v1 to v3 on scalar and select bits", "passes"
   "test-top-dom-ed25519", "As test-top-dom on edwards25519 alone (seed 194)", "As test-top-dom", "the Edwards ladder", "passes (best 58.7%)"
   "test-top-dom-planted", "test-top-dom on P-256 against a copy of the tree with dv/sca/planted_leak.patch applied (deliberate test bugs)", "A key candidate of 85% correctness or more is found", "the planted leak", "passes"
   "test-sca-planted-applies", "patch --dry-run of dv/sca/planted_leak.patch on the tree", "Every hunk of the planted leak applies, so that test-top-dom-planted and formal-keyind-planted of make signoff can build their copies", "each hunk", "passes"
   "test-top-keyload", "KEY_LOAD on every ROM curve followed by signing and ECDH with the slot, and loads that the specification refuses", "Q = dG against OpenSSL, the signature through ECDSA_do_verify, the shared secret, KEY_POLICY and SCALAR_INVALID for refused loads, slot state", "each ROM curve, each refusal", "passes"
   "test-top-scalar-edges", "ECDH, KEY_LOAD and signing with scalars 1, 2, n - 1, n and 0 on every ROM curve", "Results against OpenSSL, SCALAR_INVALID for 0 and n with nothing written", "each edge scalar on each ROM curve", "passes"
   "test-top-op-errors", "Descriptors of the secret operations with bad fields, bad points and missing usage bits", "BAD_DESCRIPTOR, POINT_INVALID and KEY_POLICY as the interface specification gives them, nothing written", "each error of the secret operations", "passes"
   "test-top-curve-change", "Jobs on alternating curves and operations, one at a time and in a burst, on the same cores", "Every result against OpenSSL and the model", "prime after binary and back, verification after a secret job", "passes"

Key-independent control
-----------------------

During a secret job the cycle count and every control, address, write-enable
and select signal must depend only on the operation and the curve. Three tests
check this in simulation, on the scalars, keys and points that they vary, and
one more shows that the difference-of-means test can fail.

The signal lists are taken from the elaborated design, not from name patterns.
``dv/sca/trace_signals.py`` reads the Yosys netlist of ``ipk_top`` after
``read_slang`` and ``proc`` and Verilator's JSON tree of the same design, and
writes two lists into ``$(BUILD)/sca``:

* ``registers.tsv`` holds every register of the block: each wire driven by a
  flip-flop or a latch (the register-file clock-gate enables) and each memory
  with a write port (register-file words, multiplier arrays, FIFOs, staging
  and key RAMs), mapped to Verilator's public names. The design has about
  3,430 of them.
* ``control.tsv`` holds the control trace of one core. It contains every field
  of every port of ``ipk_core``, of its instances (``ipk_proto``, ``ipk_seq``,
  ``ipk_mul``, ``ipk_alu``, ``ipk_rf``, ``ipk_chk`` and the curve ROM) and of
  the scalar register inside ``ipk_proto`` (``u_scalar``), except data fields.
  It also contains every register of ``ipk_seq``, ``ipk_chk`` and
  ``ipk_proto`` with all of its blocks, except the data registers named below.
  These are the PC, return stack, loop counters and call state of the
  sequencer, the job-controller state with the key and entropy handshakes, the
  scalar register's phase, step, word index, one-hot word select, chunk, slot
  count and parity, the register-file addresses, chunks and word enables, the
  unit valids, opcodes, moduli and destinations, and the multiplier's
  row-issue and dummy-row outputs. Struct ports and registers are split into
  their fields with the offsets of the elaborated type.

Data is left out of the control trace, and the list names every such field.
Data fields are those of type ``chunk_t`` or ``word_t`` (operands, results,
staging, key, entropy and curve ROM words, the carry word), the ALU compare
flags, and the two scalar shares of ``scalar_rsp_t`` and ``alu_req_t``, which
are the masked select of the ladder. Data registers are left out by name, and
``trace_signals.py`` gives the reason for each. A register counts as data only
if it holds shares, exponents, masks, offsets or other values derived from a
secret. In the scalar register these are the two share banks, the shares of k
from a prepared load, the exponents p - 2 and n - 2, the blinding factor t and
the offset X with the shift and carry bits of the sum t h n + X, and the fresh
bits, shared carry chains and cross terms of the masked pass over k. Outside
it they are the copy engine's operand words and compare flags and the staging
RAM. Everything else in the scalar register is hashed, so a phase, step or
word select that followed a bit of the scalar would change the hash. Fields
inside the cores are hashed in every cycle, whether their valid is high or
not. The block's own ports add their handshakes and the AXI addresses, lengths
and IDs while valid.

The trace model (``Vipk_top_trace``) makes public only the variables of these
two lists. ``trace_signals.py`` also writes ``trace_public.vlt``, with one
``public_flat_rd`` line for each module and variable named in the lists, and
the model is built with it instead of ``--public-flat-rw``, so Verilator can
still inline and split everything else. The model is several times faster for
it, and it holds exactly the signals that the trace, the hash and the operand
monitor of test-core-sign-mask and test-core-ladder-slots read.

test-top-trace-hash-p256 repeats POINT_MUL from reset with 64 scalars (1,
n - 1 and 62 random ones) on P-256, run by run on 0x2cc G and two random
points, since the control trace may depend on neither, with the same bus timing and
the same entropy words, and hashes the control trace of each core and the
block ports from the doorbell to the last completion. Its siblings
test-top-trace-hash-p224, -b283 and -b233 do the same on the other ROM curves
(``make test-top-trace-hash`` runs all four). The jobs run in batches of four,
one on each core, since the model simulates every core in every cycle whether
it is busy or not. Scalar i goes to batch i mod 16, so that 1 and n - 1 both
run on core 0. Jobs of one ring are dispatched in order, so the j-th core to
start runs the j-th job of the batch. Every batch must take the same number of
cycles and give the same hash of the block ports, and each core must give the
same busy time and the same hash of its own control fields in every batch. A
short last batch would leave a core idle and change these, so the scalar
count must be a multiple of four.

test-top-const-time-p256 and its siblings on P-224, B-283 and B-233 measure
the core time of each secret job (``busy_o`` of ``ipk_proto``, from dispatch
until its done is taken) and the time from the first read of the descriptor
to the write response of the completion record. They cover POINT_MUL, ECDH
with a memory key, KEY_GEN and ECDSA_SIGN with a memory key. The scalars (the
key for ECDH and signing) are 1, n - 1, one of 20 bits, 2, one of half the
length of n and then random ones, in that order, and the points rotate over
three random points. Each batch of four jobs starts from reset, and scalar i
goes to batch i mod b of b batches, as above. A point multiplication takes
about 26,000 cycles on B-233, 58,000 on B-283 and over 100,000 on the prime
curves, and the simulator manages a few thousand cycles a second, so
``make test`` runs 8 scalars per operation on P-256 and B-233 (the -short
targets), and ``make signoff`` runs 72 on each ROM curve (multiples of four,
to fill every batch). Signing also gets a new digest each time. Every batch of
POINT_MUL and ECDH uses the same entropy words. KEY_GEN and ECDSA_SIGN draw
their key or nonce from entropy, so each of their batches gets other words,
and the four KEY_GEN jobs write slots 0 to 3. To keep rejected candidates out of these runs, the entropy
model clears bit (bitlen(n) - 1) mod 32 of every word, so the first candidate
of every rejection sampling is accepted. The j-th job of every batch of one
operation and curve must take the same core time and the same block time. The
block time depends on the place in the batch, because the four jobs share the
bus and the completion writer, and a batch with fewer jobs has less traffic,
so both times are compared only between batches of one size.

Every secret job draws its random words from the one entropy port while the
other three jobs of the batch draw too, so its core time can depend on its
place in the batch (B-233 POINT_MUL takes 25,769 cycles at one place and
25,770 at the others), and the table gives the range over the four places. This is why the core time is compared among the jobs at one place in
batches of one size.

.. csv-table:: Core cycles of secret jobs, dispatch to done taken (make test-top-const-time)
   :header: "Curve", "POINT_MUL", "ECDH", "KEY_GEN", "ECDSA_SIGN"
   :widths: 10, 12, 12, 16, 12

   "B-233", "25,769 to 25,770", "25,764 to 25,765", "25,743 to 25,755", "32,692"
   "B-283", "57,190 to 57,191", "57,184 to 57,185", "57,136 to 57,160", "67,703 to 67,704"
   "P-224", "138,100 to 138,101", "138,095 to 138,096", "138,012 to 138,024", "144,673 to 144,675"
   "P-256", "148,836 to 148,837", "148,831 to 148,832", "148,748 to 148,760", "156,289 to 156,291"
   "edwards25519", "72,708 to 72,709", "73,374 to 73,375", "73,298 to 73,318", "none (KEY_LOAD 73,266 to 73,291)"

The table comes from the make signoff targets at 72 scalars or keys on
0bd0468, and on 822f09a for edwards25519, and the cycles of each target are
given in `Where the tests run`_.

edwards25519 runs the same tests, on seeds of its own. It has no signing, so
its timing test covers KEY_LOAD with a memory key instead, which clears the
cofactor of G like KEY_GEN does. The third of the three points carries a part
of order 8, so the point multiplication and ECDH also run on a point outside
the subgroup, whose cofactor ECDH clears before the ladder. ``make test`` runs
test-top-trace-hash-ed25519-short and test-top-const-time-ed25519-short at 8
scalars, and ``make signoff`` runs test-top-trace-hash-ed25519 at 64 and
test-top-const-time-ed25519-kp, -ecdh, -keygen and -keyload at 72. The
difference-of-means test on edwards25519 is a target of its own,
test-top-dom-ed25519, in ``make test``.

On 822f09a the edwards25519 ladder runs 448 slots of 138 cycles (the first of
149 in the difference-of-means run). Every batch of four point
multiplications in test-top-trace-hash-ed25519 takes 74,111 cycles from the
doorbell to the last record, and each core gives one control-trace hash over
the 64 scalars. The timing figures are in the table above.
test-top-dom-ed25519 gives a best key candidate of 58.7% (a digit register of
the multiplier's row). Before the slot reorder of the Edwards ladder it failed
at 100%, because in cycle 64 of every slot whether the data registers of both
register-file read ports changed followed the slot's select bit.
The read addresses are the same for every scalar, as the hash shows, so the
value read in that cycle equals the one read the cycle before for one value of
the select bit only. dv/known_issues.txt gives the figures.

The activity trace is the Hamming distance of every register of
``registers.tsv`` in every cycle, together with the set of registers whose
value changed. A register rewritten with its own value does not show, because
the trace reads values, while the register-file clock-gate enables show every
write of the register file. test-top-activity-trace checks the trace on a
probe design, with the probe's register list made by the same script.

test-top-dom runs the difference-of-means test of SCA Resistant Implementation
of the Montgomery kP-Algorithm, section 4.2, on the activity trace of one
point multiplication with a random scalar and point on each of B-233, B-283,
P-224 and P-256. The slots are cut where the ladder index of the sequencer's
scalar request changes in ladder mode. The bit processed in each slot is read
from the scalar response, where the two shares give k_i XOR k_i+1, and the
blinded scalar rebuilt from these bits must equal k mod n, which shows that the
slots and bits are those of the job. The test runs on the sum over all
registers, on the sum over each unit of the core and each unit outside the
cores, and on each register of the core, both its Hamming distance and whether
it was written. For each point of the mean slot it forms a key candidate and
compares it with the bit of the same slot, of the slot before and of the slot
after (the section's models v1 to v3), for the scalar bits k_i and for the
select bits k_i XOR k_i+1, and counts an inverted candidate as well. The first
and last slots are left out. A candidate of 85% correctness or more fails the
test. ``make test-top-dom`` gives best candidates of 59.3% on P-256, 61.0% on
P-224, 64.8% on B-233 and 57.6% on B-283.

The first runs of both tests on B-233 failed. In test-top-trace-hash the point
multiplications with k = 1 and k = n - 1 took the same 26,782 cycles, and
their control traces differed only in the register-zero flag of ``ipk_seq``
(``zero_q`` and its parity), which now stays clear in secret calls.
test-top-dom found a key candidate of 100% correctness against the select
bits as the best candidate of three runs in turn, each on a ladder changed
after the run before: the ALU work register ``work0_q`` (B-233, point 26),
word 0 of r6 (x1, P-256, point 4) and the data register of register-file read
port 0 (P-256 and P-224 at point 11, B-233 at point 28). Each time a register
went from one input of the masked select to its result, which flips no bits
for one bit value. The rules that the ladders now follow against this are
given in the microcode document (Secret calls). The test prints the best candidate of the units and of the single
registers with its point, and ``+list=70`` prints every candidate of 70% or
more.

test-top-dom-planted shows that this test can fail. It copies the tree into
``$(BUILD)/sca/planted``, applies ``dv/sca/planted_leak.patch`` (deliberate
test bugs, listed in ``dv/sca/planted_bugs.tsv``, never part of the product),
builds the copy, and runs test-top-dom on P-256 expecting a candidate of 85%
or more.

test-top-no-key-leak compares every register read and every DMA write beat
with every private key the test created or loaded. Keys made by KEY_GEN are not
known to the harness, so the test repeats its key generations with KEY_LOAD of
keys it chose.

test-top-key-watch looks for the same secrets inside the block. It binds the
register list of the trace model (``registers.tsv``) and, after every rising
edge, compares every register with every word of the scalars and keys of its
jobs, plain and in Montgomery form mod n. We compare by 32-bit pieces. A 64-bit
word at any bit offset of a register holds one aligned 32-bit piece at an
offset of 0 to 31 in the word, so each piece is looked up among those windows
of the watched words and a hit is confirmed on all 64 bits. A struct register
that holds a key word beside its tag is found this way (``u_keys.answer``,
bits 65 to 2). Words with fewer than 16 ones or 16 zeros are not watched,
because they turn up in counters and masks by chance. The staging and key RAMs
and their read registers are left out, because these SRAM macros hold operands
and keys by design. A register fails
the test when it holds a watched word in any cycle of that job's window, from
the first read of its descriptor to the write response of its record, and the
log names the register, the bits, the cycle, the job and the word. To show
that the watch reads live registers, the x coordinate of each job's point must
be seen in a core register during the job. ECDH runs on B-233 only, because a
P-256 key load and ECDH in a row would double the length of the run. Key
generation and signing are not among its jobs. The register file holds their
drawn k and d in the clear by design, so the secret core tests watch the
scalar register and the key port registers in those two jobs instead. The test
runs 199,524 cycles and took 74 to 80 CPU-seconds on the shared machine at a
load of about 20 (``make test-top-key-watch``).

With the scalar masked as it leaves the staging RAM or the key port, no
register of the cores holds a watched word. The test still fails on four
registers outside the cores, ahead of that point: the read buffer of
``ipk_dma`` and its output queue, and ``u_keys.answer``. Each now holds a word
only while it passes (24, 24, 258 and 8 word-cycles in the run of seed 157,
against 2,976,986 in the buffer when drained rows were not scrubbed), but the
test fails on any cycle in which a register holds a watched word, so it can
pass only when the bus manager carries secret words masked, which is not
built.
Before the masking, every core also held k in s0 (register-file entry 28) and,
for a few cycles, in the data register of register-file read port 0, the copy
engine's ``previous_q`` and the key path's ``key_word_q``. The known issue
gives the figures. A scratch copy of the test that watched the x coordinate of
the B-233 points as a secret found it in 54 more registers, among them the ALU
work registers, the squarer, the multiplier's operand, row and accumulator
registers and register-file entries 6, 15, 24 and 30.

The same property is proved on a two-copy miter of one core at two-word fields
(``make formal``, see `Formal proofs`_). The two copies get the same public inputs and
different scalars, and the proof shows that the control outputs stay equal at
every depth.

Formal proofs
-------------

.. csv-table:: Formal proofs
   :header: "Target", "Proves", "Depth and reach", "State"
   :widths: 16, 52, 24, 8

   "formal-sched", "The dispatcher of ipk_sched at two cores, two rings and four entries with its neighbours abstracted: a core and each staging bank have at most one owner, a staged job whose core is ready is dispatched within the bound of doc/sched.rst, jobs of one ring are dispatched in ring order, no reader or second writer of a slot is dispatched while a writer of the slot holds its reservation, and abort and zeroize leave no job without a record", "Unbounded (abc pdr); a cover task at depth 24 reaches a dispatch in the last cycle of each bound and a reader and a writer dispatched after waiting behind a writer", "passes"
   "formal-keys", "ipk_keys at two slots and two cores with the key RAM replaced by free read data: no slot is granted or written during a sweep, a sweep writes only empty slots, and a read is served only under its slot's current generation", "Unbounded (abc pdr); covers of a sweep with requests waiting and of a stale read, within depth 48", "passes"
   "formal-host", "ipk_host at two rings with its AXI4-Lite front end: an interrupt bit is never lost against a clear, the software pointers stay inside the ring, and the ring configuration is frozen while the ring is enabled or busy. The fetch-once and one-record-per-descriptor rules are checked in simulation only, by formal/host/ipk_ring_bind.sv in every top-level test", "Unbounded (abc pdr); covers within depth 16", "passes"
   "formal-dma", "ipk_dma: AR held and stable, at most eight reads outstanding, every R taken (unbounded); one response per read command in order, AW and W held and stable, no W beat before its AW, AWLEN + 1 beats per burst, and a failed bounds check writes nothing (bounded)", "Read ports unbounded (3-step k-induction); read order and write tasks to depth 12, bounds to depth 10 (a known issue); reach tasks for each", "passes"
   "formal-axi", "The AXI4-Lite subordinate of ipk_host_axil: valid held until ready, payload stable, one response per request", "Unbounded (abc pdr) with a reach task", "passes"
   "formal-keyind (``make formal``)", "Two copies of the whole core, job controller (ipk_proto) included, at two-word fields under the same public inputs, each with its own staging secrets, key-slot and entropy words, register data, scalar data and masks: every control, address, write-enable and select signal is equal in every cycle (see doc/formal.rst). formal-keyind-sim runs the same assertion in Verilator on random secrets, and formal-keyind-planted must fail the proof with the planted leak of the side-channel test", "Unbounded (2-step k-induction on the equality of every control flop of the two copies); the reach check (formal-keyind-reach, under make signoff) reaches a secret job at the start of its curve set-up, on any table and on an Edwards table (step 34)", "passes; formal-keyind-planted fails the proof as it must (make signoff)"

Cycle targets
-------------

.. csv-table:: Targets and the tests that measure them
   :header: "Target", "Figure", "Measured by", "State"
   :widths: 36, 20, 20, 7

   "P-256 verification per job and core, DMA included, two contexts, four cores busy", "80,000 cycles at most", "test-top-verify-cycles", "passes"
   "B-233 ladder slot with the multiplier busy in every cycle", "48 cycles", "test-seq-b233-slot", "fails, known issue"
   "Secret-scalar operation time independent of scalar and point", "one count per operation and curve", "test-top-const-time-p256, -p224, -b283, -b233 and -ed25519", "passes"
   "Difference-of-means key candidates, B-233, B-283, P-224, P-256", "below 85% correctness", "test-top-dom", "passes"
   "Difference-of-means key candidates, edwards25519", "below 85% correctness", "test-top-dom-ed25519", "passes (best 58.7%)"

At 80 MHz the first target gives 4,000 P-256 verifications per second from
four cores. A missed target is a failing check and goes into
dv/known_issues.txt with its measured figure.

``make test-top-edwards-cycles`` measures edwards25519 jobs alone in the
block on 822f09a. A point multiplication takes 72,708 cycles in the core and
72,846 to 72,976 from the descriptor read to the completion response. Over
four OpenSSL Ed25519 signatures, a cofactorless verification takes 32,867 to
33,751 cycles in the core (33,007 to 33,876 from descriptor to completion) and
a cofactored one 33,639 to 34,523 (33,768 to 34,671). The requirements set no
cycle target on edwards25519, so the test checks the results and prints the
cycles.

The measured figures are these. ``make test-top-verify-cycles`` measures a
throughput of 69,541 cycles per job and core. The target is met by this
sustained interval, because a job's wait behind its core's previous job is not
part of its verification. The same test prints each job's span from its first
descriptor read to its completion response, up to 140,345 cycles, since a job
is fetched into the free staging bank while its core still runs the previous
one. On the core alone, ``make test-core-p256`` measures 69,074 cycles
from dispatch to done for one P-256 verification, and ``make test-core-worst``
measures 74,060 cycles for the case with an addition in 255 of the 256 slots.
``make test-seq-b233-slot`` measures 11,217 cycles for the 233 slots of a
B-233 ladder routine (48.14 a slot), of which the loop takes 11,179 cycles
(47.98 a slot, slots of 43 to 48 cycles), while the multiplier issues a row in
every cycle.

Corner cases
------------

.. csv-table:: Corner cases of the requirements
   :header: "Case", "Tests"
   :widths: 40, 40

   "Scalars 1, n - 1 and n, long runs of leading zeros", "test-top-kp, test-top-const-time"
   "Intermediate doubling inside the joint addition", "test-top-joint-doubling"
   "Sum at infinity in verification", "test-core-p256, test-core-p224, test-top-sum-infinity"
   "Entropy health failure mid-job", "test-top-entropy-fail, test-top-entropy-late, test-top-entropy-start, test-top-reset-entropy-fail, test-top-result-order, test-rng"
   "Curve change between back-to-back jobs on one core", "test-top-curve-switch"
   "Abort under traffic", "test-top-abort, test-top-abort-secret, test-top-stage-discard, test-sched, test-sched-units"
   "Reset under traffic and an access in the first cycle after reset", "test-top-reset, test-top-reset-record, test-top-reset-enable, test-top-reset-entropy-fail, test-host-regs, test-keys, test-dma, test-rng, test-fifo, test-rf, test-mul-control, test-chk, test-core-p224, test-sched"
   "Backpressure on every channel", "test-top-random-mix, test-dma, test-host-regs, test-sched"
   "Small key 0x2cc on B-233", "test-top-kp-thesis"
   "Every row of the design review", "doc/design_review.rst names the test for each row"

Mutants
-------

``make mutants`` applies the one-line faults of the mutant table to copies of
the RTL and runs each against the test named in its row. A unit's mutants join
CI once its own tests pass. Coverage is described at the end of this section.

Where the tests run
-------------------

CI runs ``.ci/run`` on a clean clone for every landing. It runs ``make lint``
and ``make elab``, then ``make COVERAGE=1 test`` with ``make formal`` and
``make mutant-proofs`` beside it, then ``make coverage`` on the data of that
run, and last the mutant rows (``make COVERAGE=1 mutant-rows``), whose copies
then find the objects of the tree in ccache. Every stage gets ``JOBS`` from
``nproc`` and the memory. CI must finish in about half an hour on eight cores
and well within two hours on two, so the long tests run in ``make signoff``
instead, outside CI, before a release.
``make test`` keeps each stated target at a size that still checks it: the
timing test and the control-trace hash on one prime and one binary ROM curve
and on edwards25519, the difference-of-means test on all four ROM curves and
on edwards25519, the P-256 verification cycles and the B-233 slot.

A reduced sweep keeps its edge cases and at least two batches to compare. The
control-trace hash needs two batches of four jobs, so 8 scalars put 1 and
n - 1 on core 0 in different batches. The timing test needs two batches for
each operation, so 8 scalars hold the five edge scalars and three random ones.
B-233 is the fastest curve, so its hash runs the full 64 scalars in CI, and
its timing test runs 8 scalars an operation like P-256.

A test that repeats what others check in CI also runs only in
``make signoff``. test-top-sign and -ecdh sign and run ECDH on every ROM
curve, which test-top-scalar-edges, -no-key-leak and -keygen-sign also do.
test-top-kp multiplies by the edge scalars on every ROM curve, which the
timing tests do on P-256 and B-233, and test-top-kp-thesis and -kp-cofactor
multiply on B-233 and B-283, and test-top-cover-points runs one P-224 point
multiplication. test-top-sign-order-words signs with more order
words than field words, as test-top-sign-top-word does on a smaller curve.
test-top-loaded-curves runs every operation on seven loaded curves up to nine words, and CI keeps a
nine-word point multiplication in test-core-loaded-ops-chunks9-kp and another
in test-top-dispatch-idle. The other nine-word parts of test-core-loaded-ops
check the case of more field chunks than order chunks that the five-word parts
check in CI. test-top-binary-full-words-wide runs the ten ladders of five to
nine words of binary fields of degree 320 to 576 (under 140 CPU-seconds), while CI
keeps degrees 128 to 256 in test-top-binary-full-words and
test-core-loaded-ops-full-words.

``make signoff`` on e9e50a5, whose RTL is that of release 1.0, ran every
signoff target in the table below with ``JOBS=3``, and all 49 passed. The last
column gives the cycles and results of the runs it names.

.. csv-table:: Tests in make signoff, and the sweeps that make test runs reduced
   :header: "Test", "make test", "make signoff", "Cycles, last result"
   :widths: 30, 22, 24, 24

   "test-top-trace-hash-b233", "64 scalars", "", "429,552 on 9db6f9d, passes"
   "test-top-trace-hash-p256", "8 scalars (-short)", "64 scalars", "300,692 (-short) and 2,405,536 with 64 on 9db6f9d, both pass"
   "test-top-trace-hash-p224, -b283", "", "64 scalars", "2,224,352 and 940,144 on 9db6f9d, both pass"
   "test-top-const-time-p256", "8 scalars an operation (-short)", "72 an operation, one target each (-kp, -ecdh, -keygen, -sign)", "1,211,980 (-short), passes; 2,694,042 for each of -kp, -ecdh and -keygen and 2,825,694 for -sign on 0bd0468, all pass; -sign passes again on a796b51 with new nonces in each batch"
   "test-top-const-time-b233", "8 scalars an operation (-short)", "72 an operation, one target each", "passes with 8 (665,664 cycles with 24); 476,964 for -kp and -ecdh, 481,716 for -keygen and 603,810 for -sign on 0bd0468, all pass; -sign passes again on a796b51 with new nonces in each batch"
   "test-top-const-time-p224, -b283", "", "72 an operation, one target each", "On 0bd0468, P-224 2,501,496 for each of -kp, -ecdh and -keygen and 2,619,000 for -sign, B-283 1,045,332 for each of the first three and 1,233,126 for -sign, all pass; the three -sign targets pass again on a796b51 with new nonces in each batch"
   "test-top-dom", "all four curves", "", "372,770, passes (on f811ba7 too)"
   "test-top-dom-ed25519", "edwards25519", "", "73,157 on 822f09a, passes (best 58.7%); failed at 100.0% before the slot reorder of the Edwards ladder"
   "test-top-trace-hash-ed25519", "8 scalars (-short)", "64 scalars", "148,336 (-short) and 1,186,688 on 9db6f9d, both pass (28 and 281 CPU-s on f811ba7)"
   "test-top-const-time-ed25519", "8 scalars an operation (-short)", "72 an operation, one target each (-kp, -ecdh, -keygen, -keyload)", "591,642 (-short) in 124 CPU-s, passes; 1,323,018, 1,337,166, 1,337,112 and 1,332,270 for -kp, -ecdh, -keygen and -keyload on 822f09a, all pass (259 to 293 CPU-s each on f811ba7)"
   "test-top-dom-planted", "", "P-256 on the planted copy", "149,265 on 4cec876, best key candidate 100.0%, passes"
   "test-top-curve-switch, -keyload, -ladder-length, -key-sweep, -curve-change, -fault-proto, -fault-secret, -loaded-wide", "", "in full", "1,562,808, 1,261,786, 1,115,934, 935,708, 939,596, 729,322, 577,308 and 767,334 on 0bd0468, all pass; -fault-proto with its loaded set-up sites 931,843 on 320160e, passes"
   "test-top-loaded-wide-nine", "", "in full", "3,111,027 on 0bd0468, passes"
   "test-top-loaded-curves", "", "in full", "3,396,435 on 0bd0468, passes"
   "test-top-kp, -sign, -ecdh, -sign-order-words", "", "in full", "598,131, 690,981, 740,670 and 592,659 on 0bd0468, all pass"
   "test-top-verify-cofactor, -sign-redraw", "", "in full", "901,872 and 250,284 on 0bd0468, both pass"
   "test-top-random-mix", "16 jobs", "48 jobs (test-top-random-mix-full)", "1,800,897 for 48 jobs on 0bd0468, passes"
   "test-core-loaded-ops-chunks9-ecdh, -sign, -verify, -binary, -compare, -mont", "", "in full", "all pass on 0bd0468"
   "test-core-loaded-ops-p521, -b571", "", "in full", "both pass on 0bd0468"
   "test-top-binary-full-words-wide", "", "in full", "420,930 on 0bd0468, passes"
   "formal-keyind-reach, formal-keyind-planted", "", "the reach and leak tasks of the key-independence miter", "reach passes on 0bd0468 (cover in step 34) and on 2cb5cf3 with the Edwards cover (both in step 34), the planted leak fails the proof with an induction-step counterexample on 4cec876, as it must"

The cycle counts come from the last line of each test's log. The top-level
model simulates about 2,300 to 3,300 cycles a CPU-second on the shared
machine, depending on its load, and a quarter fewer with the coverage
counters. The trace model is slower still, because the registers of the
signal lists are public there and the activity trace is recorded. The README gives the
CPU time of the last clean-clone CI run.

``make mutants`` runs the mutant proofs of ``make mutant-proofs`` and then
``scripts/mutants run``, which applies each row of ``dv/mutants.tsv`` to its
own copy of the tree and runs the tests named in the row. A row is killed when
one of its tests reports the failure itself, with its failure count, an
assertion, ``$fatal`` or ``$stop``. A build error or a test that ends without
such a report gives no verdict, which fails the run. A row that survives
counts as proved when ``dv/mutants_proved.tsv`` names the proof of it in
``make mutant-proofs`` (see doc/formal.rst), and as waived when
``dv/mutants_waived.tsv`` gives its reason. The run prints one line a row and
then the count of rows killed, survived, proved, waived, survived but listed
in dv/known_issues.txt, without a verdict, gone and not building. It fails on
a survivor that is not proved, waived or listed, on a row without a verdict,
and when more than two rows are waived.

A row that ``dv/mutants_proved.tsv`` names is applied and linted but runs no
test, because ``make mutants`` has just proved it again. The other rows run
their tests in the order of the table and stop at the first failure, so a
row should name first a test that kills it. The copies live under
``build/mutants/<row>`` and compile through ccache like the tree itself
(``.ci/run`` sets ``OBJCACHE=ccache`` and puts ``CCACHE_BASEDIR`` at the top of
the tree). A copy built with the flags of the tree's own build, after it,
compiles again only the C++ files that its fault changes, so CI runs the rows
after ``make COVERAGE=1 test`` and with ``COVERAGE=1``. How much that saves
depends on the row. Row 36 changes 12 of the 58 C++ files of ipk_top (31% of
its C++), and ``COVERAGE=1 scripts/mutants run 36`` after a build of the tree
took 218 CPU-seconds, its test included. Row 35 changes a member of the core's
model class, so every file of the core model is compiled again (140
CPU-seconds for the whole row without counters).
No core-level test kills row 36, whose fault only shows when the order has
more words than the field: test-core-loaded-ops-chunks5-sign, -wide and
-cofactor pass on its copy (21, 152 and 28 passed, 0 failed). Its row keeps
test-top-sign-top-word first, which the run of the whole table found to kill
it.

The proofs of rows 5 and 10 are miters of the original and the mutant, like
those of rows 22 and 32, in which we assert that every register but the
mutated one is equal in both copies and that the mutated one is equal whenever
it is read. k-induction then needs one step. On the shared machine
``make JOBS=2 mutant-proof-keys-stale`` took 28 s of CPU time and
``make JOBS=2 mutant-proof-alu-square`` 64 s (user and system), where the eqy
proof of row 5 that they replace took 238 s. All five proofs of
``make JOBS=1 mutant-proofs`` took 640 s, most of it in rows 22 and 15.

Rows 1 to 36 were drawn by ``scripts/mutants draw`` unit by unit. None has
been redrawn and no fault has been rewritten. When an RTL change moves a line,
``scripts/mutants relocate`` gives the row the number at which its unchanged
text now stands. Rows 17, 18, 19, 20, 21, 22, 30, 33, 34 and 36 have moved so.
Row 22 has also taken the formatter's spacing of its line
(``borrow_p_q <= 1'b0``, the same fault), and row 36 names two more tests
than it was drawn with. Rows 31 to 36 dropped out of the table in one commit
and came back unchanged in the next.

Rows 38 to 45 were drawn after the Edwards work, once and before any run, with
``scripts/mutants draw`` over the files it changed most: four ipk_proto rows
over ipk_proto_steps_secret_edwards.sv, ipk_proto_steps_verify_edwards.sv,
ipk_proto_setup.sv, ipk_proto_derive.sv and ipk_proto_scalar.sv, two ipk_chk
rows over ipk_chk.sv and two ipk_sched rows over ipk_sched_decode.sv. The
script draws over whole files, so three of the four ipk_proto rows fell on
older lines of ipk_proto_scalar.sv. Row 42 (the FAULT of a curve-mode upset at
the clear of a job dropped) survived test-chk and both edwards25519 core tests,
and test-chk now upsets the mode parity for less than a cycle across a clear
and kills it. Rows 39, 44 and 45 are killed by the first test they name, and
rows 40 and 43 are proved equivalent. Row 38 (the mask draw of the blinding
preparation advancing without a random word) leaves the preparation waiting,
so two jobs of test-core-edwards-loaded run out of time, and the cycle
watchdog of the core harness ends the test at the next dispatch, which kills
the row. test-proto-scalar, which the row names last, fails on the row's copy
when it is run alone. Row 41 (the mask of k drawn with p's word count instead
of n's) survived the five tests it was drawn with, because every Edwards curve
of those tests has wp = wn. test-top-mask-field-words was added to the row and
kills it on its loaded Edwards curve with wp 3 and wn 2, where POINT_MUL and
ECDH end with SCALAR_INVALID and take two random words fewer than the
interface gives.

Row 11 negated the zeroize test of a register-file word's write data
(``if (zeroize_i)``). The register file now clears the write data once per
port, so the line is gone and the row is reported as gone. It stays in the
table as drawn. Row 37 carries the same fault to the line that now makes that
decision, ``assign write_data[p] = zeroize_i ? '0 : wr_i[p].data``, with the
condition negated. This fault was written by hand, because the operator list
would pick another operator for the new line.

.. csv-table:: Rows that no test kills
   :header: "Row", "Unit", "Fault", "Outcome"
   :widths: 6, 12, 40, 42

   "5", "ipk_keys", "``pipe_stale`` reset to one", "proved equivalent, SymbiYosys miter (``make mutant-proof-keys-stale``)"
   "10", "ipk_alu", "``out_square`` reset to one", "proved equivalent, SymbiYosys miter (``make mutant-proof-alu-square``)"
   "15", "ipk_mul", "``older`` set to one by a zeroize", "proved equivalent, SymbiYosys lemma and miter (``make mutant-proof-mul-older``)"
   "22", "ipk_proto", "``borrow_p_q`` reset to one", "proved equivalent, SymbiYosys miter (``make mutant-proof-scalar-borrow``)"
   "32", "ipk_proto", "``modulus_q`` set to ones by an abort", "proved equivalent, SymbiYosys miter (``make mutant-proof-random-abort``)"
   "40", "ipk_proto", "``stage_word_q`` set to ones by a clear", "proved equivalent, SymbiYosys miter (``make mutant-proof-scalar-stage``)"
   "43", "ipk_chk", "result of a signature compare set to one after its first flags", "proved equivalent, SymbiYosys miter (``make mutant-proof-chk-compare``)"

The last run of the whole table was ``scripts/mutants run`` with the proofs
of ``make mutant-proofs`` run on their own, on the RTL of 25c84da.

.. csv-table:: Mutant run
   :header: "Killed", "Survived", "Proved", "Waived", "Survived but listed", "Without a verdict", "Gone", "Not building"
   :widths: 12, 12, 12, 12, 14, 14, 12, 12

   "31", "0", "5", "0", "0", "0", "1", "0"

No row is waived, so the two waivers that the specification allows are
unused. Rows 15 and 22 were waived before their proofs were written.

Coverage
--------

``make COVERAGE=1 test coverage`` collects coverage from one run of the
suite, so that CI needs no second run. With ``COVERAGE=1`` every Verilator
build of a unit or top-level test gets the flags of the make variable
``COVERAGE_FLAGS``, and every run writes its own data file,
``$(BUILD)/coverage/<test>.dat``. The flags are ``--coverage-line``, which
counts lines and branches, and ``--coverage-user``, which counts the cover
points. Toggle coverage is not collected. The counters keep Verilator from
splitting some bit-sliced adders, so the flags also turn off the UNOPTFLAT
warning, which ``make lint`` still checks. A plain ``make test`` builds every
model without the counters.

Two Verilator configuration files decide where counters go. The first,
dv/cover/coverage.vlt, is part of ``COVERAGE_FLAGS`` and leaves out the two
generated ROMs. The second, dv/cover/top.vlt, is read by the top-level model
only and turns the counters off for every file of rtl/core/. The core's units
are therefore counted from their own unit tests and from the core-level tests
(``test-core-*``, test-setup, test-seq-units and the like), and a core line that
only a top-level test reaches (an abort, a zeroize or an entropy failure
against a running job, for example) counts as missed. We accept that because
four instrumented cores would make the top-level model several times larger.
With top.vlt, the top-level model verilates to 55.1 MB of C++ against
52.3 MB without counters. The cover points bound into ``ipk_proto`` sit in
dv/cover/ and are still counted in the top-level model. The side-channel trace
model (test-top-trace-hash, test-top-dom, test-core-sign-mask,
test-core-ladder-slots) is built without counters, and the tests that simulate
no RTL write no data. The Makefile lists these tests in ``UNCOVERED_TESTS``.
The mutant copies take the flags of the make that runs them, so in CI they
carry the counters too, and their data stays in each copy.

``make coverage`` runs no test. It merges the data files with
``verilator_coverage --write``, prints the line and branch figures of every
module and in total, prints each cover point as hit or missed, and fails when
a data file is missing, when a line of the merged data is not understood, or
when a figure is below 90% or a cover point is missed without a line in
dv/known_issues.txt. A listed figure or point is printed as KNOWN and does not
fail the run.

Verilator tells line and branch points apart by their type. A line point
(``t=line``) counts one block of statements, such as a process body, each arm
of an ``if`` with an ``else`` and each case item. A branch point
(``t=branch``) counts one arm of an ``if`` without an ``else`` (the missing
arm is a point of its own) or of a conditional operator. The figures cover
the files of rtl/ only. A point is hit when any instance of its module hit it
in any test. The exclusions are listed with their reasons in
dv/coverage_exclusions.txt: the two generated ROMs, every ``ifndef
SYNTHESIS`` block, which holds a module's assertions, and single points that
no input can reach. A single point is named by file, line and Verilator's
label for it, for example ``rtl/core/ipk_alu_fold.sv:26:else``, so that the
arm that is reached on the same line still counts. Such an exclusion is a
claim, so ``make coverage`` fails when the point is hit, or when its file is
in the data but the point is not, as happens after the line moves.

Before the merge, every data file is read once. ``verilator_coverage``
skips a line it cannot read without a word, so an empty file, a file without
the data header or with a damaged line fails the run.

The cover points are SVA ``cover property`` statements in dv/cover/, one bind
module per unit, bound into the top-level model. Two of them are also bound
into a unit testbench, because the top-level tests do not reach some of their
points. At the top level the scheduler's front end is the only read client of
ipk_dma and waits for each command's data before the next, so it never has
eight reads outstanding. ipk_sched's dispatcher refuses another context's key
writer from the slot metadata before its reservation reaches ipk_keys, so a
refusal by ipk_keys itself needs the owner to change between the two checks,
which no top-level test arranges. test-dma and test-keys drive both cases
directly. With ``COVERAGE=1``,
dv/dma/unit.mk builds ipk_dma_rd_cover.sv into test-dma and dv/keys/unit.mk
builds ipk_keys_cover.sv into test-keys. Each point is reported as hit or
missed under the name ``cover-<unit>.<label>``, for example
``cover-ipk_dma_rd.reads_outstanding_8``. The name leaves out the hierarchy,
which differs between the two models, so a point counts as hit when any data
file hit it.

.. csv-table:: Cover points
   :header: "File", "Bound into", "Points"
   :widths: 22, 14, 52

   "ipk_proto_cover.sv", "ipk_proto", "Every operation on every ROM curve and on a loaded curve, every operation on each field type (prime, binary fast path, binary Montgomery), field word counts 2 to 9 of prime and binary curves and order word counts 2 to 9, each completed with OK. Ring abort and key zeroize against the queued job and each phase of the running job (header and set-up, operand copies, random draw, routine call, key slot access, scalar load and blinding, result store, finish). A kill in the cycle in which the queued job starts (kill_at_start), which lands on the starting job. An entropy failure against an idle core, a public job and each phase of a secret job"
   "ipk_sched_cover.sv", "ipk_sched", "A ring full, a ring empty, a full completion queue, ring abort of an idle ring, during a fetch and against each state of the job table (staging, staged, dispatched, done, writing), key zeroize against each state of the job table"
   "ipk_sched_comp_cover.sv", "ipk_sched_comp", "Every status code in a completion record, a completion record that meets a bus error"
   "ipk_sched_front_cover.sv", "ipk_sched_front", "Every cause of BAD_DESCRIPTOR, KEY_POLICY at the descriptor check, a descriptor read error, a curve header outside the window, with a read error or invalid, and each range check failing"
   "ipk_dma_rd_cover.sv", "ipk_dma_rd, also in test-dma", "Eight reads outstanding, and a ninth burst waiting"
   "ipk_keys_cover.sv", "ipk_keys, also in test-keys", "Every change of slot state (empty to pending, pending to valid, pending to empty, valid to pending, valid to empty), zeroize of one slot and of all, a zeroize during a sweep, a refused reservation"
   "ipk_top_cover.sv", "ipk_top", "Reset while a register access, a memory read, a memory write or an entropy transfer is under way, while the key sweep runs and while a core is busy, and a register access in the first cycle after the block leaves reset"

Tests for the cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~

Some cover points are met by no ordinary test, because the case lasts only a
few cycles or needs the bus to be slow. The tests below aim at them. They
check their jobs against the reference model like every other top-level test.
Where the testbench can see the case, as the controller state of a core, the
test also checks that it met the case it aimed at.

test-top-cover-phases aims a ring abort, a key zeroize and an entropy failure
at each phase of a running job. It first runs one B-233 key generation and
records the controller state of its core after every edge, which gives the
cycle at which each phase starts and ends, counted from the core's first cycle
out of idle. A job of the same kind then runs again, and the RING_CTRL or
KEY_CMD write is offered with no delay in the cycle that puts the kill into
the middle of the chosen phase. The kill is taken three cycles after the first
cycle of a RING_CTRL write and two after a KEY_CMD write, which the test
measures on its first abort and zeroize and then checks on every one. Repeated
jobs keep their timing because the entropy port offers a word in every cycle
and every word has bit 8 clear, so each B-233 candidate (233-bit n) is
accepted at once. For the key read the test uses a signature with the slot of
the first key generation. For the finish phase it sends a second kill while
the first one's zeroize runs. The entropy flag reaches every core in the cycle
it rises, so the test raises it in the first cycle of the phase, with set-up
standing for the header phase, because the header has not yet named the job
secret in its first cycles. Five key generations on four cores leave one job
queued for the abort and zeroize of a queued job.

.. csv-table:: Tests for the cover points
   :header: "Test", "Drives", "Cover points", "CPU seconds", "State"
   :widths: 18, 40, 26, 8, 8

   "test-top-cover-phases", "B-233 key generations and signatures with slot keys, each killed or failed at a chosen cycle, then five key generations at once, aborted and then zeroized", "abort and zeroize against the queued job and every phase but the zeroize of the key read, an entropy failure against an idle core, a public job and every phase of a secret job", "57", "passes"
   "test-top-cover-key-zeroize", "As test-top-cover-phases, as far as a zeroize aimed at the key read of a signature", "zeroize against the key read", "18", "passes"
   "test-top-cover-ring", "Each descriptor field rule broken on its own, a ring of four entries filled while its completion queue is full, signatures with an empty slot under read responses 200 cycles and write responses 1,200 cycles late, aborted and zeroized, and a key generation with a signature waiting behind it, aborted and zeroized, and writes to the base and size registers of an enabled ring", "every cause of BAD_DESCRIPTOR, a full ring and completion queue, abort and zeroize against every state of the job table", "13", "passes"
   "test-top-cover-window-write", "A B-233 point multiplication whose result block crosses a 4 KiB page, with context 0's window cut at that page while the first burst waits for its address handshake", "a result write that fails the DMA's recheck (BOUNDS)", "17", "passes"
   "test-top-cover-window-read", "A loaded sect233k1 verification with the window cut between the two bursts of its curve table read", "a read that fails the DMA's recheck", "0.3", "passes"
   "test-top-cover-reset", "Reset with a register write and a register read waiting for their response, reset while descriptor read data is on the bus, reset during the key sweep, and a zeroize of every slot during the next sweep", "reset during a register access, a memory read and the sweep, zeroize during the sweep", "1.5", "passes"
   "test-top-cover-words", "OpenSSL-signed verifications on loaded c2pnb368w1 and sect409k1, side by side on two cores (134,381 and 166,850 cycles)", "six and seven binary field words, six and seven order words", "81", "passes, in make signoff"
   "test-top-cover-points", "Sixteen jobs in one ring on the four cores: a P-224 point multiplication, OpenSSL signatures verified on B-233 and B-283, verifications on four loaded prime curves of 257, 385, 449 and 513 bits with a 65-bit n, signing, verification, ECDH and point multiplication on a loaded curve in carry-less Montgomery mode, verifications on a subfield curve of degree 485, sect409k1 and c2pnb368w1, and two sect163k1 tables with a reserved header bit and with b = 0", "P-224 point multiplication, B-233 and B-283 verification, ECDH on a loaded curve, the four operations in binary Montgomery mode, prime field words 5, 7, 8 and 9, binary field words 6, 7 and 8, order words 7 and 8, CURVE_INVALID in a completion record, an invalid curve header", "134", "passes"

test-top-cover-points gathers the cover points that the long tests of ``make
signoff`` reach, one job for each, on the cheapest curve that reaches it. The
curves that OpenSSL lacks are built by the test and handed to OpenSSL as
groups of their own, which then gives every expected result. A prime field of
five, seven, eight or nine words gets y^2 = x^3 + b over p = h n - 1, with n a
prime of 65 bits and h a multiple of 6, which is supersingular with p + 1 = h n
points. The joint multiplication then runs over the 65 bits of n, however
wide the field is. The cofactor of these curves is far wider than the one word that a
curve table holds, so their tables carry h = 1. A verification never blinds a
scalar with h, and G, Q and the sum all lie in the subgroup of order n, so the
verdict of OpenSSL on the true group still holds. Their signatures, and those
on the binary curves of six to eight words, are made for chosen public scalars
u1 and u2 below 16: R = u1 G + u2 Q, r = x(R) mod n, s = r / u2 and e = u1 s.
The joint multiplication is then mostly doublings, and OpenSSL must accept
each signature before the job is sent. The eight-word binary curve is y^2 + xy
= x^3 + x^2 + b over GF(2)[x]/(x^485 + x^17 + x^16 + x^6 + 1) with b in
GF(2^5), counted from its traces as in test-core-loaded-ops-chunks9-binary,
with h = 42 and a prime n of eight words. The curve in carry-less Montgomery
mode is y^2 + xy = x^3 + x^2 + 1 over the reciprocal of sect163k1's
polynomial, x^163 + x^160 + x^157 + x^156 + 1, whose group is sect163k1's.

The jobs go into the ring in an order that pairs long jobs with short ones on
each core, because the scheduler stages the first eight two to a core and each
later one on the core that frees a bank first. The test then takes 262,515
cycles, against 300,579 in the order in which it builds them. Its instrumented
run (``make COVERAGE=1 test-top-cover-points``) hits each of the 19 cover
points it aims at, status_curve_invalid twice and the others once. With
them it took 133.6 CPU-seconds, and without them 76.8 (95.9 to 127.4 in three
runs of the longer order, as the load of the machine changed).

No job here reaches two binary field words. The only degree of two words is
128, which test-top-binary-full-words runs in ``make test``.

The CPU seconds are user and system time of one instrumented run each on the
shared machine, which was heavily loaded. test-top-cover-words is over the
one-minute guide for a test in ``make test``, so it runs under ``make
signoff``, and ``make coverage``, which merges the data of ``make test`` only,
does not count what it reaches.

Results
~~~~~~~

The figures come from the clean-clone run of ``.ci/run`` on a796b51, whose
``make COVERAGE=1 test`` wrote 86 data files. ``make coverage`` gives 1,180 of
1,195 line points (98.7%) and 1,379 of 1,416 branch points (97.4%), every
module is at 90% or more of each, and all 166 cover points are hit. The points
that dv/coverage_exclusions.txt excludes are not counted. The three points of
ipk_dma_rd_cover.sv and ipk_keys_cover.sv that the top level cannot reach
(``reads_outstanding_8``, ``reads_outstanding_8_waiting`` and
``grant_refused``) are hit in the data of test-dma and test-keys, which the
same run writes.

.. csv-table:: Line and branch points of make test
   :header: "Module", "Lines hit", "Line %", "Branches hit", "Branch %"
   :widths: 30, 14, 10, 14, 10

   "ipk_alu", "38 of 38", "100.0", "42 of 42", "100.0"
   "ipk_alu_fold", "2 of 2", "100.0", "5 of 5", "100.0"
   "ipk_alu_fold_narrow", "4 of 4", "100.0", "4 of 4", "100.0"
   "ipk_alu_setup", "15 of 15", "100.0", "14 of 14", "100.0"
   "ipk_alu_squarer", "5 of 5", "100.0", "4 of 4", "100.0"
   "ipk_chk", "22 of 24", "91.7", "23 of 24", "95.8"
   "ipk_clock_gate", "1 of 1", "100.0", "2 of 2", "100.0"
   "ipk_dma_rd", "13 of 13", "100.0", "44 of 44", "100.0"
   "ipk_dma_split", "5 of 5", "100.0", "14 of 14", "100.0"
   "ipk_dma_wr", "9 of 9", "100.0", "22 of 22", "100.0"
   "ipk_fifo", "7 of 7", "100.0", "9 of 10", "90.0"
   "ipk_host", "68 of 68", "100.0", "38 of 40", "95.0"
   "ipk_host_axil", "9 of 9", "100.0", "26 of 28", "92.9"
   "ipk_keys", "18 of 18", "100.0", "34 of 34", "100.0"
   "ipk_keys_sweep", "8 of 8", "100.0", "6 of 6", "100.0"
   "ipk_mul", "52 of 52", "100.0", "42 of 42", "100.0"
   "ipk_mul_acc", "25 of 25", "100.0", "28 of 28", "100.0"
   "ipk_mul_adder", "2 of 2", "100.0", "0 of 0", "100.0"
   "ipk_mul_compressor", "2 of 2", "100.0", "4 of 4", "100.0"
   "ipk_mul_ctx", "42 of 42", "100.0", "54 of 54", "100.0"
   "ipk_mul_lfsr", "7 of 7", "100.0", "4 of 4", "100.0"
   "ipk_mul_out", "24 of 24", "100.0", "30 of 30", "100.0"
   "ipk_mul_row", "24 of 25", "96.0", "10 of 10", "100.0"
   "ipk_mul_setup", "19 of 19", "100.0", "24 of 24", "100.0"
   "ipk_proto", "4 of 4", "100.0", "6 of 6", "100.0"
   "ipk_proto_copy", "19 of 19", "100.0", "28 of 28", "100.0"
   "ipk_proto_ctrl", "83 of 84", "98.8", "72 of 78", "92.3"
   "ipk_proto_derive", "69 of 69", "100.0", "62 of 64", "96.9"
   "ipk_proto_path", "46 of 46", "100.0", "44 of 46", "95.7"
   "ipk_proto_random", "8 of 8", "100.0", "12 of 12", "100.0"
   "ipk_proto_scalar", "61 of 63", "96.8", "104 of 110", "94.5"
   "ipk_proto_setup", "35 of 35", "100.0", "62 of 62", "100.0"
   "ipk_proto_stage", "8 of 8", "100.0", "12 of 12", "100.0"
   "ipk_proto_steps", "7 of 7", "100.0", "3 of 3", "100.0"
   "ipk_proto_steps_secret_binary", "29 of 29", "100.0", "30 of 30", "100.0"
   "ipk_proto_steps_secret_prime", "28 of 28", "100.0", "24 of 24", "100.0"
   "ipk_proto_steps_sign", "28 of 28", "100.0", "14 of 14", "100.0"
   "ipk_proto_steps_verify", "27 of 27", "100.0", "4 of 4", "100.0"
   "ipk_proto_steps_verify_binary", "27 of 27", "100.0", "4 of 4", "100.0"
   "ipk_ram_1p", "1 of 1", "100.0", "4 of 4", "100.0"
   "ipk_ram_2p", "2 of 2", "100.0", "4 of 4", "100.0"
   "ipk_reset_sync", "1 of 1", "100.0", "2 of 2", "100.0"
   "ipk_rf", "7 of 7", "100.0", "12 of 12", "100.0"
   "ipk_rng", "16 of 16", "100.0", "16 of 16", "100.0"
   "ipk_sched", "30 of 30", "100.0", "39 of 40", "97.5"
   "ipk_sched_arb", "11 of 11", "100.0", "17 of 18", "94.4"
   "ipk_sched_comp", "21 of 22", "95.5", "53 of 56", "94.6"
   "ipk_sched_decode", "2 of 2", "100.0", "20 of 20", "100.0"
   "ipk_sched_dispatch", "38 of 40", "95.0", "45 of 48", "93.8"
   "ipk_sched_front", "59 of 61", "96.7", "82 of 86", "95.3"
   "ipk_sched_range", "12 of 12", "100.0", "10 of 10", "100.0"
   "ipk_sched_ring", "11 of 11", "100.0", "24 of 24", "100.0"
   "ipk_sched_rom", "6 of 6", "100.0", "8 of 8", "100.0"
   "ipk_seq", "43 of 46", "93.5", "31 of 34", "91.2"
   "ipk_seq_operand", "20 of 21", "95.2", "48 of 48", "100.0"

The counters cost little to build and about a third at run time. The
instrumented top-level model took 1,233 CPU-seconds to build (user and
system) against 1,092 without counters, and four top-level tests
(test-top-bounds-bus, -op-errors, -arbitration and -bounds-context) took
124.9 CPU-seconds together against 93.2 without counters, or 1.34 times. The
instrumented core model of ``test-core-*`` took 503 CPU-seconds to build, and
verilates to 15.3 MB of C++ against 12.2 MB without counters. The cover
points are evaluated in every cycle of each core and may account for much of
the top-level slowdown, which has not been measured apart.

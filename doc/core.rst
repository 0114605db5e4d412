Core and job controller
=======================

A core (``ipk_core``) runs one job at a time. It groups the job controller
``ipk_proto``, the sequencer ``ipk_seq``, the multiplier ``ipk_mul``, the ALU
``ipk_alu``, the register file ``ipk_rf``, the check unit ``ipk_chk`` and the
curve ROM, and holds no logic of its own. ipk_sched stages a job into one of the
two banks of the core's staging RAM and dispatches it. ipk_proto reads the job,
sets up the curve, runs the operation as a fixed list of steps, zeroizes the
core and reports done with the status. The staging layout and the handshake
with ipk_sched are described in the staging document.

Job flow
--------

A job goes through these phases in order:

#. Header. The job word, the size word and the curve table header are read
   from the bank.
#. Curve set-up. ``ipk_proto_setup`` writes the curve mode, the words of p and
   n, the dummy-row seed and the start command on the set-up bus, which the
   multiplier, the ALU, the check unit and the scalar register all listen to.
   It then copies the derived constants of the curve from the curve ROM into
   the register file and waits until the multiplier and the ALU have dropped
   their busy.
#. Steps. The step table (``ipk_proto_steps``) lists the operation's steps.
   A step copies an operand from the bank into the register file, moves a
   register, loads the scalar register, tests a register for zero, raises a
   status from a range flag, or calls a microcode routine.
#. Finish. The sequencer is aborted and the multiplier, the ALU, the register
   file and the scalar register are zeroized (see `Zeroize`_).
#. Done. ipk_proto presents done with the bank, the status and the number of
   result words, and busy falls when done is taken.

The step list depends only on the operation, and every loop bound on the
curve, so the order of steps is public. A verification branches on its public
scalar bits inside ``RtJointMul``, and its length depends on them.

Curve set-up
~~~~~~~~~~~~

Set-up (``ipk_proto_setup``) first writes the set-up bus: the curve mode, the
words of p and n, the dummy-row seed and the start command. The multiplier
then loads the field modulus and computes -p^-1 and -n^-1 mod 2^64 (or the
polynomial's inverse mod x^64) bit-serially in 64 cycles, and builds its fold
table. The ALU decodes its chunk counts and the squarer's shift controls, and
the scalar register forms the inversion exponents p - 2 and n - 2 as the words
pass. A binary table has no p, so 2^m goes out in its place and the scalar
register forms 2^m - 2. The bit lengths of p (m on a binary curve) and n are
kept for the routine bounds: ceil(bitlen(n) / 4) windows of n - 2 for an
inversion mod n, and bitlen(n) bits for the joint multiplication.

The seed input is sampled while the seed goes out, so ipk_proto must hold the
job's seed from the start of set-up. A verification uses a fixed public seed
because the multiplier never runs in secret mode during one.

Set-up then fills the curve constants of the register file. They are in the
form the multiplier works in: Montgomery form with R = 2^(64 wp) on a prime
field, with R = x^(64 wp) on a binary field in carry-less Montgomery mode, and
plain on the binary fast path, which has no Montgomery factor.

.. csv-table:: Registers written at set-up
   :header: "Register", "Prime", "Binary, fast path", "Binary, Montgomery mode"
   :widths: 12, 20, 20, 20

   "r0", "R mod p", "1", "R mod f"
   "r1", "a R mod p", "a", "a R mod f"
   "r2", "b R mod p", "b", "b R mod f"
   "r3", "3 b R mod p", "0", "0"
   "r4", "R^2 mod p", "1", "R^2 mod f"
   "r5", "R^2 mod n", "R^2 mod n", "R^2 mod n"
   "r11 (z2)", "Gx R mod p", "Gx", "Gx R mod f"
   "r31 (s3)", "Gy R mod p", "Gy", "Gy R mod f"

G is parked in z2 and s3 because the inversion inside ``RtVerifyScalars``
builds its window table in r12 to r27, which include gx and gy. No binary
routine reads r3.

A ROM curve takes its constants from the curve ROM, one word a cycle, and its
mode from the ROM as well. The ROM's words of p and n are compared with the
staged ones while they pass, and the staged header with the ROM's header. A
header that differs gives CURVE_INVALID and a word of p or n that differs gives
FAULT, because ipk_sched builds a ROM curve's table from the same ROM.

A loaded curve takes its mode from the staged header. The binary field mode is
chosen from the polynomial alone: the fast path when m - K3 >= 64 and
3 (m - K3) >= m - 1, carry-less Montgomery mode otherwise. The constants are
then derived by a word-serial engine (``ipk_proto_derive``), which holds one
value Y and one modulus M in flops and has a 64-bit adder but no multiplier and
no divide. Each value x R mod p is x doubled 64 wp times mod p. We keep Y in
[-p, p) with a separate sign, so a doubling is one pass of 2 Y - p when Y is not
negative and 2 Y + p otherwise, and only the pass that writes Y into the
register file adds p back to a negative Y. 3 b is b + b + b by the same rule
before its doublings, R^2 mod p continues from R mod p, and R^2 mod n is 1
doubled 128 wn times mod n. On a binary field a doubling is a shift by x, folded
by f when bit m - 1 was set. On the fast path only R^2 mod n needs doublings.

The engine also checks every body rule of the curve table in the interface
specification while it reads the table (p odd with its top word nonzero and at
least 128 bits, a, b, Gx and Gy below p or of degree below m, b nonzero, n odd
with its top word nonzero, h nonzero), and the header rules before the bus is
written. A table that breaks a rule ends set-up at once with CURVE_INVALID, so
no step runs. While a is read, the engine notes whether a = p - 3, which selects
the shorter point formulas (call flag 0) for a loaded prime curve.

Last, on a prime curve the engine counts the compare bound of ``RtCompareX``,
the number of j from 1 to 7 with j n at most p. It loads p and subtracts n seven
times, only while the value is not negative, over max(wp, wn) words. A loaded
prime curve takes its bound from here, and a ROM curve keeps the controller's
own n < p flag. On secp128r2 (cofactor 4) the bound is 4, on every cofactor-1
curve it is 1 or 0.

The set-up length depends on the word counts and the field class only:

.. csv-table:: Set-up cycles, from start to done (``make test-setup``)
   :header: "Curve", "Class", "wp, wn", "Cycles"
   :widths: 18, 22, 10, 10

   "P-256, P-224, B-233 (ROM)", "ROM copy", "4, 4", "84"
   "B-283 (ROM)", "ROM copy", "5, 5", "88"
   "secp128r1, secp128r2", "prime", "2, 2", "2,386"
   "prime256v1", "prime", "4, 4", "9,360"
   "secp384r1", "prime", "6, 6", "20,942"
   "secp521r1", "prime", "9, 9", "46,955"
   "sect131r1, sect163k1", "binary, fast path", "3, 3", "1,235"
   "sect233k1", "binary, fast path", "4, 4", "2,149"
   "sect571r1", "binary, fast path", "9, 9", "10,559"
   "x^233 + x^159 + 1", "binary, Montgomery mode", "4, 4", "8,287"

That is about 448 wp^2 + 128 wn^2 cycles on a prime curve, 384 wp^2 +
128 wn^2 in Montgomery mode and 128 wn^2 on the fast path, plus the table reads
and register writes.

``make test-setup`` runs set-up with the real multiplier, ALU and scalar
register set-up on every ROM curve and on loaded secp128r1, secp128r2,
sect131r1, sect163k1, sect233k1, prime256v1, secp384r1, secp521r1, sect571r1
and the x^233 + x^159 + 1 curve above (built in OpenSSL with sect233k1's order
and cofactor 4). It checks every register, the multiplier's moduli and
inverses, the squarer controls, the exponents of the scalar register, the bound
and the a = p - 3 flag against OpenSSL BIGNUM, equal lengths for secp384r1 with
G and with 2 G, and CURVE_INVALID for tables that break one rule each.
``make test-core-loaded`` runs OpenSSL signatures, valid and with s tampered,
through a whole core on loaded secp128r1, secp128r2 (with x(R) at least 2 n),
brainpoolP256r1, prime256v1, secp384r1 and secp521r1, and a table with b = 0 on
each, which ends with CURVE_INVALID.

ECDSA verification
------------------

This is the operation built so far, on P-256 and P-224.

.. csv-table:: Verification steps
   :header: "Step", "Action", "Status if it fails"
   :widths: 6, 60, 18

   "0", "Copy the digest into s0, keeping its leftmost bitlen(n) bits", ""
   "1 to 2", "Copy r into s1 and s into s2, each checked to lie in [1, n - 1]", "held for step 11"
   "3 to 4", "Copy Qx into x1 and Qy into y1, each checked to lie below p", "held for step 6"
   "5", "z1 = 1", ""
   "6", "Report a Q coordinate out of range", "POINT_INVALID"
   "7", "``RtToMontP``", ""
   "8", "``RtOnCurveP`` on Q", "POINT_INVALID"
   "9 to 10", "Keep Q in x2 and y2", ""
   "11", "Report r or s out of range", "SIG_INVALID"
   "12", "``RtVerifyScalars``: u1 in s0, u2 in s1", ""
   "13 to 14", "Load u1 and u2 into the scalar register", ""
   "15 to 18", "Move Q to qx and qy, and G to gx and gy", ""
   "19", "``RtJointMul``", ""
   "20", "Z of the result is zero", "SIG_INVALID"
   "21", "``RtOnCurveP`` on the result", "FAULT"
   "22 to 23", "Copy r into s1 and n into s2, and note whether n is below p", ""
   "24", "``RtCompareX``: X against (r + j n) Z", "SIG_INVALID"

The steps run in the order of the status checks in the interface
specification, so the first failing check gives the status. Range checks are
made while the operand streams into the register file: each word is read
together with the matching word of n or p from the staged table, and a compare
from the least significant word up gives the result after the last word. The
digest is taken through a funnel shift on the same word stream. For a digest
of D bits and bitlen(n) = L with D > L, word j of e is made of bits
64 j + D - L upwards of the digest, so a 528-bit digest on P-256 is shifted
right by 272 bits.

The compare bound is the largest j with j n below p. It is 1 when n is below p
and 0 otherwise, which is exact for cofactor 1 because p is then below 2 n.

Operations and curves not built yet
-----------------------------------

ECDSA signing, ECDH, key generation, key load and point multiplication, binary
curves (B-233 and B-283) and loaded curve tables are not built in the core
yet. A job with any of them ends with BAD_DESCRIPTOR and writes nothing, and
the interface specification's results for them are not met. The key-slot and
entropy ports of the core are in place and held idle. A NOP that reaches a core
ends with OK.

Checks and faults
-----------------

ipk_chk turns the ALU's compare flags into check results. For each routine
call that compares, ipk_proto arms a check with its predicate and its failure
status when the call is accepted, and closes it in the cycle after the call's
done. The sequencer raises done only after the routine's last compare flags are
out.

.. csv-table:: Check predicates
   :header: "Predicate", "Passes when"
   :widths: 14, 60

   "CheckEqual", "every compare of the call is equal (on-curve checks)"
   "CheckCompare", "the first compare is not zero (Z), and X equals r Z or, for some j, r is below p - j n and X equals (r + j n) Z"

A check that sees no compare, and compare flags with no armed check, give FAULT,
because then the step list and the microcode disagree.

FAULT also comes from a parity error in the state of ipk_proto (its controller,
set-up sequencer, copy engine and bank states), of ipk_seq (PC, return stack,
loop counters, call state) or of ipk_chk itself. Whatever the cause, the first
failing status sticks until the next job starts. The controller sees it in the
next cycle, stops the job and goes to the finish phase. No result is written by
a failed job. A parity error while no job runs, or while done waits to be
taken, cannot fail that job any more, so it is kept and ends the next job with
FAULT. The status presented with done is held in the controller and does not
change while done waits.

ipk_sched can end a job early with kill. A kill for the running bank stops it
and reports the kill's status. A kill for a queued bank reports done for that
bank right after the running job's done, without running it. A kill after the
job's done has been presented is ignored.

Zeroize
-------

Every job ends with the same finish phase, whatever its status. The sequencer
abort, the multiplier zeroize and the first cycle of the register file and ALU
zeroize happen on one clock edge, and that edge is placed in a cycle in which
neither unit has a request pending. A zeroize drops the units' ready, so an
abort in any other cycle would withdraw a request that the unit is holding,
and a result still in flight could reach a register the sequencer no longer
tracks. Such a cycle comes within a few products in every routine, and after 63
cycles of waiting the edge is taken anyway, so that a stuck unit cannot hold the
core. Register file, ALU and scalar register then stay in zeroize for 24
cycles, which covers every result still in flight. The register file holds data
flops without reset, so it is also cleared at the start of every job and for 24
cycles after reset, before the first job can start.

The staging bank is cleared by ipk_proto after ipk_sched releases it, in
cycles that the running job does not use the port, and both banks are cleared
after reset before bank_free rises.

Ports
-----

.. csv-table:: Ports of ipk_core
   :header: "Port", "Dir", "Type", "Description"
   :widths: 22, 6, 16, 50

   "clk_i", "in", "logic", "Clock"
   "rst_ni", "in", "logic", "Reset, active low"
   "stage_wr_valid_i, stage_wr_ready_o, stage_wr_i", "", "stage_wr_t", "Scheduler write into a bank"
   "stage_rd_valid_i, stage_rd_ready_o, stage_rd_i", "", "stage_rd_req_t", "Scheduler read of a bank"
   "stage_rd_data_valid_o, stage_rd_data_o", "out", "stage_rd_data_t", "Read data, one cycle after the read"
   "bank_free_o", "out", "logic [1:0]", "Bank cleared and holding no job"
   "dispatch_valid_i, dispatch_ready_o, dispatch_i", "", "dispatch_cmd_t", "Run the job staged in a bank, accepted while no job is queued"
   "kill_valid_i, kill_ready_o, kill_i", "", "dispatch_kill_t", "End the job of a bank with a status, always ready"
   "done_valid_o, done_ready_i, done_o", "", "core_done_t", "Job of a bank finished"
   "release_valid_i, release_ready_o, release_bank_i", "", "logic", "Clear a bank, always ready"
   "busy_o", "out", "logic", "A job is running or waiting for its done to be taken"
   "key_req_valid_o, key_req_ready_i, key_req_o", "", "key_req_t", "Key slot requests, held idle"
   "key_rsp_valid_i, key_rsp_i", "in", "key_rsp_t", "Key slot data, unused so far"
   "rng_valid_i, rng_ready_o, rng_i", "", "rng_rsp_t", "Random words, ready held low so far"
   "entropy_fail_i", "in", "logic", "Entropy failure level, unused so far"
   "row_issue_o, row_dummy_o", "out", "logic", "Multiplier row issued, and dummy row, for activity tests"

Measured results
----------------

``make test-core-p256`` measures a P-256 verification of an OpenSSL signature
with a 256-bit digest at 71,339 cycles from dispatch to done, against the
80,000 cycles that the requirements allow for a whole job including DMA.
``make test-core-p224`` measures a P-224 verification at 63,095 cycles. The
plan's estimate for P-256 was about 57,000 cycles. The joint multiplication's
length depends on the public scalars, so other signatures differ by about
two thousand cycles. ``make test-core-worst`` runs the worst case, with an
addition in 255 of the 256 slots (e = r = 2^255 - 1 and s = 1), and measures
80,496 cycles, which misses the 80,000-cycle target before any DMA time is
added. Nearly all of it is spent in the microcode routines. The miss is listed
as a known issue.

Tests
-----

``test-chk`` drives the check unit alone: every predicate, the signature
compare sequence with zero to three pairs, a check that sees no compare,
compare flags with no check armed, the first status sticking, and reset in the
middle of a check.

``test-proto-scalar`` drives the scalar register alone: exponent windows of
p - 2 and n - 2 against the same subtraction done in the testbench (with moduli
whose low words borrow), secret loads in two shares read bit by bit and in
ladder mode, public pairs, and the clear.

``test-core-p256``, ``test-core-p224`` and ``test-core-worst`` share one build of a C++ harness
around ipk_core. The harness stages each job through the staging port with
curve parameters read from OpenSSL at run time, dispatches it, and checks the
status against OpenSSL's ``ECDSA_do_verify`` on the same values, or, for a Q
that OpenSSL cannot hold, against the range and curve rules of the interface
specification. Keys, nonces and digests come from a seeded generator. After
every job it checks that the register file and the scalar register read zero,
releases the bank and checks that it comes back free and cleared. The cases
are valid and tampered signatures with digests of 160 to 528 bits, r and s at
0, n and 2^(64 wn) - 1, r at 1, s at n - 1, Q with a coordinate of p or more, off the
curve and (0, 0), and the two sums at infinity (Q = G with e = 1, r = n - 1,
s = 1, and r = -e/d). The second part adds parity flips in ipk_proto, ipk_seq
and ipk_chk during set-up, the inversion and the joint multiplication, each
giving FAULT with no result and a zeroized core, a flip of the bank state
parity while the core is idle, a job staged into the other bank while one runs
and started right after its done, a kill of the running job and of a queued job,
a reset in the middle of the joint multiplication with a stage write in the
first cycle after it, staged tables whose p or n differs from the ROM, and an
operation that is not built.

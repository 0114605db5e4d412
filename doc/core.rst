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

ipk_proto holds the control register with its parity, the staging banks, the
copy, set-up and random engines and the scalar register. Its step decisions
(next state, start strobes, routine calls, failure status and zeroize) are made
in ``ipk_proto_ctrl``. The operand addresses, the copy command, the secret load,
the result store, the key port and the staging and register-file accesses are
formed in ``ipk_proto_path``. ipk_seq keeps fetch, decode and its control state,
and its operand stage (``ipk_seq_operand``) holds the register-file and unit
ports and the zero flags.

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
polynomial's inverse mod x^64) bit-serially, one bit a cycle, with its set-up
busy high for 63 cycles, and builds its fold table. The ALU decodes its chunk counts and the squarer's shift controls, and
the scalar register forms the inversion exponents p - 2 and n - 2 as the words
pass. A binary table has no p, so 2^m goes out in its place and the scalar
register forms 2^m - 2. When m is a multiple of 64 (m = 64 wp, degree 128 to
576), 2^m lies one word above the wp words that go out, so every word sent is
zero. The borrow chain then gives 2^(64 wp) - 2, which is 2^m - 2 again, and
the inversion needs no special case. ``make test-core-loaded-ops-full-words``
runs point multiplications and ECDH over x^128 + x^7 + x^2 + x + 1 (wp = 2),
which takes this path. The bit lengths of p (m on a binary curve) and n are
kept for the routine bounds: ceil(bitlen(n) / 4) windows of n - 2 for an
inversion mod n, and bitlen(n) bits for the joint multiplication.

The microcode reads the exponents as public 4-bit windows, one a request and
answered one cycle later, with window 0 at the least significant bits. Windows
at and above the top word of the register read zero, so leading zero windows
only square the accumulator.

.. csv-table:: Exponent modes of the scalar register (ipk_pkg::scalar_mode_e)
   :header: "Mode", "Window i holds", "Read by"
   :widths: 14, 40, 20

   "ExponentP", "bits 4 i + 3 to 4 i of p - 2 (2^m - 2 on a binary field)", "``RtInvP``"
   "ExponentN", "bits 4 i + 3 to 4 i of n - 2", "``RtInvN``"
   "ExponentHalfP", "bits 4 i + 4 to 4 i + 1 of p - 2, which are bits 4 i + 3 to 4 i of (p - 3) / 2", "``RtEulerE``"

ExponentHalfP serves Euler's criterion on a loaded Edwards curve. p is odd, so
(p - 2) >> 1 is (p - 3) / 2 and needs no register of its own. ``RtEulerE`` runs
the same window loop as ``RtInvP`` with the bound of p, ceil(bitlen(p) / 4)
windows, and then multiplies once more by its input, which gives x^((p - 1) / 2).
The mode has a meaning on prime and Edwards curves only.

The seed input is sampled while the seed goes out, so ipk_proto must hold the
job's seed from the start of set-up. A verification uses a fixed public seed
because the multiplier never runs in secret mode during one.

Set-up then fills the curve constants of the register file. They are in the
form the multiplier works in: Montgomery form with R = 2^(64 wp) on a prime
field, with R = x^(64 wp) on a binary field in carry-less Montgomery mode, and
plain on the binary fast path, which has no Montgomery factor.

.. csv-table:: Registers written at set-up
   :header: "Register", "Prime", "Twisted Edwards", "Binary, fast path", "Binary, Montgomery mode"
   :widths: 12, 16, 16, 16, 16

   "r0", "R mod p", "R mod p", "1", "R mod f"
   "r1", "a R mod p", "a R mod p", "a", "a R mod f"
   "r2", "b R mod p", "d R mod p", "b", "b R mod f"
   "r3", "3 b R mod p", "2 d R mod p", "0", "0"
   "r4", "R^2 mod p", "R^2 mod p", "1", "R^2 mod f"
   "r5", "R^2 mod n", "R^2 mod n", "R^2 mod n", "R^2 mod n"
   "r11 (z2)", "Gx R mod p", "Gx R mod p", "Gx", "Gx R mod f"
   "r31 (s3)", "Gy R mod p", "Gy R mod p", "Gy", "Gy R mod f"

G is parked in z2 and s3 because the inversion inside ``RtVerifyScalars``
builds its window table in r12 to r27, which include gx and gy. No binary
routine reads r3. An Edwards curve is a prime curve to the units: its mode has
FieldPrime and the ``edwards`` bit of ``curve_mode_t`` set, and its table has
the prime layout with d in place of b. The Edwards formulas take 2 d in their
addition where the short-Weierstrass ones take 3 b.

A ROM curve takes its constants from the curve ROM, one word a cycle, and its
mode from the ROM as well. The ROM's words of p and n are compared with the
staged ones while they pass, and the staged header with the ROM's header. A
header that differs gives CURVE_INVALID and a word of p or n that differs gives
FAULT, because ipk_sched builds a ROM curve's table from the same ROM. The ROM
curves are P-256, P-224, B-233, B-283 and edwards25519 (header 0x4402, FIELD 2).
``scripts/curve_rom.c`` takes the first four from OpenSSL's built-in curves and
derives edwards25519 from its defining formulas, because OpenSSL has no curve
group for it. ``make test-curve-rom`` checks every ROM item against ``openssl
ecparam`` or, for edwards25519, against the parameters that the interface
specification gives, and it checks edwards25519 against OpenSSL's own results:
the Ed25519 and X25519 public keys that OpenSSL derives from four fixed private
keys, and four OpenSSL Ed25519 signatures, which must satisfy S G = R + k A on
the ROM's curve with k reduced mod the ROM's n.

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

A loaded Edwards table (FIELD 2) runs the same program with d in place of b.
Its extra rules are checked on the way: a nonzero when a is loaded, and a not
equal to d in a pass right after that load, which compares a, made canonical
the way the write pass does it, with the staged words of d. r3 gets 2 d, that
is d + d before the doublings. Call flag 0 means a = p - 1 on an Edwards curve,
which selects the a = -1 formulas, and the engine sets it when a - p ends in
all ones. The compare bound belongs to the ECDSA verification, so its passes are
skipped and the bound is 0. The squareness rules (a a square, d not) need the
multiplier and are left to ``RtEulerE``, which runs as the first step of every
Edwards step table on a loaded curve. The ROM curve edwards25519 sets call flag
0 in the controller, as P-256 and P-224 do.

On a prime curve the engine also counts the compare bound of ``RtCompareX``,
the number of j from 1 to 7 with j n at most p. It loads p and subtracts n seven
times, only while the value is not negative, over max(wp, wn) words. A loaded
prime curve takes its bound from here, and a ROM curve keeps the controller's
own n < p flag. On secp128r2 (cofactor 4) the bound is 4, on every cofactor-1
curve it is 1 or 0. A bound of 5 or more means that p is at least 5 n, and then
the verification table uses the affine compare (see `ECDSA verification`_), so
the count never needs to go past 7.

A loaded curve whose field needs more words than its order (wp > wn) is set up
so that the units work mod n in wp words. The mode on the set-up bus carries
max(wp, wn) as the word count of n, the words of n above wn go out as zero, and
R^2 mod n is formed for R = 2^(64 max(wp, wn)). Every mod-n product then
accepts an x of wp words, so ``RtSignR``, ``RtCompareXB`` and ``RtCompareXA``
reduce x(R) mod n exactly. The sequencer, the multiplier, the ALU and the scalar
register all see the wider count, so the blinding words and the slot count of
the ladder follow it as well.

The staged table, the operands and the results keep wn words, but inside the
core every value mod n is handled in the units' chunk count, ceil(max(wp, wn) /
4). The secret load and the public loads of the scalar register, and the zero
tests of r and s, read that many chunks, so the scalar register's blinding sum
runs over the same chunks as its own count. The copy engine writes an operand's
own words and clears the words above it in its last chunk. It also clears every
whole chunk from ceil(min(wp, wn) / 4) up to the units' count, in slots 0 and 2
of the copy, which write nothing else, so the copy takes no extra cycle. We need
this because a register that held a field value must not keep its top chunk
under a shorter value of n's size. For example, set-up parks Gy in s3, and a
signature then copies d into s3 (step 4). With p of five words and n of four,
d would otherwise be read with the top words of Gy. A random fill of a value mod
n writes only its own wn words. That is enough, because in every step table the
registers it fills (s0, s1 and s2) hold zero or a value of at most wn words when
the fill starts. The results are stored in wn words, which hold every value
below n. A ROM curve has wp = wn, so none of this adds a cycle or a register write to a ROM-curve job.

No built-in curve of OpenSSL has wp > wn (c2pnb208w1, with h = 0xFE48, has
wp = wn = 4), so ``make test-core-loaded-ops-wide`` builds two such curves, and
``make test-core-loaded-ops-chunks5-*`` and ``make test-core-loaded-ops-chunks9-*``
build eight whose field needs more chunks than the order (see `Operations on
loaded curves`_).

The set-up length depends on the word counts and the field class only:

.. csv-table:: Set-up cycles, from start to done (``make test-setup``)
   :header: "Curve", "Class", "wp, wn", "Cycles"
   :widths: 18, 22, 10, 10

   "P-256, P-224, B-233, edwards25519 (ROM)", "ROM copy", "4, 4", "84"
   "B-283 (ROM)", "ROM copy", "5, 5", "88"
   "secp128r1, secp128r2", "prime", "2, 2", "2,387"
   "prime256v1, secp256k1", "prime", "4, 4", "9,361"
   "secp384r1", "prime", "6, 6", "20,943"
   "secp521r1", "prime", "9, 9", "46,956"
   "sect131r1, sect163k1", "binary, fast path", "3, 3", "1,236"
   "sect233k1", "binary, fast path", "4, 4", "2,150"
   "sect571r1", "binary, fast path", "9, 9", "10,560"
   "x^233 + x^159 + 1", "binary, Montgomery mode", "4, 4", "8,288"
   "Edwards on the p of secp128r1", "Edwards", "2, 2", "2,372"
   "edwards25519, Edwards on the p of P-224 or P-256", "Edwards", "4, 4", "9,330"
   "Edwards on the p of secp384r1", "Edwards", "6, 6", "20,896"
   "Edwards on the p of secp521r1", "Edwards", "9, 9", "46,885"

That is about 448 wp^2 + 128 wn^2 cycles on a prime curve, 384 wp^2 +
128 wn^2 in Montgomery mode and 128 wn^2 on the fast path, plus the table reads
and register writes, with max(wp, wn) in place of wn when wp > wn.

``make test-setup`` runs set-up with the real multiplier, ALU and scalar
register set-up on every ROM curve and on loaded secp128r1, secp128r2,
sect131r1, sect163k1, sect233k1, prime256v1, secp256k1, secp384r1, secp521r1,
sect571r1 and the x^233 + x^159 + 1 curve above (built in OpenSSL with
sect233k1's order and cofactor 4). It checks every register, the multiplier's
moduli and inverses, the squarer controls, the exponents of the scalar register
in all three modes, the bound and the a = p - 3 flag against OpenSSL BIGNUM,
equal lengths for secp384r1 with G and with 2 G, and CURVE_INVALID for tables
that break one rule each. The Edwards tables are edwards25519, from its
defining formulas, in ROM and loaded, and five tables built on the primes of
secp128r1, P-224, P-256, secp384r1 and secp521r1 with a = 4, -1, -3, 1 and 9,
d the least nonsquare and G the point with the least y that has an x. Their n
and h are the named curve's, which set-up accepts because it never checks that
n is the order of G. The test checks the Edwards bit on the set-up bus, d R,
2 d R and the a = p - 1 flag, and CURVE_INVALID for a zero, d zero, a equal to
d, a or d equal to p, Gx equal to p, an even p and a header with PENTA, K3 or
FIELD 3, on the two-word table and on edwards25519. A table whose a and d share
only their low word is accepted.
``make test-core-loaded`` runs OpenSSL signatures, valid and with s tampered,
through a whole core on loaded secp128r1, secp128r2 (with x(R) at least 2 n),
brainpoolP256r1, prime256v1, secp384r1 and secp521r1, and a table with b = 0 on
each, which ends with CURVE_INVALID.

ECDSA verification
------------------

Verification runs on P-256, P-224 and loaded prime curves with this table.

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
   "24", "``RtCompareX``: X against (r + j n) Z, or ``RtCompareXA`` when p is at least 5 n", "SIG_INVALID"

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
and 0 otherwise, which is exact for cofactor 1 because p is then below 2 n. A
loaded curve takes the bound that set-up counts, and the projective compare
covers it up to a bound of 4. When p is 5 n or more the table calls
``RtCompareXA`` instead. It makes x affine with one inversion mod p, takes it
out of Montgomery form and reduces it mod n with two Montgomery products, then
compares it with r. The reduction is exact for an x that fits the units' word
count of n, which curve set-up makes max(wp, wn).

None of OpenSSL's built-in prime curves of 128 to 576 bits has p of 5 n or
more. The largest cofactor among them is 4 (secp128r2), which takes the
projective compare with a bound of 4. ``make test-core-loaded-ops-cofactor``
therefore builds a curve in OpenSSL for the affine compare: y^2 = x^3 + b over
a 128-bit p = 12 n - 1 with n and p prime. Because p = 2 mod 3 the curve is
supersingular with p + 1 = 12 n points, so its cofactor is 12. The test
verifies three OpenSSL signatures, as they are and with s + 1, the first one
with x(R) = r + j n for some j of 8 or more, which lies past the bound of 7
that set-up counts. It then signs once with a key from memory. Every status
must match ``ECDSA_do_verify``, and the signature must pass it.

Point multiplication, ECDH and keys
-----------------------------------

Point multiplication, ECDH, key load and key generation share one step table
per field type, ``ipk_proto_steps_secret_prime`` (23 steps) and
``ipk_proto_steps_secret_binary`` (22 steps, 24 in carry-less Montgomery mode).
The four
operations differ only in where the point and the scalar come from and in what
is written at the end, so every job of one operation on one curve runs the
same steps in the same cycles.

.. csv-table:: Steps of the secret-scalar operations on a prime curve
   :header: "Step", "Action", "Status if it fails"
   :widths: 6, 60, 18

   "0 to 2", "Copy Px into x1 and Py into y1, each checked to lie below p, and z1 = 1. Key load and key generation move G from z2 and s3 instead, with z1 = one_p", ""
   "3", "Report a P coordinate out of range", "POINT_INVALID"
   "4 to 5", "``RtToMontP`` and ``RtOnCurveP`` on P (point multiplication and ECDH only)", "POINT_INVALID"
   "6", "Draw a mask m of wn words into s1", ""
   "7", "Copy the scalar into s0 as k XOR m. ECDH with KEY_IN_SLOT reads d from the slot the same way, and key generation draws d into s0 in the clear", ""
   "8 to 10", "Copy h into s2, load it into the scalar register and run the blinding preparation, which draws t, the offset X and the share mask and leaves t h n + X in two shares", ""
   "11", "Load s0 and s1 into the scalar register, which adds k and subtracts X under masks, leaves k + t h n in two shares and tests k against [1, n - 1]. Key generation loads s0 XOR s1, formed on the read data wires, and s1", ""
   "12", "Report a scalar out of range", "SCALAR_INVALID"
   "13", "Write d into the slot from s0 and s1 (key load and key generation)", "KEY_POLICY if refused"
   "14", "Draw lambda in [1, p - 1] into z1", ""
   "15", "``RtLadderPrime`` over bitlen(h n) + 64 rw slots", ""
   "16", "Z of the result is zero", "POINT_INVALID"
   "17", "``RtAffineP``", ""
   "18", "``RtOnCurveP`` on the result", "FAULT"
   "19", "``RtFromMontP``", ""
   "20 to 21", "Store x, and y except for ECDH, into the result area", ""
   "22", "Commit the slot (key load and key generation)", "KEY_POLICY if refused"

The binary table keeps its values in polynomial basis, so it has no
conversions. It refuses a P with x = 0 (POINT_INVALID) before ``RtOnCurveB``,
draws lambda as a nonzero element of degree below m, runs ``RtLadderBinary``
and tests Z1 of kP for zero, and then makes the result affine with
``RtYRecovery``, which leaves z1 = 1 for the result check by ``RtOnCurveB``. A binary coordinate is range-checked against 2^m, whose words
the copy engine forms itself because the staged table has no p. When m = 64 wp
the 1 of 2^m falls past the copied words, so the serial compare would see a
bound of zero. The copy engine instead marks every such coordinate as in range,
which is exact because no value of wp words reaches 2^(64 wp). On a binary
table n follows four elements instead of five.

Every call of a secret job is made with the secret flag, so the multiplier
fills each idle row with a dummy row from the start of the first call to the
end of the last. Steps that do not apply to an operation take one cycle, and a
status step whose flag is not set passes. The result is stored only after the
result check, and done reports the result words only with OK, so a failed job
leaves the result area as ipk_sched staged it (zero). A slot is committed as
the last step, after every check has passed. On any other status ipk_sched
wipes the slot, as the key-slot document describes.

Random words
~~~~~~~~~~~~

A secret job takes its random words from the core's rng port (valid/ready,
one 64-bit word a transfer). The first word is taken right after the header
and becomes the dummy-row seed of set-up, so the set-up of a secret job starts
only once that word has arrived. A verification uses the fixed public seed and
takes no word.

Random words go to three users, one at a time: the random fill, the scalar
register (t, the offset and the share mask of the blinding preparation, and
the bits of the masked subtraction, see `Masking of the blinded scalar`_) and
the seed register. The random fill (``ipk_proto_random``) writes
random words into a register one word at a time. In sampling mode it clears the bits at and above bitlen(n),
compares each word with the matching word of n from the staged table while it
passes (least significant word first, as the copy engine does), and draws the
whole candidate again when it is 0 or at least n. For example a P-224
candidate is four words with the top 32 bits cleared, and about one candidate
in 2^32 is drawn again. Key generation draws d this way, and lambda is drawn
the same way against p. On a binary field lambda has its bits at and above m
cleared and only a zero candidate is drawn again. The mask m of a secret
scalar is a plain fill of wn words.

The waits for random words, and the number of rejected candidates, depend
only on the words the rng port delivers. With the port always valid, every
job of one operation on one curve takes the same cycle count, whatever its
scalar, point or key, and the core tests check this.

Masking of the blinded scalar
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ladder runs on k' = k + t h n (see the microcode document for t, h and the
slot count). The scalar register (``ipk_proto_scalar``) forms k' so that no
flop and no wire of it holds k, t h n or k' in the clear. k reaches it in two
Boolean shares, k XOR m in s0 and m in s1 (see the step table above). We keep
t h n under an arithmetic mask X while it is formed, and then one bit-serial
pass adds the shares of k to it and subtracts X, with every carry held in two
shares. The sum is W = 64 (wn + 1 + rw) bits wide (512 on P-256, P-224 and
B-233, 640 on B-283), wn being the units' word count of n, and the arithmetic
below is modulo 2^W. The steps are:

#. Draw. A pulse on ``blind_start_i`` clears the banks and the two key
   shares, and the unit takes rw random words for t and then W / 64 words of
   an offset X0, which go into the offset register and into bank 1, where the
   sum starts.
#. h n. Bank 0 gets h n, which is public, in 64 steps of shift and
   conditional add of n, one word a cycle.
#. t h n + X. For each of the 64 rw bits of t, from the top, bank 1 is doubled
   and h n is added when the bit is set, one word a cycle. In the same pass the
   offset register rotates left by one bit, and its old top bit is shifted
   into word 0 of bank 1. Bank 1 minus the offset therefore equals the partial
   t h n after every step, and the pass ends with B = t h n + X in bank 1 and
   X = X0 rotated left by 64 rw bits in the offset register. B is uniform
   whatever t is, because X is.
#. Share mask. W / 64 more words M are drawn into bank 0 and XORed into bank
   1, so the banks hold B in two Boolean shares.
#. Load. Chunk j of s0 (a0 = k XOR m) arrives with chunk j of s1 (a1 = m), and
   the unit keeps both in its key shares. Words at and above wn are dropped,
   because s1 can hold older words there.
#. Pass. Bit by bit from bit 0 to bit W - 1, the unit adds a to B with a
   carry c that starts at 0, and adds NOT X and 1 to that sum with a carry d
   that starts at 1. Bit j of B is u0 in bank 1 and u1 in bank 0, and every
   carry is held in two shares. Each bit takes two cycles, described below.

Every AND of two shared values in the pass is domain-oriented and takes its
own fresh random bit r. For x AND y, the first cycle of a bit (the cross
cycle) registers the two cross-domain terms, (x0 AND y1) XOR r for share 0
and (x1 AND y0) XOR r for share 1. The second cycle (the combine cycle) forms
share i of the product as (xi AND yi) XOR the registered term of share i, and
writes the bank bits and the carries. A cross term therefore meets the other
domain's values only after a register has masked it with r, and no cone of
logic holds both shares of a value in the clear, even while it glitches. The
inputs of each AND must not share a value, because its cross terms would
otherwise see both shares of that value. We therefore form the carry of k + B
as (a AND u) XOR (c AND (a XOR u)), which takes two ANDs, instead of the
single AND of c XOR ((a XOR c) AND (u XOR c)). The registers keep their value
in the combine cycle, so both cycles of a bit see the same inputs. Note that
the activity trace of the top-level tests counts register flips and does not
model glitches, so this property rests on the structure alone and no test
checks it.

With q = NOT X_j and the fresh bits r0 to r4 of the step, the unit registers
and writes:

.. csv-table:: One step of the masked pass, share i of each value
   :header: "Cycle", "Result", "Value"
   :widths: 10, 22, 56

   "cross", "terms of a AND u", "(a_i AND u_(1-i)) XOR r0"
   "cross", "terms of c AND (a XOR u)", "(c_i AND (a XOR u)_(1-i)) XOR r4"
   "cross", "terms of s AND d", "(s_i AND d_(1-i)) XOR r1, with s_i = a_i XOR u_i XOR c_i"
   "cross", "terms of a AND e", "(a_i AND e_(1-i)) XOR r2"
   "cross", "terms of a AND z", "(a_i AND z_(1-i)) XOR r3"
   "combine", "c_i", "share i of (a AND u) XOR share i of (c AND (a XOR u))"
   "combine", "bank 1 (i = 0), bank 0 (i = 1), bit j", "s_i XOR d_i, and XOR q in share 0"
   "combine", "d_i", "share i of (s AND d) XOR (q AND (s_i XOR d_i))"
   "combine", "e_i", "share i of (a AND e) XOR (NOT n_j AND (a_i XOR e_i))"
   "combine", "z_i", "a_i XOR z_i XOR share i of (a AND z)"

c XOR'd over its shares is the majority of a, u and the carry, and so is d for
s, q and its carry, so after W steps the two banks hold k' in two Boolean
shares. Each result share is written back into the bank that held its own
input share, so a bank bit flips by a share of k, of a carry or by q, never by
a bit of k, B or k'. For example, on P-256 the pass runs 512 steps, 1,024
cycles, after a load of one chunk.

The same pass checks the range of k. It runs k + NOT n + 1 on a shared carry
e from 1, which ends at 1 when k is at least n, and the OR of the bits of k on
a shared z from 0. The combine cycle of the last step also copies the shares
of e and z into two verdict registers, and only the verdict (e0 XOR e1) OR
NOT (z0 XOR z1) of these registers is formed in the clear, on
``range_invalid_o``. The chain registers themselves are never combined,
because in every cycle of the pass they hold the verdict of a prefix of k.
The controller reads the verdict at the end of the load into the step that
reports SCALAR_INVALID. n comes from the set-up bus into its own register.

A secret load without a preparation since the previous one writes its shares
straight into the banks, bank 0 = a1 and bank 1 = a0, and runs no pass. The
chunks above the scalar's own chunk count are then cleared, one a cycle.

Every random value of the scalar register comes from the core's rng port, as
t and lambda do. The preparation takes rw + W / 64 words before the
arithmetic and W / 64 after it. The pass uses five fresh bits a step, and it
takes one word in the cross cycle of every 12th step from bit 0 and uses its
low 60 bits, so it draws ceil(W / 12) words. A job therefore draws
rw + 2 W / 64 + ceil(W / 12) words for the scalar register (62 on P-256, P-224
and B-233, 78 on B-283). We do not take these bits from the dummy-row
generator, because its operands show in the multiplier's activity. The pass
waits for its word when the port is not valid, and the wait depends only on
the entropy source. With the port always valid the draw of X0 adds W / 64
cycles to a secret job and the pass 2 W cycles. Every control signal, address
and write enable of these steps follows from the phase, the word, bit and
fresh-word counters, the cycle of the step and the curve's word counts, and
none from the data.

Where k is masked
~~~~~~~~~~~~~~~~~

The copy engine XORs each word of a staged scalar with the matching word of
s1 as it comes out of the staging RAM, in the same cycle, so its word register
and the register file get k XOR m only. A masked copy forms no range flags. A
key read by ECDH reads the mask word first and writes d XOR m into s0, and a
key load writes d into its slot as (s0 XOR s1), formed on the key port's data
wires. Point multiplication, ECDH with a key from memory or from a slot, and
key load therefore hold k in two shares from the staging RAM or the key port to
the ladder.

Key generation and signing draw their secret through the sampler, which has
to see it whole, so the register file holds it in the clear. Their secret
load (step flag ``StepFlagUnmasked``) masks it on the way out instead. The
load reads chunk j of the mask register into the load's mask register as for
any secret load, then chunk j of s0, and ipk_proto XORs the two on the read
data wires into the scalar register. The scalar register therefore gets k XOR
m and m, as it does after a masked copy. Key generation draws m of wn words into
s1 (step 6) ahead of d. Signing cannot use s1, which holds beta, so it draws m
of wn words into s2 (step 10) once the cofactor has been loaded from there. Key
generation's slot write reads the word of s1 first and then the word of s0,
and it masks the word of s0 as it arrives, so the key port's word register
holds d XOR m and its mask register m, and d is formed only on the port's data
wires, as for a key load.

Some values remain in the clear:

* k and d at their source. The staging RAM holds the scalar as ipk_sched
  staged it, and its read data carries a word of k for one cycle. The key
  slots hold d, and the key port carries it in the answer of a read and in
  the data of a write.
* The drawn values in the register file. Key generation draws d into s0 in
  the clear, because the sampler compares it with n as it passes, and d stays
  there until the zeroize. Signing draws k into s0 the same way and keeps it
  there for ``RtSignS``, and it copies or reads d into s3 in the clear, where
  the copy engine checks its range, for the mod-n arithmetic. ``RtSignR`` and
  ``RtSignS`` then take k and d from the register file in the clear. The read
  data of the register file carries a word of k or d whenever the secret load
  or the slot write reads s0.
* t, in its own register. t alone says nothing about k, and k' is never
  formed from it in the clear.

``test-proto-scalar`` watches every cycle of a preparation, load and pass and
fails if a word of bank 0, bank 1, the offset or, for a load in two shares,
either key share equals a nonzero word of k, t h n or k'. The scalar register
cannot tell a key generation or signing load from another, so the secret core
tests watch those two jobs whole. In every cycle of each key generation and
each signature of ``test-core-secret-<curve>`` they record the words of both
banks and both key shares of the scalar register, of the load's mask register
and of the key port's word and mask registers. The test fails if any of them
held a word of d (read back from the slot model) or of k (solved from r, s,
e and d). Only words with 16 to 48 ones are watched, and each of them must
have been seen in the register file, so the watch is known to sample live
words.

Key slots
~~~~~~~~~

The core talks to ipk_keys one request at a time, with the job's slot,
context, curve and generation from the job and size words. A write or commit
carries the usage bits of the descriptor. A read carries the usage of the
operation (ECDH or sign). A key load or key generation writes the wn words of
d right after the range verdict, and the step waits three cycles after the
last request so that its answer is seen. Each word of a write is read from s0
and then from its mask register s1, and the request carries their XOR. Key
generation reads the word of s1 first, because s0 holds d in the clear (see
`Where k is masked`_). A read reads a word of its mask register (s1 for ECDH, none for
signing), asks for the key word, waits for its answer and writes the XOR of
the two. An answer with ``denied`` or ``stale`` ends the job with KEY_POLICY.

A request stays up until ipk_keys takes it, because a request must not change
while it is held off. A kill, a fault or a zeroize of the job that arrives
while ipk_keys holds a request off (during a sweep, for example) therefore
takes effect in the cycle the request is taken, and the answer of a read taken
then is ignored.

ECDSA signing
-------------

Signing has one step table for both field types (``ipk_proto_steps_sign``, 26
steps). It computes s = (beta k)^-1 (beta e + r (beta d)) mod n with the
routines ``RtSignR`` and ``RtSignS``, so the public r never multiplies an
unmasked d.

.. csv-table:: Signing steps
   :header: "Step", "Action", "Status if it fails"
   :widths: 6, 60, 18

   "0 to 3", "Copy Gx and Gy from the staged table into x1 and y1, z1 = 1, and ``RtToMontP`` on a prime curve or in carry-less Montgomery mode", ""
   "4 to 5", "Copy d into s3, checked to lie in [1, n - 1], or read it from the slot", "SCALAR_INVALID, or KEY_POLICY if the slot refuses"
   "6 to 7", "Draw the nonce k into s0 and the mask beta into s1, each in [1, n - 1]", ""
   "8 to 9", "Copy h into s2 and load it into the scalar register", ""
   "10", "Draw a mask m of wn words into s2", ""
   "11 to 12", "Run the blinding preparation and load k XOR m and m into the scalar register, with the XOR formed on the read data wires from s0 and s2", ""
   "13 to 14", "Draw lambda into z1, then the ladder (``RtLadderPrime`` or ``RtLadderBinary``)", ""
   "15 to 17", "Affine R (``RtAffineP`` or ``RtYRecovery``), checked on the curve, and x(R) out of Montgomery form on a prime curve or in carry-less Montgomery mode", "FAULT"
   "18", "``RtSignR``: r = x(R) mod n into x2", ""
   "19 to 20", "Copy the digest into s2, keeping its leftmost bitlen(n) bits, and d into s3 again, from memory or from the slot", "KEY_POLICY if refused"
   "21", "``RtSignS``: s into s0", ""
   "22 to 23", "r or s is zero: start over at step 0", ""
   "24 to 25", "Store r and s into the result area", ""

The ladder keeps k in s0 and beta in s1 but overwrites s2, s3 and G, so d and
e are copied after it and G is taken from the staged table at step 0. A key in
a slot is therefore read twice, at step 4, so that the job reads its key at the
start as the interface specification requires, and again at step 20. Both
reads check the generation recorded at dispatch. A zero r
or s sends the table back to step 0, which copies G again and draws a new
nonce, a new beta, a new mask, new blinding words and a new lambda. Both cases have a
probability of about 1/n with a random digest. Both can be forced, because
the testbench knows the nonce. ``test-top-sign-redraw`` gets s = 0 by signing a
digest of -r d mod n. ``test-top-sign-redraw-r`` gets r = 0 on a loaded curve
whose generator it chooses as k^-1 (0, sqrt(b)) for the nonce k of the first
attempt. Both check the second attempt against the model and OpenSSL. The wait
they cause depends only on the random words.

Other operations
----------------

Binary verification on B-233, B-283 and every loaded binary curve runs the step
table
``ipk_proto_steps_verify_binary``, which is described in the microcode
document. A NOP that reaches a core ends with OK.

Operations on loaded curves
---------------------------

After set-up a loaded curve runs the step tables of its field type. Point
multiplication, ECDH with a key from memory and verification take the prime
tables on a loaded prime curve and the binary tables on a loaded binary curve,
with the lengths that set-up gives them (word counts, slot count from h n,
windows of the exponents). Key load and key generation go through the same
tables, but ipk_sched binds key slots to ROM curves only, so those jobs never
reach a core with a loaded table. Signing takes its one table on every loaded
curve.

A binary polynomial off the fast path runs in carry-less Montgomery mode, where
every element is held as x R mod f. The ALU squarer folds fast-path polynomials
only, so in this mode ipk_seq sends SQR to the multiplier as a product of the
operand with itself. The choice follows the curve's field mode and never the
routine. The binary secret table adds two steps in this mode, ``RtToMontP``
after the input point is copied (step 2) and ``RtFromMontP`` after the result
check (step 20), and the rest of the table moves down by one or two. The
binary inversion and the y-recovery start from one_p, which is R mod f in this
mode and 1 on the fast path, rather than from an immediate 1. Verification and
signing convert in the same way. The binary verification table runs ``RtToMontP`` on Q after the x = 0 test
(step 8, the rest of the table moves down by one), and G comes from set-up in
Montgomery form already. ``RtJointPrepB`` sets wz to one_p, and ``RtCompareXB``
takes the affine x out of Montgomery form with a product by 1 before it reduces
x mod n. On the fast path that product returns x unchanged. The signing table
runs ``RtToMontP`` on G (step 3) and ``RtFromMontP`` on R (step 17), the steps
that a prime curve runs as well.

.. csv-table:: Job cycles on loaded curves, dispatch to done (``make test-core-loaded-ops-*``)
   :header: "Curve", "Mode", "wp, wn", "h", "Point multiplication", "Signing", "Verification"
   :widths: 18, 18, 8, 5, 14, 10, 12

   "secp128r1", "prime", "2, 2", "1", "62,162", "64,667", ""
   "secp128r2", "prime", "2, 2", "4", "107,986", "110,491", ""
   "sect163k1", "binary, fast path", "3, 3", "2", "21,452", "25,512", "32,735"
   "sect233k1", "binary, fast path", "4, 4", "4", "27,636", "34,485", "52,221"
   "x^233 + x^159 + 1", "binary, Montgomery mode", "4, 4", "4", "71,289", "78,057", "90,161"
   "secp521r1", "prime", "9, 9", "1", "1,512,523", "", ""
   "sect571r1", "binary, fast path", "9, 9", "2", "236,155", "", "379,666"
   "c2pnb208w1", "binary, fast path", "4, 4", "0xFE48", "31,472", "37,289", "50,454"
   "y^2 = x^3 + 1 mod 6 n - 1, p of 130 bits", "prime", "3, 2", "6", "165,443", "168,650", "64,671"
   "y^2 = x^3 + 1 mod 6 n - 1, p of 258 bits", "prime", "5, 4", "6", "521,301", "530,776", "240,127"
   "y^2 = x^3 + 1 mod 6 n - 1, p of 514 bits", "prime", "9, 8", "6", "2,035,270", "2,076,081", "1,075,885"
   "y^2 = x^3 + b, p of 257 bits", "prime", "5, 4", "3", "", "", "232,545"
   "y^2 = x^3 + b, p of 513 bits", "prime", "9, 8", "3", "", "", "1,030,875"
   "x^261 + x^7 + x^6 + x^4 + 1, b in GF(2^9)", "binary, fast path", "5, 4", "31,034", "58,618", "67,895", "92,545"
   "x^515 + x^14 + x^7 + x^4 + 1, b in GF(2^5)", "binary, fast path", "9, 8", "30", "223,235", "264,290", "337,179"
   "x^261 + x^257 + x^255 + x^254 + 1, b in GF(2^9)", "binary, Montgomery mode", "5, 4", "31,034", "152,530", "161,697", "160,747"
   "x^515 + x^511 + x^508 + x^501 + 1, b in GF(2^5)", "binary, Montgomery mode", "9, 8", "30", "648,190", "688,834", "778,075"
   "x^130 + x^3 + 1, b in GF(2^10)", "binary, fast path", "3, 2", "137,288", "21,695", "24,632", "27,523"

The point multiplication and signing figures of this table do not match the
present RTL, and the present figures have not been measured. The rows of
secp128r1, secp128r2 and sect163k1 ran on an RTL whose scalar register did its
masked subtraction at one bit a cycle, and the two-cycle steps of the pass add
W cycles to them. The other rows ran on an RTL without the masked subtraction,
which adds 2 W + W / 64 cycles (see `Masking of the blinded scalar`_). The
signing figures also lack the draw of the mask of the secret load, which
costs 6 cycles a signature on P-256, P-224 and B-233 and 7 on B-283.

``make test-core-loaded-ops-small``, ``-b233``, ``-p521`` and ``-b571`` stage each table
as OpenSSL gives it (the x^233 + x^159 + 1 curve is built in OpenSSL as in
``make test-setup``) and run two point multiplications, one with a random k and
one with k = 3, on random points, then ECDH with a random key. Each result must
equal OpenSSL's ``EC_POINT_mul`` and both point multiplications must take the
same number of cycles. A signature with a key from memory follows, and it must
pass OpenSSL's ``ECDSA_do_verify`` with Q = d G. The nine-word curves
(``-p521`` and ``-b571``) run one point multiplication only and no signing, to
keep the run time down. On sect163k1, sect233k1, x^233 + x^159 + 1 and
sect571r1 an OpenSSL signature is verified as it is and with s + 1, and the
status must match ``ECDSA_do_verify``. The verification column gives the
valid signature of one run, because its length depends on the public scalars.

``make test-core-loaded-ops-wide`` runs the same sequence on c2pnb208w1 and on
two curves with wp > wn, which the test builds and OpenSSL then holds as its
own groups. The prime one is y^2 = x^3 + 1 over p = 6 n - 1 with n and p prime.
It is supersingular with p + 1 = 6 n points, and n lies just below 2^130 / 6,
so that lambda is almost never drawn twice and the two point multiplications
keep one length. The binary one is y^2 + x y = x^3 + x^2 + b over
GF(2)[x]/(x^130 + x^3 + 1) with b in the subfield GF(2^10). The test counts
its points over GF(2^10) by traces, lifts the count to GF(2^130), and takes the
first b that leaves a prime n of 65 to 128 bits once the points over GF(2^10)
and the factors below 1,000 are divided out. OpenSSL checks n G = O on both.
The prime curve has p of 5 n or more, so its verification takes ``RtCompareXA``.

Two of the curves whose field needs more 256-bit chunks than the order are
built the same way, as y^2 = x^3 + 1 over p = 6 n - 1 with n just below 2^258 / 6 (p of
five words, n of four) and just below 2^514 / 6 (p of nine words, n of eight).
A cofactor fits one word, so n can be at most one word shorter than the field,
and these are the two chunk boundaries that allows. ``make
test-core-loaded-ops-chunks5-kp`` multiplies random points by a random k and by
n - 1, which must take one length, and runs ECDH. ``-chunks5-sign`` signs with
a key from memory and verifies an OpenSSL signature as it is and with s + 1.
Each nine-word job takes one to two million cycles, so ``-chunks9-kp``
(k = n - 1), ``-chunks9-ecdh``, ``-chunks9-sign`` and ``-chunks9-verify`` run one
operation each. Every result is checked against OpenSSL as above, and both
verifications take ``RtCompareXA``. A cofactor that is a multiple of 6 puts p
above 5 n, so ``-chunks5-compare`` builds an ordinary curve for the projective
compare. For a prime p = 1 mod 3 just above 2^256, written as x^2 + 3 y^2 by
Cornacchia's algorithm, the six curves y^2 = x^3 + b have p + 1 - t points
for t in {+-2 x, +-(x + 3 y), +-(x - 3 y)}. The test keeps the first count h n
with h from 2 to 4 and n a prime of four words, finds b by checking n G = O,
and verifies two OpenSSL signatures as they are and with s + 1, the first with
x(R) at least r + n. ``-chunks9-compare`` does the same for a p just above 2^512
(nine words) with an order of eight words, with the first signature only. (A supersingular curve with b = 0, such as y^2 = x^3 + x,
would give other cofactors as well, but its table is CURVE_INVALID.)

``-chunks5-binary`` and ``-chunks9-binary`` run the operations of ``-chunks5-kp``
and ``-chunks5-sign`` on binary curves built like the subfield curve of
``-wide``, y^2 + x y = x^3 + x^2 + b over a field of degree 261 with b in
GF(2^9) (five words, n of four) and over degree 515 with b in GF(2^5) (nine
words, n of eight). The degree over the subfield's is prime (29 and 103),
because the points over every field in between would divide the count as well
and leave n too short. The polynomial is the first irreducible trinomial or
pentanomial on the fast path that Rabin's test finds, x^261 + x^7 + x^6 + x^4 + 1
and x^515 + x^14 + x^7 + x^4 + 1. ``-chunks5-mont`` runs the same operations over
the reciprocal x^261 + x^257 + x^255 + x^254 + 1, which is irreducible as well
and lies off the fast path, so the field runs in carry-less Montgomery mode.
``-chunks9-mont`` does the same over x^515 + x^511 + x^508 + x^501 + 1 with one
point multiplication (k = n - 1), a signature and a verification.

``make test-core-loaded-ops-switch`` verifies an OpenSSL signature, as it is
and with s + 1, on sect131r1, secp128r1, sect233k1 and secp128r2 in this order
on one core, so that each loaded prime curve of two words follows a loaded
binary curve of three or four. The ALU clears its copies of p and n when the
curve mode arrives, because it reads them in whole chunks and a shorter curve
would otherwise keep the top words of the previous one.

Twisted Edwards curves
----------------------

An Edwards curve (edwards25519 from the ROM, or a loaded table with FIELD 2)
runs on the prime field mode, and the curve form picks its own two step
tables. ipk_proto takes the form from the mode bit ``edwards`` of a ROM curve
or from the FIELD of a loaded header, so the tables are known before set-up
starts. ECDSA_SIGN and ECDSA_VERIFY on an Edwards curve, and EDDSA_VERIFY on a
short-Weierstrass curve, find no table and end with BAD_DESCRIPTOR, as a
second line behind the scheduler's own check. Call flag 0 is set for a = p - 1
(edwards25519 always, a loaded curve from set-up), and call flag 1 carries
COFACTORED on every call of an EdDSA verification.

A loaded Edwards table starts both tables with ``RtEulerE``, which checks that
a is a square and d is not. It fails with CURVE_INVALID before any operand is
read. The ROM curve skips the step in one cycle.

Secret-scalar operations
~~~~~~~~~~~~~~~~~~~~~~~~

Point multiplication, ECDH, key load and key generation share
``ipk_proto_steps_secret_edwards`` (28 steps). It keeps every countermeasure of
the prime table: the mask m, the masked copy or key read, the blinding
preparation with h, the secret load with its range verdict, the key write
before the ladder and the commit after every check, lambda, a ladder over the
slot count, the affine conversion, the result check and the stores.

.. csv-table:: Steps of the secret-scalar operations on an Edwards curve
   :header: "Step", "Action", "Status if it fails"
   :widths: 6, 60, 18

   "0", "``RtEulerE`` on a loaded table", "CURVE_INVALID"
   "1 to 4", "Copy Px into x1 and Py into y1, each checked to lie below p, and z1 = 1, or move G and one_p for key load and key generation. Report a coordinate out of range", "POINT_INVALID"
   "5 to 6", "``RtToMontP`` and ``RtOnCurveE`` on P (point multiplication and ECDH only)", "POINT_INVALID"
   "7 to 8", "Copy h into s2 and load it into the scalar register as the cofactor of the blinding", ""
   "9", "Load h as a public scalar, share 1 = h and share 0 = 0 (ECDH, key load, key generation)", ""
   "10 to 11", "Draw lambda into z2, then ``RtLadderEdwards`` over bitlen(h) slots, which leaves h P in x1, y1, z1", ""
   "12", "``RtIdentityE`` on h P", "POINT_INVALID"
   "13 to 14", "Draw m into s1, then the scalar into s0 as k XOR m (copy or key read), or draw d", ""
   "15 to 17", "Blinding preparation, secret load, and its range verdict", "SCALAR_INVALID"
   "18", "Write d into the slot (key load and key generation)", "KEY_POLICY if refused"
   "19 to 20", "Draw lambda into z2, then ``RtLadderEdwards`` over bitlen(h n) + 64 rw slots", ""
   "21", "``RtIdentityE`` on the result", "POINT_INVALID"
   "22 to 24", "``RtAffineP``, ``RtOnCurveE`` on the result, ``RtFromMontP``", "FAULT"
   "25 to 26", "Store x and y, or y alone in the place of x for ECDH", ""
   "27", "Commit the slot (key load and key generation)", "KEY_POLICY if refused"

The cofactor is cleared on the ladder itself, with h as its scalar. h is
public, so we load it with an ordinary public load into share 1 of the scalar
register while share 0 holds zero from the last clear, and the ladder reads
h_i XOR h_(i+1) share by share as it reads any scalar. The call bound is the bit
length of h, which the controller takes from word 0 of h while the cofactor is
loaded (4 on edwards25519), so the clearing costs bitlen(h) slots rather than
the 64 of a whole word. Doing it with the secret ladder needs no routine of its
own, and its length depends only on the curve. The blinding preparation that
follows clears both shares before it fills them. The ladder clobbers s2, so h
reaches the blinding through the cofactor register, which is loaded first.

The clearing runs before the scalar is copied, read from its slot or drawn, so
a peer whose h Q is the identity ends with POINT_INVALID before the private
scalar is used, as the check order of the interface specification requires.
POINT_MUL skips steps 9 to 12 in one cycle each. Key generation and key load
run them on G, where h G is never the identity, so every operation keeps one
length per curve.

A result at the identity takes the place of the prime table's test of Z. An
Edwards point never has Z = 0, so ``RtIdentityE`` compares X with zero and Y
with Z, and ipk_chk fails the step when both hold.

EdDSA verification
~~~~~~~~~~~~~~~~~~

``ipk_proto_steps_verify_edwards`` (30 steps) runs the checks in the order of
the interface specification. Everything is public, so nothing is masked. k and
S are range-checked against n without the zero test of ECDSA
(``StepFlagSignatureBelow``), and R and A are checked as they are copied.

.. csv-table:: EdDSA verification steps
   :header: "Step", "Action", "Status if it fails"
   :widths: 6, 60, 18

   "0", "``RtEulerE`` on a loaded table", "CURVE_INVALID"
   "1 to 4", "Copy Ax into x1 and Ay into y1, each checked to lie below p, z1 = 1, and report a coordinate out of range", "POINT_INVALID"
   "5 to 6", "``RtToMontP`` and ``RtOnCurveE`` on A", "POINT_INVALID"
   "7 to 8", "Move A to qx and qy", ""
   "9 to 11", "Copy k into s0 and S into s1, each checked to lie below n, and report either out of range", "SIG_INVALID"
   "12 to 13", "Load u1 = S and u2 = k into the scalar register", ""
   "14 to 17", "Copy Rx into x1 and Ry into y1, each checked to lie below p, z1 = 1, and report a coordinate out of range", "SIG_INVALID"
   "18 to 19", "``RtToMontP`` and ``RtOnCurveE`` on R", "SIG_INVALID"
   "20 to 23", "Move R to s0 and s1, and G from z2 and s3 to gx and gy", ""
   "24", "``RtJointMulE``: S G - k A over bitlen(n) bits", ""
   "25", "``RtOnCurveE`` on the result", "FAULT"
   "26 to 28", "Cofactored only: copy h into s2 and load u1 = h and u2 = 0", ""
   "29", "``RtCompareE`` with the bit length of h as its bound", "SIG_INVALID"

The operands are read at their offsets in the interface specification, k at
0, S at wn, then Rx, Ry, Ax and Ay of wp words each. On a nine-word curve the
block is 54 words and runs past the operand area into the result area, which a
verification does not use, and the addresses follow on from the operand area.
u2 = 0 comes from a public load whose data the flag ``StepFlagClear`` forces to
zero, so the cofactored compare sees only the bits of h in the public pair.

Checks
~~~~~~

Three predicates of ipk_chk take exactly two compares each. A pair check that
sees one compare, or three, gives FAULT, because then the table and the
microcode disagree.

.. csv-table:: Pair predicates
   :header: "Predicate", "Used by", "Passes when"
   :widths: 16, 30, 40

   "CheckEqualPair", "``RtEulerE``, ``RtCompareE`` cofactorless", "both compares are equal"
   "CheckIdentity", "``RtCompareE`` cofactored", "the first compare has X zero and the second is equal (Y = Z)"
   "CheckNotIdentity", "``RtIdentityE``", "the first compare has X not zero or the second is not equal"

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

ENTROPY_FAIL is raised in every cycle of a secret job in which
``entropy_fail_i`` is high, from the cycle after its job word is read until its
done is presented, so a failure of one cycle ends the job. The finish phase
counts, because the status is not final until the done. A failure in the last
finish cycle sets the done's status directly, as a kill there does, because the
check unit would hold it only from the next cycle. A failed KEY_GEN or KEY_LOAD
may already have committed its slot, and ipk_sched wipes the slot because the
status is not OK. A verification ignores the input.

FAULT also comes from a parity error in the state of ipk_proto (its controller,
set-up sequencer, copy engine, random fill and bank states), of ipk_seq (PC, return stack,
loop counters, call state) or of ipk_chk itself. Whatever the cause, the first
failing status sticks until the next job starts. The controller sees it in the
next cycle, stops the job and goes to the finish phase. No result is written by
a failed job. A parity error while no job runs, or while done waits to be
taken, cannot fail that job any more, so it is kept and ends the next job with
FAULT. The status presented with done is held in the controller and does not
change while done waits.

Each protected register group below has one even-parity bit, written with the
group on every edge and compared in every cycle. The top-level fault tests flip
these bits (names under the core instance, ``u_core`` in ``tb_core``).

.. csv-table:: Registers under parity in a core
   :header: "Group", "Register", "Parity bit"
   :widths: 26, 30, 24

   "Controller state, step index, counters, job fields", "u_proto.ctrl_q", "u_proto.ctrl_parity_q"
   "Set-up sequencer", "u_proto.u_setup.setup_q", "u_proto.u_setup.setup_parity_q"
   "Copy engine command and slot counter", "u_proto.u_copy.cmd_q, busy_q, slot_q", "u_proto.u_copy.control_parity_q"
   "Random fill command, word index and draw state", "u_proto.u_random.state_q", "u_proto.u_random.parity_q"
   "Bank states", "u_proto.u_stage.bank_q", "u_proto.u_stage.bank_parity_q"
   "Blinding preparation", "u_proto.u_scalar.ctrl_q", "u_proto.u_scalar.parity_q"
   "Sequencer PC, stack, counters, call state, zero flags", "u_seq.pc_q and the others", "u_seq.pc_parity_q, stack_parity_q, counter_parity_q, call_parity_q, u_seq.u_operand.zero_parity_q"
   "Check unit state and curve mode", "u_chk.state_q", "u_chk.state_parity_q, mode_parity_q"
   "Inversion exponents p - 2 and n - 2, one bit a word", "u_proto.u_scalar.exponent_p_q, exponent_n_q", "u_proto.u_scalar.exponent_p_parity_q, exponent_n_parity_q"

The curve mode in ipk_chk is cleared at the start of every job with the check
state. An upset of it fails the job it meets with FAULT and no later job,
because that job can end before set-up writes the mode again.

ipk_sched can end a job early with kill. A kill for the running bank stops it
and reports the kill's status. A kill for a queued bank reports done for that
bank right after the running job's done, without running it. A kill after the
job's done has been presented is ignored.

A kill lands on the job that holds its bank at the end of the cycle in which it
is taken. A queued job that starts in that cycle therefore takes the kill as
the running job. It goes from its first header cycle to the finish phase and
reports the kill's status with its one done, as a job killed later does. A
kill taken in the last cycle of the finish phase also sets the status, because
the done has not yet been presented.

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
cycles, which covers every result still in flight. The register file is also
cleared at the start of every job and for 24 cycles after reset, before the
first job can start.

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
   "key_req_valid_o, key_req_ready_i, key_req_o", "", "key_req_t", "Key slot read, write and commit, one request at a time"
   "key_rsp_valid_i, key_rsp_i", "in", "key_rsp_t", "Key slot answer, two cycles after the request"
   "rng_valid_i, rng_ready_o, rng_i", "", "rng_rsp_t", "Random words of a secret job"
   "entropy_fail_i", "in", "logic", "Entropy failure level, ends a running secret job with ENTROPY_FAIL"
   "row_issue_o, row_dummy_o", "out", "logic", "Multiplier row issued, and dummy row, for activity tests"

Measured results
----------------

``make test-core-p256`` measures a P-256 verification of an OpenSSL signature
with a 256-bit digest at 69,074 cycles from dispatch to done, against the
target of 80,000 cycles for a whole job including DMA.
``make test-core-p224`` measures a P-224 verification at 61,586 cycles. The joint multiplication's
length depends on the public scalars, so other signatures differ by about
two thousand cycles. ``make test-core-worst`` runs the worst case, with an
addition in 255 of the 256 slots (e = r = 2^255 - 1 and s = 1), and measures
74,060 cycles. Nearly all of it is spent in the microcode routines.

The secret-scalar operations take the same number of cycles for every scalar,
point and key of one operation on one curve, with the rng port always valid.
``make test-core-secret-<curve>`` measured them from dispatch to done:

.. csv-table:: Secret-scalar operations, dispatch to done
   :header: "Curve", "Ladder slots", "Point multiplication", "ECDH", "Key load", "Signing"
   :widths: 10, 10, 16, 12, 12, 12

   "P-256", "448", "148,816", "148,811", "148,677", "156,269"
   "P-224", "416", "138,080", "138,075", "137,941", "144,653"
   "B-233", "426", "25,746", "25,741", "25,669", "32,801"
   "B-283", "539", "57,159", "57,153", "57,025", "67,673"

ECDH with its key in a slot takes 9 cycles more than with the key from memory
(12 on B-283). The masked pass of the scalar register and
the draw of its offset take 2 W + W / 64 of these cycles (1,032 on P-256, P-224 and B-233, 1,290 on B-283,
see `Masking of the blinded scalar`_). Key generation takes 2 cycles more than key
load on P-256, P-224 and B-233 and 3 more on B-283, plus the time of its
rejected candidates. Signing draws k and beta by rejection, so its figure holds for the
test's random words. On B-233 and B-283 about half of all candidates are
rejected, because n lies just above a power of two. ``make test-core-verify-b233`` measures a B-233 verification at
50,396 cycles.

``make test-core-secret-ed25519`` measured the Edwards operations on
edwards25519 from dispatch to done, with the rng port always valid: a point
multiplication (448 ladder slots) takes 72,688 cycles, ECDH 73,354 and key load
73,230, for every scalar and point of the test. ECDH spends 666 cycles more
than a point multiplication on the cofactor clearing (four ladder slots and the
identity test). Key generation took 73,292 and 73,256 cycles, because its
candidates for d are drawn by rejection. ``make test-core-verify-ed25519``
measured an EdDSA verification of an OpenSSL Ed25519 signature at 33,305
cycles with the cofactorless equation and 34,077 with the cofactored one. Its
length depends on S and k, and the valid signatures of the test take 33,082 to
33,531 cycles cofactorless. On the loaded two-word curve of ``make
test-core-edwards-loaded`` (a = 2) a point multiplication takes 43,320 cycles,
ECDH 43,890 and a verification 23,034. ``make test-core-edwards-loaded9``
verifies on a nine-word curve of the same kind, whose 54-word operand block
runs into the result area, in 688,031 cycles.

Tests
-----

``test-chk`` drives the check unit alone: every predicate, the signature
compare sequence with zero to three pairs, the pair predicates of the Edwards
routines with zero to three compares, a check that sees no compare,
compare flags with no check armed, the first status sticking, and reset in the
middle of a check.

``test-proto-scalar`` drives the scalar register alone: exponent windows of
p - 2 and n - 2 against the same subtraction done in the testbench (with moduli
whose low words borrow), secret loads in two shares read bit by bit and in
ladder mode, public pairs, and the clear. Its blinded loads check t h n + X
and the rotated offset after the preparation, both shares after the masked
pass against the steps of `Masking of the blinded scalar`_ worked in the
testbench, the range verdict for k = 0, 1, n - 1, n and a k above n, the cycle
counts, the number of random words that the pass takes, and the leak watch
described there. The mask share of a load carries
stale words above wn, which the load must drop.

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
kills aimed at each cycle from three before a job's done to one after it (a
P-224 verification and a B-233 point multiplication, which must end ABORTED
up to the last finish cycle and keep OK and their result from the done on),
entropy failures of one cycle aimed the same way at each cycle from 32 before
the done of a B-233 point multiplication to one after it, and at the last
finish cycle and the done of a B-233 key load (ENTROPY_FAIL with no result
words up to the last finish cycle, OK and the result from the done on),
a reset in the middle of the joint multiplication with a stage write in the
first cycle after it, staged tables whose p or n differs from the ROM, an
unknown opcode, and a stage write held off by the clear of a released bank and
then withdrawn, as for a job aborted or discarded while it is staged, after
which the bank is released and the next job staged into it must end as
OpenSSL gives. ``test-core-stage-drop`` withdraws the same write from a job
that goes on, once with a later write to its bank and once with its dispatch,
and passes only when the stage unit's assertion stops each run.
``test-core-verify-b233`` runs the same verification cases on B-233.

``test-core-entropy-header`` aims one-cycle entropy failures at the start of a
B-233 point multiplication and of a B-233 verification. A run without a
failure gives the first cycle with ``busy_o`` high, which is the first header
cycle, and the job is replayed with the failure in each of the first three
header cycles and in the cycle before. The job word is only read in the second
header cycle, so the controller holds a failure of the first two and counts it
in the third. The point multiplication must end ENTROPY_FAIL with no result
words for each header cycle, and the next job of the bank must end OK in the
cycle of the clean run. The verification must end OK in that cycle for all
four. The job starts on the core in its first header cycle, the first in
which STATUS shows the core busy, so a failure in the cycle before must leave
the point multiplication OK with its result in the cycle of the clean run.

``test-core-secret-p256``, ``test-core-secret-p224``, ``test-core-secret-b233``
and ``test-core-secret-b283`` run the secret-scalar operations on the same
harness, which adds a random-word source that is valid in every cycle and a
model of the key port that stores written words, answers reads from committed
slots and refuses the others. Every result is compared with OpenSSL's
``EC_POINT_mul`` on the same values. The cases are point multiplications with
k = 1, 2, 0x2cc, n - 1, a random k and a 100-bit k, k = 0, n and 2^(64 wn) - 1
(SCALAR_INVALID), P with a coordinate of p, off the curve and at (0, 0)
(POINT_INVALID), on a binary curve also a P of order 2 n, ECDH with the key from
memory, from a slot and from an empty slot (KEY_POLICY), ECDH with d = n and
with Q off the curve, key load with a good d and with d = 0, and two key
generations, whose slot key must lie in [1, n - 1] and give the returned point.
For the slot jobs the test checks the written words, the commit and the context,
curve, usage and generation of every request, and that a failed job commits
nothing. Every successful job of one operation must take the cycle count of
the first. Signing runs with a key from memory and digests of 160, 256 and 528
bits, with d = n - 1, with the key in a slot and in an empty slot (KEY_POLICY),
and with d = 0 and d = n (SCALAR_INVALID). Each signature must have r and s in
[1, n - 1] and pass OpenSSL's ``ECDSA_do_verify`` with Q = d G. The signing
jobs start from the same random words, so they reject the same candidates, and
those with a key from memory must all take the same number of cycles. Key
generations and signatures that end OK also run the share watch of `Where k is
masked`_. Last come an entropy failure of three cycles in the middle of a key
load (ENTROPY_FAIL, no result, no commit, core zeroized) and a point
multiplication whose random words are held back for 3,000 cycles, which must
still give the right point and then run its usual length.

``test-core-secret-ed25519``, ``test-core-verify-ed25519`` and
``test-core-edwards-loaded`` run the Edwards tables on the same harness.
OpenSSL has no curve group for an Edwards curve, so the expected points come
from the affine addition law in BIGNUM, and the test takes the edwards25519
parameters from their defining formulas (RFC 8032, section 5.1). Those are
checked against OpenSSL through EVP: a key load of s / 8 for the clamped scalar
s of an Ed25519 seed must return OpenSSL's Ed25519 public key, and ECDH of s / 8
for an X25519 key with a peer's u, mapped to y = (u - 1) / (u + 1), must give
OpenSSL's X25519 secret through u = (1 + y) / (1 - y). The secret part runs
point multiplications with k = 1, n - 1, a random k and a 100-bit k, which must
take one cycle count, k = 0 and n, P off the curve, Py = p, P at the identity, a
P of order 8 with k = 8, and a P with a torsion part. ECDH runs with a random
peer, a peer with a torsion part, peers of order 2, 4 and 8 and the identity
(POINT_INVALID after the cofactor clearing), d = n and Q off the curve, and
with its key in a slot and in an empty slot (KEY_POLICY). Every
ECDH and key load that ends OK must take the cycle count of the first. Two key
generations must leave d in [1, n - 1] in the slot and return h d G. Parity
flips in the controller, the sequencer and the check unit during the cofactor
ladder, the main ladder and a joint multiplication must give FAULT, and an
entropy failure in a key load ENTROPY_FAIL, each with no result, no commit and a
zeroized core.

The verification part runs two OpenSSL Ed25519 signatures with both equations,
as they are and with the message tampered, and on the first one S + 1, S = n,
k = n, R off the curve, Ax + p, A off the curve, Rx = p and another A. It then signs in the test
with S = r + k s, once plainly, once with a point of order 8 added to R and once
added to A. The cofactorless equation must reject both torsion cases and the
cofactored one accept them. The expected status comes from the BIGNUM law on
the staged values, and for every cofactorless case with an OpenSSL signature
OpenSSL's own Ed25519 verdict must agree with it. The loaded part builds
2 x^2 + y^2 = 1 - 2 x^2 y^2 over p = 8 n - 1 with n and p prime and p of 128
bits. That is the Montgomery curve v^2 = u^3 + u, which has p + 1 = 8 n points
for p = 3 mod 4, and a = 2 is a square and d = -2 is not for p = 7 mod 8. The
test checks n G = identity, runs the secret cases above and three
verifications, and stages tables with d a square, a = d and a not a square,
which must end with CURVE_INVALID. ``test-core-edwards-loaded9`` (in make
signoff) builds the same kind of curve with p of nine words and verifies a
valid signature with both equations, with S + 1, and with torsion on R under
the cofactored equation.

Ilfracombe-PKA interface
========================

Ilfracombe-PKA runs elliptic-curve jobs that software places in memory.
Software writes 64-byte descriptors into one of sixteen rings, writes the
ring's tail register, and later finds one 16-byte completion record per
descriptor in the ring's completion queue. The engine reads operands and writes
results over its AXI4 manager port, and software sees nothing else of a job.
The block has four identical cores, so jobs from one ring can run side by side
and finish out of order.

Every job names one of six operations and one curve. The curve is one of the
four curves in the curve ROM or a curve table that the job reads from memory.
Private keys can stay inside the block in 32 write-only key slots. Each ring
belongs to one of sixteen contexts, and each context has one address window
that bounds every access its jobs make.

Everything in this document is what the ports and registers show. Where two
requests can meet on one address or resource, the outcome is given, or the
text says that the order is free.

Ports
-----

The block has one clock and one reset. ``clk_i`` runs at 80 MHz. ``rst_ni`` is
asserted asynchronously and released inside the block through a two-stage
synchronizer.

.. csv-table:: Ports of ipk_top
   :header: "Port", "Dir", "Width", "Description"
   :widths: 22, 6, 6, 60

   "clk_i", "in", "1", "Clock"
   "rst_ni", "in", "1", "Reset, active low, asynchronous assert"
   "s_axil_awvalid", "in", "1", "Register write address valid"
   "s_axil_awready", "out", "1", "Register write address ready"
   "s_axil_awaddr", "in", "16", "Register write byte address"
   "s_axil_awprot", "in", "3", "Ignored"
   "s_axil_wvalid", "in", "1", "Register write data valid"
   "s_axil_wready", "out", "1", "Register write data ready"
   "s_axil_wdata", "in", "32", "Register write data"
   "s_axil_wstrb", "in", "4", "Register write strobes"
   "s_axil_bvalid", "out", "1", "Register write response valid"
   "s_axil_bready", "in", "1", "Register write response ready"
   "s_axil_bresp", "out", "2", "Always OKAY"
   "s_axil_arvalid", "in", "1", "Register read address valid"
   "s_axil_arready", "out", "1", "Register read address ready"
   "s_axil_araddr", "in", "16", "Register read byte address"
   "s_axil_arprot", "in", "3", "Ignored"
   "s_axil_rvalid", "out", "1", "Register read data valid"
   "s_axil_rready", "in", "1", "Register read data ready"
   "s_axil_rdata", "out", "32", "Register read data"
   "s_axil_rresp", "out", "2", "Always OKAY"
   "m_axi_awvalid", "out", "1", "Memory write address valid"
   "m_axi_awready", "in", "1", "Memory write address ready"
   "m_axi_awid", "out", "4", "Write transaction ID"
   "m_axi_awaddr", "out", "40", "Write byte address, 8-byte aligned"
   "m_axi_awlen", "out", "8", "Beats minus one, at most 15"
   "m_axi_awsize", "out", "3", "Always 3 (8 bytes)"
   "m_axi_awburst", "out", "2", "Always INCR (2'b01)"
   "m_axi_awcache", "out", "4", "Always 4'b0010"
   "m_axi_awprot", "out", "3", "Always 3'b000"
   "m_axi_wvalid", "out", "1", "Write data valid"
   "m_axi_wready", "in", "1", "Write data ready"
   "m_axi_wdata", "out", "64", "Write data"
   "m_axi_wstrb", "out", "8", "Always 8'hff"
   "m_axi_wlast", "out", "1", "Last beat of the burst"
   "m_axi_bvalid", "in", "1", "Write response valid"
   "m_axi_bready", "out", "1", "Write response ready"
   "m_axi_bid", "in", "4", "Write response ID"
   "m_axi_bresp", "in", "2", "Write response"
   "m_axi_arvalid", "out", "1", "Read address valid"
   "m_axi_arready", "in", "1", "Read address ready"
   "m_axi_arid", "out", "4", "Read transaction ID"
   "m_axi_araddr", "out", "40", "Read byte address, 8-byte aligned"
   "m_axi_arlen", "out", "8", "Beats minus one, at most 15"
   "m_axi_arsize", "out", "3", "Always 3 (8 bytes)"
   "m_axi_arburst", "out", "2", "Always INCR (2'b01)"
   "m_axi_arcache", "out", "4", "Always 4'b0010"
   "m_axi_arprot", "out", "3", "Always 3'b000"
   "m_axi_rvalid", "in", "1", "Read data valid"
   "m_axi_rready", "out", "1", "Read data ready"
   "m_axi_rid", "in", "4", "Read data ID"
   "m_axi_rdata", "in", "64", "Read data"
   "m_axi_rresp", "in", "2", "Read response"
   "m_axi_rlast", "in", "1", "Last beat of the burst"
   "ent_valid_i", "in", "1", "Entropy word valid"
   "ent_ready_o", "out", "1", "Entropy word ready"
   "ent_data_i", "in", "32", "Entropy word"
   "ent_health_fail_i", "in", "1", "Health test failure of the entropy source, level"
   "irq_o", "out", "1", "Interrupt, level, high while any enabled ring interrupt status bit is set"

All inputs are synchronous to ``clk_i``. No port accepts a transfer while the
logic behind it is in reset: ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``, every
``m_axi_*valid``, ``m_axi_bready``, ``m_axi_rready``, ``ent_ready_o`` and
``irq_o`` are low from the assertion of ``rst_ni`` until the synchronizer
releases the block.

Register port
~~~~~~~~~~~~~

The register port is an AXI4-Lite subordinate with 32-bit data. Bits [1:0] of
the address are ignored, so every access reads or writes one whole register.
The port handles one write and one read at a time. A write is performed once
both its address and its data have been accepted, and it takes effect before
its response is sent. A write and a read that are ready together are performed
in turn, one a cycle, and the kind not performed last goes first. A read can
therefore sample the registers a cycle later than it would alone. The response
of a RING_CTRL write with RESET set comes at least one cycle later than that of
other writes, and later still while a result or completion record is being
handed to the memory port.

The port never answers SLVERR or DECERR. We chose this so that a driver fault
can never take down the bus, and so that every access has one outcome to
verify:

* A read of an unmapped address returns 0.
* A write to an unmapped address or to a read-only register is ignored.
* A write whose ``s_axil_wstrb`` is not 4'b1111 is ignored as a whole. No
  field changes and no command is issued.

Memory port
~~~~~~~~~~~

The memory port is an AXI4 manager with 64-bit data and a 40-bit address.
Every burst is INCR with size 3, carries at most 16 beats and never crosses a
4 KiB boundary. Writes always have full strobes, so the engine never writes a
part of a word. At most eight read bursts are outstanding. Responses with
different IDs may return in any order that AXI4 allows. OKAY and EXOKAY count as
success, SLVERR and DECERR as a bus error.

A burst that has started is always completed. The engine never drops
``m_axi_wvalid`` before the last beat, and it accepts every read beat and
write response it is owed, even after the job has failed or been aborted.

Entropy port
~~~~~~~~~~~~

A word is transferred on every cycle in which ``ent_valid_i`` and
``ent_ready_o`` are both high. ``ent_ready_o`` is high while the entropy buffer
has room. The source may withdraw or change a word that has not been taken.
``ent_health_fail_i`` is a level. While it is high the engine keeps
accepting words and discards them. The effect on jobs is given under
`Entropy failure`_.

Interrupt
~~~~~~~~~

``irq_o`` is a registered copy of the OR of ``IRQ_STATUS & IRQ_ENABLE``, so it
follows those registers by one cycle.

Memory formats
--------------

Every integer and field element is stored in memory as 64-bit little-endian
words, least significant word first. A field element takes exactly wp words
and an integer modulo n takes exactly wn words, where wp and wn are the word
counts of the job's curve (see `Curves`_). A binary-field element is the
polynomial whose coefficient of x^i is bit i of the word sequence. All unused
high bits of an element must be zero, because range checks see them.

All descriptor, operand, result and curve table addresses are 8-byte aligned.

Descriptor
~~~~~~~~~~

A descriptor is 64 bytes, eight 64-bit words, at ``RING_BASE + 64 * index``.

.. csv-table:: Descriptor
   :header: "Byte", "Bits", "Field", "Meaning"
   :widths: 8, 8, 18, 60

   "0", "7:0", "OPCODE", "Operation (`Operations`_)"
   "1", "7:0", "CURVE", "Curve ID (`Curves`_)"
   "2", "0", "KEY_IN_SLOT", "Sign and ECDH: the private key is in slot SLOT, not in the operand block"
   "2", "1", "USAGE_SIGN", "Key generation and key load: the key may sign"
   "2", "2", "USAGE_ECDH", "Key generation and key load: the key may be used for ECDH"
   "2", "3", "COFACTORED", "EdDSA verification: use the cofactored equation"
   "2", "7:4", "", "Reserved, 0"
   "3", "4:0", "SLOT", "Key slot, 0 to 31"
   "3", "7:5", "", "Reserved, 0"
   "4 to 5", "15:0", "DIGEST_BITS", "ECDSA sign and verify: bit length of the digest, 1 to 576"
   "6 to 7", "", "", "Reserved, 0"
   "8 to 11", "31:0", "TAG", "Returned unchanged in the completion record"
   "12 to 15", "", "", "Reserved, 0"
   "16 to 23", "39:0", "OPERAND_ADDR", "Address of the operand block, bits 63:40 are 0"
   "24 to 31", "39:0", "RESULT_ADDR", "Address of the result block, bits 63:40 are 0"
   "32 to 39", "39:0", "CURVE_ADDR", "Address of the curve table when CURVE is 0, bits 63:40 are 0"
   "40 to 63", "", "", "Reserved, 0"

A field that the operation does not use must be zero. This covers the reserved
bits, the flags and SLOT where the operation has no use for them, DIGEST_BITS
outside ECDSA sign and verify, CURVE_ADDR for a ROM curve, OPERAND_ADDR for key
generation and RESULT_ADDR for both verifications. A violation ends the job with
BAD_DESCRIPTOR, as does an address with bits 2:0 not zero or a DIGEST_BITS
outside 1 to 576 for ECDSA sign and verify, or a KEY_GEN or KEY_LOAD with neither
usage bit set. An operation that does not fit the form of its curve also ends
with BAD_DESCRIPTOR: ECDSA_SIGN and ECDSA_VERIFY on a twisted Edwards curve,
and EDDSA_VERIFY on a short-Weierstrass curve. For a ROM curve this is decided
with the other descriptor fields, and for a loaded curve when its header is
checked (see the check order under `Status codes`_). TAG is never checked. A NOP has every
field but OPCODE and TAG zero, and it ends with OK and writes only its
completion record.

Completion record
~~~~~~~~~~~~~~~~~

A completion record is 16 bytes at ``RING_CQ_BASE + 16 * RING_CQ_TAIL``.

.. csv-table:: Completion record
   :header: "Byte", "Bits", "Field", "Meaning"
   :widths: 8, 8, 16, 60

   "0 to 3", "31:0", "TAG", "TAG of the descriptor, or 0 if the descriptor could not be read"
   "4 to 5", "15:0", "INDEX", "Ring index of the descriptor"
   "6", "7:0", "STATUS", "Final status (`Status codes`_)"
   "7", "6:0", "", "0"
   "7", "7", "PHASE", "1 on the first pass through the queue after reset or a ring reset, inverted on every wrap of RING_CQ_TAIL to 0"
   "8 to 9", "15:0", "RESULT_WORDS", "Words written to the result block, 0 unless STATUS is OK"
   "10 to 15", "", "", "0"

Software can poll PHASE in memory instead of reading ``RING_CQ_TAIL``, if it
clears the queue to zero before it enables the ring.

Operations
~~~~~~~~~~

.. csv-table:: Opcodes (ipk_pkg::job_op_e)
   :header: "Code", "Name", "Secret", "Operand block", "Result block"
   :widths: 6, 12, 7, 38, 30

   "0x00", "NOP", "no", "none", "none"
   "0x01", "ECDSA_SIGN", "yes", "digest, then d unless KEY_IN_SLOT", "r, s"
   "0x02", "ECDSA_VERIFY", "no", "digest, r, s, Qx, Qy", "none"
   "0x03", "ECDH", "yes", "Qx, Qy, then d unless KEY_IN_SLOT", "x of d Q"
   "0x04", "KEY_GEN", "yes", "none", "Qx, Qy"
   "0x05", "KEY_LOAD", "yes", "d", "Qx, Qy of d G"
   "0x06", "POINT_MUL", "yes", "Px, Py, k", "x, y of k P"
   "0x07", "EDDSA_VERIFY", "no", "k, S, Rx, Ry, Ax, Ay", "none"

Every other code ends with BAD_DESCRIPTOR. On a twisted Edwards curve (see
`Edwards curves`_) ECDH, KEY_GEN and KEY_LOAD clear the cofactor, and ECDH
returns y instead of x. A private scalar always comes last in
its operand block. The blocks are packed with no gaps, with the word counts of
the next table. wd is ceil(DIGEST_BITS / 64).

.. csv-table:: Block layouts in words
   :header: "Operation", "Operand block", "Result block"
   :widths: 14, 50, 30

   "ECDSA_SIGN", "digest [0, wd), d [wd, wd + wn) if from memory", "r [0, wn), s [wn, 2 wn)"
   "ECDSA_VERIFY", "digest [0, wd), r [wd, wd + wn), s [wd + wn, wd + 2 wn), Qx [wd + 2 wn, wd + 2 wn + wp), Qy [wd + 2 wn + wp, wd + 2 wn + 2 wp)", "none"
   "ECDH", "Qx [0, wp), Qy [wp, 2 wp), d [2 wp, 2 wp + wn) if from memory", "x [0, wp)"
   "KEY_GEN", "none", "Qx [0, wp), Qy [wp, 2 wp)"
   "KEY_LOAD", "d [0, wn)", "Qx [0, wp), Qy [wp, 2 wp)"
   "POINT_MUL", "Px [0, wp), Py [wp, 2 wp), k [2 wp, 2 wp + wn)", "x [0, wp), y [wp, 2 wp)"
   "EDDSA_VERIFY", "k [0, wn), S [wn, 2 wn), Rx [2 wn, 2 wn + wp), Ry [2 wn + wp, 2 wn + 2 wp), Ax [2 wn + 2 wp, 2 wn + 3 wp), Ay [2 wn + 3 wp, 2 wn + 4 wp)", "none"

The digest is the hash output read as one big-endian integer D of DIGEST_BITS
bits (for SHA-256, DIGEST_BITS is 256) and stored like any other integer, in wd
words. Bits of the top word at and above DIGEST_BITS are ignored. The engine
takes the leftmost bitlen(n) bits as ECDSA does, e = D >> (DIGEST_BITS -
bitlen(n)) when DIGEST_BITS is larger than bitlen(n), and e = D otherwise.

A verification has no result block. Its status, OK or SIG_INVALID, is the
answer. On an Edwards curve the result block of ECDH is y [0, wp).

Points and scalars
~~~~~~~~~~~~~~~~~~

Points are given and returned in affine coordinates. On a short-Weierstrass
curve no operand encodes the point at infinity. On a prime curve the all-zero point is never on the curve,
because every accepted curve has b nonzero. On a binary curve a point with
x = 0 is rejected with POINT_INVALID, because the only such point has order two.
A returned point is never at infinity, and every returned point lies on the
curve.

An input point is accepted when each coordinate is in range (below p, or of
degree below m) and the point satisfies the curve equation, and on a binary
curve x is not 0. Subgroup membership is not checked, as in the partial public
key validation of SEC 1, section 3.2.3. A point outside the order-n subgroup
gives the same result as OpenSSL, because the scalar is blinded with a multiple
of h n.

On a loaded prime curve of even order this does not hold for a point with a
part of order two, because the complete formulas are complete only on curves of
odd order. A point of order two (y = 0) ends a point multiplication or an ECDH
with POINT_INVALID, and a verification whose Q has a part of order two may end
with SIG_INVALID where OpenSSL accepts. Points of order four, and points of the
order-n subgroup plus a point of order two or four, give OpenSSL's results in a
point multiplication or an ECDH. For example, on secp128r2 (h = 4) with T its
point of order two, a POINT_MUL of T by 3 ends POINT_INVALID where OpenSSL gives
T.

A secret scalar (d or k) is accepted in [1, n - 1]. 0 and every value from n
up give SCALAR_INVALID. Signature values r and s outside [1, n - 1] make a
verification end with SIG_INVALID.

Edwards curves
~~~~~~~~~~~~~~

A twisted Edwards curve a x^2 + y^2 = 1 + d x^2 y^2 over GF(p) has its identity
at the affine point (0, 1), which is an ordinary point of the curve. An input
point is accepted when both coordinates are below p and the point satisfies the
curve equation, and the identity is accepted like any other point. A result at
the identity is treated like a result at infinity on the other forms: it ends
a point multiplication or an ECDH with POINT_INVALID, and it is never returned.

KEY_GEN, KEY_LOAD and ECDH on an Edwards curve clear the cofactor. They first
multiply their public input point (G, or the peer's Q) by h and then by the
private scalar d, so the public key is h d G and the shared secret is the y of
h d Q. An ECDH whose h Q is the identity ends with POINT_INVALID before the
private scalar is used, so a peer of small order learns nothing about d. A
scalar s of RFC 7748 or RFC 8032 is clamped to a multiple of h, and software
loads d = s / h (reduced mod n when it is not below n) to get the same public
key and shared secret. On edwards25519 the Montgomery u of X25519 is
(1 + y) / (1 - y) mod p for the returned y. POINT_MUL computes the plain k P.

EDDSA_VERIFY checks an EdDSA signature (R, S) on the public key A. Software
hashes R, A and the message as RFC 8032 gives for the curve, reduces the hash
mod n and passes it as k. Every value of the job is public. S and k must lie in
[0, n - 1], A must be in range and on the curve (POINT_INVALID otherwise), and
R in range and on the curve (SIG_INVALID otherwise). The engine then computes
P = S G - k A. With COFACTORED clear the signature is valid when P = R, as
OpenSSL checks Ed25519. With COFACTORED set it is valid when h (P - R) is the
identity, as OpenSSL's Ed448 check behaves on points with a torsion component.
A failed equation gives SIG_INVALID. EDDSA_VERIFY has DIGEST_BITS 0. EdDSA
signing is not provided, because its nonce is a hash of a secret prefix and the
message.

Curves
------

.. csv-table:: Curve IDs (ipk_pkg::curve_id_e)
   :header: "ID", "Name", "OpenSSL name", "wp", "wn", "h"
   :widths: 6, 10, 14, 6, 6, 6

   "0x00", "LOADED", "table in memory", "2 to 9", "2 to 9", "table"
   "0x01", "P-256", "prime256v1", "4", "4", "1"
   "0x02", "P-224", "secp224r1", "4", "4", "1"
   "0x03", "B-233", "sect233r1", "4", "4", "2"
   "0x04", "B-283", "sect283r1", "5", "5", "2"
   "0x05", "ED25519", "none (edwards25519)", "4", "4", "8"

OpenSSL has no curve group for edwards25519. Its parameters are those of RFC
8032, section 5.1: p = 2^255 - 19, a = -1, d = -121665 / 121666 mod p, the
base point with y = 4 / 5 mod p and x even, n = 2^252 +
27742317777372353535851937790883648493 and h = 8.

Every other ID ends with BAD_DESCRIPTOR. A job on a loaded curve reads the
table at CURVE_ADDR every time. Nothing of one job's curve carries over to the
next, so back-to-back jobs on one core may use different curves.

Curve table
~~~~~~~~~~~

The table begins with one header word. The parameters follow packed, each in
its own word count.

.. csv-table:: Curve table header word
   :header: "Bits", "Field", "Meaning"
   :widths: 10, 12, 60

   "3:0", "FIELD", "0 prime, 1 binary, 2 twisted Edwards over GF(p)"
   "4", "PENTA", "Binary: 1 for a pentanomial, 0 for a trinomial"
   "7:5", "", "Reserved, 0"
   "11:8", "WP", "Field word count wp"
   "15:12", "WN", "Group order word count wn"
   "27:16", "M", "Binary: degree m"
   "39:28", "K1", "Binary pentanomial: lowest middle exponent"
   "51:40", "K2", "Binary pentanomial: second middle exponent"
   "63:52", "K3", "Binary: highest middle exponent"

A trinomial is x^m + x^K3 + 1 with K1 and K2 zero. A pentanomial is
x^m + x^K3 + x^K2 + x^K1 + 1. For a prime curve PENTA, M, K1, K2 and K3 are
zero, and so they are for an Edwards curve. An Edwards table has the layout of
a prime table, with d in place of b.

.. csv-table:: Curve table body, in words after the header
   :header: "Field", "Prime curve", "Binary curve"
   :widths: 12, 30, 30

   "p", "[1, 1 + wp)", "absent"
   "a", "[1 + wp, 1 + 2 wp)", "[1, 1 + wp)"
   "b", "[1 + 2 wp, 1 + 3 wp)", "[1 + wp, 1 + 2 wp)"
   "Gx", "[1 + 3 wp, 1 + 4 wp)", "[1 + 2 wp, 1 + 3 wp)"
   "Gy", "[1 + 4 wp, 1 + 5 wp)", "[1 + 3 wp, 1 + 4 wp)"
   "n", "[1 + 5 wp, 1 + 5 wp + wn)", "[1 + 4 wp, 1 + 4 wp + wn)"
   "h", "word 1 + 5 wp + wn", "word 1 + 4 wp + wn"
   "Length", "2 + 5 wp + wn", "2 + 4 wp + wn"

The largest table, a nine-word prime curve, is 56 words.

A table is accepted when every rule below holds. Otherwise the job ends with
CURVE_INVALID.

* FIELD is 0, 1 or 2 and the reserved bits are zero.
* Prime: p is odd, bitlen(p) is 128 to 576, and wp = ceil(bitlen(p) / 64).
  a, b, Gx and Gy are below p, and b is not 0.
* Binary: m is 128 to 576 and wp = ceil(m / 64). A trinomial has m > K3 >= 1.
  A pentanomial has m > K3 > K2 > K1 >= 1. a, b, Gx and Gy have degree below m,
  and b is not 0. A polynomial off the fast path (below) needs m below 64 wp,
  because carry-less Montgomery mode holds f in wp words.
* n is odd and wn = ceil(bitlen(n) / 64), with wn from 2 to 9.
* h is nonzero. It is one word by construction.
* Edwards: every prime rule, with d in place of b. In addition a is not 0 and
  a is not d, a is a square mod p (a^((p - 1) / 2) = 1) and d is not
  (d^((p - 1) / 2) = p - 1). These two conditions make the unified addition
  complete. The core checks them by Euler's criterion during set-up. The ROM
  curve is not checked again.

The engine does not check that p, n or the polynomial is prime or irreducible,
that G lies on the curve or that n is its order. A table that breaks these gives
results without meaning, but the job still ends, no key leaves the block and the
result check still holds.

A binary polynomial with m - K3 >= 64 and 3 (m - K3) >= m - 1 uses the fast
reduction path. Every other accepted polynomial (x^233 + x^159 + 1, for
example) runs in carry-less Montgomery mode (FieldBinaryMont), with squarings
done on the multiplier. The results are the same and the cycle counts are
longer. Every binary curve of 128 to 576 bits that OpenSSL has built in takes
the fast path.

Status codes
------------

.. csv-table:: Status (ipk_pkg::status_e)
   :header: "Code", "Name", "Cause", "Written"
   :widths: 6, 16, 50, 18

   "0x00", "OK", "Completed", "result and completion"
   "0x01", "SIG_INVALID", "Signature rejected", "completion"
   "0x02", "BAD_DESCRIPTOR", "Unknown opcode or curve, bad field, nonzero unused field, unaligned address", "completion"
   "0x03", "CURVE_INVALID", "Curve table outside the acceptance rules", "completion"
   "0x04", "BOUNDS", "A range or address outside the context window", "completion"
   "0x05", "BUS_ERROR", "SLVERR or DECERR on a read or a result write", "completion"
   "0x06", "KEY_POLICY", "Slot empty, foreign owner, wrong usage or curve, loaded curve, slot changed during use", "completion"
   "0x07", "POINT_INVALID", "Input point out of range, off the curve or binary x = 0, result at infinity or the Edwards identity, h Q at the identity", "completion"
   "0x08", "SCALAR_INVALID", "Secret scalar 0 or at least n", "completion"
   "0x09", "ENTROPY_FAIL", "Entropy failure during a secret job", "completion"
   "0x0a", "FAULT", "Parity, counter or result-check failure", "completion"
   "0x0b", "ABORTED", "Ring abort", "completion"

A job's status becomes final when one of the scheduler's checks fails or when
the core reports the job done. Results are written only once the status is
final and OK, so a job with any other status writes nothing but its completion
record. The one exception is a
bus error or a failed bounds recheck in the middle of a result write, which
leaves the result area undefined and ends with BUS_ERROR or BOUNDS. Whatever
the status, the core clears its register file, scalar register, staging bank
and multiplier state before it takes another job.

Checks are made in the order below, and the first that fails gives the status.
Steps 1 to 4 are made when the descriptor is checked, before the job is
dispatched to a core.

#. Descriptor fields: BAD_DESCRIPTOR.
#. KEY_GEN or KEY_LOAD on a loaded curve, or KEY_IN_SLOT with a loaded curve:
   KEY_POLICY.
#. Loaded curve header: BOUNDS if the header word lies outside the window,
   BUS_ERROR if its read fails, CURVE_INVALID if the header alone breaks a rule
   (FIELD, PENTA, the reserved bits, WP and WN from 2 to 9, and for a binary
   curve M, K1, K2, K3 and wp = ceil(m / 64)), then BAD_DESCRIPTOR if the
   operation does not fit the curve form.
#. Ranges, in this order: curve table, operand block, result block. BOUNDS.
#. At dispatch, after any wait for the slot: slot policy, KEY_POLICY
   (`Key slots`_).
#. Reads of the curve table body and the operand block: BUS_ERROR, or BOUNDS if
   the address recheck fails.
#. The remaining acceptance rules, which need the table body, and the rule that
   a polynomial off the fast path needs m below 64 wp: CURVE_INVALID.
#. Operation checks, in the order of the next table.
#. Result check: FAULT.

ENTROPY_FAIL, FAULT from parity or counter checks, KEY_POLICY from a slot
change, and ABORTED can end a job at any time before its status is final.
Where more than one applies, the first to occur decides, and a model should
accept any of them.

.. csv-table:: Operation checks
   :header: "Operation", "Checks, in order"
   :widths: 14, 70

   "ECDSA_SIGN", "d in range (memory key) SCALAR_INVALID"
   "ECDSA_VERIFY", "Q range and curve POINT_INVALID, r and s in [1, n - 1] SIG_INVALID, joint sum at infinity SIG_INVALID, result on curve FAULT, compare SIG_INVALID"
   "ECDH", "Q range and curve POINT_INVALID, d in range (memory key) SCALAR_INVALID, d Q at infinity or Q of order two POINT_INVALID"
   "KEY_GEN", "none"
   "KEY_LOAD", "d in range SCALAR_INVALID"
   "POINT_MUL", "P range and curve POINT_INVALID, k in range SCALAR_INVALID, k P at infinity or P of order two POINT_INVALID"
   "ECDH, Edwards", "Q range and curve POINT_INVALID, h Q at the identity POINT_INVALID, d in range (memory key) SCALAR_INVALID, h d Q at the identity POINT_INVALID"
   "KEY_LOAD, Edwards", "d in range SCALAR_INVALID"
   "POINT_MUL, Edwards", "P range and curve POINT_INVALID, k in range SCALAR_INVALID, k P at the identity POINT_INVALID"
   "EDDSA_VERIFY", "A range and curve POINT_INVALID, S and k in [0, n - 1] SIG_INVALID, R range and curve SIG_INVALID, result on curve FAULT, equation SIG_INVALID"

A product at infinity in ECDH or a point multiplication arises only when the
input point has small order, so it is reported as POINT_INVALID.

Register map
------------

The map has four areas. Every address not listed is unmapped.

.. csv-table:: Address areas
   :header: "Offset", "Area"
   :widths: 20, 50

   "0x0000 to 0x00ff", "Global registers"
   "0x0100 to 0x017f", "Key slot metadata, 4 bytes a slot"
   "0x1000 to 0x13ff", "Rings, 0x40 bytes a ring"
   "0x2000 to 0x20ff", "Context windows, 0x10 bytes a context"

In a build with fewer rings (HWCFG.RINGS), the registers and the IRQ_STATUS and
IRQ_ENABLE bits of the absent rings read 0 and ignore writes.

Access types: RO read-only, RW read-write, W1C write 1 to clear, WO write-only
(reads return 0), W1S write 1 to start a command (reads return 0). Fields not
listed read 0 and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. csv-table:: Global registers
   :header: "Offset", "Name", "Bits", "Field", "Access", "Reset", "Description"
   :widths: 8, 12, 7, 14, 7, 10, 50

   "0x000", "ID", "31:0", "ID", "RO", "0x49504b41", "Block identifier, ASCII IPKA"
   "0x004", "VERSION", "31:16", "MAJOR", "RO", "0x0001", "Interface major version"
   "", "", "15:0", "MINOR", "RO", "0x0000", "Interface minor version"
   "0x008", "HWCFG", "7:0", "CORES", "RO", "4", "Number of cores"
   "", "", "15:8", "RINGS", "RO", "16", "Number of rings"
   "", "", "23:16", "CONTEXTS", "RO", "16", "Number of contexts"
   "", "", "31:24", "SLOTS", "RO", "32", "Number of key slots"
   "0x010", "CTRL", "0", "ENABLE", "RW", "0", "Descriptor fetch enable for all rings"
   "0x014", "STATUS", "0", "SWEEP", "RO", "1", "Key RAM sweep running"
   "", "", "1", "ENT_FAIL", "RO", "input", "Entropy failure state"
   "", "", "2", "IDLE", "RO", "1", "No job fetched, waiting, staged, running or writing"
   "", "", "11:8", "CORE_BUSY", "RO", "0", "One bit a core, set while it runs a job"
   "0x018", "IRQ_STATUS", "15:0", "RING", "W1C", "0", "One bit a ring"
   "0x01c", "IRQ_ENABLE", "15:0", "RING", "RW", "0", "One bit a ring"
   "0x020", "ERR_INFO", "7:0", "STATUS", "RO", "0", "Status of the captured error"
   "", "", "11:8", "RING", "RO", "0", "Ring of the captured error"
   "", "", "12", "RING_ERROR", "RO", "0", "1 if the capture is a ring entering its error state"
   "", "", "27:16", "INDEX", "RO", "0", "Descriptor index"
   "", "", "31", "VALID", "W1C", "0", "Capture valid, write 1 to clear and re-arm"
   "0x024", "ERR_ADDR_LO", "31:0", "ADDR", "RO", "0", "Address bits 31:0 of the captured error"
   "0x028", "ERR_ADDR_HI", "7:0", "ADDR", "RO", "0", "Address bits 39:32"
   "0x030", "KEY_CMD", "1:0", "CMD", "WO", "0", "1 zeroize slot, 2 zeroize all, 0 and 3 do nothing"
   "", "", "12:8", "SLOT", "WO", "0", "Slot for CMD 1"

STATUS.ENT_FAIL resets to the value of ``ent_health_fail_i``. STATUS reads
0x00000005 after reset when the flag is low, and SWEEP stays 1 until the reset
sweep ends.

While VALID is 0, the error capture takes the first event of two kinds: a job
that ends with a status other than OK, SIG_INVALID or ABORTED, taken when its
completion record is written, and a ring entering its error state. VALID then
holds the capture until software writes 1 to it, which clears every field. An
event in the same cycle as the clear is captured. If two events come in one
cycle, the one of the lower ring number is captured.

.. csv-table:: Error capture contents
   :header: "Event", "STATUS", "INDEX", "ADDR"
   :widths: 24, 14, 20, 30

   "Job with BOUNDS", "BOUNDS", "INDEX of the job", "Start of the failing range, or of the burst that failed the recheck"
   "Job with BUS_ERROR", "BUS_ERROR", "INDEX of the job", "Start address of the burst that got the error"
   "Any other job status", "the status", "INDEX of the job", "0"
   "Ring error, ERR_CAUSE 1", "BOUNDS", "RING_HEAD", "RING_BASE if the ring fails the check, else RING_CQ_BASE"
   "Ring error, ERR_CAUSE 2", "BUS_ERROR or BOUNDS", "INDEX of the failed record", "Address of the failed record"

Key slot metadata
~~~~~~~~~~~~~~~~~

``KEY_META[s]`` is at 0x100 + 4 s for slot s from 0 to 31.

.. csv-table:: KEY_META[s]
   :header: "Bits", "Field", "Access", "Reset", "Description"
   :widths: 8, 14, 8, 8, 50

   "0", "VALID", "RO", "0", "Slot holds a key"
   "1", "PENDING", "RO", "0", "A key generation or key load for the slot is dispatched and has not yet committed its key or had the slot wiped"
   "2", "USAGE_SIGN", "RO", "0", "Key may sign"
   "3", "USAGE_ECDH", "RO", "0", "Key may be used for ECDH"
   "7:4", "OWNER", "RO", "0", "Owner context"
   "15:8", "CURVE", "RO", "0", "ROM curve ID"
   "23:16", "GEN", "RO", "0", "Generation count, modulo 256"

GEN is incremented when a writer is dispatched, when it commits its key, when a
failed writer wipes the slot, and for every slot a zeroize names. OWNER, CURVE
and the usage bits are set when a writer is dispatched, together with PENDING.

Ring registers
~~~~~~~~~~~~~~

Ring r has its registers at 0x1000 + 0x40 r.

.. csv-table:: Ring registers
   :header: "Offset", "Name", "Bits", "Field", "Access", "Reset", "Description"
   :widths: 8, 14, 7, 12, 8, 8, 50

   "0x00", "RING_BASE_LO", "31:6", "ADDR", "RW", "0", "Descriptor ring address bits 31:6"
   "0x04", "RING_BASE_HI", "7:0", "ADDR", "RW", "0", "Descriptor ring address bits 39:32"
   "0x08", "RING_CQ_BASE_LO", "31:4", "ADDR", "RW", "0", "Completion queue address bits 31:4"
   "0x0c", "RING_CQ_BASE_HI", "7:0", "ADDR", "RW", "0", "Completion queue address bits 39:32"
   "0x10", "RING_CFG", "3:0", "SIZE", "RW", "2", "log2 of the entry count, 2 to 12"
   "", "", "11:8", "CONTEXT", "RW", "0", "Context ID"
   "", "", "17:16", "PRIORITY", "RW", "0", "Strict priority, 3 highest"
   "", "", "27:24", "WEIGHT", "RW", "1", "Round-robin weight, 1 to 15"
   "0x14", "RING_CTRL", "0", "ENABLE", "RW", "0", "Fetch descriptors"
   "", "", "1", "ABORT", "W1S", "0", "Abort every fetched job"
   "", "", "2", "RESET", "W1S", "0", "Reset the ring"
   "0x18", "RING_STATE", "0", "ACTIVE", "RO", "0", "ENABLE set and neither ERROR nor RESETTING"
   "", "", "1", "BUSY", "RO", "0", "At least one fetched job has no completion record yet"
   "", "", "2", "ABORTING", "RO", "0", "An abort is running"
   "", "", "3", "RESETTING", "RO", "0", "A ring reset is running"
   "", "", "4", "ERROR", "RO", "0", "Ring stopped on an error"
   "", "", "11:8", "ERR_CAUSE", "RO", "0", "0 none, 1 ring or queue outside the window, 2 completion write failed"
   "0x1c", "RING_TAIL", "11:0", "INDEX", "RW", "0", "Next index software will fill"
   "0x20", "RING_HEAD", "11:0", "INDEX", "RO", "0", "Next index the engine will fetch"
   "0x24", "RING_CQ_HEAD", "11:0", "INDEX", "RW", "0", "Next completion record software will consume"
   "0x28", "RING_CQ_TAIL", "11:0", "INDEX", "RO", "0", "Next completion record the engine will write"

A ring has E = 2^SIZE entries and its completion queue has E records. A write
of SIZE below 2 stores 2 and a write above 12 stores 12. A write of WEIGHT 0
stores 1. Writes to RING_TAIL and RING_CQ_HEAD store the value modulo E. A RING_CFG
write reduces all four pointers (RING_TAIL, RING_HEAD, RING_CQ_HEAD and
RING_CQ_TAIL) modulo the new E and leaves PHASE as it is, so a ring made
smaller continues at the same indices taken modulo its new size.

A RING_CTRL write with more than one of its bits set acts by the strongest:
RESET over ABORT, and ABORT over ENABLE, so ENABLE ends at 0 in both cases.

RING_BASE_LO, RING_BASE_HI, RING_CQ_BASE_LO, RING_CQ_BASE_HI and RING_CFG can
be changed only while ENABLE and BUSY are both 0. Writes to them at other times
are ignored. Every write to a ring's registers is ignored while RESETTING is 1,
and writes to RING_CTRL are ignored while ABORTING is 1.

Context windows
~~~~~~~~~~~~~~~

Context c has its registers at 0x2000 + 0x10 c. The window is the byte range
[BASE, LIMIT), so a window with LIMIT at or below BASE is empty. Both ends have
64-byte granularity.

.. csv-table:: Context registers
   :header: "Offset", "Name", "Bits", "Field", "Access", "Reset", "Description"
   :widths: 8, 14, 7, 8, 8, 8, 50

   "0x0", "CTX_BASE_LO", "31:6", "ADDR", "RW", "0", "Window start bits 31:6"
   "0x4", "CTX_BASE_HI", "7:0", "ADDR", "RW", "0", "Window start bits 39:32"
   "0x8", "CTX_LIMIT_LO", "31:6", "ADDR", "RW", "0", "Window end bits 31:6, exclusive"
   "0xc", "CTX_LIMIT_HI", "7:0", "ADDR", "RW", "0", "Window end bits 39:32"

Every window is empty after reset, so no ring can run until software opens its
context's window. A range of N words at address A is inside the window when
BASE <= A and A + 8 N <= LIMIT, computed in 41 bits, so a range that wraps past
2^40 is outside. A block of zero words (the operand block of KEY_GEN, the result
block of a verification) is not checked.

Rings
-----

Software fills descriptors at RING_TAIL, advances RING_TAIL, and the engine
fetches from RING_HEAD while RING_HEAD differs from RING_TAIL. A ring holds at
most E - 1 descriptors. The descriptor must be in memory before the write to
RING_TAIL is issued. The engine reads each descriptor exactly once and never
writes the ring. RING_HEAD advances by one, modulo E, in the cycle the engine
issues the read of a descriptor inside the block, and from then on that
descriptor counts as fetched. Its address can reach the bus some cycles later,
also after the response of a write that stops fetching (one that clears
CTRL.ENABLE or RING_CTRL.ENABLE, or writes ABORT).

The engine keeps no count of its own beside the two pointers, so it cannot tell
a RING_TAIL written backwards from one written far ahead. It takes
(RING_TAIL - RING_HEAD) mod E descriptors as ready and fetches them in index
order from RING_HEAD, across the wrap, under the rules below. A write that sets
RING_TAIL equal to RING_HEAD makes none ready. A written value is first taken
modulo E (`Ring registers`_), so a tail written E or more ahead counts only its
remainder. For example, with E = 32 and RING_HEAD at 20, a write of 17 makes 29
descriptors ready, at indices 20 to 31 and 0 to 16, and the engine runs them
whatever they hold. A write of 54 (20 + 32 + 2) makes two ready.

A ring may fetch when all of these hold:

* CTRL.ENABLE is 1 and RING_STATE.ACTIVE is 1.
* RING_HEAD differs from RING_TAIL.
* The completion queue has room for one more record counted against every
  fetched job, that is (RING_HEAD + 1) mod E differs from RING_CQ_HEAD.
* The descriptor ring [RING_BASE, RING_BASE + 64 E) and the completion queue
  [RING_CQ_BASE, RING_CQ_BASE + 16 E) both lie in the context's window.
* A staging bank is free in some core.

If the window check fails on an active ring with CTRL.ENABLE set and RING_HEAD
different from RING_TAIL, the ring enters its error state with ERR_CAUSE 1 and
nothing is fetched.

Arbitration
~~~~~~~~~~~

Each fetch goes to one ring. Among the rings that may fetch, the highest
PRIORITY wins. Within one priority level the engine keeps a pointer. The ring
at the pointer keeps the grant for up to WEIGHT consecutive fetches while it may
still fetch, and the pointer then moves to the next ring of that level, in
ascending ring number with wrap, that may fetch. After reset the pointer of
every level is at ring 0 with its run used up, so the first fetch of a level
goes to the next ring after ring 0, with wrap, that may fetch. Over a long run
in which every ring of one level may always fetch, ring r gets WEIGHT_r / (sum
of WEIGHT) of that level's fetches.

A ring's jobs are checked and dispatched to cores in ring order. A job that
waits for a key slot, a sweep or a busy core holds back the later jobs of its
own ring only. A job is never held back by a job of another ring that waits
for a different core or for a key slot. Once its operands are staged, no
earlier job of its ring is waiting, its slot rules allow it and its core has
no job queued, the job is dispatched within the bound that the scheduler
document gives, and the core starts it when its running job has finished.

Completion
~~~~~~~~~~

Every fetched descriptor produces exactly one completion record, except when a
ring reset or a ring error discards it (see below). A descriptor whose fetch
gets a bus error still produces a record, with TAG 0 and BUS_ERROR.

For a job with OK and a result, the engine writes the whole result block, waits
for every write response, then writes the completion record at RING_CQ_TAIL and
waits for its response. It then advances RING_CQ_TAIL by one modulo E and sets
the ring's IRQ_STATUS bit. When software sees RING_CQ_TAIL move or its
interrupt, the record and its result are in memory. Records appear in
completion order, which can differ from ring order because jobs run on
different cores. INDEX and TAG identify the job.

Software consumes records and then writes RING_CQ_HEAD. The engine never
overwrites a record between RING_CQ_HEAD and RING_CQ_TAIL as long as software
only advances RING_CQ_HEAD up to RING_CQ_TAIL. A write that moves RING_CQ_HEAD
past RING_CQ_TAIL is obeyed as written and can let records be overwritten
before they are read.

Disable, abort and reset
~~~~~~~~~~~~~~~~~~~~~~~~

Clearing ENABLE stops fetching. Fetched jobs continue and produce their records
as usual, and BUSY shows when they are done.

ABORT clears ENABLE, so nothing more is fetched, and ends every fetched job of
the ring whose status is not yet final with ABORTED. This covers jobs waiting
in the scheduler, staged, waiting for a key slot and running on a core. A
running core stops and clears its state. A descriptor whose fetch has been
issued is treated as fetched. A job whose status was already final keeps it,
so a job that is writing its result finishes that write and its completion
with OK. Every aborted job writes its completion record with ABORTED. ABORTING
is 1 until the last of these records is written. RING_HEAD is not changed by
an abort. After it, RING_HEAD is the index of the first descriptor that was not
fetched, every descriptor before it has its completion record, and the
descriptors from RING_HEAD to RING_TAIL are untouched in memory. Software can
set ENABLE again to continue from RING_HEAD. An ABORT with no fetched job only
clears ENABLE.

RESET discards every fetched job of the ring without a completion record.
Waiting and staged jobs are dropped, running cores stop and clear their state,
and a result write that has begun finishes its bursts but writes no record.
RESETTING is 1 until no job of the ring remains. Then RING_HEAD, RING_TAIL,
RING_CQ_HEAD and RING_CQ_TAIL become 0, ENABLE, ERROR and ERR_CAUSE are
cleared, the ring's IRQ_STATUS bit is cleared, and the next record gets PHASE
1. The address and configuration registers keep their values.

The response of the RESET write is held while the ring's completion writer has
a result or completion record write in progress, so every such write that the
reset cannot stop has its address on the memory port (``m_axi_awvalid``)
before the response. From the response until the reset ends, no result or
completion record of the ring appears on the memory port. A completion record
whose address went out before the response is still written, but RING_CQ_TAIL
does not count it, it sets no IRQ_STATUS bit, and RESETTING clears only after
its write response, so software that polls PHASE clears the queue after
RESETTING has cleared. A KEY_GEN or KEY_LOAD whose record is written this way
keeps its key.

Ring error
~~~~~~~~~~

A ring enters its error state when its ring or completion queue fails the
window check (ERR_CAUSE 1), or when a completion record write gets a bus error
or fails the address recheck (ERR_CAUSE 2). The ring sets ERROR, sets its
IRQ_STATUS bit and stops fetching. RING_CQ_TAIL does not advance for the failed
record. Every other fetched job of the ring is discarded as in a ring reset,
with no result and no record. ENABLE keeps its value but the ring stays
inactive until software writes RESET. ABORT has no effect in the error state.
A descriptor read that the engine issues in the cycle the ring enters its error
state is still made and counted in RING_HEAD, and its job is discarded. A
record of the ring that the engine had begun to write when the ring entered its
error state is written and not counted, and its address can appear on the
memory port a few cycles after ERROR reads 1.

A ring error can also come while the ring is aborting, when the record of an
aborted job (or of a job whose status was final before the abort) fails. The
ring then enters its error state in the same way. Every other job of the ring
without a record, aborted or not, is discarded and gets no record, and
RING_HEAD still gives the first descriptor that was not fetched. ABORTING
clears once the last of these jobs is gone, without waiting for RESET, and the
ring is left with ERROR 1, ERR_CAUSE 2 and ABORTING 0. Because RING_CTRL writes
are ignored while ABORTING is 1, software waits for ABORTING to clear before it
writes RESET.

Key slots
---------

The block has 32 key slots. A slot is filled only by a KEY_GEN or KEY_LOAD job,
its private key never leaves the block, and it is used by ECDSA_SIGN and ECDH
jobs with KEY_IN_SLOT set. A key is bound to the ROM curve of the job that
wrote it. There is no register or DMA path that reads a key.

An empty slot has VALID, PENDING, the usage bits, OWNER and CURVE all 0. When a
slot is wiped or zeroized, its metadata becomes empty at once, GEN is
incremented and the key words in the key RAM are overwritten. A wipe by a
failed writer overwrites that one slot and does not set STATUS.SWEEP.

Writers
~~~~~~~

Every job that names a slot waits in the scheduler while a sweep runs. A
KEY_GEN or KEY_LOAD job is a writer of its slot, and it is checked at dispatch.
In the usual case the slot is empty or holds a key of the writer's own context.
The slot then becomes PENDING with OWNER set to the ring's context, CURVE to
the job's curve and the usage bits from the descriptor, and VALID becomes 0, so
a writer may replace a valid key of its own context.

The core writes the key into the slot during the job. The key becomes VALID
(and PENDING 0) when the core commits it, once every check of the job has
passed. The commit comes shortly before the core reports the job done, since
the core clears its state in between, and the writer's status becomes final
only with that report. When the status is OK, the writer then writes Q. A
dispatched writer wipes its slot, even if the slot held a key before, in each
of these cases:

* it ends with any status other than OK before its result is written,
* the write of Q fails (BUS_ERROR, or BOUNDS from the address recheck), which
  wipes the key that had become VALID,
* it is discarded by a ring reset or ring error before its completion record is
  written. A writer whose record is still written after a ring reset or ring
  error (see `Disable, abort and reset`_) keeps its key.

A writer that fails at steps 1 to 4 of the check order was never dispatched,
so its slot is left as it was.

A writer does not always reserve its slot at once. If the slot is PENDING for
the same context, the writer waits until it is not. It also waits while a
reader of the slot that was dispatched before it is still running, because a
signing job reads its key a second time after the ladder, and while another
writer of the slot that was dispatched before it has not finished, that is
until that writer's result and completion record are written, because that
writer's failed write of Q would still wipe the slot. If the slot is VALID or
PENDING and its OWNER is another context, the writer ends with KEY_POLICY and
the slot's key and metadata stay as they were.

A writer is waiting at dispatch from the time it is staged and every earlier job
of its ring has been dispatched or has ended. From then on no reader of its slot
is dispatched, from any ring, until the writer has finished as `Readers`_
gives, apart from one reader whose dispatch had already begun. The writer's
wait for readers therefore lasts at most until the readers dispatched before it
started waiting, and that one, have finished. For example, with signing
jobs on slot 3 arriving from rings 1 and 2 in a steady stream and a KEY_GEN for
slot 3 staged from ring 0, the KEY_GEN is dispatched as soon as the signatures
already on the cores are done, and the signatures staged after it wait for the
new key.

Writers of one slot reserve it one at a time. When two writers of a slot, in
two rings, wait at dispatch together, which of them reserves the slot first is
free, whether the rings belong to one context or two. The other is then checked
at its own dispatch against the slot as the first writer leaves it, by the
rules above. From another context it ends with KEY_POLICY while the first
writer holds the slot, that is until the first has ended and, if it failed,
wiped the slot. From the same context it waits until the first writer has
finished, that is until the first one's result and completion record are
written, and then reserves the slot and replaces the key (or fills the slot
that the first one left empty). Two writers of one ring never wait together,
because the later one waits for the earlier one's dispatch, but the later one
then waits for the earlier one to finish in the same way.

For example, a KEY_GEN for slot 9 runs from ring 0 with a KEY_LOAD for slot 9
of the same context staged behind it. If the KEY_GEN's write of Q gets SLVERR
after its commit, the KEY_GEN ends BUS_ERROR and wipes the slot, and only then
is the KEY_LOAD dispatched. It reserves the empty slot, ends OK, and the slot
holds the loaded key. If the write of Q succeeds, the KEY_LOAD replaces the
generated key once the KEY_GEN's completion record is written.

Readers
~~~~~~~

A reader (ECDSA_SIGN or ECDH with KEY_IN_SLOT) waits in the scheduler while a
writer of its slot is waiting at dispatch (`Writers`_) and from then until that
writer has finished, that is until the writer's result and completion record
are written, or until it is dropped without a record by a ring reset or ring
error. This holds for readers from every ring, whatever their context, and a
reader also waits while its slot is PENDING. The slot becomes VALID at the
writer's commit, before the write of Q, and a failed write of Q still wipes it,
so no reader is dispatched between the commit and the writer's completion
record. A writer that ends with KEY_POLICY without reserving the slot (its
OWNER is another context) holds readers only until it ends.

At dispatch the slot must be VALID, its OWNER must be the ring's context, its
CURVE must equal the descriptor's CURVE, and USAGE_SIGN must be set for
ECDSA_SIGN or USAGE_ECDH for ECDH. Otherwise the job ends with KEY_POLICY. The job records GEN at dispatch. The core reads the
key at job start, and ECDSA_SIGN reads it again after the point multiplication
of its nonce. GEN is compared at the end of each read, and any change since
dispatch ends the job with KEY_POLICY. A reader therefore uses a key whose
writer has finished without wiping it and that was valid when the reader was
dispatched, or it fails. Two readers of one slot do not interact.

For example, a KEY_GEN for slot 6 runs from ring 0 with an ECDH on slot 6
staged behind it and a signing job on slot 6 fetched from ring 1 of the same
context. If the write of Q gets SLVERR, the KEY_GEN ends BUS_ERROR and its slot
is wiped before its completion record, and both readers then end KEY_POLICY
without running. If the write of Q succeeds, both readers run with the new key
after the KEY_GEN's completion record.

Zeroize
~~~~~~~

KEY_CMD with CMD 1 clears one slot, and CMD 2 clears all 32. In the cycle after
the write is accepted the named slots become empty, their GEN counts are
incremented, and a sweep that overwrites their key words begins. STATUS.SWEEP is 1 until the
sweep ends. A zeroize written during a sweep clears its slots' metadata at once
and adds them to the sweep in progress, so no command is lost. No slot is
granted or written during a sweep.

A zeroize ends or holds back the jobs of a cleared slot as the table below
gives, by what the job is and how far it has gone. A job whose status is
already final keeps it in every row, so a job that is writing its result
completes with OK. A reader is an ECDSA_SIGN or ECDH job with KEY_IN_SLOT, a
writer is a KEY_GEN or KEY_LOAD job, and a job counts as fetched once the read
of its descriptor has been issued.

.. csv-table:: Jobs of a cleared slot at a zeroize
   :header: "Job", "State at the zeroize", "Outcome"
   :widths: 10, 45, 45

   "Reader", "Fetched and past the descriptor check: being staged, staged, waiting at dispatch, queued on a core or running", "KEY_POLICY"
   "Reader", "Fetched and failing steps 1 to 4 of the check order", "That status"
   "Reader", "Fetched after the zeroize", "Waits until the sweep has ended and is then checked at dispatch as usual, so it ends with KEY_POLICY unless a writer has filled the slot by then"
   "Writer", "Slot not PENDING for it: being staged, staged, waiting for the slot or the sweep, or waiting for ipk_keys to take its reservation", "Waits until the sweep has ended, then reserves the empty slot and runs as usual"
   "Writer", "Slot PENDING for it, or made VALID by its own commit with its status not yet final: still in the scheduler, queued on a core or running", "KEY_POLICY. The slot stays empty"
   "Writer", "Key already VALID, status final", "Writes Q and ends with OK. The slot stays empty"

A writer's slot becomes PENDING when ipk_keys takes its reservation. A zeroize
in the same cycle counts as coming after it, so that writer ends with
KEY_POLICY. In the same way a zeroize in the cycle of a writer's commit counts
as coming after the commit. The writer ends with KEY_POLICY and writes no Q,
and its slot is left empty with GEN two above its PENDING value, one for the
commit and one for the zeroize. The wipe that follows the failed writer is
ignored and leaves GEN as it is. A zeroize one cycle before the commit leaves
GEN one above, because the commit is then refused. The reservation of a writer
whose dispatch has begun but which ipk_keys has not yet taken (ipk_keys takes
none while a wipe or a sweep runs) stays open through the sweep and is taken
after it. For a reader whose descriptor read is issued within a few cycles of
the zeroize, either of the first and third rows may apply.

For example, with a running signature on slot 14 and, staged behind it in one
ring, a KEY_GEN and a second signature on slot 14, a zeroize of slot 14 ends
both signatures with KEY_POLICY. The KEY_GEN waits for the sweep, makes the slot
PENDING, completes with OK and leaves the slot VALID with its new key.

Entropy
-------

The engine draws all random values from the entropy port through a buffer.
Secret jobs wait for entropy before their scalar phase when the buffer is empty.
Verification and NOP need no entropy.

Randomization
~~~~~~~~~~~~~

Each secret job gets fresh random values, all drawn before its scalar phase
starts:

* A blinding factor t of rw = ceil(wu / 2) + 1 words, where wu = max(wp, wn)
  is the word count that the core uses for values mod n (wu = wn on every ROM
  curve). The ladder runs on k + t h n for bitlen(h n) + 64 rw slots, whatever
  the value of k.
* A nonzero field element lambda for random projective coordinates. The ladder
  starts from (lambda x : lambda y : lambda) on prime curves, from
  (lambda x : lambda) on binary curves and from (lambda X Z : lambda Y Z :
  lambda Z^2 : lambda X Y) in extended coordinates on Edwards curves, where
  (X : Y : Z) is its input point (h Q after the cofactor is cleared).
* A seed for the pseudo-random operands that keep the multiplier busy where
  the schedule has no real product.
* A mask of wn words that k carries in two shares from where the core gets it
  (the operand area, a key slot, or the draw of a signing nonce or a generated
  key) to the blinding.
* Masks for the blinded scalar: 2 (wu + 1 + rw) + ceil(W / 12) words with
  W = 64 (wu + 1 + rw), an offset and a share mask for the blinding and five
  fresh bits for each of the W bits of the masked subtraction that leaves
  k + t h n in two shares (60 bits of each word are used).

The core holds k + t h n only in two Boolean shares and t h n only under a
random offset, from the blinding until the zeroize, so neither appears in the
clear in any register of the core. The scalar k itself is held in the clear in
the core's operand registers while its job runs and is cleared with them.

A 64-bit t is not enough. On B-233, P-224 and B-283 the value h n is close to a
power of two, so t h n has long runs of equal bits and leaves 48 to 76 top bits
of a fixed key unblinded. With rw words, at least half the group order plus 64
bits is blinded. The ladder lengths for the ROM curves are:

.. csv-table:: Ladder slots for the ROM curves
   :header: "Curve", "bitlen(h n)", "rw", "Slots"
   :widths: 10, 10, 6, 8

   "P-256", "256", "3", "448"
   "P-224", "224", "3", "416"
   "B-233", "234", "3", "426"
   "B-283", "283", "4", "539"
   "ED25519", "256", "3", "448"

The signing nonce k and a key generation's d are drawn by rejection sampling.
A candidate is wn words of entropy with the bits at and above bitlen(n)
cleared, and it is accepted when it lies in [1, n - 1]. Signing also draws a
nonzero mask beta in [1, n - 1] the same way and computes

    s = (beta k)^-1 (beta e + r (beta d)) mod n

so that the public r never multiplies an unmasked d. A signature whose r or s
is zero is redrawn with a new nonce.

During a secret job the cycle count of the core and every control, address,
write-enable and select signal depend only on the operation and the curve,
never on the scalar, the key, the point or the random values drawn. The one
exception is waiting for random values: for the entropy buffer, for rejected
nonce candidates and for the redraw after a zero r or s. These waits depend
only on the entropy words, so they carry nothing about the key.

Entropy failure
~~~~~~~~~~~~~~~

The entropy failure state (STATUS.ENT_FAIL) is set while
``ent_health_fail_i`` is high. The buffer is discarded when the flag rises.
The state clears once the flag is low and the buffer has been refilled with
words accepted after the flag fell. A secret job (ECDSA_SIGN, ECDH, KEY_GEN,
KEY_LOAD, POINT_MUL) ends with ENTROPY_FAIL if the state is set at any time
from its start on a core until its status is final. The start is the first
cycle in which a STATUS read shows the core's CORE_BUSY bit set, so a state
that a read of that cycle shows clear does not end the job. Verification
continues throughout.

Reset
-----

Reset is the only reset of the block, and it has one clock domain. While
``rst_ni`` is low and until the synchronizer releases the block on the second
rising clock edge after ``rst_ni`` rises, no port accepts or starts a transfer
(see `Ports`_).

Reset has this effect:

* Every register takes the reset value in the tables above.
* Every ring is disabled with all four pointers 0 and no error. IRQ_STATUS and
  IRQ_ENABLE are 0, so ``irq_o`` is low.
* Every job in flight is dropped with no result and no completion record. A
  memory burst in flight at reset is abandoned, and the interconnect must be
  reset together with the block.
* The key slot metadata is cleared and a sweep of the key RAM starts
  (STATUS.SWEEP 1).
* The entropy buffer is emptied. Each core's state is cleared.

In the first cycle after release, the register port accepts accesses, reads
return the reset values and writes take effect. Key commands are accepted and
merge into the running sweep. Descriptor fetch needs CTRL.ENABLE, a ring and a
window to be set first, and jobs naming a key slot wait in the scheduler until
the sweep has ended.

Concurrency
-----------

This section collects every case where requests meet on one resource.

.. csv-table:: Outcomes where requests meet
   :header: "Case", "Outcome"
   :widths: 28, 70

   "Two rings compete for one core", "Each free staging bank goes to the next fetch decided by `Arbitration`_. A running job is never preempted."
   "Jobs of one ring", "Dispatched in ring order. Completion order is free. Records appear in completion order and carry INDEX and TAG."
   "Abort against a running job", "ABORTED with nothing written if the abort comes before the job's status is final, otherwise the job's own status and result. Which one a job near the boundary gets is free."
   "Abort against a result write", "The write and its completion finish with OK."
   "KEY_GEN then ECDSA_SIGN on one slot in one ring", "The sign job waits until the key generation has finished, that is until its completion record is written (`Readers`_). It then signs with the new key, or ends KEY_POLICY if the key generation failed. A zeroize of the slot in between ends the sign job as `Zeroize`_ gives."
   "Two writers of one slot waiting at dispatch", "Which reserves the slot first is free. The other is checked against the slot as the first leaves it: from another context it ends KEY_POLICY while the first holds the slot, from the same context it waits until the first has finished, that is until its completion record is written, and then replaces the key or fills the slot that a failed first writer wiped (`Writers`_). The same holds for two writers of one slot in one ring."
   "Zeroize in the cycle of a writer's commit", "The commit comes first, then the zeroize. The writer ends KEY_POLICY with no Q, and the slot is empty with GEN two above its PENDING value (`Zeroize`_)."
   "Writer and reader of one slot in different rings", "A reader dispatched before the writer is waiting at dispatch uses the old key, and the writer waits until it has finished. A reader that comes to dispatch while the writer waits, or later, waits until the writer has finished (`Readers`_) and then uses the new key, or ends KEY_POLICY if the writer failed. A zeroize of the slot in between ends the reader as `Zeroize`_ gives."
   "Zeroize against slot use", "Metadata is cleared the cycle after the command. Jobs of a cleared slot end or wait as `Zeroize`_ gives, and no job is dispatched on the slot until the sweep ends."
   "Zeroize against zeroize", "Both take effect, the sweep covers the union of their slots."
   "CTRL.ENABLE cleared against jobs in flight", "Fetching stops on every ring. Fetched jobs continue and produce their records, as after a ring's ENABLE is cleared."
   "Doorbell write against a fetch", "Each descriptor between RING_HEAD and the final RING_TAIL is fetched exactly once. Which fetch sees the new RING_TAIL first is free."
   "Ring reset against jobs in flight", "Jobs are discarded without a record, a result write already begun completes its bursts, then the pointers clear. A record whose address went out before the RESET write's response is still written but not counted (`Disable, abort and reset`_)."
   "Ring error during an abort", "The ring enters its error state. Jobs without a record are discarded, ABORTING clears when the last is gone, and ERROR stays until RESET (`Ring error`_)."
   "RING_TAIL written behind RING_HEAD, or E or more ahead", "The value is taken modulo E, and (RING_TAIL - RING_HEAD) mod E descriptors are fetched from RING_HEAD on, across the wrap (`Rings`_)."
   "Two AXI-Lite writes to one register", "Performed in the order the port accepts them, so the later one wins."
   "AXI-Lite read and write to one register", "A read accepted after the write's response returns the new value. If the two are in progress together, either value may be returned."
   "IRQ_STATUS clear against a new completion", "Setting wins, so the bit stays 1. Software should clear the bit, then read RING_CQ_TAIL."
   "ERR_INFO clear against a new error", "The new capture is kept."
   "Secret jobs on several cores drawing entropy", "Each entropy word goes to one core only. The cores are served in turn, and which core gets a given word is free."
   "Entropy failure against a finishing job", "A job whose status is final before the failure state is set keeps it."
   "Context window change against jobs of that context", "Addresses are rechecked before every burst. A failed recheck on a read ends the job BOUNDS, on a result write ends it BOUNDS with the result area undefined, on a completion write puts the ring into its error state."
   "Overlapping result blocks of different jobs", "The order of writes is free and the overlap is undefined."
   "Result block overlapping the job's own operands", "Allowed. Every operand is read before any result word is written."
   "Descriptor changed after its doorbell", "Either version may be used."

Timing
------

The core time of a secret job, from its start on a core until the core reports
its status, depends only on the operation and the curve, apart from the waits
for random values described under `Randomization`_. With the same entropy
words, two jobs of one operation on one curve take the same time whatever
their scalars, points and keys. Time spent in the scheduler and in the DMA is
outside this rule.

The throughput target is a P-256 verification within 80,000 cycles per core,
DMA included, with two contexts queuing, which gives 4,000 verifications per
second from four cores at 80 MHz. A B-233 ladder slot takes 48 cycles with the
multiplier busy in each. Both figures are targets.
``make test-top-verify-cycles`` measures the first and
``make test-seq-b233-slot`` the second, and the test plan gives the measured
values. The slot test fails and is a listed known issue. Every slot of the
ladder loop meets 48 cycles, but the whole routine, with its cycles before and
after the loop, runs past 48 cycles a slot.

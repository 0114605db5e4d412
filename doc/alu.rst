Field ALU and operand register file
===================================

Each core has one field ALU (``ipk_alu``) next to the multiplier. It does
everything on field elements and mod-n values that is not a product: modular
add, subtract and double, XOR, squaring in GF(2^m), move, masked select and
swap, and compare. Operands come from the register file as 256-bit chunk
beats, chunk 0 first, and results go back to the register file through the
ALU's own write port.

Design
------

An element of n 64-bit words takes c = ceil(n/4) chunks, with n the field's
word count for ``ModField`` and the order's for ``ModOrder``. A request is c
beats, and every beat carries chunk k of both operands. The ALU works on one
chunk a cycle. Whatever a beat produces is written into chunk k of one of two
work buffers (``work0`` and ``work1``), and a carry or borrow register links
the chunks. The result beats start in the cycle after the last operand beat
and are read out of the work buffers one chunk a cycle, so every latency is a
function of c only. A new request can stream in while the previous results
are read out, because it always writes a chunk that has already gone.

Modular add, subtract and double run two adders in series on each chunk. The
first forms a + b, a - b or a + a. The second forms that value minus the
modulus after an addition, or plus the modulus after a subtraction. Both
results are kept, and after the last chunk we know which one is canonical: for
an addition the reduced value is kept when the sum carried out or did not
borrow against the modulus, and for a subtraction the corrected value is kept
when a - b borrowed. That choice is one register bit that picks ``work0`` or
``work1`` during read-out. The timing is the same either way.

On a binary field (``FieldBinaryFast`` or ``FieldBinaryMont``) with
``ModField``, add and subtract are XOR and double gives 0. With ``ModOrder``
the same operations are modular arithmetic mod n on every curve.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, active-low asynchronous reset
   * - ``cfg_valid_i``, ``cfg_i``
     - in
     - curve set-up write (``cfg_wr_t``), one a cycle, no back-pressure
   * - ``cfg_busy_o``
     - out
     - set-up decode in progress
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in, out, in
     - operand beats (``alu_req_t``)
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - result beats (``alu_rsp_t``), no back-pressure
   * - ``flags_valid_o``, ``flags_o``
     - out
     - compare result (``alu_flags_t``), held until the next compare
   * - ``zeroize_i``
     - in
     - one-cycle clear of every data register

Every beat of a request carries the same ``op``, ``mod_sel``, ``dst``,
``dst2`` and shares, its chunk index in ``chunk``, and ``last`` on the final
beat. The valid and request fields must hold while ``req_ready_o`` is low.

Operations
----------

Inputs must be canonical (below the modulus, or of degree below m), and every
result is canonical.

.. list-table::
   :header-rows: 1

   * - Operation
     - Result
     - Notes
   * - ``AluAdd``
     - dst = a + b mod p or n
     - a XOR b on a binary field with ``ModField``
   * - ``AluSub``
     - dst = a - b mod p or n
     - a XOR b on a binary field with ``ModField``
   * - ``AluDouble``
     - dst = a + a mod p or n
     - 0 on a binary field with ``ModField``
   * - ``AluXor``
     - dst = a XOR b
     -
   * - ``AluSquare``
     - dst = a^2 mod f(x)
     - ``FieldBinaryFast`` with ``ModField`` only
   * - ``AluMove``
     - dst = a
     -
   * - ``AluSelect``
     - dst = s ? b : a
     - s = share0 XOR share1
   * - ``AluSwap``
     - dst = s ? b : a, then dst2 = s ? a : b
     - s = share0 XOR share1, 2c result beats
   * - ``AluCmp``
     - flags equal (a = b), less (a < b as integers), a_zero (a = 0)
     - no register write

Latency and issue rate
----------------------

Times are in cycles and count from the cycle of the first operand beat, with
the beats of one request back to back.

.. list-table::
   :header-rows: 1

   * - Operation
     - First result beat
     - Result beats
     - Issue interval
   * - add, sub, double, XOR, square, move, select
     - c
     - c, one a cycle, ``last`` on the final
     - c
   * - swap
     - c
     - c to dst, then c to dst2, ``last`` on the final beat of each group
     - 2c
   * - compare
     - flags_valid_o after c
     - none
     - c

A one-chunk add therefore has its result beat in the cycle after its operand
beat, and a one-chunk field accepts one operation (one squaring) every cycle.
Result beats have no back-pressure. ``req_ready_o`` depends only on the ALU's
own state and the curve, never on the request: the first beat of a request is
accepted when the result beats still owed, counting the current cycle, are at
most min(c_p, c_n), where c_p and c_n are the chunk counts of p and n. On
curves where c_p and c_n differ, an operation of R result beats on the larger
count is therefore followed by the next request after c + R - min(c_p, c_n)
cycles instead of c. Every curve in the ROM has c_p = c_n.

``make test-alu-prime`` and ``make test-alu-binary`` measure the latency and
issue interval of every operation on every curve they run (word counts 2 to
9), print them, and fail if they differ from the table. Every result beat in
every test is also checked against the cycle that this table predicts.

Binary squarer
--------------

The squarer works on the whole element at full width (576 bits). Squaring
spreads the operand a to even bit positions, which gives s = a^2 of degree at
most 2m - 2, and the squarer returns s mod f. We write
f(x) = x^m + g(x) with g(x) = x^k3 + x^k2 + x^k1 + 1. One fold replaces the
part H x^m at and above x^m by H g(x) and lowers the degree bound by m - k3,
so three folds reduce s when 3(m - k3) >= m - 1, and every shift below is at
least 64 when m - k3 >= 64. That is the fast-path rule. The set-up asserts it
whenever the field mode is ``FieldBinaryFast``. Curves outside the rule run in
``FieldBinaryMont``, where the ALU does not square.

The folds are not run in series. Each fold adds a multiple of f, so three
folds add q f, where q = H1 + H2 + H3 is the sum of their high parts, and the
result is

   s mod f = (s + q g) mod x^m

The three high parts follow from the first one. With d = m - k for each
middle term x^k of f (x^k3, and x^k1 and x^k2 on a pentanomial),

   H1 = s >> m
   H2 = sum over the middle terms of H1 >> d
   H3 = sum over the middle terms of H1 >> 2 d

In H3 every product of two different terms appears twice and cancels, so
only the shifts by 2 d are left. A fourth high part would be H1 shifted down
by at least 3 (m - k3), which is zero under the rule.

Shifting a spread value down by 2u is the same as shifting the operand down
by u and spreading the result. H1 is therefore the spread of the operand's
upper half a >> ceil(m/2), one position up when m is odd, and the shifts by d
and 2 d work on that upper half (288 bits at m = 576). The parities of m and
d decide whether a part lands on even or odd positions, and an odd d with an
even m costs one more shift by one. No shifter sees the spread value or waits
for a fold.

B-233 (x^233 + x^74 + 1, d = 159) with a = x^232 shows the steps. The upper
half is a >> 117 = x^115. Spread and moved up by one because m is odd, it
gives H1 = x^231. H2 = H1 >> 159 = x^72, and H3 = H1 >> 318 = 0. So
q = x^231 + x^72, and (x^464 + q (x^74 + 1)) mod x^233 is
x^231 + x^146 + x^72, the same square that the multiplier document works
through.

.. list-table::
   :header-rows: 1

   * - Part
     - Width (bits)
     - Stage
   * - upper half a >> ceil(m/2)
     - 288
     - 1
   * - H1
     - 575
     - 1
   * - H2, one per middle term
     - 383
     - 1
   * - H3, one per middle term
     - 191
     - 1
   * - q and the low 288 bits of a, registered
     - 863
     - 1
   * - (spread low half + q g) mod x^m
     - 576
     - 2

The widths are the degree bounds at m = 576 and m - k3 = 192, the smallest
gap that the rule allows there. Stage 1 runs in the cycle of the last operand
beat and loads q and the low half of the operand. Stage 2 is combinational
from that register to the result multiplexer and is read in the following c
cycles, one chunk a cycle. It adds q and q shifted up by k1, k2 and k3 to the
spread low half and masks the sum below x^m. The rule keeps k3 at or below
384, so these three shifts take nine bits of shift amount. The square
therefore keeps the latency and issue rate of every other operation. Both
stages close at 12.5 ns at the slow corner before placement. In
``make synth-ipk_core`` no endpoint of the ALU, the squarer's stage register
included, comes within 4 ns of failing, and the second stage ends in the
register file, whose worst endpoint has +2.156 ns. The squarer therefore keeps
its two stages at one squaring a cycle. It has 111,156 cells there (81,803
without the buffers that ABC inserts and placement removes), against its budget
of about 80,000.

The squarer uses the set-up registers m, m - k1 to m - k3 and k1 to k3
as they are. Halving a shift amount takes its upper bits, and the odd cases
are the extra shift by one, so no subtraction or comparison sits in the
squarer's path. The enables of the two pentanomial terms and a 576-bit mask
of the bits below x^m are decoded at set-up as well.

We chose this form for area. Three folds in series need four shifters each,
most of them as wide as the 959 and 767 bits left after the first and second
fold. Here one shifter forms the upper half and each middle term adds one for
H2 and one for H3, all on 288 bits or fewer, and only the three left shifts
of stage 2 are 576 bits wide.

Curve set-up
------------

The ALU shares the core's set-up bus with the multiplier.

.. list-table::
   :header-rows: 1

   * - Write
     - Effect in the ALU
   * - ``CfgMode``
     - curve_mode_t in data: field mode, word counts, m, k1 to k3, pentanomial
   * - ``CfgModP`` index i
     - word i of p (of the polynomial on a binary curve, where it is unused)
   * - ``CfgModN`` index i
     - word i of n
   * - ``CfgSeed``
     - ignored
   * - ``CfgStart``
     - decode chunk counts and squarer controls in the next cycle

``cfg_busy_o`` is high for the one decode cycle after ``CfgStart``. Requests
are not accepted after reset, after any set-up write other than ``CfgSeed``,
or while decoding, until the decode has finished. Set-up writes must not
arrive while a request or its results are in flight (assertion).

Masked select and swap
----------------------

The select bit of ``AluSelect`` and ``AluSwap`` is never formed in a register.
The two shares travel with every beat and are combined only at the select input
of the two chunk multiplexers, which write ``work0`` = s ? b : a and
``work1`` = s ? a : b for both operations. Both buffers are written and read
out in the same cycles whatever s is, so the control of the ALU and of the
register-file writes is the same for both values. This is a design rule of the
RTL, and no assertion checks it. ``make test-alu-masked``
runs one request stream four times with the share pairs (s0, s1), (s0, not s1),
(not s0, s1) and (not s0, not s1) and checks that ready, result valid, result
address, chunk, last and flags valid are equal in every cycle of the four runs.

Zeroize and reset
-----------------

``zeroize_i`` clears every data register in one cycle: both work buffers, the
squarer stage, the carry and borrow registers, the compare runs and the flags.
It also drops any request in flight, partial or with results still owed, so no
further result beat or flag of that request appears. Results due in the
zeroize cycle itself still appear. ``req_ready_o`` is low in the zeroize cycle,
and the next cycle accepts a new request on the same curve, because the curve
set-up is public and stays. Reset clears the data registers and the set-up
too, so a new ``CfgStart`` is needed before the next request.
``make test-alu-zeroize`` cuts requests with zeroize and reset in the middle of
traffic on P-224, B-233, B-283 and sect571r1.

Operand register file
---------------------

``ipk_rf`` holds 32 elements of nine 64-bit words in flip-flops. Chunks 0 and
1 are words 0 to 3 and 4 to 7, and chunk 2 is word 8 alone. Both read ports
return the requested chunk in the cycle after the request, from a register,
with chunk 2 zero-extended. Both write ports take an address, a chunk, four
word enables and 256 bits of data (the enables of words 9 to 11 in chunk 2 are
ignored). The multiplier writes through port 0 and the ALU through port 1.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``rd_valid_i[2]``, ``rd_req_i[2]``
     - in
     - read request (``rf_rd_req_t``: address, chunk)
   * - ``rd_data_o[2]``
     - out
     - chunk read, valid in the cycle after the request, held until the next read
   * - ``wr_valid_i[2]``, ``wr_i[2]``
     - in
     - write (``rf_wr_t``: address, chunk, word enables, data)
   * - ``zeroize_i``
     - in
     - clear every element in one cycle

Every word has its own clock gate, enabled by a write on either port that names
it, or by zeroize. We gate per word rather than per chunk because the word
enables would otherwise need a hold multiplexer on every partially written
chunk, which is what the gates are there to avoid. The data input of each word
is a plain select between the two ports. The write data of both ports is
forced to zero once, at the port, while zeroize is high, so no word needs a
third input for it. The read data registers are
gated by their read valid in the same way and hold their value between reads.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - read and write of one word on the same edge
     - the read returns the old value, there is no bypass
   * - both ports write one word on the same edge
     - illegal (assertion)
   * - zeroize
     - every element and both read registers read zero after one cycle, and
       writes on that edge are lost
   * - reset
     - every element and both read registers are cleared

In ``make synth`` on the RTL of 0bd0468 the register file has 283,076 cells,
132,480 of them without ABC's buffers (an earlier ``make synth-ipk_core`` run
gave 283,304 and 132,536): its 18,944 flip-flops, the two 32 x 576-bit read
multiplexers and the two-way write select of every word. Its worst endpoint
slack at 12.5 ns is +2.156 ns, so the read address, which reaches every read
multiplexer through a buffer tree, needs no decoded or replicated copy.

``make test-rf`` drives every input of the register file through a flop on the
same clock, so write data always changes on the edge that writes it. This
checks that a gated clock in Verilator sees the value from before the edge.

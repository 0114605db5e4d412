Field multiplier
================

Each core has one multiplier (``ipk_mul``) for products of prime-field
elements, binary-field elements and mod-n values. Its heart is one row that
multiplies a 64-bit digit by a 256-bit chunk, integer or carry-less, in four
pipeline stages. A product is a fixed program of rows, and two products from
two contexts share the row, so the holes in one product's program are filled
with rows of the other.

Design
------

A row is issued in stage 1, where the digit and the chunk are selected and
registered. Stage 2 forms the 64 partial products and compresses them to four
vectors with 4:2 steps, stage 3 compresses those to one sum and one carry, and
stage 4 adds the row into the accumulator of its context. Every adder in the
tree is a carry-save adder whose carry is gated in carry-less mode, so the sum
vector is then the XOR of the partial products and the carry vector stays
zero. The accumulator also stays in carry-save form. Its sum vector has 18
words, enough for the full carry-less product of two nine-word elements, and
its carry vector has the 11 low words that an integer product can reach. It
is resolved only in two places. A 64-bit add gives the word that the next
Montgomery digit is formed from, and one wide add at the end gives the result.

A row issued in cycle t is added in cycle t + 3, and whatever stage 4 derives
from the accumulator (the word that gives the next reduction digit, or the
next fold digit of a binary product) can be used by a row issued in cycle
t + 4. This four-cycle
loop sets the pace of every reduction.

The unit holds two product contexts. Each context has its own operand latches,
its own accumulator registers and a small sequencer that walks the product's
row program. Only one row is added per cycle, so one add datapath serves the
accumulator registers of both contexts. Every cycle each context offers the next row of its program if that
row is ready, and the issue stage takes one. A product whose first beat has
``lead`` set goes ahead of the other context in every row, so it finishes in
its lone latency and the other product only fills the cycles in which the lead
product waits on its own rows. Microcode sets ``lead`` on the products of a
loop's dependency chain (see the microcode document). Between two lead or two
ordinary products, reduction and fold rows go first, because they sit on the
four-cycle loop, and between two rows of the same kind the older product wins.
When no context offers a row, the row idles, or in secret mode it takes a
dummy row.

Every carry-propagate add in the unit is a prefix adder written out in the
RTL, so the carry depth does not depend on how synthesis maps an add
operator. The 64-bit adds are Kogge-Stone adders, and every 64 x 64 multiply
is a carry-save tree with one such add. The two 642-bit adds of the output
stage form the carry into every group of four bits with a Kogge-Stone tree and
the carries inside a group from the group's own prefixes. This costs two
levels more than a full-width Kogge-Stone tree. In ``make synth-ipk_mul`` the
output stage has 32,963 cells without ABC's buffers on the RTL of 43b1945,
against 51,533 with full-width trees on the RTL of 1bc6b3d.

Each 4:2 step of the row's two trees is an instance of
``ipk_mul_compressor`` that covers only the columns its inputs can reach. A
step of level L adds 2^(L+1) partial products, so it spans 256 + 2^(L+1) - 1
columns plus one carry column for each of the 2L full-adder rows down to it,
cut at the row's 320 bits. The synthesis flow keeps every module and maps each
one on its own, which is why the steps are modules. With the whole tree in one
module, technology mapping of the row in ``make synth-ipk_core`` was stopped
after more than 90 minutes (see the synthesis and layout notes). Constants
do not cross a kept module boundary, so a step of full width would also keep
the adders of its zero columns.

A product that arrives at an idle context issues its first row in the cycle
of its first beat, straight from the request port (for a binary fast product
only when the element is one chunk, because its first row takes the top
word). A finished product is resolved in the cycle after its last row has
been added. The resolve and the subtraction of the modulus run side by side
(one carry-save step and one wide add each), and the result is parked in its
context's result slot. The emitter sends one chunk a cycle, and an idle
emitter sends the first chunk in the cycle the result is formed.

Ports
-----

.. csv-table::
   :header: "Port", "Direction", "Type", "Use"
   :widths: 18, 10, 14, 58

   "clk_i", "in", "logic", "Core clock"
   "rst_ni", "in", "logic", "Asynchronous reset, active low"
   "cfg_valid_i", "in", "logic", "Set-up write, one a cycle, never stalled"
   "cfg_i", "in", "cfg_wr_t", "Set-up write: selector, word index, data"
   "cfg_busy_o", "out", "logic", "Derived constants are being computed"
   "req_valid_i", "in", "logic", "Operand beat valid"
   "req_ready_o", "out", "logic", "Operand beat taken"
   "req_i", "in", "mul_req_t", "Operand beat: chunk k of A and B, modulus select, plain flag, lead flag (read on the first beat), tag"
   "rsp_valid_o", "out", "logic", "Result beat, never stalled"
   "rsp_o", "out", "mul_rsp_t", "Result beat: chunk k, tag, last flag, carry word"
   "secret_i", "in", "logic", "Level, fill every idle row cycle with a dummy row"
   "zeroize_i", "in", "logic", "One-cycle pulse, clear every data register"
   "row_issue_o", "out", "logic", "A row was issued this cycle"
   "row_dummy_o", "out", "logic", "The row issued this cycle is a dummy row"

``req_ready_o`` is high when no set-up is running and either a product is
part-way in or a context is free. A context is free from the cycle in which
its last row issues. The signal depends on the unit's state and never on
operand values.

Curve set-up
------------

The set-up writes go through ``cfg_i`` while no product is in the unit. A
write of the curve mode or a modulus while a product is in flight is an error
(an assertion checks it). The seed may be written at any time.

.. csv-table::
   :header: "Selector", "Index", "Data"
   :widths: 14, 14, 72

   "CfgMode", "0", "``curve_mode_t`` in the low bits: field mode, word counts of p and n, m, k1, k2, k3, pentanomial flag"
   "CfgModP", "word i", "Word i of the prime p (prime fields only)"
   "CfgModN", "word i", "Word i of the group order n"
   "CfgSeed", "0", "Seed of the dummy-row generator"
   "CfgStart", "0", "Start the derived constants"

CfgStart clears the modulus words above the word counts and, for a binary
field, loads the polynomial into the field modulus register. It is the full
polynomial x^m + x^k3 (+ x^k2 + x^k1) + 1 for ``FieldBinaryMont`` and only
its low part x^k3 (+ x^k2 + x^k1) + 1 for ``FieldBinaryFast``. Then three
bit-serial loops run side by side, one bit a cycle, and ``cfg_busy_o`` stays
high for 63 cycles. They give -p^-1 mod 2^64, -n^-1 mod 2^64 and, for binary
fields, f^-1 mod x^64 (carry-less). The integer loops keep p y = -1 on the
bits done so far and set bit i of y whenever bit i of the running product is
still clear. The carry-less loop does the same with f y = 1.

At the same time the fold table for the binary fast path is latched. It holds
the number of fold digits D = ((m - 2) >> 6) + 1, the number of chunks of the
low polynomial part, and one bit per digit distance t. Bit t is set when the
fold of digit j + t lands in the window of digit j, which is the case when
64 t + k + 63 >= m and 64 t + k <= m + 63 for some term x^k of the low part.

Products
--------

A product arrives as c = ceil(w/4) beats, chunk 0 first, with w the word count
of p for ``ModField`` and of n for ``ModOrder``. Each beat carries chunk k of
A and chunk k of B, and the last one has ``last`` set. The words of the last
chunk above w are ignored. The result comes back as c beats with the request's
``dst`` tag, chunk 0 first, and ``last`` on the final beat. Results are
canonical, so the words above w are zero. Results of the two contexts can
leave in a different order from their requests, so the tag is the only link.

.. csv-table::
   :header: "Field mode", "mod_sel", "plain", "Result"
   :widths: 20, 12, 8, 60

   "any", "ModOrder", "0", "A B R^-1 mod n, R = 2^(64 w)"
   "FieldPrime", "ModField", "0", "A B R^-1 mod p, R = 2^(64 w)"
   "FieldBinaryMont", "ModField", "0", "A B x^(-64 w) mod f"
   "FieldBinaryFast", "ModField", "0", "A B mod f"
   "any", "either", "1", "A[63:0] times B as integers, low w words in the data, word w in ``carry_word`` of the last beat"

Operands must be canonical (below the modulus, or of degree below m). For
``FieldBinaryMont`` the whole polynomial must fit the word count
(m <= 64 w - 1).

Arithmetic
----------

**Montgomery products.** Prime products, every mod-n product and carry-less
Montgomery products share one row program. We write M(i, k) for the row a_i
times chunk k of B and R(i, k) for the row q_i times chunk k of the modulus.
The program is M(0, all chunks), and then for each digit i the rows R(i, all
chunks) and M(i+1, all chunks). The accumulator shifts down one word when
R(i, 0) is added. That retires the low word, whose value is then exactly 0 or
2^64, and its carry (1 when any of its sum or carry bits is set) is injected
at bit 0 of the next add. In the same cycle the new low word is resolved and
registered. The multiply by -p^-1 (or by f^-1 carry-less) that gives q_(i+1)
straddles that register. Its 32 radix-4 partial products and first two 4:2
levels follow the resolve, so the register holds 8 vectors instead of the
word, and its last two 4:2 levels and its 64-bit add sit in the issue stage of
R(i+1, 0), which can issue four cycles after R(i, 0). We split the loop this
way so that neither the accumulate stage nor the issue stage holds a whole
64 x 64 multiply. The constant is fixed at set-up, so its radix-4 digits cost
no time on the loop. For integer products they are Booth digits from -2 to 2,
and the +1 of a negated partial product goes into two free low bits of the
next one. Carry-less digits are the bit pairs of the constant.

Each row lands at a word offset fixed by its place in the program (0 for
R(i, 0), 4k - 1 for R(i, k) and 4k for M(i, k)). The row's carry vector is
therefore placed by a select over these five offsets. The 4:2 step spans the
11 low words, because the accumulator before a shift stays below
2^(64 (w + 1) + 2) and the top chunk of a nine-word operand has one word.
Assertions check both bounds on every integer row.

The new low word still lacks the low word of a_(i+1) b_0, because M(i+1, 0)
is only issued after R(i, 0). R(i, 0) therefore carries a_(i+1) and b_0, a
64 x 64 multiplier next to the row tree forms the low word of their product,
and the resolve adds it with one carry-save step ahead of its 64-bit add. The
lookahead multiply is split like the row. Its partial products and first four
4:2 levels sit in stage 2, its last 4:2 step and its 64-bit add in stage 3,
so it adds no cycle and no stage holds a whole multiply.
M(i+1, 0) can then take any free slot before R(i+1, 0), which is what lets two
products fill every row slot. The first digit q_0 is formed from the low
words of the first beat (a_0 b_0 times the constant). The two multiplies take
two cycles each, the tree in the first and the last 4:2 step and the add in
the second, so q_0 is ready four cycles after the first beat and the first
reduction row waits for it and for M(0, 0) to issue. The
final step subtracts the modulus and keeps the difference when it does not
borrow. Carry-less results already have degree below m and are taken as they
are.

**Binary fast path.** The full carry-less product is built first, with the
multiplicand rows top word first, and then reduced from the top. Digit j is
the 64 bits at bit m + 64 j. The accumulate stage keeps a copy of the
accumulator shifted down by m, so the digit can be picked in the issue stage.
The row's carry vector is zero in carry-less mode, and the words above the
carry-save words take the row's sum by XOR. The row sum is placed by a word
shifter, because fast-path rows land at any word from 0 to 16. We do not move
the accumulator up a word with each fold digit, which would fix the offset of
the fold rows. The sequencer may take digit j while rows of digit j + 1 that do
not reach it are still in the pipeline, so the digit's place in a moving
accumulator would depend on rows not yet added.
Each digit is folded by rows of the digit times the low polynomial part,
placed at word j, which adds the digit at 64 j + k for every term x^k. Fold
digits are taken from the top down. A fold row waits until the multiplicand
rows that reach its window have been added, and until the folds named by the
fold table have been added.

The fast path needs m - k3 >= 64, so that a fold always lands below its own
digit, and m <= 64 w. A degree of exactly 64 w (128, 192 up to 576) takes the
same path with no special case. Its (m - 2) / 64 + 1 = w digits start at word
w of the product and end at bit 128 w - 1, inside the 18-word accumulator.
``make test-top-binary-full-words`` runs degrees 128 to 256 this way, and
``make test-top-binary-full-words-wide`` (in ``make signoff``) 320 to 576.

The fast path does not need the squarer's rule
3 (m - k3) >= m - 1, because the table orders any number of folds, and
x^233 + x^159 + 1 runs on it in ``test-mul-binary``. An assertion checks both
conditions at CfgStart, and another checks m <= 64 w - 1 for
``FieldBinaryMont``.

B-233 (x^233 + x^74 + 1) shows why the table is needed. With a = b = x^232 the
product is x^464, which is digit 3 (bit 425 + 39). Its fold lands at x^305 and
x^231, and x^305 lies in digit 1, so digit 1 must wait for the fold of digit
3. Digit 1 then folds x^305 to x^146 and x^72, and the result is
x^231 + x^146 + x^72. On B-233 each digit j waits for j + 2 and j + 3.

**Plain products.** The program is M(0, all chunks) with integer rows, and the
result is resolved without reduction.

Timing
------

Every row's readiness depends only on the beats that have arrived, on the rows
of its own context still in the row pipeline and on the curve. The issue order
therefore depends only on the issue history and the curve, and so do
``req_ready_o``, ``rsp_valid_o``, ``row_issue_o`` and every latency. The final
subtraction is formed for every product, so its outcome changes no timing. A
context holds back the last row of its next product until the result of its
previous product has left, which can only matter for very short products.

The figures below come from simulation. Latency counts the cycles from the
cycle of the first operand beat to the cycle of the last result beat, for a
lone product of the field. The interval is the steady-state spacing of
products in a stream of 25 back-to-back products (averaged over the last 16),
always valid at the request port.

.. csv-table:: Latency and interval by field mode and word count
   :header: "Words", "Prime", "Binary fast", "Binary Montgomery"
   :widths: 10, 30, 30, 30

   "2", "12, 4.0 (secp128r1)", "13, 5.5 (sect113r1)", "12, 4.0 (x^127 + x^100 + 1)"
   "3", "16, 6.0 (secp160r1, prime192v1)", "18, 8.0 (sect131r1); 14, 6.5 (sect163k1)", "16, 6.0 (x^191 + x^160 + 1)"
   "4", "20, 8.0 (P-224, P-256)", "14, 8.0 (B-233); 14, 7.0 (sect193r1); 21, 9.5 (sect239k1)", "20, 8.0 (x^233 + x^159 + 1)"
   "5", "26, 20.0 (brainpoolP320r1)", "24, 15.0 (B-283)", "26, 20.0 (x^319 + x^300 + 1)"
   "6", "30, 24.0 (P-384)", "26, 18.0 (x^330 + x^127 + 1)", "30, 24.0 (x^383 + x^350 + 1)"
   "7", "34, 28.0 (448-bit odd modulus)", "27, 21.0 (sect409k1)", "34, 28.0 (x^447 + x^400 + 1)"
   "8", "38, 32.0 (brainpoolP512r1)", "30, 24.0 (x^480 + x^161 + 1)", "38, 32.0 (x^511 + x^470 + 1)"
   "9", "60, 54.0 (P-521)", "44, 36.0 (sect571r1)", "60, 54.0 (x^575 + x^530 + x^20 + x^7 + 1)"

Each entry is the latency in cycles, then the interval in cycles. The prime
column was measured by ``make test-mul-prime``, the binary fast column by
``make test-mul-binary`` and the carry-less Montgomery column by
``make test-mul-binary-mont``. Mod-n products take the prime figures of the
order's word count. ``make test-mul-throughput`` and ``make test-mul-latency``
repeat the P-256 and B-233 figures with secret mode on and get the same
numbers.

The targets are a four-word prime interval of 8 cycles and lone latencies of
about 22 cycles (four-word prime) and about 14 cycles (B-233). All three are
met (8.0, 20 and 14). In the steady state every row slot is used (128 rows in
the 128 cycles of the measured P-256 stretch), with each context's reduction
rows four cycles apart and the two contexts interleaved. On B-233 the fold
chain is three four-cycle steps long (the multiplicand rows, digit 3, then
digits 1 and 0), and the resolve takes one more cycle. For five words and
more the interval is the row count, 2 w c.

``make synth-ipk_core`` (see the synthesis and layout notes) times the
multiplier inside the core at 12.5 ns at the slow corner, before placement. No endpoint of the
multiplier comes within 4 ns of failing, so the four-cycle reduction loop
closes with room to spare. Every 64 x 64 multiply is split over two cycles
(the lookahead multiply over stages 2 and 3, the reduction-digit multiply over
the accumulate stage and the issue stage, each first-digit multiply over two
registered cycles), because a mapping of one such multiply alone suggested
that it would not fit one cycle. A single-cycle multiply inside the core has
not been timed.

Area
----

The accumulator banks have no hold multiplexers. Each bank is clocked through
clock-gate wrappers (``ipk_clock_gate``) that zeroize opens as well. Its sum
and carry are enabled by a real row of its context, its reduction-digit
vectors by such a row that forms the next digit, and its fast-path high part
by such a row of a binary fast-path product. The written values are cleared
once, ahead of both banks, while zeroize is high. Dummy rows never enable a
bank, so the gate enables follow the row schedule and never the operands. The
row's stage registers keep their enables, because gating them showed no
saving in a mapping of the row alone.

In ``make synth`` on the RTL of 0bd0468 the multiplier has 533,624 cells,
372,818 of them without the buffers that ABC inserts and placement removes,
against a budget of 60,000. Most of it is the row (213,626 cells) and the
accumulator (147,968 cells, 74,460 without buffers). An earlier
``make synth-ipk_core`` on the RTL of af28db3 gave the multiplier 594,433 cells
(419,404 without buffers) and the row 213,638 (180,925 without buffers). The row's
trees add 64 partial products of 256 bits with about 16,600 dual-field full
adders and the lookahead multiply with about 2,300 more. Each adder is two XNOR
gates, a majority function and the gate that clears its carry in carry-less
mode, about eight cells in the SG13G2 library, which has no full-adder cell.
The row's size follows from the architecture's 64 x 256 row.

The accumulator has 198,443 cells in the af28db3 run (102,039 without buffers).
``make synth-ipk_mul`` gives it 148,376 cells on the RTL of 43b1945 (74,546
without buffers), against 104,345 without buffers on the RTL of 1bc6b3d, whose
accumulator had a 4:2 step over 18 words, two 18-word word-offset shifters
for the row's sum and carry, and 64 partial products in the reduction-digit
multiply. The RTL described here has the carry-save part cut to 11 words, the
carry placed by an offset select and the radix-4 digit multiply. What remains
is the 4:2 step, the word shifter of the row sum and the shift by m of the
fast path, the digit multiply, and the two register banks (sum, carry, digit
vectors and high part of each context).

Secret mode
-----------

While ``secret_i`` is high, every cycle in which neither context offers a row
issues a dummy row, so ``row_issue_o`` is high in every cycle. Dummy operands
come from a 64-bit XNOR LFSR (x^64 + x^63 + x^61 + x^60 + 1) that advances 64
steps a cycle. The newest state is the digit and the four before it form the
chunk. A dummy row carries a tag bit that keeps it out of every accumulator
and out of the drain, and ``row_dummy_o`` marks it. The LFSR is loaded by
CfgSeed. An all-ones seed would lock the XNOR form, so its top bit is cleared.

Zeroize and reset
-----------------

``zeroize_i`` clears the operand latches, the accumulators, the row pipeline,
the first-digit registers, the result slots and the LFSR, and drops every
product in flight and every result not yet sent. The set-up (moduli, mode,
derived constants) stays, and products are accepted again in the next cycle.
A zeroized LFSR restarts from zero, which is a valid state of the XNOR form.

The asynchronous reset clears the control state (contexts, pipeline valid
bits, result slots, set-up mode, fold table and busy flag). Data registers are
not reset. Every product is lost, and the curve must be set up again before
the next product. While reset is asserted and up to the first clock edge after
it, ``req_ready_o``, ``rsp_valid_o`` and ``row_issue_o`` are low, also in
secret mode. Set-up writes are taken from the first cycle after reset.

Verification
------------

The testbench (``dv/mul``) is a C++ Verilator harness with assertions on and
random initial state. Expected values come from OpenSSL BIGNUM
(``BN_mod_mul`` with ``BN_mod_inverse`` of R, ``BN_GF2m_mod_mul``, ``BN_mul``)
and, for carry-less Montgomery, from x^-1 = (f + 1)/x raised to the power 64 w
with ``BN_GF2m_mod_mul``. Curve moduli, orders and polynomials are read from
OpenSSL's built-in curves at run time. Polynomials for word counts without a
built-in binary curve, the polynomials outside the fast-path rule and the
seven-word odd modulus are made up by the testbench.

.. csv-table::
   :header: "Target", "Content"
   :widths: 26, 74

   "test-mul-prime", "Prime fields of 2 to 9 words and their orders: operands 0, 1 and p - 1 in every pair, random products with random gaps, plain products, lone latency and stream interval"
   "test-mul-binary", "Fast-path binary fields of 2 to 9 words (sect113r1 to sect571r1 and four made-up trinomials, among them x^233 + x^159 + 1 and x^575 + x^260 + 1, whose low part takes two fold rows per digit) and their orders, x^232 times x^232 on B-233 against the model and against x^231 + x^146 + x^72"
   "test-mul-binary-mont", "Carry-less Montgomery on B-233's polynomial, x^233 + x^159 + 1, x^193 + x^150 + 1 and one polynomial per word count, trinomials and pentanomials"
   "test-mul-throughput", "P-256 interval against its target with secret mode off and on, field and order products interleaved back to back on P-256 and B-233, a 3,000-cycle secret-mode stretch with random traffic that must issue a row in every cycle"
   "test-mul-latency", "Lone P-256 and B-233 latency against the targets, secret mode off and on, and on both curves a lead product sent right behind an ordinary one, which must finish in its own lone latency"
   "test-mul-control", "Plain products on P-256, B-233 and P-521, zeroize at several points of a product (no result afterwards, every data register zero, correct products after), reset at several points (set-up in the first cycle after reset), equal cycle traces for different operand values and seeds, and a soak of 150 mixed products (one in three of the random products with ``lead`` set) on each of five fields with secret mode toggling and random zeroize pulses"

The RTL carries assertions for the request handshake, for results only with a
product in flight, for dummy rows never reaching an accumulator, for a row in
every secret-mode cycle, for beat order, for set-up writes during products,
for polynomials outside their mode, for result-slot overruns, for the
retired Montgomery word being 0 or 2^64, for integer rows and accumulators
staying within the carry-save words, and for the reduction-digit vectors
adding up to the word times the constant.

Microcode and sequencer
=======================

Every core runs its field arithmetic from microcode. ipk_proto calls a routine by number, and ipk_seq fetches the routine's instructions from a constant ROM, issues them in order at most one a cycle, and streams the operands from the register file into ipk_mul or ipk_alu in 256-bit chunks. A register written by an instruction is marked busy until the unit writes its last result chunk, and an instruction waits while one of its registers is busy. Unit latencies depend only on the curve, so the issue trace of a routine depends only on the curve, the routine and its public parameters.

The routines are written in ``ucode/*.uc`` and assembled by ``scripts/ucasm`` into ``rtl/core/ipk_ucode_rom.sv``. The assembler takes the routine numbers from ``seq_routine_e`` in ``rtl/ipk_pkg.sv``, so a routine that is called by number must be declared there.

Interface
---------

ipk_proto starts a routine with a call and may start the next one in the cycle after ``done_o``. The call carries the routine number, the secret flag, a loop bound and four flags that microcode can branch on. The curve mode is sampled when the call is accepted and must stay unchanged until ``done_o``. While no call runs, ipk_proto moves data between its staging RAM and the register file through the host ports, which ipk_seq passes to read port 0 and write port 1.

=====================  =====  ==============================================================
Port                   Dir    Use
=====================  =====  ==============================================================
``call_valid_i``       in     start a routine
``call_ready_o``       out    idle and no fault
``call_i``             in     ``seq_call_t``: routine, secret, bound, flags
``curve_mode_i``       in     field mode and word counts of the current curve
``job_secret_i``       in     the running job is a secret one, holds the zero flags clear
``abort_i``            in     return to idle, clear the scoreboard and the fault
``busy_o``             out    a call is running
``done_o``             out    one-cycle pulse when a call has finished and every result is written
``fault_o``            out    parity or sequencing fault, held until ``abort_i``
``scalar_req_o``       out    ``scalar_req_t``: scalar mode and counter 0
``scalar_rsp_i``       in     ``scalar_rsp_t``: shares and public bits for the previous cycle's request
``host_rd_valid_i``    in     register-file read by ipk_proto, idle only
``host_rd_i``          in     register and chunk to read
``host_rd_data_o``     out    chunk read, one cycle after the request
``host_wr_valid_i``    in     register-file write by ipk_proto, idle only
``host_wr_i``          in     register, chunk, word enables and data
``rf_rd0_*``           out    register-file read port 0 (operand a)
``rf_rd1_*``           out    register-file read port 1 (operand b)
``rf_wr0_*``           out    register-file write port 0 (multiplier results)
``rf_wr1_*``           out    register-file write port 1 (ALU results, host writes)
``mul_req_*``          out    operand chunks to ipk_mul, valid and ready
``mul_rsp_*``          in     result chunks from ipk_mul
``mul_secret_o``       out    high from the start to the end of a secret call
``alu_req_*``          out    operand chunks to ipk_alu, valid and ready
``alu_rsp_*``          in     result chunks from ipk_alu
=====================  =====  ==============================================================

A routine number that has no entry in the ROM must not be called. In a secret call the shares of the scalar reach only the ``share0`` and ``share1`` inputs of ``AluSelect`` and ``AluSwap``, and they are zero for every other ALU operation.

Instruction format
------------------

An instruction is 48 bits wide. Bit 47 makes the parity of the whole word even, and ipk_seq checks it on every fetched word. Bits 46 to 42 hold the opcode, and the remaining fields depend on the opcode class.

Unit instructions (``MUL`` to ``LDI``):

======  =========  ==========================================================
Bits    Field      Meaning
======  =========  ==========================================================
47      parity     even parity over the word
46:42   opcode     see the opcode table
41      mod        modulus, 0 for the field (p or the binary polynomial), 1 for the group order n
40:36   dst        destination register
35:31   a          first source register
30:26   b          second source register
25:21   dst2       second destination (``SWAP`` only)
20      window     add the public window value to ``b`` (``MUL`` only)
19      lead       the product goes ahead of the other one in ipk_mul (``MUL`` only)
18:16   reserved   zero
15:0    imm        immediate (``LDI`` only)
======  =========  ==========================================================

Control instructions (``JMP`` to ``END``):

======  =========  ==========================================================
Bits    Field      Meaning
======  =========  ==========================================================
47      parity     even parity over the word
46:42   opcode     see the opcode table
41:38   cond       branch condition (``JMP``)
37:36   sel        counter number, call flag number or pair value
35:26   target     instruction address
25:16   imm        counter value (``SETC``), scalar mode (``SCAL``) or register (``rzero``, ``rnonzero``)
15      bound      ``SETC`` adds the call's loop bound to ``imm``
14:0    reserved   zero
======  =========  ==========================================================

Opcodes:

======  ========  ===============================  ==================================
Code    Mnemonic  Operands                         Operation
======  ========  ===============================  ==================================
0       NOP                                        no operation
1       MUL       dst, a, b[+win]                  product in ipk_mul (Montgomery for prime fields and n)
2       ADD       dst, a, b                        modular addition (``AluAdd``)
3       SUB       dst, a, b                        modular subtraction a - b (``AluSub``)
4       DBL       dst, a                           modular doubling (``AluDouble``)
5       XOR       dst, a, b                        binary-field addition (``AluXor``)
6       SQR       dst, a                           binary-field squaring (``AluSquare``)
7       MOV       dst, a                           copy (``AluMove``)
8       SEL       dst, a, b                        dst = b if share0 XOR share1, else a (``AluSelect``)
9       SWAP      dst, dst2, a, b                  masked swap by the same shares (``AluSwap``)
10      CMP       a, b                             compare, flags to ipk_chk (``AluCmp``), no destination
11      LDI       dst, imm                         dst = imm, through ``AluMove``
16      JMP       cond, sel, target                branch if the condition holds
17      CALL      target                           push the return address, branch
18      RET                                        pop the return address
19      LOOP      sel, target                      if counter sel is not zero, decrement it and branch
20      SETC      sel, imm, bound                  counter sel = imm, plus the call's bound if ``bound`` is set
21      SCAL      imm                              set the scalar access mode (``scalar_mode_e``)
22      SYNC                                       wait until no register is busy
23      END                                        wait until no register is busy, then finish the call
======  ========  ===============================  ==================================

Every other opcode is illegal and raises a fault.

Branch conditions:

====  ==============  ===========================================================
Code  Name            Taken when
====  ==============  ===========================================================
0     always
1     zero            counter sel is zero
2     nonzero         counter sel is not zero
3     flag            call flag sel is set
4     noflag          call flag sel is clear
5     binary          the curve has a binary field
6     prime           the curve has a prime field
7     pair            the public bit pair equals sel (public calls only)
8     rzero           register imm is zero (public calls only)
9     rnonzero        register imm is not zero (public calls only)
====  ==============  ===========================================================

ipk_seq keeps a zero flag for every register. It is formed from the chunks as the write ports write them (chunk 0 starts the value, later chunks can only clear the flag), so it costs no read port. A ``rzero`` or ``rnonzero`` branch waits until its register is not busy. A host write with some words disabled leaves the flag clear. The binary joint multiplication uses these branches for its special cases, because the Lopez-Dahab formulas are not complete. While ``job_secret_i`` is high, and from a secret call until the abort that ends its job, every flag is held clear and the write data is kept off the compare. ipk_proto holds ``job_secret_i`` high from the header of a secret job until the next job starts, so the register moves before the first call of a secret job (the input point, for instance) set no flag either.

Counter 0 is the scalar index. Its value goes to ipk_proto with the scalar mode, and the share bits and public bits come back one cycle later. ipk_seq waits one cycle after ``SETC`` or ``LOOP`` on counter 0, or after ``SCAL``, before it issues an instruction that uses them. In a call with the secret flag set, a ``pair``, ``rzero`` or ``rnonzero`` branch, or a window-indexed ``MUL`` on the pair mode, raises a fault.

Scalar access modes:

====  =============  ============================================================
Code  Mode           ipk_proto answers with
====  =============  ============================================================
0     ScalarBit      the two shares of scalar bit i
1     ScalarLadder   the shares of bit i XOR bit i+1, formed share by share
2     PublicPair     public bits {u2_i, u1_i} of the joint multiplication
3     ExponentP      bits 4i+3 to 4i of p - 2, or of 2^m - 2 on a binary field
4     ExponentN      bits 4i+3 to 4i of n - 2
5     ExponentHalfP  bits 4i+3 to 4i of (p - 3) / 2, for Euler's criterion
====  =============  ============================================================

Operands and timing
-------------------

A unit instruction takes c issue cycles, one for each 256-bit chunk, where c is ceil(w/4) for the word count w of its modulus (``words_p`` for the field, ``words_n`` for the group order). In each cycle ipk_seq reads chunk j of ``a`` on register-file read port 0 and chunk j of ``b`` on port 1, and one cycle later passes both chunks to the unit with ``last`` set on chunk c - 1. Results come back through ``mul_rsp`` and ``alu_rsp`` and are written through register-file write ports 0 and 1. The busy bit of a register is cleared in the cycle after its last chunk is written, so a dependent ALU instruction issues three cycles after its producer.

Montgomery products accept operands below R = 2^(64w) whose product is below the modulus times R, and return canonical values. This is what lets a plain digest be multiplied by a value in Montgomery form.

Calling convention
------------------

A routine runs from its entry to ``END``. Inside it, shared code is reached with ``CALL`` and left with ``RET``. The return stack holds four addresses, and a fifth ``CALL`` or a ``RET`` on an empty stack is a fault. There are four loop counters (``c0`` to ``c3``), all cleared at the start of a call. Counter 0 also drives the scalar index, so a routine that reads scalar bits keeps its bit loop in ``c0``. A loop that counts from ``bound - 1`` down to 0 is written as

.. code-block:: text

       setc    c0, bound-1
   top:
       ...                     ; body, sees the index in c0
       loop    c0, top

The call flags are routine parameters. Flag 0 is set by ipk_proto when a = p - 3 on a Weierstrass curve, or a = p - 1 on an Edwards curve, and selects the shorter point formulas. Flag 1 selects the cofactored compare of an EdDSA verification (``RtCompareE``). The other flags are unused.

Register allocation
-------------------

The allocation below is fixed for every routine, so ipk_proto can load operands and read results without knowing the routine's inner order. Values are in Montgomery form (x R mod p, or x R mod n) unless the table says plain.

=============  ===========  ================================================================
Registers      Name         Contents
=============  ===========  ================================================================
r0             one_p        R mod p (Montgomery one)
r1             a_m          a R mod p
r2             b_m          b R mod p, or d R mod p (``d_m``) on an Edwards curve
r3             b3_m         3 b R mod p, or 2 d R mod p (``d2_m``) on an Edwards curve
r4             r2_p         R^2 mod p
r5             r2_n         R^2 mod n
r6 to r8       x1, y1, z1   first point, projective, and the result of the point routines
r9 to r11      x2, y2, z2   second point, clobbered by the point routines
r12 to r17     t0 to t5     temporaries
r18, r19       gx, gy       generator, affine
r20, r21       qx, qy       public key, affine
r22 to r24     wx, wy, wz   G + Q, projective
r25 to r27     x3, y3, z3   temporaries of the point routines, and on Edwards curves et1 (r25) and et2 (r26), the T of the first and second point
r28 to r31     s0 to s3     scalar and mod-n arguments
=============  ===========  ================================================================

Registers r0 to r5 are written by ipk_proto at curve set-up and never by microcode. The inversion uses r6 to r8 and r12 to r27 (``inv_acc`` is r6, ``inv_in`` is r7, and its table of x^0 to x^15 is r12 to r27), so the joint-multiplication points are loaded after the inversion, while r9 to r11 and s3 survive it.

Routines
--------

======  ==================  ===========================================  ==========================  =============
Number  Routine             Operation                                    Bound                       Clobbers
======  ==================  ===========================================  ==========================  =============
0       RtToMontP           x1, y1, z1 times R mod p                                                 none
1       RtFromMontP         x1, y1, z1 divided by R mod p                                            t0
2       RtToMontN           s0, s1, s2 times R mod n                                                 none
3       RtFromMontN         s0, s1, s2 divided by R mod n                                            t0
4       RtMulP              s0 = s1 s2 / R mod p                                                     none
5       RtMulN              s0 = s1 s2 / R mod n                                                     none
6       RtMove              x2, y2, z2 = x1, y1, z1                                                  none
7       RtPointAdd          first point += second point                                              r9 to r17, r25 to r27
8       RtPointDbl          first point = 2 first point                                              r9 to r17, r25 to r27
9       RtInvP              inv_acc = inv_in^-1 mod p, or in GF(2^m)     windows of the exponent     r8, r12 to r27
10      RtInvN              inv_acc = inv_in^-1 mod n                    windows of n - 2            r8, r12 to r27
11      RtVerifyScalars     from plain e, r, s in s0, s1, s2:            windows of n - 2            r6 to r8, r12 to r27
                            s0 = e w, s1 = r w, s2 = w, all plain
12      RtJointMul          first point = u1 G + u2 Q                    bit length of n             r6 to r17, r22 to r27
13      RtOnCurveP          compare Y^2 Z with X^3 + a X Z^2 + b Z^3                                 t0 to t4
14      RtCompareX          compare X with (r + j n) Z                   largest j with j n < p      t0 to t3
48      RtCompareXA         compare x mod n with r, when p >= 5 n        windows of p - 2            r6 to r9, r12 to r27
15      RtLadderPrime       first point = k times the first point        slot count                  r9 to r27, s2, s3
16      RtLadderBinary      x1, z1 = kP and x2, z2 = (k + 1)P, x only    slot count                  r9 to r24
17      RtYRecovery         x1, y1 = kP affine, after RtLadderBinary     windows of 2^m - 2          r9, r10, r12 to r27, s2, s3
18      RtOnCurveB          compare Y^2 + X Y Z with                                                 t0 to t5
                            X^3 Z + a X^2 Z^2 + b Z^4
32      RtJointPrepB        W = G + Q affine, G and Q to s0 to s3        windows of 2^m - 2          r6 to r27, s0 to s3
33      RtJointMulB         first point = u1 G + u2 Q (Lopez-Dahab)      bit length of n             r6 to r17
34      RtCompareXB         compare x mod n with r                       windows of 2^m - 2          r6 to r9, r12 to r27
25      RtSignR             x2 = x1 mod n                                                            t0, t1
26      RtSignS             s0 = ECDSA s from k, beta, e, d and r        windows of n - 2            r6 to r8, r12 to r27, s1 to s3
27      RtAffineP           x1, y1 = X / Z, Y / Z and z1 = one_p         windows of p - 2            r9, r10, r12 to r27
19      RtOnCurveE          compare (a X^2 + Y^2) Z^2 with                                           t0 to t5
                            Z^4 + d X^2 Y^2
20      RtLadderEdwards     first point = k times the first point        slot count                  r9 to r27, s2
21      RtPointAddE         first point += second point, extended                                    t0 to t4, x2, y2, et2
22      RtPointDblE         first point = 2 first point, extended                                    t0 to t4
23      RtJointMulE         first point = u1 G - u2 A                    bit length of n             r9 to r27
24      RtCompareE          compare the first point with R               bit length of h             r9 to r27, s2
35      RtIdentityE         compare X with 0 and Y with Z                                            none
36      RtEulerE            compare a^((p-1)/2) with 1, d^((p-1)/2)      windows of p                r6, r7, r9, r10, r12 to r27
                            with -1
63      RtSelfTest          sequencer self-test                          any                         t0 to t2, s0 to s3
======  ==================  ===========================================  ==========================  =============

The point routines use the complete projective formulas of Renes, Costello and Batina (Complete addition formulas for prime order elliptic curves, algorithms 1, 3, 4 and 6). They are complete on curves of odd order, so on such a curve no input needs a special case. The point at infinity is (0 : Y : 0) with any nonzero Y, and a sum at infinity comes out in that form. On a prime curve of even order (a loaded table) the sum of two points whose difference has order two is (0 : 0 : 0), and every sum or double formed from it is (0 : 0 : 0) too. The prime ladder's first addition, P + O, is such a pair when P has order two, so the ladder ends with Z = 0 and the job ends at its infinity step with POINT_INVALID. In a verification, W = G + Q is such a pair when Q is G plus a point of order two, and the job can end with SIG_INVALID. We leave these cases alone, because the refusal depends only on public inputs and no wrong point or wrong acceptance is released. The a = -3 versions are reordered so that the products of one dependency level issue back to back while ALU steps fill the multiplier's latency. Their results are written straight into x1, y1, z1 once every read of the inputs has issued.

The binary ladder is the Lopez-Dahab ladder in X and Z only, with the same sum and double registers and the same masked select as the prime ladder. The sum of the two points uses the affine x of P as their difference, which holds because the two ladder points always differ by P. A slot has six products, five squarings and three XORs. kP is left in x1, z1 and (k + 1)P in x2, z2.

The ladder randomizes its own start. ipk_proto writes the affine x of P into x1 and a fresh nonzero field element lambda into z1, and the ladder starts from L = (lambda x : lambda) and D = (lambda : 0), the point at infinity with the same lambda. A lambda of 1 gives the plain ladder.

.. csv-table:: Register contract of the binary routines
   :header: "Routine", "In", "Out", "Kept"
   :widths: 16, 34, 30, 20

   "RtLadderBinary", "x1 = affine x of P, z1 = lambda, y1 = affine y of P (for the y-recovery), scalar register loaded", "x1, z1 = kP and x2, z2 = (k + 1)P, r24 = affine x of P", "y1, r25 to r31"
   "RtYRecovery", "the ladder's output as it stands", "x1, y1 = kP affine, z1 = 1", "r0 to r5"

The y-recovery returns kP in affine form with one inversion of D = x Z1 Z2, by the formula of Lopez and Dahab (Fast multiplication on elliptic curves over GF(2^m) without precomputation). When k = n - 1 the point (k + 1)P is at infinity and Z2 is zero, so D is zero, its inverse comes out as zero and the formula gives (0, y) instead of -P = (x, x + y). We do not branch on this. Both coordinates get e x added, where e = 1 + D D^-1 is 1 exactly when D is zero, so the same instructions run and the same registers are written for every scalar. This costs two products. The value e is data in the register file, and no select or address signal sees it.

The inversion raises the input to p - 2 (or n - 2, or 2^m - 2 in GF(2^m)) with fixed 4-bit windows. On a binary field the squarings go to the ALU's squarer, and ``ExponentP`` must deliver the bits of 2^m - 2. It first builds the table x^0 to x^15, then squares four times and multiplies by the table entry that the window selects, taking the window from ipk_proto's exponent bits (``ExponentP`` or ``ExponentN``). The bound is the number of windows, ceil(bitlen / 4), and leading zero windows only square the Montgomery one. The exponent depends on the curve only, so the inversion may run in a secret call, for instance on the signing nonce.

The joint multiplication first forms W = G + Q, then for every bit i of u1 and u2 from the top doubles the accumulator and adds G, Q or W by a public branch on the bit pair. It starts from the point at infinity.

The prime ladder keeps the last sum L and the last double D of its two points and never swaps them. Each slot doubles L or D, chosen by a masked select on k_i XOR k_(i+1) (scalar mode ``ScalarLadder``), and adds L and D, so both bit values write the same registers in the same cycles. It starts with L = P and D = O, which stands for k_L = 0 above the top bit, and after the last slot it selects L when k_0 is set. The call bound is the slot count L of the blinded scalar (see `Blinding, projective start and signing`_), and counter 0 counts the slots from bound - 1 down to 0. The affine point comes in x1, y1 with lambda in z1, and the result replaces it. The slot calls the doubling and then the addition, with moves between them, so the two do not overlap.

Blinding, projective start and signing
--------------------------------------

A secret scalar reaches the ladder as k' = k + t h n, where t is a random number of rw = ceil(wn / 2) + 1 words drawn for each job (here and below wn is the units' word count of n, which curve set-up makes max(wp, wn)) and h is the cofactor. We need the factor h because k' P = k P must hold for every P on the curve, not only for points of order n. k' is below 2^L with L = bitlen(h n) + 64 rw, so the ladder runs exactly L slots, whatever k is, and L depends on the curve only (448 on P-256, 416 on P-224, 426 on B-233, 539 on B-283).

The scalar register (``ipk_proto_scalar``) forms k' itself, because the register file has no integer adder with carry and the multiplier's plain mode has no instruction. It never holds t h n or k' in the clear. The preparation and the load run as follows:

#. ipk_proto loads h with ``load_cofactor_i`` (word 0 of chunk 0 of the load data).
#. A pulse on ``blind_start_i`` clears both banks and draws rw random words into t and W / 64 words of an offset, W being 64 (wn + 1 + rw). The unit then forms h n in bank 0 (64 steps of shift and conditional add of n, one word a cycle), and t h n + X in bank 1 (64 rw steps of shift and conditional add of h n, with the offset X rotating alongside), so that t h n is never held in the clear. It then draws W / 64 mask words into bank 0, XORs each of them into the same word of bank 1, and sets ``slots_o`` to L.
#. ``blind_busy_o`` falls. ipk_proto then loads k with a secret load (``load_public_i`` low), chunks in ascending order, as two Boolean shares, k XOR m on ``load_data_i`` and m on ``load_mask_i``. The unit keeps both shares, and then in one pass, one bit in two cycles with ``blind_busy_o`` high, adds them to the masked sum and subtracts X on shared carries, and tests k against [1, n - 1] on two more shared chains. The two banks end with k + t h n in two Boolean shares, and ``range_invalid_o`` gives the verdict. The core document describes each step (Masking of the blinded scalar).

The waits for random words depend only on the entropy source. The preparation takes 64 (wn + 1) + 64 rw (wn + 1 + rw) cycles of arithmetic (1,856 for wn = 4) plus the draws, and the pass 2 W cycles (1,024 for wn = 4). A secret load without a preparation since the previous one writes its two shares straight into the banks, bank 0 = ``load_mask_i`` and bank 1 = ``load_data_i``.

.. csv-table:: Blinding ports of ipk_proto_scalar
   :header: "Port", "Dir", "Type", "Use"
   :widths: 18, 5, 14, 50

   "load_cofactor_i", "in", "logic", "With ``load_valid_i``, word 0 of the chunk is h"
   "blind_start_i", "in", "logic", "Pulse, start the preparation, after set-up and the cofactor load"
   "rand_valid_i, rand_ready_o, rand_i", "", "rng_rsp_t", "Random words for t, the offset, the mask and the pass, taken only while the unit wants them"
   "blind_busy_o", "out", "logic", "Preparation, the pass of a prepared secret load, or the clearing tail of an unprepared one, running"
   "slots_o", "out", "loop_count_t", "L = bitlen(h n) + 64 rw, the ladder's call bound, valid while the unit is not busy"
   "parity_error_o", "out", "logic", "Parity error in the preparation state"
   "range_invalid_o", "out", "logic", "k of the last secret load is 0 or at least n, valid while the unit is not busy after the pass"

The ladder starts from a random projective representative. ipk_proto puts the affine point in x1, y1 and a fresh nonzero field element lambda in z1, and the ladder starts from (lambda x : lambda y : lambda) on prime curves and from (lambda x : lambda) on binary curves. On a prime curve x1 and y1 are in Montgomery form and lambda is any value in [1, p - 1]. Its Montgomery products with x1, y1 and one_p give the representative for lambda R^-1, which is just as random.

ECDSA signing computes s = (beta k)^-1 (beta e + r (beta d)) mod n with a fresh beta in [1, n - 1], so the public r never multiplies an unmasked d. Every mod-n step is a Montgomery product or an ``add.n``, and the inversion is the one of ``RtInvN``. A plain value times beta R mod n gives a plain product, so only beta, r and beta k are taken into Montgomery form. r = x(R) mod n comes from two products, x R^2 / R and then times 1, which is exact for any x below R = 2^(64 wn), where wn is the units' word count of n.

.. csv-table:: Routines of the secret operations
   :header: "Number", "Routine", "In", "Out", "Clobbers", "Bound", "Secret"
   :widths: 6, 14, 30, 20, 20, 12, 6

   "15", "RtLadderPrime", "x1, y1 = P affine in Montgomery form, z1 = lambda, scalar register prepared and loaded", "x1, y1, z1 = k P projective", "r9 to r27, s2, s3", "slot count L", "yes"
   "25", "RtSignR", "x1 = affine x of R, plain, below 2^(64 wn)", "x2 = r = x mod n, plain", "t0, t1", "none", "no"
   "26", "RtSignS", "s0 = k, s1 = beta, s2 = e (truncated digest), s3 = d, x2 = r, all plain, k, beta, d and r below n, e below 2^bitlen(n)", "s0 = s, plain", "r6 to r8, r12 to r27, s1 to s3", "windows of n - 2", "yes"
   "27", "RtAffineP", "x1, y1, z1 = a projective point in Montgomery form, Z not 0", "x1, y1 affine in Montgomery form, z1 = one_p", "x2, y2, r12 to r27", "windows of p - 2", "yes"

No routine of this section draws random words itself. ipk_proto draws lambda, beta and the scalar register's words from its random-word port, and the routines see them as register values. RtLadderPrime keeps s0 and s1, so a signing job can hold k and beta across it. RtAffineP keeps s0 to s3 and z2. A zero r or s is left to ipk_proto, which tests the register and draws a new nonce.

The value x must fit the units' word count of n. Curve set-up makes that count max(wp, wn) on a loaded curve, so it holds for every curve, and ipk_proto copies, loads and tests the values mod n in the chunk count of that word count (see the core document).

``test-proto-scalar`` drives the scalar register alone. It prepares and loads k on random orders of 2 to 9 words with cofactors from 1 to 2^64 - 1, with and without stalls of the random words, and compares both shares, every ladder bit and the slot count with k + t h n formed in the testbench. It checks the preparation's cycle count against the formula above, the slot counts of the four ROM curves (n and h read from the curve ROM) against the interface specification's table, a clear and a reset in the middle of a preparation, and the parity output. ``test-secret`` runs the real sequencer, register file, multiplier, ALU and scalar register on P-256, P-224, B-233 and B-283. For k at random, 1 and n - 1 (on P-224 and B-283 two of the four cases), with G or a random point and random lambda and beta, it blinds and loads k, runs the ladder and its affine conversion (RtLadderPrime, RtAffineP and RtFromMontP, or RtLadderBinary and RtYRecovery), then RtSignR and RtSignS, and checks k P, r and s against OpenSSL, the signature with OpenSSL's verification, the kept registers, a multiplier row in every ladder cycle and equal cycle counts for every scalar. On the binary curves one point has a component of order two, (0, sqrt(b)) added to a multiple of G, and k P still matches OpenSSL because the blinding uses h n.

Binary ladder slot
------------------

The loop of ``RtLadderBinary`` is software-pipelined over two slots. Pass i first finishes the sum of slot i + 1 (x ZL, then XL = x ZL + (XL ZD)(XD ZL) and XD = X^4 + b Z^4), then selects the doubling input of slot i by bit i and issues, in this order, the cross product XD ZL, b Z^4, the cross product XL ZD, the doubling product X^2 Z^2 and the product of the two cross products, and it ends with the new ZL = (XL ZD + XD ZL)^2. The cross products need no swap, because the Lopez-Dahab sum is symmetric in its two points, so only the doubling input goes through a masked select. The prologue sets ZL, ZD, X^4, b Z^4 and the product of the cross products so that the first pass finishes L = (lambda x : lambda) and D = (lambda : 0), and an epilogue finishes the sum of slot 0.

A slot has six products of eight rows each on B-233 (four multiplicand rows and four fold rows), so its 48 rows fill 48 cycles exactly. The multiplier holds two products at a time and fills the holes of one with rows of the other. The loop carries one dependency chain: x ZL, the XOR that gives XL, the cross product XL ZD, the sum and its square, and x ZL of the next pass. It has two products in series, and a lone B-233 product takes 14 cycles, so the chain fits in a 48-cycle slot only if both of its products keep close to that latency while the other context is busy.

The two chain products are therefore written ``mul.l``, which sets the lead bit of the instruction. ipk_mul gives every row of a lead product priority over the other context, and the other product fills the cycles in which the lead product waits on its own fold rows. With the arbiter's usual order (the older product first) the chain products, which are the younger ones, take 18 to 20 cycles each, and ``make test-seq-b233-slot`` measured such a ladder at 50.15 cycles a slot. The product of the two cross products is issued before the XOR that forms their sum, so that it enters the multiplier as soon as the second cross product is written and its first row takes a cycle that would otherwise get a dummy row. It stays an ordinary product, because its path to XL (one XOR) is shorter than the path through ZL (the square, x ZL and the XOR), and as a lead product it would push the other context's products back (a trial of that gave 56 cycles a slot).

The table is one steady-state slot as ``make test-seq-b233-slot`` logs it (the tenth slot of a B-233 ladder, 48 cycles). Each cycle shows the instruction that issues, the row that the multiplier issues (its context, whether it is a multiplicand or a fold row, and whether it belongs to a lead product) and the products that go in or come out. A product goes in when ipk_mul takes its operand beat, which can be a few cycles after the ``MUL`` issues while both contexts are busy. x ZL takes 14 cycles and XL ZD 15, against 14 for a lone product, and every cycle of the slot has a real row.

.. csv-table:: B-233 slot, cycle by cycle
   :header: "Cycle", "Issue", "Row", "Products"
   :widths: 6, 28, 16, 24

   "1", "", "context 1 fold", ""
   "2", "mul.l bx_l, b_px, bz_l", "context 1 fold", ""
   "3", "ldi z2, 0", "context 1 mult, lead", "x ZL in"
   "4", "", "context 1 mult, lead", ""
   "5", "", "context 1 mult, lead", ""
   "6", "", "context 1 mult, lead", "X^2 Z^2 out"
   "7", "sel bz_i, bz_d, bz_l", "context 0 mult", ""
   "8", "xor bx_d, r9, t4", "context 1 fold, lead", ""
   "9", "", "context 1 fold, lead", ""
   "10", "sqr t3, bz_i", "context 0 fold", ""
   "11", "mul t1, bx_d, bz_l", "context 0 fold", ""
   "12", "", "context 1 fold, lead", ""
   "13", "sqr t4, t3", "context 1 fold, lead", "XD ZL in"
   "14", "", "context 0 fold", ""
   "15", "", "context 0 fold", ""
   "16", "mul t4, b_m, t4", "context 1 mult", ""
   "17", "", "context 0 mult", "b Z^4 in, x ZL out"
   "18", "", "context 1 mult", ""
   "19", "", "context 1 mult", "(XL ZD)(XD ZL) out"
   "20", "xor bx_l, bx_l, r10", "context 1 mult", ""
   "21", "ldi z2, 0", "context 0 mult", ""
   "22", "", "context 1 fold", ""
   "23", "sel bx_i, bx_d, bx_l", "context 1 fold", ""
   "24", "mul.l t0, bz_d, bx_l", "context 0 mult", ""
   "25", "", "context 0 mult", ""
   "26", "", "context 1 fold", ""
   "27", "sqr t2, bx_i", "context 1 fold", "XL ZD in"
   "28", "", "context 1 mult, lead", ""
   "29", "", "context 1 mult, lead", ""
   "30", "sqr r9, t2", "context 1 mult, lead", ""
   "31", "mul bz_d, t2, t3", "context 1 mult, lead", "XD ZL out"
   "32", "", "context 0 fold", ""
   "33", "", "context 1 fold, lead", ""
   "34", "", "context 1 fold, lead", ""
   "35", "", "context 0 fold", ""
   "36", "", "context 0 fold", ""
   "37", "", "context 1 fold, lead", ""
   "38", "", "context 1 fold, lead", "X^2 Z^2 in"
   "39", "", "context 0 fold", ""
   "40", "", "context 1 mult", ""
   "41", "", "context 1 mult", ""
   "42", "", "context 1 mult", "XL ZD out"
   "43", "mul r10, t0, t1", "context 1 mult", "b Z^4 out"
   "44", "xor t5, t0, t1", "context 0 mult", "(XL ZD)(XD ZL) in"
   "45", "", "context 1 fold", ""
   "46", "", "context 1 fold", ""
   "47", "sqr bz_l, t5", "context 0 mult", ""
   "48", "loop c0, binary_slot", "context 0 mult", ""

``make test-seq-b233-slot`` measures RtLadderBinary on B-233 at 11,217 cycles for 233 slots, 48.14 cycles a slot. The loop takes 11,179 of them (47.98 cycles a slot, slots of 43 to 48 cycles), and the other 38 are the 8 cycles before the loop and the 30 after it, which hold the epilogue's x ZL and the final selects. A multiplier row issues in every cycle (11,192 real rows and 25 dummy rows, 2 of them in the loop). Every slot meets the 48-cycle target. The test also checks the whole routine against 48 cycles a slot (11,184 cycles), which it misses, because the routine holds one product more than the 233 slots (11,192 real rows), so the test fails as a known issue.

Binary verification
-------------------

Binary curves verify in Lopez-Dahab coordinates, where (X : Y : Z) stands for x = X / Z and y = Y / Z^2. On the fast path every value is a plain field element (a in r1, b in r2, one_p = 1). In carry-less Montgomery mode every value is in Montgomery form, the constants as set-up writes them and Q after ``RtToMontP``, and the routines run unchanged because every product is a Montgomery product there. The steps follow the prime verification, with three changes. Q with x = 0 is refused, the joint multiplication is split into two calls, and the compare makes x affine.

``RtJointPrepB`` forms W = G + Q in affine form with one inversion, so that every addition of the main loop is a mixed addition with an affine point. G = Q takes the slope of the doubling, and Q = -G leaves wz = 0, which makes the main loop skip W. The inversion needs its own call bound (windows of 2^m - 2), which is why the preparation is a call of its own.

``RtJointMulB`` runs the Straus-Shamir loop of the prime version, with the doubling and the mixed addition of Lopez and Dahab (Improved algorithms for elliptic curve arithmetic in GF(2^n)) and of Al-Daboul, Lopez and Dahab. These formulas have special cases, and we branch on them, because every value of a verification is public:

* The accumulator at infinity has no Lopez-Dahab form. Counter 3 is set while it is at infinity, at the start and after a sum at infinity, and an addition to it copies the picked point with Z = 1.
* In the mixed addition, A = y2 Z^2 + Y and B = x2 Z + X are zero together when the accumulator equals the added point, and the addition becomes a doubling. B alone is zero when they are opposite, and the sum is the point at infinity.
* A doubling that returns Z = 0 (a point of order two, possible for a Q outside the subgroup) sets counter 3 as well.

A result at infinity is (1 : 0 : 0), so the infinity step of ipk_proto sees Z = 0.

``RtCompareXB`` makes x affine with a second inversion, takes it out of carry-less Montgomery form with a field product by 1 (which leaves x unchanged on the fast path), and reduces it mod n with two Montgomery products (x R^2 / R, then times 1). This is exact for every x below 2^(64 wn), so it covers every cofactor without a loop over j. The units' wn is at least wp (see the core document), so every x of the field fits. Its compares are Z with Z and then x mod n with r, which is the order of the prime compare with a bound of 0, so ipk_chk takes it with ``CheckCompare``.

.. csv-table:: Register contract of the binary verification routines
   :header: "Routine", "In", "Out"
   :widths: 16, 40, 40

   "RtOnCurveB", "x1, y1, z1 (z1 = 1 for an affine point)", "t0 = Y^2 + X Y Z, t1 = X^3 Z + a X^2 Z^2 + b Z^4, one compare"
   "RtJointPrepB", "gx, gy = G and qx, qy = Q, affine", "s0, s1 = G, s2, s3 = Q, wx, wy = W affine, wz = one_p, or wz = 0 for W at infinity"
   "RtJointMulB", "the output of RtJointPrepB, u1 and u2 in the scalar register", "x1, y1, z1 = u1 G + u2 Q, z1 = 0 at infinity"
   "RtCompareXB", "x1, z1 = the joint result, s1 = r plain", "two compares"

The binary step table (``ipk_proto_steps_verify_binary``) differs from the prime one in steps 7 and 8 (x = 0 test, ``RtOnCurveB``), 19 and 20 (the two joint calls), 22 (``RtOnCurveB`` on the result) and 24 (``RtCompareXB`` with the inversion bound). In carry-less Montgomery mode it calls ``RtToMontP`` on Q as step 8, and every later step moves down by one. It expects the curve set-up to leave G in z2 and s3, as on prime curves.

Edwards curves
--------------

Twisted Edwards curves a x^2 + y^2 = 1 + d x^2 y^2 run in extended coordinates (X : Y : Z : T), with x = X / Z, y = Y / Z and T = X Y / Z, on the unified addition and doubling of Hisil, Wong, Carter and Dawson (Twisted Edwards curves revisited). On an accepted curve (a a square, d not) both are complete, so no routine has a special case and the identity (0 : 1 : 1 : 0) is an ordinary point. Call flag 0 means a = -1 and picks the shorter formulas. The branch on it depends on the curve only, so it may sit inside the secret ladder.

The addition takes its second point as (Y - X, Y + X, Z, 2 d T), which is how the joint multiplication keeps its summands. It forms A = (Y1 - X1)(Y2 - X2), B = (Y1 + X1)(Y2 + X2), C = T1 (2 d T2) and D = Z1 Z2, so that B - A = 2 E, B + A = 2 (X1 X2 + Y1 Y2), 2 D - C = 2 F and 2 D + C = 2 G. For a = -1 the sum B + A is 2 H already. Otherwise 2 H = B + A - 2 X1 X2 - 2 a X1 X2, and 2 X1 X2 = X1 (Y2 + X2) - X1 (Y2 - X2) costs two products and the factor a one more. Every factor comes out doubled, so the result is scaled by 4, and both variants use 2 d (r3). An addition has eight products with 2 d T2 given (eleven for a general a), and ``ed_add_mixed`` saves the product Z1 Z2 when Z2 = 1.

The doubling forms A = X^2, B = Y^2, Z^2 and S = (X + Y)^2, then with D = a A (a product unless a = -1) the values E = S - A - B, G = D + B, F' = 2 Z^2 - G and H' = B - D. F' and H' are the negated F and H of the published formulas, which scales the result by -1 and saves a negation. F' is formed as (2 Z^2 + A) - B, so that the first output product waits for B by one ALU step. A doubling has eight products (nine for a general a). Both routines give Z first, because the step that follows needs it first.

.. csv-table:: Register contract of the Edwards routines
   :header: "Routine", "In", "Out", "Kept"
   :widths: 16, 38, 26, 20

   "RtOnCurveE", "x1, y1, z1 projective", "t0 = (a X^2 + Y^2) Z^2, t1 = Z^4 + d X^2 Y^2, one compare", "all but t0 to t5"
   "RtPointAddE", "x1, y1, z1, et1 and x2, y2, z2, et2, both extended", "x1, y1, z1, et1 = the sum", "all but t0 to t4, x2, y2, et2"
   "RtPointDblE", "x1, y1, z1", "x1, y1, z1, et1 = twice the point", "all but t0 to t4"
   "RtLadderEdwards", "x1, y1, z1 = P projective with Z not 0, z2 = lambda not 0, scalar register loaded, bound = slot count", "x1, y1, z1 = k P projective", "r0 to r5, s0, s1, s3"
   "RtJointMulE", "gx, gy = G and qx, qy = A affine, S in bank 0 and k in bank 1 of the scalar register (public), bound = bitlen(n)", "x1, y1, z1, et1 = S G - k A", "r0 to r5, s0 to s3"
   "RtCompareE", "x1, y1, z1 = the joint result, s0, s1 = R affine, with flag 1 h in bank 0 and 0 in bank 1, bound = bitlen(h)", "two compares", "r0 to r5, s0, s1, s3"
   "RtIdentityE", "x1, y1, z1", "two compares", "all"
   "RtEulerE", "a_m, d_m, bound = ceil(bitlen(p) / 4)", "two compares", "r0 to r5, z1, z2, s0 to s3"

Every value is in Montgomery form. The ladder and the joint multiplication leave T internal, and their callers see x1, y1, z1 only.

Edwards ladder
~~~~~~~~~~~~~~

``RtLadderEdwards`` keeps the structure of the prime ladder. It holds the last sum L and the last double D, never swaps them, doubles the point that a masked select on k_i XOR k_(i+1) picks and adds L and D, so both bit values write the same registers in the same cycles. The input point is projective, and the ladder randomizes it with lambda from z2, starting from L = (lambda X Z : lambda Y Z : lambda Z^2 : lambda X Y) and D = (0 : lambda : lambda : 0), which stands for k_L = 0 above the top bit. After the last slot the result is picked by k_0 with the same masked select, into cleared x1, y1, z1. The doubling needs no T, so only X, Y and Z are selected.

A slot has 17 products for a = -1 (eight for the doubling and nine for the sum with its 2 d T1 T2). Both halves depend on the previous slot only, so the slot is ordered for the multiplier rather than for the formulas. The two products that need only Z and T of the previous slot go first, and the outputs come in an order that lets the next slot start on the early ones:

.. csv-table:: Products of one Edwards ladder slot, a = -1, in issue order
   :header: "Order", "Product", "Waits for"
   :widths: 6, 30, 40

   "1", "T1 T2 of the sum", "sum T and double T of the previous slot"
   "2", "Z1 Z2 of the sum", "sum Z and double Z"
   "3", "Z^2 of the picked point", "z select"
   "4", "X^2", "x and y selects"
   "5", "Y^2", ""
   "6", "(X + Y)^2 of the picked point", ""
   "7", "2 d T1 T2", "product 1"
   "8", "(Y1 - X1)(Y2 - X2)", "X and Y of both points"
   "9", "(Y1 + X1)(Y2 + X2)", ""
   "10", "Z of the double, F' G", "products 3 to 5"
   "11", "Y of the double, G H'", "products 4 and 5"
   "12", "Z of the sum, F G", "products 2 and 7"
   "13", "T of the sum, E H", "products 8 and 9"
   "14", "X of the double, E F'", "product 6"
   "15", "T of the double, E H'", ""
   "16", "X of the sum, E F", ""
   "17", "Y of the sum, G H", ""

For a general a the slot takes the three products of the sum and the product a A of the doubling in two blocks behind ``jmp.noflag 0``, 21 products in all. The doubling block leaves S - A - D where the a = -1 path has S, so that the shared step S - H' gives E on both paths.

The selects follow the rules of `Secret calls`_. Each select destination is cleared by an ``LDI`` at the top of the slot. The z select is followed by the product Z1 Z2, the x select by Z^2 and the y select by X^2, so that neither read port goes from a select input straight to its result or back. A = X^2 is written to y1, because the sum X + Y still reads the select's result.

Values tied to a select need the same care as its inputs. X + Y of the picked point (product 6) is bit for bit the Y1 + X1 of L or of D that product 9 reads, so we square it before those two sums are formed. An earlier order issued it right after the product of the two sums, and ``make test-top-dom-ed25519`` found a key candidate of 100% in the Hamming distance of both read ports' data registers. The two multiplier contexts take the products in turn, so product 3 lands in the context of product 1. T1 T2 goes first for that reason. With Z1 Z2 first, Z^2 followed it in one context, and the same test gave candidates of 76% in the operand registers of both contexts.

``make test-seq-edwards`` checks the port rule with a monitor on the read ports of every call, which reports any read of a select result next to a read of one of its inputs while the result is in its register. The monitor compares register numbers, so it sees neither a value tied to a select nor the multiplier contexts, and ``make test-top-dom-ed25519`` is the check for those.

``make test-seq-edwards`` measured the ladder on edwards25519 at 61,914 cycles for the 448 slots of a blinded scalar, 138.20 cycles a slot (slots of 138 cycles, and 149 for the first), with 930 dummy rows and a row in every cycle. The 17 products take 136 cycles of rows.

The same routine clears the cofactor of a secret job. ipk_proto loads h as two shares (0 and h) and calls the ladder with a bound of bitlen(h), which takes 642 cycles on edwards25519 (four slots).

Joint multiplication and compares
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``RtJointMulE`` negates A as (-x, y), forms the summands G and -A as (Y - X, Y + X, 2 d T) with Z = 1, and adds them into W = G + (-A) with ``ed_add_mixed``. W keeps its Z in z2. From the identity it doubles the accumulator for every bit of S and k from the top and adds G (pair 1), -A (pair 2) or W (pair 3) by a branch on the public pair, after copying the summand into x2, y2 and et2. G and -A take the mixed addition. The summands sit in r17 to r24 and r27, so gx, gy, qx and qy are overwritten.

``RtCompareE`` issues exactly two compares. Without flag 1 they are X with Rx Z and Y with Ry Z, and the signature holds when both give ``equal``. With flag 1 the routine makes the joint result extended, adds -R with the mixed addition, multiplies P - R by h on the ladder, and compares X with itself and then Y with Z. The signature holds when the first gives ``a_zero`` and the second ``equal``. The ladder runs in the public call on ``ScalarLadder`` and ``ScalarBit`` with h in bank 0 and 0 in bank 1, so ipk_proto loads h as a public value and passes bitlen(h) as the bound. ``RtIdentityE`` compares X with itself and Y with Z, and the point is the identity when the first gives ``a_zero`` and the second ``equal``.

``RtEulerE`` raises a_m and then d_m to (p - 3) / 2 with the 4-bit windows of ``ExponentHalfP`` and the table of the inversion, and multiplies each result by its base once more. It compares a^((p - 1) / 2) with one_p and d^((p - 1) / 2) with p - one_p, and the curve is accepted when both give ``equal``. The two exponentiations run one after the other, because two 16-entry tables do not fit in the register file.

.. csv-table:: Edwards routine lengths on edwards25519 (``make test-seq-edwards``)
   :header: "Routine", "Cycles", "Notes"
   :widths: 18, 10, 50

   "RtPointAddE", "108", "a = -1"
   "RtPointDblE", "91", "a = -1"
   "RtOnCurveE", "86", ""
   "RtIdentityE", "8", ""
   "RtCompareE", "31", "cofactorless"
   "RtCompareE", "794", "cofactored, h = 8"
   "RtJointMulE", "33,493", "random S and k, 253 bits"
   "RtLadderEdwards", "35,004", "253 slots (bound bitlen(n))"
   "RtLadderEdwards", "61,914", "448 slots of a blinded scalar"
   "RtEulerE", "14,728", "64 windows, two exponentiations"

The test runs every routine on the real register file, multiplier and ALU on edwards25519 and on the curve a = 2, d = -2 over primes p = 7 mod 8 of 127 and 300 bits (the Edwards form of y^2 = x^3 + x, with p + 1 points), whose p, n and h the test finds by a seeded search. Its expected values come from the affine Edwards addition law in BIGNUM arithmetic, and it checks edwards25519 itself against OpenSSL's X25519. The secret ladders run with the scalar in two Boolean shares, and two of them run on the real ``ipk_proto_scalar``, which blinds k and loads it as ipk_proto does. The test checks k P, the slot count of 448, equal control traces for different scalars, a multiplier row in every cycle of a secret call and the read-port rule above.

Compare results
---------------

``CMP`` writes no register. Its flags go to ipk_chk in issue order, and a call finishes only after the flags of its last compare are out. ipk_chk therefore sees a fixed sequence for each routine:

* RtOnCurveP issues one compare, and the point is on the curve when ``equal`` is set. A point at infinity also passes, so Z = 0 is checked separately.
* RtCompareX first compares Z with itself, and ``a_zero`` means the joint multiplication ended at infinity (SIG_INVALID). Then it compares X with r Z. For each j from 1 to the bound it compares r with p - j n and then X with (r + j n) Z. The signature is valid when Z is not zero and either the first ``equal`` is set, or for some j both ``less`` of the first compare and ``equal`` of the second are set.

For P-256 and P-224 the bound is 1, so RtCompareX issues four compares.

* RtCompareXA and RtCompareXB compare Z with itself and then x mod n with r, which is the sequence of RtCompareX with a bound of 0.
* RtOnCurveE issues one compare like RtOnCurveP, and RtIdentityE, RtCompareE and RtEulerE two each (see `Edwards curves`_).

Secret calls
------------

In a call with the secret flag set, ``mul_secret_o`` is high from the cycle after the call is accepted until ``done_o``, and the multiplier fills idle row slots with dummy rows. The scalar shares reach only the select of ``SEL`` and ``SWAP``. Branches and register addresses never depend on them. A ``pair``, ``rzero`` or ``rnonzero`` branch, or a window operand while the scalar mode is ``PublicPair``, raises a fault in a secret call.

Equal control is not enough for the ladders, because every register keeps its value until it is written again, and the Hamming distance of that change is what a power trace shows. A register that holds one input of a select and then takes the select's result flips no bits for one bit value and about half of its bits for the other. This holds for the destination of the select, for the ALU's work registers and for the data register of each register-file read port. The ladders therefore follow three rules:

- The destination of a select is cleared before the select, or, where the destination is reused, an ``LDI`` to a dead register clears the ALU's work register first (z2 in the binary slot).
- A read port never reads a select input in the instruction before the one that reads the select's result. The binary slot passes bz_d on port 0 in the product after the select of bx_i, so port 0 goes from bx_d to bz_d to bx_i.
- The prime slot selects y1 last, because the doubling starts with z1 (a = -3) or x1 on both ports, so neither port goes straight from the last select input to its result.
- The Edwards slot puts one product on other registers between each select and the first read of its result, and keeps the square of X + Y of the picked point away from the X + Y sums of L and D, which equal it for one bit value (see `Edwards ladder`_).

A port that reads the same select input twice, or the same register in two instructions, flips no bits whatever the bit value, which is harmless. ``make test-top-dom`` is the check for these rules.

Faults
------

The PC, every return-stack entry, the stack pointer, every loop counter and the call state (state, secret flag, bound, flags, scalar mode, chunk counts, field type) carry one even-parity bit each, written with the register and checked in every cycle, idle or not. Every fetched instruction is checked against its own parity bit. An illegal opcode, a nonzero reserved field, a lead bit on anything but ``MUL``, a return-stack overflow or underflow and the misuse of public bits in a secret call are faults too. A fault stops issue at once and holds ``fault_o`` until ``abort_i``. Only a chunk that was already offered to a unit stays offered until the unit takes it, because a request must not be withdrawn. Results already in the units still arrive, so ipk_proto zeroizes the units together with ``abort_i`` before it starts another call. ``abort_i`` drops an offered chunk, which is safe only with that zeroize.

Assembler
---------

``scripts/ucasm`` reads the sources in order, resolves labels across files, and writes the ROM table. ``make ucode`` regenerates the committed ROM, and ``make test-seq-ucode`` checks that the committed ROM equals a fresh assembly. A source line holds one instruction, an optional label and an optional comment after ``;``.

.. code-block:: text

   .equ    t0 r12                  ; register or constant name
   .routine RtMulN                 ; entry of a routine in seq_routine_e
   loop_top:
       mul.n   s0, s1, s2          ; .n selects the group order
       mul.l   t0, bz_d, bx_l      ; .l sets lead, .nl both
       mul     inv_acc, inv_acc, inv_tab+win
       jmp.pair 2, use_q           ; conditions: zero, nonzero, flag, noflag, binary, prime, pair
       setc    c0, bound-1
       scal    ladder              ; bit, ladder, pair, expp, expn, exph
       end

Unused ROM words hold an illegal opcode with correct parity, so a jump outside the program faults. The ROM has 1,024 words, of which the program uses 1,001.

Measured routine lengths
------------------------

``make test-seq-units`` runs the routines on the real register file, multiplier and ALU, checks every result against OpenSSL, and prints the cycles from call acceptance to ``done_o``. For P-256 it measured:

==================  ========  ==========================================
Routine             Cycles    Notes
==================  ========  ==========================================
RtMulP, RtMulN      23        one product
RtPointAdd          157       a = -3
RtPointDbl          131       a = -3
RtInvN              7,010     64 windows
RtVerifyScalars     7,061
RtJointMul          64,267    random u1 and u2
RtOnCurveP          95
RtCompareX          79
RtLadderPrime       132,654   448 slots of a blinded scalar, about 296 cycles a slot (``make test-secret``)
RtSignS             6,771     64 windows of n - 2 (``make test-secret``)
==================  ========  ==========================================

On B-233 RtLadderBinary takes 11,217 cycles for 233 slots (see `Binary ladder slot`_).

RtVerifyScalars, RtJointMul, RtOnCurveP and RtCompareX add up to about 71,500 cycles, which leaves about 8,500 cycles of the 80,000-cycle P-256 verification for staging, conversions, the result checks and DMA. The general-a formulas keep the published order, and ``make test-seq-units`` measures them at 265 (addition) and 274 (doubling) cycles on secp256k1.

Not built
---------

Binary inversion uses the windowed exponentiation, and an Itoh-Tsujii chain has not been written. The multiplier's plain mode (an unreduced digit times an element, with its carry word) has no instruction.

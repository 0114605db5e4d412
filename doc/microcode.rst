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
19:16   reserved   zero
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
25:16   imm        counter value (``SETC``) or scalar mode (``SCAL``)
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
====  ==============  ===========================================================

Counter 0 is the scalar index. Its value goes to ipk_proto with the scalar mode, and the share bits and public bits come back one cycle later. ipk_seq waits one cycle after ``SETC`` or ``LOOP`` on counter 0, or after ``SCAL``, before it issues an instruction that uses them. In a call with the secret flag set, a ``pair`` branch or a window-indexed ``MUL`` on the pair mode raises a fault.

Scalar access modes:

====  ============  ============================================================
Code  Mode          ipk_proto answers with
====  ============  ============================================================
0     ScalarBit     the two shares of scalar bit i
1     ScalarLadder  the shares of bit i XOR bit i+1, formed share by share
2     PublicPair    public bits {u2_i, u1_i} of the joint multiplication
3     ExponentP     bits 4i+3 to 4i of p - 2
4     ExponentN     bits 4i+3 to 4i of n - 2
====  ============  ============================================================

Operands and timing
-------------------

A unit instruction takes c issue cycles, one for each 256-bit chunk, where c is ceil(w/4) for the word count w of its modulus (``words_p`` for the field, ``words_n`` for the group order). In each cycle ipk_seq reads chunk j of ``a`` on register-file read port 0 and chunk j of ``b`` on port 1, and one cycle later passes both chunks to the unit with ``last`` set on chunk c - 1. Results come back through ``mul_rsp`` and ``alu_rsp`` and are written through register-file write ports 0 and 1. The busy bit of a register is cleared in the cycle after its last chunk is written, so a dependent ALU instruction issues three cycles after its producer.

Montgomery products accept operands below R = 2^(64w) whose product is below the modulus times R, and return canonical values. This is what lets a plain digest be multiplied by a value in Montgomery form.

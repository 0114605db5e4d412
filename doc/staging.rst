Staging and dispatch
====================

Each core has one staging RAM, a 256 x 64 single-port macro behind
``ipk_ram_1p``, split into two banks of 128 words. Bank 0 is words 0 to 127
and bank 1 is words 128 to 255. While the core runs the job in one bank,
ipk_sched fills the other with the next job's header, curve table and
operands. When the core finishes it leaves the result in the result area of
its bank, ipk_sched reads it out and writes it through ipk_dma, and then
releases the bank. The core clears a released bank before it hands it back.

The core's own accesses (reading the staged job, writing its result, clearing a
bank) have priority on the single port. The scheduler's writes and reads
therefore use valid/ready and can be held off for any number of cycles.

Bank layout
-----------

Every job uses the same fixed layout, so a core never computes a staging
address from data. Addresses are word addresses inside a bank, and the
localparams are in ipk_pkg.

.. csv-table:: Bank layout
   :header: "Words", "Localparam", "Contents"
   :widths: 12, 20, 50

   "0", "StageJobAddr", "Job word (stage_job_word_t)"
   "1", "StageSizeAddr", "Size word (stage_size_word_t)"
   "2 to 3", "", "Zero"
   "4 to 59", "StageCurveAddr", "Curve table, 56 words at most"
   "60 to 104", "StageOperandAddr", "Operand block, 45 words at most, 54 for EDDSA_VERIFY (see `Fit`_)"
   "105 to 122", "StageResultAddr", "Result block, 18 words at most"
   "123 to 127", "", "Zero"

The curve table has the memory format of the interface specification (header
word, then p or nothing, a, b, Gx, Gy, n and h, with d in place of b on a
twisted Edwards curve). For a ROM curve ipk_sched
builds the same table from the curve ROM items, so a core sees a ROM curve and
a loaded one alike. A core can still take the derived constants of a ROM curve
(Montgomery constants, R^2 mod p and mod n) straight from the curve ROM by
curve ID, and it derives them at set-up for a loaded curve.

The operand area holds the operand block exactly as it sits in memory, and the
core writes the result area exactly as the result block must appear in memory.
ipk_sched copies both without looking at the words.

.. csv-table:: Job word, word 0
   :header: "Bits", "Field", "Contents"
   :widths: 10, 16, 50

   "7:0", "op", "OPCODE of the descriptor"
   "15:8", "curve", "CURVE of the descriptor"
   "23:16", "flags", "Flag byte of the descriptor (KEY_IN_SLOT, USAGE_SIGN, USAGE_ECDH, COFACTORED)"
   "28:24", "slot", "SLOT of the descriptor"
   "31:29", "spare_lo", "Zero"
   "35:32", "context_id", "Context of the ring"
   "47:36", "spare_hi", "Zero"
   "63:48", "digest_bits", "DIGEST_BITS of the descriptor"

.. csv-table:: Size word, word 1
   :header: "Bits", "Field", "Contents"
   :widths: 10, 16, 50

   "7:0", "key_generation", "GEN of the named slot at dispatch, zero if no slot is used"
   "11:8", "words_p", "wp of the curve"
   "15:12", "words_n", "wn of the curve"
   "19:16", "digest_words", "ceil(DIGEST_BITS / 64), zero outside sign and verify"
   "63:20", "spare", "Zero"

Fit
~~~

The largest ECDSA job is a verification on a loaded nine-word prime curve. Its
table is 2 + 5 x 9 + 9 = 56 words and its operands are a nine-word digest, r,
s, Qx and Qy, 45 words, so with the four header words it uses 105 of the 128
words and has no result. The largest result is 18 words (a nine-word signature
or point).

An EdDSA verification on a loaded nine-word Edwards curve has the same 56-word
table and k, S, Rx, Ry, Ax and Ay as operands, 2 x 9 + 4 x 9 = 54 words. That
is more than the operand area holds, but the job has no result, so its block
runs on from word 60 to word 113, across the result area, and the bank has
words 114 to 127 to spare. ipk_sched stages it as it stages any block, word
after word from StageOperandAddr. The core reads Ay of a nine-word curve from
words 105 to 113 and writes no result over them. Every other combination of operation and curve is
smaller in each area.

.. csv-table:: Largest use of each area (wp = wn = wd = 9)
   :header: "Operation", "Operand words", "Result words"
   :widths: 16, 12, 12

   "ECDSA_SIGN", "18", "18"
   "ECDSA_VERIFY", "45", "0"
   "ECDH", "27", "9"
   "KEY_GEN", "0", "18"
   "KEY_LOAD", "9", "18"
   "POINT_MUL", "27", "18"
   "EDDSA_VERIFY", "54", "0"

A private key that sits in a key slot is never staged. The core reads it from
ipk_keys. A private scalar from memory (sign, ECDH, key load or point
multiplication) is staged, and the clear after release removes it.

Handshake
---------

The interface between ipk_sched and one core has these channels. Every
channel with a struct uses valid/ready, and a transfer happens on a cycle with
both high.

.. csv-table:: Scheduler to core interface
   :header: "Channel", "Direction", "Type", "Use"
   :widths: 16, 14, 18, 50

   "stage_wr", "sched to core", "stage_wr_t", "Write one word of a bank"
   "stage_rd_req", "sched to core", "stage_rd_req_t", "Read one word of a bank"
   "stage_rd_data", "core to sched", "stage_rd_data_t", "Read data, valid only, one cycle after the request transfer"
   "bank_free", "core to sched", "logic [1:0]", "Level, bank cleared and holding no job"
   "dispatch", "sched to core", "dispatch_cmd_t", "Run the job staged in a bank"
   "kill", "sched to core", "dispatch_kill_t", "End the job of a bank with the given status"
   "done", "core to sched", "core_done_t", "Job of a bank finished, status final"
   "release", "sched to core", "logic (bank)", "Bank no longer needed, clear it"
   "busy", "core to sched", "logic", "Level, a job is running"

stage_rd_data has no ready, so ipk_sched issues a read request only when it can
take the word one cycle later.

A bank goes through these states. The scheduler and the core each track them
from the handshakes, and no other signal is needed.

.. csv-table:: Bank states
   :header: "State", "Entered by", "Bank owned by"
   :widths: 12, 40, 16

   "FREE", "reset clear or release clear finished, bank_free high", "nobody"
   "STAGING", "first stage_wr to a free bank", "scheduler"
   "QUEUED", "dispatch transfer", "core"
   "RUNNING", "core starts the job", "core"
   "DONE", "done transfer", "scheduler"
   "CLEARING", "release transfer", "core"

A normal job goes through them in order:

#. ipk_sched picks a bank with bank_free high and writes the job word, the
   curve table and the operands with stage_wr. When the job is dispatched it
   writes the size word, which carries the slot's GEN at dispatch, and then
   sends dispatch with the bank. bank_free for that bank falls with the
   dispatch transfer.
#. The core accepts dispatch while it has no job queued. If it is idle it
   starts at once. Otherwise it starts when the done of its running job has
   been transferred, which is within a few cycles of the previous job's end.
   busy is high from the start until the done transfer.
#. The core reads the job word and the size word, sets up the curve, copies the
   operands into its register file and runs the operation. It writes its
   result into the result area and then presents done with the status and the
   number of result words. The status is final from this point.
#. ipk_sched reads the result words with stage_rd_req, writes them through the
   DMA and, after every write response, writes the completion record. It may
   send release as soon as it has read the last result word. For any status
   other than OK it sends release right after done.
#. The core clears all 128 words of the released bank, in cycles its own job
   does not use the port, and raises bank_free.

After reset each core clears both banks before it raises bank_free, because
RAM contents are not reset.

Kill and discard
~~~~~~~~~~~~~~~~

ipk_sched sends kill for a QUEUED or RUNNING bank when the job must end early:
ABORTED for a ring abort, KEY_POLICY for a zeroize that cleared the job's slot.
The core stops the job, clears its register file, scalar register and
multiplier state, and presents done with the kill's status and zero result
words. A kill for a bank whose done is already presented is ignored, and the
done keeps the core's own status, so a job whose status was final keeps it.

A bank that is STAGING when its job ends before dispatch (an abort, a ring
reset or ring error, a failed curve table or operand read, or KEY_POLICY from
the slot rules or a zeroize) is released without a dispatch, and the core
clears it.
For a ring reset or ring error, ipk_sched kills running jobs in the same way and
then writes no completion record for them.

A scheduler write that the core holds off stays up and unchanged until it is
taken, with one exception. When the job being staged is aborted or discarded,
ipk_sched withdraws its held write at once, because that bank will only be
released and cleared. The stage unit's assertions accept the withdrawal and
then check that the bank is neither written nor dispatched before its release,
so a write dropped from a job that goes on is still caught.

Port priority
~~~~~~~~~~~~~

Each cycle the single port serves one access, in this order: the core's job
reads and result writes, the core's clear of a released bank, a scheduler
read, a scheduler write. The core reads its whole job at the start and writes
its result at the end, so during the long middle part of a job the scheduler
has the port every cycle. A staging of 105 words therefore costs about 105
cycles while the other bank's job runs. This is worked out from the port order
and no test measures it.

Verification
------------

``make test-regs`` compares the bank layout and the job and size word tables
above with the localparams and structs of ``ipk_pkg``. ``make test-sched``
checks the staged bank at every dispatch: the job word against the
descriptor, the size word, and the curve table word by word against memory or
against its own copy of the curve ROM. ``make test-core-p256`` checks that the
bank is released and cleared after every job, and ``make test-top-abort`` and
``make test-top-fault`` read the staging banks after an abort or a fault and
find them cleared. All of them run in ``make test``, and all passed in the
clean-clone CI run that the README reports.

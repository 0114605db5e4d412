Entropy service (ipk_rng)
=========================

ipk_rng takes 32-bit words from the entropy port and serves 64-bit random words
to the four cores. Two source words make one random word, the first one in
bits 31:0. Random words wait in a queue of eight, and each core has one holding
register that the queue refills round-robin. A core takes its word with a
plain valid/ready handshake, and each word goes to exactly one core.

ipk_rng does no arithmetic on the words. Each core draws its nonce k, its key
d and the mask beta by rejection sampling in ipk_proto: it takes as many words
as the group order has, clears the bits at and above bitlen(n), and draws again
until the candidate lies in [1, n - 1]. The blinding factor, the masks and the
fresh bits of the blinded scalar's masked arithmetic, lambda and the
dummy-operand seed are also built in the core from these words. We keep this in the core because
the core already holds n and its compare logic, and the wait for another
candidate depends only on entropy words.

Ports
-----

.. csv-table:: Ports
   :header: "Port", "Dir", "Width", "Description"
   :widths: 18, 5, 10, 50

   "ent_valid_i", "in", "1", "Source word valid"
   "ent_ready_o", "out", "1", "Word accepted, low during reset"
   "ent_data_i", "in", "32", "Source word"
   "ent_health_fail_i", "in", "1", "Health test failure, level"
   "rng_valid_o", "out", "[4]", "A random word is ready for the core"
   "rng_ready_i", "in", "[4]", "The core takes the word"
   "rng_o", "out", "rng_rsp_t [4]", "The core's random word"
   "entropy_fail_o", "out", "1", "Failure state, to every core and to STATUS.ENT_FAIL"

Normal operation
----------------

``ent_ready_o`` is high while there is room, that is unless the queue is full
and a first half is already waiting. A core's ``rng_valid_o`` is high while its
holding register is full, and it never depends on ``rng_ready_i``. In every
cycle one word can move from the queue into the empty register of the next
core in round-robin order. With all four cores taking words as fast as they
can, the cores get equal shares to within one word.

Health failure
--------------

While ``ent_health_fail_i`` is high, every source word is accepted and
dropped, and the queue, the waiting half word and all four holding registers
are cleared. ``entropy_fail_o`` is high from the first cycle of the flag. After
the flag falls it stays high until the queue is full again (eight random words,
that is 16 source words accepted after the fall), and no core is served until
then. A running secret job sees ``entropy_fail_o`` and ends with ENTROPY_FAIL.
A failure of one cycle has the same effect as a long one.

``entropy_fail_o`` is the OR of the flag and the registered failure state, so
it shows the flag even during reset, as STATUS.ENT_FAIL requires. After a
reset with the flag low the queue is empty but the failure state is clear, and
cores simply wait for words.

Reset
-----

Reset empties the queue and the holding registers. ``ent_ready_o`` and every
``rng_valid_o`` are low while ``rst_ni`` is low, and the port accepts words
from the second cycle after reset.

Verification
------------

``make test-rng`` (dv/rng) feeds numbered source words with random gaps and keeps its
own model of the pairs formed since the last discard. Every word a core
receives must be a live pair, no pair may be served twice, and each core must
receive its pairs in source order. The failure state is checked in every cycle
against the model's refill count of 16 source words. The test measures fairness
with four cores always ready over 2,000 cycles, fills the buffer to check that
the entropy port stalls, runs 60 health failures of 1 to 40 cycles under random
traffic, and resets in mid-traffic with the source and the cores active in the
first cycle after reset. Last comes a reset with the flag high before, during
and after it and the source valid throughout. The failure state must show the
flag during reset, the port must stay closed in the first cycle after reset and
drain from the second, and the state must clear after the refill. CI runs ``make test-rng`` in ``make test``, and it
passed in the clean-clone CI run that the README reports. No formal proof
covers ipk_rng.

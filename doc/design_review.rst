Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the cycle and area budgets. Every fault below was
shown with a failing case, and the design in doc/interface.rst and the unit
documents carries the fix. Rows 1 to 10 come from the review of the first plan,
rows 11 to 15 from the review of the randomization, key and curve rules
that followed it, and rows 16 to 18 from the review of the twisted Edwards
curves added after release 1.0.

The column "Covered by" names the tests or runs that cover each row, and each
test it names is a make target. "Last result" gives the outcome of those tests
on release 1.0. Tests of ``make test`` ran in the clean-clone CI run of
caa944b, where ``make COVERAGE=1 test`` ended with 98 passed, 0 failed and 3
listed KNOWN. A test that runs only in ``make signoff`` is marked so, with its
result in the run of ``make signoff`` on e9e50a5 (49 passed, 0 failed), and the
synthesis rows give the figures of ``make synth`` on e9e50a5. The RTL of both
trees is that of the release, apart from one comment line. A test that fails
is listed with its reason in dv/known_issues.txt.

.. csv-table:: Findings
   :header: "Row", "Failing case", "Severity", "Fix", "Covered by", "Last result"
   :widths: 4, 36, 8, 36, 28, 24

   "1", "Binary reduction took the digits as independent. On B-233, x^232 times x^232 folds digit 3 to x^305 + x^231, x^305 lands in digit 1 after digit 1 was already taken, and the product comes out as x^305 + x^231 instead of x^231 + x^146 + x^72. Nearly every B-233 product was wrong.", "high", "Digits are extracted in the accumulate stage. A table built at curve set-up lists the earlier digit rows each digit waits for, and the row sequencer holds it. Product latency becomes a function of the curve.", "test-mul-binary, with x^232 times x^232 on B-233 and random products on several binary curves. test-top-kp-thesis runs the thesis's key 0x2cc on B-233.", "Both passed in make test."
   "2", "A verification with the joint sum at infinity was accepted. On P-256 with Q = G, e = 1, r = n - 1, s = 1 the sum is (0 : Y : 0), and both the projective curve check and the compare X = r Z read 0 = 0. Any r = -e/d mod n passed.", "high", "Z = 0 after the joint multiplication gives SIG_INVALID before the compare.", "The P-256 half is covered by test-core-p256 (both constructions) and the P-256 case of test-top-sum-infinity. The B-233 half is in test-top-sum-infinity and test-core-verify-b233. test-model checks the model's prediction for both constructions against OpenSSL.", "All four passed in make test."
   "3", "The projective compare tried only r and r + n. On cofactor-4 curves (sect233k1, secp128r2) about half of the valid OpenSSL signatures have x(R) = r + 2n or r + 3n and were rejected.", "high", "When the field bound is below 5n, X is compared with (r + j n) Z for every j with r + j n below the bound, in a public loop. Otherwise x is made affine and reduced mod n. P-256 keeps the projective compare.", "test-core-loaded verifies OpenSSL signatures on loaded secp128r2 with x(R) at least 2 n. test-top-verify-cofactor adds loaded sect233k1 and c2pnb208w1. Binary verification makes x affine and reduces it mod n, which is exact for every cofactor.", "test-core-loaded passed in make test. test-top-verify-cofactor runs in make signoff and passed there."
   "4", "Blinding with t n (t random) gave wrong results for points outside the order-n subgroup. On B-233 with Q = Q1 + T and T of order two, (k + t n) Q differed from k Q for half the draws with status OK, and the order-two point (0, sqrt(b)) made y-recovery invert zero.", "high", "Blind with t h n and run bitlen(h n) + 64 rw slots. Reject x = 0 on binary curves with POINT_INVALID. Subgroup membership is not checked, and the interface says so.", "test-secret and test-top-kp-cofactor run point multiplications and ECDH on B-233 and B-283 points with an order-two component against OpenSSL. test-core-ladder-slots counts the slots of the blinded ladder.", "All three passed in make test."
   "5", "Zeroize and the reset sweep raced with slot use. A key loaded just after reset was overwritten by the sweep still running. A zeroize in the middle of a nine-word slot read let the core release d'Q with OK. A signing job staged behind a long job ran after a zeroize had completed.", "high", "No slot is granted or written during a sweep, and key jobs wait. Slot reads are checked against the slot's generation count at the end of the read. A zeroize ends every dispatched job holding a cleared slot with KEY_POLICY.", "test-keys covers the unit rules: a zeroize during a slot read, no grant during the reset sweep, and a key access in the first cycles after reset. test-sched and test-sched-units end a running signature whose slot is zeroized with KEY_POLICY. At the top level: test-top-key-sweep and test-top-reset.", "test-keys, test-sched, test-sched-units and test-top-reset passed in make test. test-top-key-sweep runs in make signoff and passed there."
   "6", "Parts of a result could leave before the status was final. A nine-word signature with r inside the window and s outside wrote r and then failed with BOUNDS, and the same with SLVERR on the second burst or an abort between bursts. A failed key generation left a valid key. A failed completion write broke the one-record-per-descriptor rule.", "medium", "Every range is checked at descriptor check. Results are written only when the status is final and OK. An abort during the result write lets it finish with OK. A bus error in the result write gives BUS_ERROR with the area undefined. A slot becomes valid only after its writer's checks pass. A failed completion write puts the ring into its error state with an interrupt.", "test-sched and test-sched-units cover the range check before any access, SLVERR on an operand read and on a result write, a failing completion write, an abort during a result write, and failed writers wiping their slot. At the top level: test-top-result-order and test-top-bounds-bus.", "All four passed in make test."
   "7", "Ring 0 with KEY_GEN to slot 5 and then ECDSA_SIGN with slot 5 staged the sign job while the key generation ran, and signed with an empty or stale key.", "medium", "A slot is PENDING from the dispatch of its writer until its commit, and readers wait in the scheduler until the writer's completion record is written. The interface states the order.", "test-sched and test-sched-units run KEY_GEN and then signing on one slot against their core model, and readers behind a KEY_GEN whose write of Q succeeds and then fails, with a monitor that no reader of a slot is dispatched before its writer's entry is retired. formal-sched proves that no reader is dispatched while a writer of its slot holds its reservation. At the top level: test-top-keygen-sign, and test-top-key-writer-window with a KEY_GEN whose write of Q fails after its commit and an ECDH or a signing job of its slot staged behind it or fetched from another ring, or a second writer of the slot, which must also wait for the first writer's completion record (formal-sched proves that no second writer is dispatched while the first holds its reservation).", "test-sched, test-sched-units, formal-sched and test-top-keygen-sign pass. test-top-key-writer-window passes: every reader waits until the writer's completion record is written and then ends KEY_POLICY, or runs with the new key in the controls, and every second writer reserves the slot only after that record and leaves its own key in the slot."
   "8", "The B-233 slot could not meet 48 cycles. Six products fill all 48 row cycles, each feeds the next slot through the swap, and the planned chain took 53 to 55 cycles.", "high (target)", "Software-pipelined slot. The ladder addition is symmetric, so the cross products need no swap, and only the doubling input is a masked select. The next slot's b Z^4 product issues in the current slot, and each product's digit holes are filled by rows of the other. The microcode marks the two products on the loop chain as lead products, and the row arbiter serves a lead product's rows first.", "test-seq-b233-slot measures 47.98 cycles a slot in the loop (slots of 43 to 48) with a multiplier row in every cycle. Its check of the whole routine (11,217 cycles against 11,184) fails.", "Failed in make test, listed KNOWN in dv/known_issues.txt."
   "9", "The 576-bit squarer with three folds in series needs at least 47 logic levels with the register-file read, which may not close at 12.5 ns at the slow corner.", "medium", "Shift controls are decoded into registers at curve set-up. The squarer is synthesized early and split into two stages at one squaring a cycle if it misses timing.", "make synth-ipk_core, which times the core with the register-file read at 12.5 ns before placement at the slow corner. The squarer is built as two pipeline stages, and the quotient by f(x) is formed from the operand's upper half with no fold waiting for another.", "make synth-ipk_core (outside CI) on e9e50a5 gives a worst setup slack of +0.672 ns with no failing endpoint, and the ALU, squarer included, has no endpoint within 4 ns of failing."
   "10", "Area was undercounted. The register file's multiplexers add about 85,000 cells, the squarer is about 80,000 cells, and a core is about 270,000 cells, 1.1 million for four.", "medium", "Budget restated. Register writes use clock-gate wrappers, and layout runs unit by unit or at reduced sizes.", "make synth-ipk_core and make synth-ipk_top.", "make synth-ipk_core (outside CI) on e9e50a5 gives 1,153,363 cells a core, 425,812 of them ABC buffers, against the restated budget of about 270,000, a missed target listed in dv/known_issues.txt. make synth-ipk_top gives 125,505 cells for the top level without its cores."
   "11", "A 64-bit blinding factor left 48 to 76 top bits of a fixed key unblinded on B-233, P-224 and B-283, because h n is close to a power of two and t h n has long runs of equal bits.", "high", "The blinding factor has rw = ceil(wn / 2) + 1 words, and the ladder runs bitlen(h n) + 64 rw slots.", "The blinding length is in the specification and in ipk_proto_scalar (test-proto-scalar). test-top-ladder-length sees one job time for scalars with long runs of leading zeros and full-length ones, and test-core-ladder-slots counts the slots. test-top-dom runs the difference-of-means test.", "test-proto-scalar, test-core-ladder-slots and test-top-dom (best key candidate 64.8% on B-233) passed in make test. test-top-ladder-length runs in make signoff and passed there."
   "12", "A key slot written on a loaded curve could be used with another run-time table (different b, a point of small order) to learn d mod q for small q.", "high", "Slots bind to ROM curves only. KEY_GEN and KEY_LOAD on a loaded curve, and any use of a slot with a loaded curve, end with KEY_POLICY. Secret jobs on loaded curves take their scalar from memory.", "ipk_sched ends every job that names a key slot on a loaded curve with KEY_POLICY at the descriptor check (test-sched and test-sched-units). At the top level: test-top-key-policy.", "All three passed in make test."
   "13", "Signing multiplied the unmasked long-term key d by the public r, which gives a first-order target for every signature.", "high", "Signing draws a nonzero mask beta and computes s = (beta k)^-1 (beta e + r (beta d)) mod n.", "test-secret checks the signing routines against OpenSSL, and test-core-sign-mask watches the multiplier operands of every core during signing.", "Both passed in make test."
   "14", "A key load from context 2 naming a slot owned by context 1 made the slot pending and then wiped it or took it over.", "high", "The owner is checked before the slot becomes pending. Another context's valid or pending slot gives KEY_POLICY and the slot is left unchanged.", "ipk_keys refuses another context's reservation and leaves the slot unchanged (test-keys). In test-sched and test-sched-units a KEY_LOAD from another context on an owned slot ends with KEY_POLICY. At the top level: test-top-key-policy.", "All four passed in make test."
   "15", "Binary polynomials outside the three-fold rule (x^233 + x^159 + 1) were rejected with CURVE_INVALID, although the requirements include every trinomial and pentanomial.", "medium", "Such polynomials run in carry-less Montgomery mode (FieldBinaryMont) with squarings on the multiplier.", "test-setup sets up x^233 + x^159 + 1 in carry-less Montgomery mode, and test-core-loaded-ops-b233 runs point multiplication on it. test-top-loaded-curves runs it through the whole block.", "test-setup and test-core-loaded-ops-b233 passed in make test. test-top-loaded-curves runs in make signoff and passed there."
   "16", "ECDH on edwards25519 with a slot key and a peer of small order. Q = (0, p - 1) has order 2 and lies on the curve, so it was accepted, and the ladder gave (d mod 2) Q, so the status (POINT_INVALID or OK) told d mod 2, and an order-8 peer told d mod 8 through the released y. A mixed peer Q1 + T gave a result that differs from X25519, which returns s Q1 for its clamped s.", "high", "KEY_GEN, KEY_LOAD and ECDH on an Edwards curve multiply their public input point by h first and then run the ladder on d, so the public key is h d G and the shared secret h d Q. A peer with h Q at the identity ends POINT_INVALID before d is used. Software loads d = s / h for an RFC 7748 or RFC 8032 scalar s.", "test-top-edwards-ecdh runs peers of order 1, 2, 4 and 8 (POINT_INVALID, also with a slot key) and mixed peers Q1 + T against OpenSSL's X25519 through u = (1 + y) / (1 - y), and test-top-edwards-keys loads s / 8 of OpenSSL Ed25519 keys against OpenSSL's public keys. test-core-secret-ed25519 runs the same cases in one core.", "All three passed in make test."
   "17", "Ed448 verification on a loaded edwards448 table with R' = r B + (0, -1), and S and k formed from R'. The cofactorless check S G - k A = R' gives SIG_INVALID, while OpenSSL's Ed448 verification compares modulo torsion and accepts.", "medium", "EDDSA_VERIFY has the COFACTORED flag: the joint result minus R, multiplied by h with public doublings, must be the identity. The cofactorless check stays for Ed25519, as OpenSSL checks it.", "test-top-edwards-eddsa verifies OpenSSL Ed25519 signatures on edwards25519 and OpenSSL Ed448 signatures on a loaded edwards448 table, honest, tampered, with S at n and with torsion on R and A, each against OpenSSL's verdict for its curve; test-top-edwards-eddsa-full (make signoff) takes four Ed448 keys. test-core-verify-ed25519 runs both equations in one core.", "test-top-edwards-eddsa and test-core-verify-ed25519 passed in make test. test-top-edwards-eddsa-full runs in make signoff and passed there."
   "18", "The first Edwards plan ran bitlen(h n) + 64 slots with a 64-bit t, the rule before release 1.0. On edwards25519 t h n then stays below 2^256 only in its low 192 bits, so the top 61 bits of a slot key would enter every ladder scalar unblinded.", "medium", "Every curve form uses t of rw = ceil(max(wp, wn) / 2) + 1 words and bitlen(h n) + 64 rw slots, 448 on edwards25519.", "test-top-const-time-ed25519-short and test-top-trace-hash-ed25519-short in make test, and the 72-scalar timing and 64-scalar hash runs under make signoff, check that every scalar takes the same cycles and control trace. test-top-edwards-cycles measures the point multiplication, test-top-dom-ed25519 runs the difference-of-means test, and test-proto-scalar checks the slot count against the interface.", "All of them passed in make test, and the 72-scalar and 64-scalar runs passed in make signoff."

Two budgets hold with no margin and are watched. Two interleaved prime products
sustain one product every eight cycles only with their reduction rows on
alternating cycles (test-mul-throughput, passed in make test), and a
verification on a loaded nine-word prime curve uses 105 of the 128 words of a
staging bank (doc/staging.rst).

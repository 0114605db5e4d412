# Ilfracombe-PKA

Ilfracombe-PKA is an elliptic-curve public-key engine in SystemVerilog for
ECDSA, ECDH and key generation on prime and binary curves of 128 to 576 bits,
and for ECDH, key generation and EdDSA verification on twisted Edwards curves
over prime fields of the same sizes.
Software places 64-byte job descriptors in sixteen rings in memory, and four
identical scalar-multiplication cores run the jobs. The block has one clock
(80 MHz target on IHP SG13G2) and one active-low reset.

This tree is release 1.0 (feb8b1b) with twisted Edwards curves added, and
it is not a release (see State of this tree below).

```
              AXI4-Lite 32-bit                AXI4 64-bit manager
                    |                                  ^
               +----v-----+    +-----------+     +-----+-----+
   irq_o <-----| ipk_host |--->| ipk_sched |<--->|  ipk_dma  |
               +----+-----+    +--+-----+--+     +-----------+
                    |             |     |
               +----v-----+       |     |        +-----------+
               | ipk_keys |<------+     +------->| ipk_rng   |<--- entropy port
               +----+-----+       |              +-----+-----+
                    |      staging, dispatch           |
                    |             |                    |
        +-----------v-------------v--------------------v--------+
        |  ipk_core x 4                                          |
        |  ipk_proto -- ipk_seq (microcode ROM) -- ipk_chk       |
        |      |            |                                    |
        |  staging RAM   ipk_rf (32 x 576 bits) -- ipk_mul       |
        |                                     \--- ipk_alu       |
        +--------------------------------------------------------+
```

The specification of everything seen at the ports and registers is
`doc/interface.rst`, and software uses `include/ipk_regs.h`. The unit
documents are in `doc/`: multiplier, ALU and register file, microcode,
core, staging, scheduler, host, DMA, key slots, entropy and the formal proofs.
The design review of the architecture is `doc/design_review.rst` and the test
plan is `doc/testplan.rst`.

## Features

Each feature is checked against OpenSSL by the make targets named with it.
Some of these run only in `make signoff`, as the table under Building and
testing gives.

- ECDSA verification on the four ROM curves (P-256, P-224, B-233, B-283) and
  on loaded prime and binary curves, end to end through the register port,
  the rings, the DMA and the cores (`make test-top-verify`,
  `make test-top-verify-ranges`, `make test-top-sum-infinity`,
  `make test-top-verify-cofactor`, `make test-core-loaded`).
- Point multiplication, ECDH, key generation, key load and ECDSA signing on
  the four ROM curves (`make test-top-kp`, `make test-top-sign`,
  `make test-top-ecdh`, `make test-top-keygen-sign`, `make test-top-keyload`,
  `make test-core-secret-p256` and its P-224, B-233 and B-283 siblings), and
  every operation on loaded curves from 2 to 9 words
  (`make test-top-loaded-curves`, `make test-core-loaded-ops-small` and its
  siblings), including a binary polynomial outside the fast reduction path in
  carry-less Montgomery mode, fields that need more words than the group
  order, and the affine signature compare of large-cofactor curves.
- The secret-scalar countermeasures: the ladder runs bitlen(h n) + 64 rw
  slots on k + t h n with a fresh t of rw = ceil(max(wp, wn) / 2) + 1 words, starts
  from randomized projective coordinates, forms t h n under a random offset
  and k + t h n directly in two Boolean shares from two shares of k, which
  are masked as k leaves the staging RAM, the key port or, for key
  generation's d and signing's nonce, the register file (where the sampler
  leaves those two in the clear, see the known issues),
  swaps by a masked select on data, and keeps the multiplier busy with
  dummy rows. Signing computes s = (beta k)^-1 (beta e + r (beta d)).
- Twisted Edwards curves a x^2 + y^2 = 1 + d x^2 y^2: edwards25519 in the
  curve ROM (ID 0x05) and loaded tables of 2 to 9 words (FIELD 2), in extended
  coordinates with the complete formulas of Hisil, Wong, Carter and Dawson.
  Point multiplication, ECDH, key generation and key load run on the ladder
  with every countermeasure of the other forms, and ECDH, key generation and
  key load clear the cofactor first. KEY_LOAD of s / 8 gives OpenSSL's Ed25519
  and X25519 public keys, ECDH gives OpenSSL's X25519 secret through
  u = (1 + y) / (1 - y), and peers of order 2, 4 and 8 end POINT_INVALID
  (`make test-top-edwards-kp`, `-ecdh`, `-keys`, `make test-core-secret-ed25519`).
  EDDSA_VERIFY checks OpenSSL's Ed25519 signatures (cofactorless) and Ed448
  signatures on a loaded edwards448 table (cofactored) with OpenSSL's verdict,
  torsion on R and A included (`make test-top-edwards-eddsa`,
  `make test-core-verify-ed25519`). Loaded Edwards curves with a = 2 and the
  table rules are checked by `make test-top-edwards-loaded`,
  `make test-top-edwards-rules` and `make test-setup`.
- Curve set-up of loaded tables, with every constant derived in hardware and
  CURVE_INVALID for a table outside the acceptance rules (`make test-setup`).
- Ring arbitration, descriptor checks, context windows, staging, completion
  records, aborts, ring errors, interrupts and parity faults (`make test-sched`,
  `make test-host-regs`, `make test-top-abort`, `make test-top-fault`).
- Key slots with ownership rules, generation counts and the RAM sweep, and
  the entropy intake with health-failure handling (`make test-top-key-policy`,
  `make test-top-key-sweep`, `make test-top-entropy-fail`). The reference
  model predicts the status of every job at a zeroize, whatever its state.
- Dispatch that never waits on another core: a staged job whose core is ready
  is dispatched within 10 cycles, 12 for a key writer (`make test-sched`,
  `make test-top-dispatch-idle`, `make formal-sched`).
- The redraw of a signature whose r or s is zero, with the nonce predicted
  from the entropy words. A digest of -r d mod n gives s = 0
  (`make test-top-sign-redraw`), and a loaded curve whose generator is
  k^-1 (0, sqrt(b)) for the first nonce k gives r = 0
  (`make test-top-sign-redraw-r`).

Every secret-scalar job of one operation and curve takes the same core time
(`make test-top-const-time-p256-short` and `-b233-short` in `make test`, four
jobs at a time on the four cores, with 8 scalars an operation on P-256 and on
B-233), and `make signoff` runs 72 an operation on every ROM curve and
passes. Key generation and signing draw new keys and nonces in each batch.
The control-trace hash of each core covers the ports of its units and of the
scalar register, and every register of the sequencer, the fault checker and
the job controller, scalar register included, except those that hold data
(shares, exponents, masks and offsets). It is equal across 64 scalars on three
points on B-233 (`make test-top-trace-hash-b233`), and `make signoff` runs 64
on every ROM curve and passes. On edwards25519 the timing test covers point
multiplication, ECDH, key generation and key load, with a part of order 8
added to one of the three points (`make test-top-const-time-ed25519-short` in
`make test`, 72 an operation in `make signoff`), and the hash runs over 8 and
64 scalars (`make test-top-trace-hash-ed25519-short` and `-ed25519`). All of
these pass. The difference-of-means test finds no key candidate at 85% or
more (best 64.8%, on B-233, `make test-top-dom`, and 58.7% on edwards25519,
`make test-top-dom-ed25519`), and it finds the planted leak of a copy of the design
(`make test-top-dom-planted`). A SymbiYosys proof by induction on a two-copy
miter of the whole core, job controller included, shows that no secret
reaches a control, address, write-enable or select signal of a kP, ECDH, key
generation, key load or signing job on a two-word curve, and the planted leak
fails it as an induction-step counterexample (`make formal-keyind`,
`make formal-keyind-planted`). The proof holds some staged and derived values
equal in the two copies by assumption, and `doc/formal.rst` lists each with
its reason. `make formal` also proves the sweep and generation rules
of the key slots, the interrupt and pointer rules of the register block, the
AXI4-Lite port rules, the read side of the bus manager (its write side and
read order to a bounded depth) and the dispatcher's ownership, bound, ring
order and records. Each of these properties is also a concurrent assertion in
the RTL.

Coverage is collected in CI. The clean-clone run of 0295a32 gave lines 1287
of 1301 and branches 1462 of 1490 in `make COVERAGE=1 test coverage`, and
every one of the 186 cover points is met, the Edwards ones
included (each operation, each new acceptance rule's failure and both
verification equations).

## State of this tree

Release 1.0 had every feature of the requirements' first list. This tree adds
twisted Edwards curves, the first item of their later work, and changes the
release in three more ways: a key reader, and a second writer of the same
slot, now wait until the writer has written its completion record, every RTL and testbench source is formatted
with Verible (`make lint` checks it), and a core netlist is simulated at a
reduced size. It is not a release, because layout does not yet finish for
every unit of a core. `dv/known_issues.txt` lists no data corruption and no
hang that a test has found. It gives every missed target with its best figure and the make target
that measured it, and every limit of a built feature. In short:

- Every B-233 ladder slot meets 48 cycles, but the whole ladder routine, with
  its entry and exit, takes 33 cycles more than 48 a slot
  (`make test-seq-b233-slot` fails).
- A core has about 2.7 times the planned cells, ABC buffers left out
  (`make synth-ipk_core`).
- Layout (`make pnr`) passes for all seven of its blocks, the four units of
  `ipk_top` among them now that their ports no longer crowd the die edges.
  Of the six parts of core units that `make pnr-core` lays out at reduced
  size, five pass and the job controller's curve set-up misses setup, and the
  multiplier's row and the rest of `ipk_mul` and `ipk_proto` have no layout
  (see Measured results).
- A core netlist is simulated only at three words instead of nine, on one
  loaded two-word curve (`make netlist-core-test`), and a top-level netlist
  runs jobs only at one core and four rings, with the core's RTL
  (`make netlist-test`).
- Several long tests run only in `make signoff` (see Building and testing).
- The reset release is timed on an estimated reset tree only
  (`make reset-timing`), because no layout holds the top level and its cores.
- Registers outside the cores (the DMA read path and the key store's answer
  register) hold a word of a secret scalar or slot key for the cycles it passes
  through them (`make test-top-key-watch` fails), and the register file holds
  a signing nonce or a generated key in the clear until the zeroize. The
  scalar register of the ladder holds the scalar in two shares.
- The affine signature compare of curves with p of 5 n or more is tested on one
  curve that the test builds in OpenSSL, because no built-in curve has such a
  cofactor.
- The key-independence proof runs on two-word loaded curves with some values
  held equal by assumption, and its reach check covers a secret job up to the
  start of its curve set-up. The proof of the bus manager's write side and read
  order is bounded.

### Runs on this tree

The RTL of this tree is that of a517ef8 with three more assertions (two in
`ipk_sched_ring` and one in `ipk_proto_ctrl`). On it:

- `make signoff` ran all 58 of its targets with `JOBS=4` on 1bdbea0 (the RTL
  of a517ef8 and this tree's top-level tests) in 74 minutes of wall time,
  beside a layout and the netlist checks, and all 58 passed.
- `make synth-ipk_core`, `make synth-ipk_top`, `make reset-timing`,
  `make netlist-x`, `make netlist-x-reduced`, `make netlist-test`,
  `make netlist-core-x` and `make netlist-core-test` passed on a517ef8.
- `make pnr-ipk_host` and `make pnr-ipk_sched` passed on a517ef8. The other
  five blocks were not laid out again, because their units did not change
  (Measured results).

### Runs on release 1.0

The long runs of release 1.0 were made on e9e50a5. The released tree differs from it in
tests, documents and one comment line of `ipk_proto_ctrl`, and in no RTL
statement. On e9e50a5:

- `make -j2 synth` completed (figures in Measured results and
  `syn/README.rst`).
- `make signoff` ran all 49 of its targets with `JOBS=3` in 63 minutes of wall
  time and 177 CPU-minutes, beside the layout runs, and all 49 passed.
- `make netlist-x`, `make netlist-x-reduced` and `make netlist-test` passed.
- `make pnr` ran every block. `pnr-ipk_rng`, `pnr-ipk_chk` and
  `pnr-ipk_seq` passed. `pnr-ipk_keys` stopped in global routing, and the
  runs of `ipk_host`, `ipk_dma` and `ipk_sched` were stopped in detailed
  routing after 2 hours 15 minutes (see Measured results).

The clean-clone `.ci/run` of caa944b passed every stage (see Building and
testing). The released tree differs from it in documents and in one testbench
helper that two key-slot tests share (`dv/top/slot_watch.h`), whose two tests
give the same counts as in that run's tree.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| P-256 verification throughput, two contexts, four cores busy | 80,000 cycles per job and core | 69,539 cycles per job and core | `make test-top-verify-cycles` |
| P-256 verification span, first descriptor read to completion response, including the wait behind the core's previous job | | up to 140,344 cycles | `make test-top-verify-cycles` |
| P-256 verification in one core, typical signature, dispatch to done | | 69,074 cycles | `make test-core-p256` |
| P-256 verification in one core, 255 additions | 80,000 cycles including DMA | 74,060 cycles | `make test-core-worst` |
| P-224 verification in one core | | 61,586 cycles | `make test-core-p224` |
| Point multiplication in one core, blinded ladder, every scalar | same cycle count for every scalar | P-256 148,816, P-224 138,080, B-233 25,746, B-283 57,159 cycles | `make test-core-secret-p256` (and the P-224, B-233, B-283 tests) |
| Difference-of-means test, best key candidate | below 85% correctness | P-256 59.3%, P-224 61.0%, B-233 64.8%, B-283 57.6% | `make test-top-dom` |
| Difference-of-means test on edwards25519, best key candidate | below 85% correctness | 58.7% | `make test-top-dom-ed25519` |
| edwards25519 point multiplication, alone in the block | same cycle count for every scalar and point | 72,708 cycles in the core, 72,846 to 72,976 from descriptor read to completion response; 72,708 or 72,709 in the core over 72 scalars, four at a time, by place in the batch | `make test-top-edwards-cycles`, `make test-top-const-time-ed25519-kp` |
| edwards25519 EdDSA verification of OpenSSL Ed25519 signatures, alone in the block | | cofactorless 32,867 to 33,751 cycles in the core, 33,007 to 33,876 from descriptor read to completion response; cofactored 33,639 to 34,523 and 33,768 to 34,671 (four signatures) | `make test-top-edwards-cycles` |
| Four-word prime product issue interval | 8 cycles | 8.0 cycles | `make test-mul-throughput` |
| Lone product latency, P-256 and B-233 | about 22 and 14 cycles | 20 and 14 cycles | `make test-mul-latency` |
| B-233 ladder slot | 48 cycles, multiplier busy every cycle | 47.98 cycles a slot in the loop (slots of 43 to 48), multiplier busy every cycle. The whole routine takes 11,217 cycles for 233 slots (48.14 a slot) against the test's limit of 11,184 (miss) | `make test-seq-b233-slot` |
| One core, pre-placement timing at 12.5 ns, slow corner | no failing path | worst setup slack +1.116 ns, no failing endpoint, on the RTL of this tree (a517ef8); +0.672 ns on release 1.0 | `make synth-ipk_core` |
| One core, cells | about 270,000 | 1,152,678, of them 424,710 ABC buffers, on a517ef8 (miss; 1,153,363 on release 1.0) | `make synth-ipk_core` |
| Top level without cores, synthesis and pre-placement timing at 12.5 ns | | 126,217 cells, worst setup slack +3.713 ns, buffered by `repair_design` as in the core's run (a517ef8) | `make synth-ipk_top` |
| Reset release of `ipk_top` and four cores, recovery and removal at the slow and fast corners on an estimated reset tree at 12.5 ns | no negative slack | worst recovery slack +0.293 ns at the slow corner (core and top level of a517ef8, 135,326 clear and set pins), removal +3.552 ns at the fast corner; an estimate with an ideal clock and a tree built by the script | `make reset-timing` |
| Coverage over the suite | 90% of lines and of branches, every cover point | lines 1287 of 1301, branches 1462 of 1490, 186 of 186 cover points (0295a32) | `make COVERAGE=1 test coverage` |
| Synthesized top level at one core and four rings, with the core's RTL, one P-256 verification and one B-233 point multiplication | passes one top-level test | 737 checks passed, 0 failed, 95,893 cycles (a517ef8) | `make netlist-test` |
| Synthesized top level started from X, every handshake output and `irq_o` known after reset | known | known in all 1,200 cycles, at four cores and 16 rings and at one core and four rings (a517ef8) | `make netlist-x`, `make netlist-x-reduced` |
| Synthesized core at three words started from X, 14 control outputs known after reset | known | known in all 1,200 cycles, on the RTL of feb8b1b (682,482 cells), of 17aabf7 (684,804 cells), of e6d9b8e (681,347 cells) and of a517ef8, this tree's (682,051 cells) | `make netlist-core-x` |
| Synthesized core at three words, one secp128r1 point multiplication and the verification of an OpenSSL signature and of the same with s + 1 | one secret job and one verification on a two-word loaded curve, against the reference | 19 checks passed, 0 failed, 114,688 cycles (a517ef8; 115,540 on e6d9b8e) | `make netlist-core-test` |
| Entropy intake (`ipk_rng`) laid out at 12.5 ns | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | 5,014 cells, 76,840 um2 of cells, 0 unrouted nets, 0 DRC violations, setup +4.783 / +5.680 ns, hold +0.248 / +0.087 ns (slow / fast) | `make pnr-ipk_rng` |
| Check unit (`ipk_chk`) laid out at 12.5 ns | as above | 921 cells, 12,284 um2 of cells, 0 unrouted nets, 0 DRC violations, setup +6.393 / +8.151 ns, hold +0.236 / +0.104 ns | `make pnr-ipk_chk` |
| Key store (`ipk_keys`) laid out at 12.5 ns | as above | 14,399 cells, 325,756 um2 of cells, 0 unrouted nets, 0 DRC violations, setup +0.397 / +4.967 ns, hold +0.086 / +0.056 ns | `make pnr-ipk_keys` |
| Host interface (`ipk_host`) laid out at 12.5 ns | as above | 24,013 cells, 336,871 um2 of cells, 0 unrouted nets, 0 DRC violations, setup +1.474 / +5.298 ns, hold +0.173 / +0.089 ns (a517ef8) | `make pnr-ipk_host` |
| Bus manager (`ipk_dma`) laid out at 12.5 ns | as above | 40,592 cells, 711,943 um2 of cells, 0 unrouted nets, 0 DRC violations, setup +0.631 / +4.017 ns, hold +0.189 / +0.012 ns | `make pnr-ipk_dma` |
| Scheduler (`ipk_sched`) at two cores and four rings, laid out at 12.5 ns | as above | 41,481 cells, 464,675 um2 of cells, 0 unrouted nets, 0 DRC violations, setup +0.868 / +4.286 ns, hold +0.312 / +0.082 ns (a517ef8) | `make pnr-ipk_sched` |
| Sequencer (`ipk_seq`, one core's) laid out at 12.5 ns | as above | 12,325 cells, 113,732 um2 of cells, 0 unrouted nets, 0 DRC violations, setup +2.356 / +4.720 ns, hold +0.360 / +0.091 ns | `make pnr-ipk_seq` |

`make synth-ipk_core` synthesizes one core and times it before placement (see
`syn/README.rst`, which also lists the cells of every unit).
`make synth-ipk_top` times the top level with the cores as boxes. Both runs
time the paths from the reset synchronizer through logic to data pins and
ports, with recovery and removal off, and `make reset-timing` times the
release itself at every clear and set pin of the top level and of four cores
on a reset tree that its script builds and buffers (see `syn/README.rst`,
Reset release). The figures above come from runs on a517ef8, whose RTL is
that of this tree except for assertions, which are not synthesized.

`make pnr` lays out the design unit by unit, each unit as its own top with its
own ports, through the stock flow to detailed routing and the final report at
the slow and fast corners (see `syn/README.rst`). The blocks are the top-level
units and the two core units that fit, `ipk_seq` and `ipk_chk`. All are laid
out whole except `ipk_sched`, which is laid out at a reduced size of two cores
and four rings. All seven pass: `ipk_keys`, `ipk_dma` and `ipk_seq` on
1ce24a6, `ipk_host` and `ipk_sched` on a517ef8, and `ipk_rng` and
`ipk_chk` on 973ac68 (the table above), each with its own `make pnr-<block>`
run and not in one `make pnr`. The units of these blocks in those trees are
those of this tree, except for assertions (which are not synthesized):
`ipk_sched_ring` on a517ef8 lacks two of this tree's, and `ipk_rng` on
973ac68 has one that this tree qualifies.

The four units of `ipk_top` had failed in routing before, because their
thousands of ports (4,736 port bits on `ipk_host`) pulled the logic into a
band along the die edges at the placement's density target, where global
routing filled Metal2 and left Metal4 and Metal5 nearly empty, and on
`ipk_keys` the IO placer had put 674 ports below the key slot RAM, which global
routing cannot cross. They now have their ports on Metal4 and Metal5, a lower
density target, fewer Metal2 and Metal3 tracks for global routing and their
RAMs in a row along the bottom edge with no ports there, and the hold
uncertainty is 0.10 ns instead of the setup figure. `ipk_keys` also repairs
hold to 0.2 ns instead of 0.05 ns, because its RAM's hold time of 0.26 ns left
it 0.076 ns short at the fast corner with the smaller margin. `syn/README.rst`
(Layout) gives the figures of every run.

The other core units (`ipk_mul`, `ipk_rf`, `ipk_alu` and `ipk_proto`) are
each past 40,000 cells, and `make pnr-core` lays out parts of them at a
reduced size that keeps their long paths: the register file with 32 entries of
two words, the ALU at two words, and the multiplier's accumulator and output
stage and the job controller's scalar register and curve set-up at three
words (see `syn/README.rst`, Core units at reduced size). Their first runs had
not finished routing, because they kept the platform's density and layer
settings, and the scalar register's binary word index drove all its bank words
through a twelve-level buffer tree. With the port layers, routing capacities
and lower density of the top-level units, and the word select held one-hot,
five parts pass, each in its own `make pnr-<block>` run:

| Part, tree | Cells, area of cells | Setup slack, slow / fast | Hold slack, slow / fast |
| --- | --- | --- | --- |
| `ipk_rf_reduced`, d34c2d7 | 41,905, 569,694 um2 | +3.941 / +7.240 ns | +0.175 / +0.237 ns |
| `ipk_alu_reduced`, d34c2d7 | 37,065, 364,620 um2 | +0.972 / +5.468 ns | +0.233 / +0.090 ns |
| `ipk_mul_acc_reduced`, d34c2d7 | 60,307, 658,644 um2 | +0.080 / +5.705 ns | +0.153 / +0.102 ns |
| `ipk_mul_out_reduced`, e6d9b8e | 16,874, 170,584 um2 | +0.340 / +3.924 ns | +0.208 / +0.089 ns |
| `ipk_proto_scalar_reduced`, e6d9b8e | 60,662, 749,456 um2 | +0.013 / +5.875 ns | +0.355 / +0.089 ns |

Every net of these is routed with no DRC violation, and the units in those
trees are those of this tree. The curve set-up (`ipk_proto_setup_reduced`)
misses. On e6d9b8e it routed with no violation but failed setup by 4.459 ns,
on a path from the header through its decode and the derivation to the
register-file write port. The set-up now takes the derivation's mode from a
register, which also moved the core's worst pre-placement slack from +0.569
to +1.075 ns, but the second run stopped in global routing with congestion
after timing repair left -0.816 ns on the derivation's own word step. The
multiplier's row (about 213,600 cells at any word count) and the rest of
`ipk_mul` and `ipk_proto` have no layout at any size.

The synthesized netlist is simulated at a reduced size. `make netlist-test`
runs the top level at one core and four rings (`ipk_top_reduced`), as gates
with the core's RTL in its box, through one P-256 verification and one B-233
point multiplication under the top-level harness, and passes. `make netlist-x`
starts the full-size top (four cores as idle boxes) from X in Icarus, and
`make netlist-x-reduced` does the same at one core. The core's own netlist is
simulated at three words instead of nine (see `syn/README.rst`, Core netlist).
`make netlist-core-x` starts it from X in Icarus, and every control output is
known in the 1,200 cycles after reset. `make netlist-core-test` runs a point
multiplication by a secret scalar and two signature verifications (an OpenSSL
signature and the same with s + 1) on loaded secp128r1 under the core
testbench in Verilator, against OpenSSL's results, and passes.

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang and SymbiYosys,
and OpenSSL's libcrypto (Debian package `libssl-dev`) for the testbenches.

```
make lint      # Verilator -Wall and slang on every build in rtl/*.f
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests, the long sweeps at reduced size
make COVERAGE=1 test coverage  # the tests with line, branch and cover-point counters, then the report
make formal    # SymbiYosys proofs (FORMAL_TARGETS)
make mutants   # the RTL mutants of dv/mutants.tsv against their tests
make signoff   # the long tests and sweeps at full size (outside CI)
make synth     # OpenROAD flow synthesis and OpenSTA timing (outside CI)
make pnr       # OpenROAD flow layout, unit by unit (outside CI)
make netlist-test  # the synthesized top level at one core under the top-level harness (outside CI)
make pnr-core  # the core units at reduced size, one after another (outside CI)
make netlist-core-x netlist-core-test  # the synthesized core at three words (outside CI)
```

`JOBS` sets the parallelism of each of them (the number of cores by default).
CI runs `.ci/run` on a clean clone. It installs the packages and runs `make
lint elab`. Then `make COVERAGE=1 test` runs every test once with the
coverage counters, while `make formal mutant-proofs` runs beside it, and
`make coverage` reports the figures of that run. The mutant rows
(`make COVERAGE=1 mutant-rows`) come last, so that ccache already holds the
tree's objects when the mutant copies are built. Every stage gets `JOBS` from
`nproc` and the memory. `make test` and `make signoff` each end with a line
"N passed, N failed". A test that fails on the current design is reported as
KNOWN, and does not fail the run, only when `dv/known_issues.txt` lists it
with the names of the checks that fail in it, its log ends with its "N passed,
N failed" line and no other check fails. Any other failing check, a test that
did not build and a missing or cut-off log are reported as FAIL.

CI must finish in about half an hour on eight cores and well within two hours
on two. Three things keep the builds short. The code that a Verilator model
runs only once (constructors and initial values) is compiled without
optimization. The top-level model took 1,092 CPU-seconds to build before, and
about 700 in a build by hand with two jobs (30 for Verilator, 671 for the
C++). The unit models, whose runs take seconds, are compiled at `-O1`. The
top-level and core models stay at `-O2`, because the top-level model runs 21%
slower at `-O1` (`test-top-verify-cycles` took 128 against 106 CPU-seconds).
Last, Verilator keeps one C++ file per part of the design (`--build-jobs`
instead of `-j`, and `--output-groups 0` for ipk_top). The three core-level
models then share their objects through ccache (121 CPU-seconds for the
first, 13 and 15 for the other two), and a mutant copy recompiles only the
files that its fault changes. For row 36 that is 31% of the C++ of ipk_top,
and the whole row took 218 CPU-seconds with the counters, where the rebuild of
ipk_top alone took about 17 CPU-minutes before. The tests that do not fit CI
run in `make signoff`:

| Test | In make test | In make signoff |
| --- | --- | --- |
| `test-top-trace-hash-b233` | 64 scalars | |
| `test-top-trace-hash-p256` | 8 scalars (`-short`) | 64 scalars |
| `test-top-trace-hash-p224`, `-b283` | | 64 scalars |
| `test-top-const-time-p256` | 8 scalars an operation (`-short`) | 72 an operation, one target each |
| `test-top-const-time-b233` | 8 scalars an operation (`-short`) | 72 an operation, one target each |
| `test-top-const-time-p224`, `-b283` | | 72 an operation, one target each |
| `test-top-trace-hash-ed25519` | 8 scalars (`-short`) | 64 scalars |
| `test-top-const-time-ed25519` | 8 scalars an operation (`-short`) | 72 an operation, one target each |
| `test-top-dom` | all four ROM curves | |
| `test-top-dom-ed25519` | edwards25519 | |
| `test-top-dom-planted` | | P-256 on the planted copy |
| `test-top-curve-switch`, `-keyload`, `-ladder-length`, `-key-sweep`, `-curve-change`, `-fault-proto`, `-fault-secret`, `-loaded-wide`, `-loaded-wide-nine` | | in full |
| `test-top-loaded-curves`, `-kp`, `-sign`, `-ecdh`, `-sign-order-words`, `-verify-cofactor`, `-sign-redraw`, `-cover-words` | | in full |
| `test-top-random-mix` | 16 jobs | 48 jobs (`test-top-random-mix-full`) |
| `test-top-binary-full-words` | degrees 128 to 256 | degrees 320 to 576 (`test-top-binary-full-words-wide`) |
| `test-core-loaded-ops-chunks9-kp` | in full | |
| `test-core-loaded-ops-chunks9-ecdh`, `-sign`, `-verify`, `-binary`, `-compare`, `-mont` | | in full |
| `test-core-loaded-ops-p521`, `-b571` | | in full |
| `formal-keyind-reach`, `formal-keyind-planted` | | in full |

The test plan (`doc/testplan.rst`, Where the tests run) gives the simulated
cycles of each and the last result of the moved ones.

A clean-clone run of `.ci/run` on 0295a32, whose RTL and tests are those of
this tree, with an empty HOME, passed every stage in 40 minutes of wall time
on the eight-core machine, with no other run beside it. `make lint` and `make
elab` took under a minute, `make COVERAGE=1 test` 24 minutes (125 passed, 0
failed, 2 listed KNOWN: `test-seq-b233-slot` and `test-top-key-watch`), `make
coverage` under a minute (lines 1287 of 1301, branches 1462 of 1490, 186 of
186 cover points) and the mutant rows 15 minutes, while `make formal
mutant-proofs` ended after 8 minutes beside the tests. The CPU time of that
run was not measured. The run of bc8e5bf, with three tests fewer, took 38
minutes and 223 CPU-minutes (215 user, 8 system), and at that CPU time a
two-core machine would need nearly two hours, which is listed in
`dv/known_issues.txt`. The run of e15682e on an earlier machine
took 161 CPU-minutes for 117 tests. The earlier run of release 1.0 on caa944b, on an
otherwise idle machine, passed every stage in 27 minutes (1,603 s) of wall time
and 143 CPU-minutes.

`make mutants` runs the equivalence proofs of `make mutant-proofs` and then
every row of the mutant table `dv/mutants.tsv`, a one-line RTL fault each,
against the tests that the row names. It prints the counts of rows killed,
survived, proved, waived and gone, and fails on a survivor that is not proved,
waived or listed as a known issue. The last run of the whole table, in the
clean-clone CI run of 0295a32 (`make mutant-proofs` and
`make COVERAGE=1 mutant-rows`), gave 37 killed, 0 survived, 7 proved
equivalent (rows 5, 10, 15, 22, 32, 40 and 43), 0 waived and 1 gone (row 11, whose fault row 37 carries to the
line that now makes the decision). See
`doc/testplan.rst` for the rows and `doc/formal.rst` for the proofs.

## Known issues

`dv/known_issues.txt` is the one list of failing tests, missed targets,
features not built yet (none in this release) and limits of built features, a
line and a reason each.

## Folders

| Folder | Contents |
| --- | --- |
| rtl/ | RTL, one `.f` file list per shipped build (`rtl/ipk_top.f` is the block) |
| dv/ | testbenches, reference model, known issues, mutant table |
| doc/ | specification and unit documents (reStructuredText) |
| include/ | register header |
| ucode/ | microcode sources, assembled by `scripts/ucasm` into `rtl/core/ipk_ucode_rom.sv` |
| scripts/ | microcode assembler, curve ROM generator, test summary, mutant runner |
| syn/ | synthesis and layout: flow config, SDC, power grid, STA and sign-off scripts, report |
| formal/ | SymbiYosys proofs: the unit properties, the key-independence miter and the mutant equivalence proofs |

`rtl/ipk_common.f` builds `ipk_common`, which only ties the shared cells
together for lint. `ipk_fifo` is a first-word-fall-through FIFO whose
`count_o` is its occupancy and whose `push_ready_o` is low only when it is
full, `ipk_ram_1p` gives its read data after the edge that takes the read, and
`ipk_reset_sync` releases on the second rising edge after `rst_ni` rises.

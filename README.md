# Ilfracombe-PKA

Ilfracombe-PKA is an elliptic-curve public-key engine in SystemVerilog for
ECDSA, ECDH and key generation on prime and binary curves of 128 to 576 bits.
Software places 64-byte job descriptors in sixteen rings in memory, and four
identical scalar-multiplication cores run the jobs. The block has one clock
(80 MHz target on IHP SG13G2) and one active-low reset.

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
core, staging, scheduler, host, DMA, key slots and entropy. The design review
of the architecture is `doc/design_review.rst` and the test plan is
`doc/testplan.rst`.

## Status

What runs today, checked against OpenSSL:

- ECDSA verification on P-256 and P-224, end to end through the register
  port, the rings, the DMA and the cores (`make test-top-verify`), with
  range, point and sum-at-infinity checks in the core.
- Ring arbitration, descriptor checks, context windows, staging, completion
  records, aborts, ring errors and interrupts (`ipk_sched`, `ipk_host` unit
  tests, `make test-top-abort`, `make test-top-irq`).
- The dual-field multiplier for prime, binary (fast path and carry-less
  Montgomery) and mod-n products of 2 to 9 words, and the ALU with the
  binary squarer, masked select and swap.
- Microcode for the complete prime formulas, Fermat inversion, the joint
  multiplication, the prime and binary Montgomery ladders and binary
  y-recovery, run on the real units in the sequencer testbench.
- Key slots with ownership rules, generation counts and the RAM sweep, and
  the entropy intake with health-failure handling, at unit level.

Not built yet: signing, ECDH, key generation, key load and point
multiplication in the core, binary-curve and loaded-curve jobs in the core,
the secret-scalar countermeasures around the ladders (blinding, randomized
coordinates, masked signing), the formal proof of key-independent control,
coverage, synthesis and layout. Jobs asking for an operation that is not built
end with BAD_DESCRIPTOR and write nothing.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| P-256 verification throughput, two contexts, four cores busy | 80,000 cycles per job and core | 71,368 cycles per job and core | `make test-top-verify-cycles` |
| P-256 verification span, first descriptor read to completion response, including the wait behind the core's previous job | | 144,107 cycles | `make test-top-verify-cycles` |
| P-256 verification in one core, typical signature, dispatch to done | | 71,339 cycles | `make test-core-p256` |
| P-256 verification in one core, 255 additions | 80,000 cycles including DMA | 80,496 cycles (miss) | `make test-core-worst` |
| P-224 verification in one core | | 63,095 cycles | `make test-core-p224` |
| Four-word prime product issue interval | 8 cycles | 8.0 cycles | `make test-mul-throughput` |
| Lone product latency, P-256 and B-233 | about 22 and 14 cycles | 18 and 14 cycles | `make test-mul-latency` |
| B-233 ladder slot | 48 cycles, multiplier busy every cycle | 59.1 cycles (longest 68), multiplier busy every cycle | `make test-seq-b233-slot` |

Timing, area and layout have not been run.

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang, and OpenSSL's
libcrypto (Debian package `libssl-dev`) for the testbenches.

```
make lint      # Verilator -Wall and slang on every build in rtl/*.f
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # every unit and top-level test
make mutants   # the RTL mutants of dv/mutants.tsv against their tests
```

The test command used by CI is `make lint elab mutants test` (see
`.ci/run`). `make test` ends with a line "N passed, N failed". A test that
fails on the current design and is listed in `dv/known_issues.txt` is
reported as KNOWN and does not fail the run.

## Known issues

`dv/known_issues.txt` is the one list of failing tests, missed targets and
features not built yet, a line and a reason each.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | RTL, one `.f` file list per shipped build (`rtl/ipk_top.f` is the block) |
| dv/ | testbenches, reference model, known issues, mutant table |
| doc/ | specification and unit documents (reStructuredText) |
| include/ | register header |
| ucode/ | microcode sources, assembled by `scripts/ucasm` into `rtl/core/ipk_ucode_rom.sv` |
| scripts/ | microcode assembler, curve ROM generator, test summary, mutant runner |

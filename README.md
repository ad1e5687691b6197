# Hogchoker-BPU

Hogchoker-BPU is a branch prediction unit for a four-thread SMT RV64GC
core. It predicts one 32-byte fetch block per cycle with up to two
branches per block, keeps speculative history per thread and repairs it
exactly on every flush, and trains its tables when blocks retire. The RTL
is Verilog-2005, the testbench SystemVerilog with a C++ reference model,
and the target is ASAP7 at 333 MHz.

```
                 +---------+   s0 PC    +------------------+   s1 fast   +---------+
 flush/repair -->| hc_arb  |----------->| hc_btb  4x1024   |------------>|  s2/s3  |
                 | 4 PCs,  |<-----------| hc_tage bimodal  |  next PC    | hc_tage |
                 | credit  |  s1 bypass | hc_ras  16/thread|             +----+----+
                 +---------+            +------------------+                  | s3 block
                      ^                  ^ history  ^ writes                  v
                      |                  |          |               +------------------+
                 +----+----+        +----+----+  +--+-------+       | hc_ftq  64 shared|--> fetch target
                 | hc_regs |<-APB   | hc_ghr  |  | hc_upd   |<------| rings, checkpoint|<-- resolve
                 +---------+        | 1024b x4|  | records, | train | snapshot, cut    |<-- flush
                                    +---------+  | wbuf, LFSR|      +------------------+<-- retire
                                                 +----------+
```

## Features

This release predicts and trains with these parts, and every one runs at
the top level against the reference model:

- Round-robin thread arbiter with FTQ credit reserved at grant, eight
  entries reserved per thread, and a bypass so one thread can issue on
  consecutive cycles across taken BTB hits.
- 4,096-entry, 4-way BTB with thread ID, 12-bit partial tag and two slots
  per 32-byte window (offset, type, compressed flag, 20-bit target with a
  region delta).
- 8,192-entry bimodal base of two 2-bit counters per entry.
- Per-thread 1,024-bit circular history buffer and 16-bit path history,
  pushed in s1 and repaired from the block's checkpoint on every flush.
- Per-thread 16-entry return stacks with checkpointed pointer and top.
- 64-entry shared fetch-target queue with per-thread rings, storage split
  by reader, resolved bits and a cut per entry, flush records and
  protocol-error detection.
- Training at retire through a three-stage pipeline with the last eight
  writes per table as a bypass, a four-packet write buffer that never
  writes a row read in the same cycle, an LFSR victim choice and an
  initialization sweep.
- APB4 register block with enables, status and 64-bit counters.
- Four flush kinds: mispredict, replay, restart and not a branch.

Not yet built: the seven tagged TAGE tables, folded histories, the TAGE
override and useful-bit aging (see Known issues).

## Building and testing

The test command is

    make ci

which runs `make lint` (Verilator -Wall and slang on the default and the
macro build), `make elab` (Yosys elaboration with checks for latches,
loops and undriven or multiply driven nets), `make test` (the reference
model self-test, a replay check of the committed traces, the unit
testbenches of hc_ghr, hc_ftq and hc_upd, and the top-level tests),
`make coverage`, `make formal` (SymbiYosys) and `make mutants`. CI calls
it through `.ci/run` and takes about half an hour on eight cores.
`make synth` (synthesis and timing with the OpenROAD flow scripts in
`$FLOW_HOME`) runs outside CI.

Tools: Verilator 5.052, Yosys with slang, slang, SymbiYosys and eqy with
yices and bitwuzla, g++ and Python 3, all on the machine image. The
workload traces in `dv/tests/cases/traces` were built with
`gcc-riscv64-unknown-elf` and run on QEMU user mode (`qemu-riscv64`),
because Spike is not served here. `dv/scripts/build_traces.sh` rebuilds
them.

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Predicted blocks per cycle, four threads, no redirects | 1.00 | at least 0.95 (target 1) | `make test`, test `throughput` |
| Taken BTB hits whose next block issued in the next cycle | 1498 of 1498 | no bubble (target 1) | `make test`, test `zero_bubble` |
| Flushes followed by the thread's next grant two cycles later, one thread | 1039 of 1039 | within two cycles (target 4) | `make test`, test `repair_latency` |
| Same, four threads (the rest wait for the round robin, at most 5 cycles) | 835 of 1909 | | `make test`, test `four_thread_a` |
| Training packets dropped, four threads at full rate | 0 | | `make test`, test `throughput` |
| TAGE override cost | not built | 2 cycles | |
| Conditional MPKI against the immediate-update model | not built | at most 5% above (target 2) | |
| Four-thread MPKI increase over one thread | not built | at most 20% (target 3) | |

Return mispredictions over executed returns (`make test`, tests
`returns_on_<program>` and `returns_off_<program>`):

| Program | Returns | Stack on | Stack off |
|---|---|---|---|
| calls | 2,095 | 0.22 | 0.45 |
| fnptr | 721 | 0.25 | 0.57 |
| quicksort | 224 | 0.02 | 0.47 |
| ackermann | 1,173 | 0.77 | 0.66 |

Most ackermann return mispredictions are returns the BTB does not hold
(one window holds six branches and an entry keeps two), and the rest
come from recursion deeper than 16.

Synthesis at the slow corner, ideal clock and wires (`make synth`):

| Figure | Value |
|---|---|
| Standard cells | 106,733 |
| Macros | 76 (68 fakeregfile_128x64, 8 fakeregfile_64x64) |
| Area | 34,743 um² (13,769 standard cells, 20,974 macros) |
| Worst setup slack at 3.0 ns | +977 ps (training u2), total negative slack 0 |
| s1 to s0 loop | +1,567 ps |

These figures have no wire delay and an ideal clock, and the flow's
pre-placement buffering was added to the nets that Yosys leaves
unbuffered. They are not sign-off figures: `make pnr` does not exist yet.

## Verification

The reference model (`dv/model`) is a C++ transaction-level model written
from the specification. The SystemVerilog testbench (`dv/tb`) drives the
ports from a fetch-unit model and a backend model that walks per-thread
branch traces, fetches wrong paths from the program image, resolves out
of order, injects every flush kind and retires in order. Every grant,
fetch-target block and table write is compared with the model in cycle
order. Bound checkers (`dv/checkers`) hold the handshake, credit,
write-buffer and train-once invariants. The test list and the cover
points are in `doc/verification.rst`.

| Check | Result | Measured by |
|---|---|---|
| Top-level tests, bit-exact against the model | 50 passed | `make test` |
| Unit tests (hc_ghr, hc_ftq, hc_upd) and model self-test | 11, 11, 16 and 21 passed | `make test` |
| RTL line and branch coverage over the top-level tests | 570 of 570 lines, 274 of 274 branches, 27 cover points all hit | `make coverage` |
| Formal proofs (arbiter, write buffer, history repair, return-stack repair) | unbounded, k-induction | `make formal` |
| Formal proof of FTQ ordering and ownership | bounded, 12 cycles | `make formal` |
| Mutants (30 deliberate one-line faults) | 22 killed, 1 proved equivalent, 2 waived, 5 open | `make mutants` |

## Documents

- `doc/spec.rst`: the design, with the hashes, training rules and the
  tagged-table design of the next release.
- `doc/interface.rst`: ports, registers and the outcome wherever requests
  meet.
- `doc/verification.rst`: observation points, tests, coverage and proofs.
- `doc/design_review.rst`: review findings and the runs that cover them.
- `doc/traces.rst`, `doc/mutants.rst`.
- `sw/hc_bpu_regs.h`: the register header.

## Known issues

Each line is a missed target, a feature not yet built or a weakness that
a test, review or probe found, with its reason.

1. The seven tagged TAGE tables, the folded histories, the override and
   useful-bit aging are not built. Their design is fixed in
   `doc/spec.rst`, section Tagged tables. Until they are, targets 2 and
   3 and the two-cycle override cost are not measured, and `CTRL.TAGE_EN`
   and `CTRL.AGE_EN` have no effect.
2. `make pnr` and the gate-level check of the synthesized netlist from X
   in Icarus do not exist yet. The `make synth` figures have no wire delay
   and an ideal clock, so they are not sign-off figures.
3. A buffered write waits while the prediction in s0 reads the same row.
   One thread alone in a loop inside one window reads the same rows every
   cycle, so a write to them waits until the loop exits and packets
   behind it can be dropped (design review S9). This was found by review
   and has not been measured.
4. A BTB entry holds two branch slots per 32-byte window. Windows with
   more branches (in `calls` and `ackermann`) keep evicting each other's
   slots, which is most of the return mispredictions of ackermann.
5. Verilator simulates two-state, so the checkers' assertions against
   unknown values on the fetch-target payload and the APB read data
   cannot fire in the top-level tests.
6. Verilator places no coverage point on a continuous assignment, and its
   expression coverage crashes on this testbench, so the coverage figure
   counts procedural lines and branches only (`doc/verification.rst`,
   Coverage).
7. The unit testbenches of hc_ftq and hc_upd were written by the
   designers of those units, each with its own reference model written
   from the specification. The top-level testbench, the C++ model and the
   checkers were written without reading the RTL.
8. Two mutants are waived (M009 and M010), and five survivors (M002,
   M005, M006, M008 and M027) are believed equivalent but have no
   finished eqy proof. They are reported by `make mutants` without
   failing it. The reasons are in `doc/mutants.rst`.
9. The FTQ proof is bounded at 12 cycles and never fills the queue. The
   full queue and the ring wrap are checked in simulation only
   (`pool_full` and the bound ring checker).
10. The review findings S3 (a retire and a restart of one thread in one
    cycle) and S4 (a flush outside the block's kept range) have no
    directed test. The specification settles both.

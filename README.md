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
                 | 4 PCs,  |<-----------| hc_tage bimodal, |  next PC    | hc_tage |
                 | credit  |  s1 bypass | T1-T7 2048 each  |             +----+----+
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

Every part below runs at the top level against the reference model:

- Round-robin thread arbiter with FTQ credit reserved at grant, eight
  entries reserved per thread, and a bypass so one thread can issue on
  consecutive cycles across taken BTB hits.
- 4,096-entry, 4-way BTB with thread ID, 12-bit partial tag and two slots
  per 32-byte window (offset, type, compressed flag, 20-bit target with a
  region delta). A slot insertion keeps a loop that branches back within
  its own window.
- TAGE direction predictor: an 8,192-entry bimodal base of two 2-bit
  counters per entry and seven tagged tables of 2,048 entries (a 3-bit
  counter per slot, 2-bit useful counter, 12-bit tag, 2-bit thread ID)
  with history lengths 5, 11, 25, 57, 127, 285 and 640. Provider,
  alternate and a per-thread use-alternate-on-new counter decide in s2,
  and an override acts in s3 at a cost of two cycles of its thread.
- Per-thread 1,024-bit circular history buffer, 16-bit path history and
  21 folded histories (an index fold and two tag folds per table), updated
  in s1, restored by an override in s3 without a buffer read, and rebuilt
  from the buffer after every flush repair.
- Per-thread 16-entry return stacks with checkpointed pointer and top.
- 64-entry shared fetch-target queue with per-thread rings, storage split
  by reader, resolved bits and a cut per entry, flush records and
  protocol-error detection.
- Training at retire through a three-stage pipeline: counter and useful
  updates, allocation on a mispredict with an LFSR choice, the last eight
  writes per table as a bypass, a four-packet write buffer that never
  writes a row read in the same cycle and whose waits are bounded by an
  empty grant cycle, useful-bit aging that shares each tagged table's
  write port with the buffer through a priority bit, and an
  initialization sweep.
- APB4 register block with enables, status and 64-bit counters.
- Four flush kinds: mispredict, replay, restart and not a branch.

## Building and testing

The test command is

    make ci

which runs `make lint` (Verilator -Wall and slang on the default and the
macro build) and `make elab` (Yosys elaboration with checks for latches,
loops and undriven or multiply driven nets), then `make test` (the
reference model self-test, a replay check of the committed traces, the
unit testbenches of hc_ghr, hc_ftq, hc_upd and hc_upd_tage, and the
top-level tests) side by side with `make formal` (SymbiYosys), then
`make coverage` and `make mutants`. Every step uses one job per core
(`JOBS`, `MUTANT_JOBS`). CI calls it through `.ci/run`.
On a clean clone with an empty `HOME`, `.ci/run` took 28 minutes on
eight cores, and `make mutants` took 17 of those minutes. It has not been
timed on two cores. An earlier
run used about 190 CPU minutes in all, which is roughly 95 minutes on
two cores.
`make synth` (synthesis and timing with the OpenROAD flow scripts in
`$FLOW_HOME`), `make gates` (a reset test of the synthesized netlist in
Icarus) and `make pnr` (the gate-level test, then place and route of every
unit) run outside CI and take hours.

A test that fails and is listed in `dv/tests/known_failures.txt` is
reported as a known failure with its reason and does not fail the run.
Every listed test is also in Known issues below.

Tools: Verilator 5.052, Yosys with slang, slang, SymbiYosys with yices and
bitwuzla, g++ and Python 3, all on the machine image. The workload traces
in `dv/tests/cases/traces` were built with `gcc-riscv64-unknown-elf` and
run on QEMU user mode (`qemu-riscv64`), because Spike is not served here.
`dv/scripts/build_traces.sh` rebuilds them.

## Measured results

All figures below come from `make test` with the tagged tables on.

| Figure | Value | Target | Test |
|---|---|---|---|
| Predicted blocks per cycle, four threads, no redirects | 1.00 | at least 0.95 (target 1) | `throughput` |
| Same, four threads on one loop | 1.00 | at least 0.95 (target 1) | `throughput_hotloop` |
| Taken BTB hits whose next block issued in the next cycle | 1490 of 1490 | no bubble (target 1) | `zero_bubble` |
| Blocks killed per override | 1.999 (753 overrides) | 2 cycles (target 1) | `override_cost` |
| Overridden threads granted again in the override cycle | 752 of 753, the other held by FTQ credit | | `override_cost` |
| Flushes followed by the thread's next grant two cycles later, one thread | 1113 of 1113 | within two cycles (target 4) | `repair_latency` |
| Flush processing cycles in which another thread lost a grant | 0 | never (target 4) | `repair_others` |
| Conditional MPKI over the whole suite against the immediate-update model | 20.27 against 21.53 (ratio 0.94) | at most 5% above (target 2) | `mpki_suite` |
| Largest four-thread MPKI increase over one thread, judged traces | 0.4% (strsearch) | at most 20% (target 3) | `mpki_four_a` to `_c` |
| Longest wait of a table write for reads | 5 cycles | the specification's bound, 6 | `write_wait`, every test |
| Longest wait of a tagged write of the oldest packet while sweeps run | 11 cycles | the specification's bound, 12 | `sweep_wait` |
| Longest wait of an aging sweep row | 11 cycles | the specification's bound, 12 | `sweep_wait` |
| Longest aging sweep, 19 sweeps back to back | 1,041 cycles | the specification's bound, 12,288 | `sweep_wait` |
| Training packets dropped, four threads at full rate | 0 | | `throughput` |

Target 2 per trace. A trace is judged on its own when the reference run
mispredicts at least 2,000 times, because between seeds the ratio moves
by about 2% at that size and by over 10% at a few hundred (the method
is in `doc/verification.rst`). Every trace counts in the suite figure.
Each row comes from the test `mpki_<trace>` on its own seed.

| Trace | Design MPKI | Reference MPKI | Ratio | Judged |
|---|---|---|---|---|
| quicksort | 56.03 | 55.91 | 1.00 | yes |
| strsearch | 48.80 | 51.07 | 0.96 | yes |
| calls | 25.42 | 46.84 | 0.54 | yes |
| bstree | 39.48 | 39.09 | 1.01 | yes |
| heapsort | 26.90 | 26.83 | 1.00 | yes |
| editdist | 47.55 | 62.50 | 0.76 | yes |
| hashprobe | 43.59 | 41.41 | 1.053 | yes, missed |
| lzpack | 31.02 | 27.75 | 1.118 | yes, missed |
| ackermann | 27.06 | 25.45 | 1.063 | no (1,680) |
| fnptr | 18.28 | 18.09 | 1.01 | no (1,417) |
| interp | 3.23 | 2.98 | 1.08 | no (361) |

Return mispredictions over executed returns (tests
`returns_on_<program>` and `returns_off_<program>`):

| Program | Returns | Stack on | Stack off |
|---|---|---|---|
| calls | 2,095 | 0.22 | 0.45 |
| fnptr | 721 | 0.24 | 0.57 |
| quicksort | 224 | 0.03 | 0.49 |
| ackermann | 1,173 | 0.78 | 0.66 |

Most ackermann return mispredictions are returns the BTB does not hold.
The window at 0x10020 holds six branches and an entry keeps two, so the
return at 0x10030 and the jump at 0x1003c keep replacing each other. The
rest come from recursion deeper than 16.

Synthesis of the full-size design at the slow corner, ideal clock and
wires (`make synth`):

| Figure | Value |
|---|---|
| Standard cells | 245,333 (40,112 of them buffers added before timing) |
| Macros | 137 (124 fakeregfile_128x64, 13 fakeregfile_64x64) |
| Area | 67,676 um² (29,802 standard cells, 37,874 macros) |
| Worst setup slack at 3.0 ns | +990 ps (override restore into a return stack), total negative slack 0 |
| s1 to s0 loop | +1,523 ps |
| s1 TAGE hash to tagged RAM address | +2,018 ps |
| s2 TAGE compare and final block | +1,112 ps |
| s3 override restore of history, folds and return stack | +990 ps |
| s3 override into the arbiter PC | +1,192 ps |
| Flush refold | +1,345 ps |
| u2 tagged training | +1,168 ps |

These figures have no wire delay and an ideal clock, and the flow's
pre-placement buffering was added to the nets that Yosys leaves
unbuffered. They are not sign-off figures. The routed figures below come
from `make pnr`, which lays out one unit at a time. The table predates
this release's RTL changes (the shared tagged write port, the window-loop
insertion and the allocation exception), and their timing has not been
measured. A later synthesis with the same configuration, made for the
gate-level test from the RTL before those changes, gave 248,979 cells,
and the difference to the table was not looked into.
Synthesis took 39 minutes with three cores, most of it in ABC.

### Gate-level reset test

`make gates` simulates the netlist of `make synth` in Icarus with the
platform's ASAP7 cell models (`*RVT*.v` and `empty.v` from
`$FLOW_HOME/platforms/asap7/verilog/stdcell`) and the macro models of
`rtl/hc_bpu_macros.f`. Nothing is initialized, so every flop and every RAM
word starts unknown. The testbench (`dv/gates/tb_gates.v`) holds `rst_n`
low for ten cycles with every input at zero. From the first cycle after
reset it checks in every cycle that the control outputs `bpu_ready`,
`ft_valid`, `apb_pready` and `apb_pslverr` are known. It reads `ID`,
polls `STATUS` until the initialization sweep has ended, then restarts
thread 0 and expects its first fetch-target block at the restart PC with a
known payload.

| Phase | Result |
|---|---|
| Reset, `bpu_ready` high 3 cycles after `rst_n` | every control output known |
| `ID` read, sweep polled through `STATUS` | `ID` correct, sweep ended by cycle 1,037 |
| Restart of thread 0 | fails: `ft_valid` unknown from cycle 1,048 (Known issue 14) |

### Place and route

The top level synthesizes to about 250,000 cells, six times the 40,000
up to which a block is laid out whole, so `make pnr` lays out the units
one at a time. Every unit is built from one
configuration, `syn/pnr.mk` with the unit named by `HC_UNIT`, and one SDC,
`syn/pnr.sdc`. The SDC has the 3,000 ps clock and on every other port a
maximum delay of 600 ps and a minimum of 50 ps, in and out, counted from
the clock at one of the unit's own flops. A unit's `rst_n` is the
synchronized reset, so it gets recovery and removal checks like any other
input. Two units pass 40,000 cells at full size and are laid out smaller:

| Unit | Full size | Cells at full size | Laid out at |
|---|---|---|---|
| hc_ghr | 1,024-bit history per thread, lengths up to 640 | 103,231 | 256-bit history, lengths 5, 11, 25, 57, 127, 190 and 252 |
| hc_ftq | 64 entries, 32 per thread | 41,570 | 32 entries, 16 per thread (39,506 cells) |

hc_ras also synthesizes to 46,572 cells, but it has no size parameters
yet. `syn/check_pnr.py` reads the routed report of a unit and the router's
DRC report, and fails the unit on any unrouted net, any violation left by
the detailed router, negative setup or hold slack at the slow (WC) or fast
(BC) corner, or a report that is missing or cannot be parsed. Timing is
taken from the routed design with extracted parasitics and a propagated
clock. `build/pnr/summary.txt` collects the verdicts.

Routed units, measured by `syn/pnr.sh` (the unit half of `make pnr`)
with `HC_UNITS` naming the unit and `NUM_CORES=1`. Cells are logic cells
without fillers, tap cells and decaps, and slack is in ps. hc_arb took
27 minutes.

| Unit | Cells | Area (um²) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Result |
|---|---|---|---|---|---|---|---|---|
| hc_arb | 2,243 | 275 | +458.2 | +43.5 | +1,177.0 | +35.8 | 0 | pass |

The other seven units have no routed result yet (Known issue 6).

A path between two units is checked here only as two halves against the
port budgets, so the unit results do not cover the paths that cross units.
`make synth` times those at the top level, without wires.

## Verification

The reference model (`dv/model`) is a C++ transaction-level model written
from the specification. The SystemVerilog testbench (`dv/tb`) drives the
ports from a fetch-unit model and a backend model that walks per-thread
branch traces, fetches wrong paths from the program image, resolves out
of order, injects every flush kind and retires in order. Every grant,
tagged-table read row, override, fetch-target block and table write is
compared with the model in cycle order. Bound checkers (`dv/checkers`)
hold the handshake, credit, write-buffer, wait-bound, fold, provider and
train-once invariants. The test list and the cover points are in
`doc/verification.rst`.

| Check | Result | Measured by |
|---|---|---|
| Top-level tests, bit-exact against the model | 98 passed, 2 known failures (Known issue 1) | `dv/run_tests.sh`, part of `make test` |
| Unit tests (hc_ghr, hc_ftq, hc_upd, hc_upd_tage) and model self-test | 12, 15, 22, 20 and 34 passed | `make test` |
| RTL line and branch coverage over the top-level tests | 822 of 822 lines, 427 of 428 branches, every cover point hit | `make coverage` |
| Formal proofs (arbiter, write buffer and wait bound, history and folds at a 32-bit buffer, return stacks, FTQ at eight entries) | unbounded, k-induction | `make formal` |
| Mutants (38 deliberate one-line faults) | 28 killed, 8 proved equivalent, 2 waived | `make mutants` |

## Documents

- `doc/spec.rst`: the design, with the hashes, training rules, tagged
  tables, override and aging.
- `doc/interface.rst`: ports, registers and the outcome wherever requests
  meet.
- `doc/verification.rst`: observation points, tests, coverage and proofs.
- `doc/design_review.rst`: review findings and the runs that cover them.
- `doc/traces.rst`, `doc/mutants.rst`.
- `sw/hc_bpu_regs.h`: the register header.

## Known issues

Each line is a missed target, a feature not yet built, a failing test or
a weakness that a test, review or probe found, with its reason.

1. Target 2 is missed on `lzpack` (ratio 1.118) and `hashprobe` (1.053),
   tests `mpki_lzpack` and `mpki_hashprobe`, both listed as known
   failures. This is after two attempts. The first release gave 1.10 and
   1.036 (hashprobe passed on its own seed but ranged from 1.033 to 1.077
   over seeds 1 to 4). The second attempt added the BTB window-loop rule
   and the allocation exception for a right new provider (specification,
   BTB update and Training), which brought ackermann from 1.145 to 1.063
   and made `provider_t2` pass, but left these two traces where they
   were. A timed copy of the reference run, which reproduces the
   design's MPKI within 2%, puts 87 to 96% of both gaps on BTB slot
   insertion at retire. A window with three branches keeps two of them,
   and after a replacement the next loop iteration is predicted two or
   three cycles after the flush, before the retired re-insertion reaches
   the BTB. Delayed tagged and bimodal training costs 12 to 42
   mispredictions of the 270 to 300 on lzpack. In the same copy a
   per-thread overlay that lets lookups see a flushed taken branch
   before its write lands brings every judged ratio to 1.021 or less,
   but raises the suite MPKI by 6.7% (calls and editdist lose what the
   delay gives them), so it was not built.
2. `ackermann` reaches 1.063 against the immediate-update model, above
   the 5% of target 2, but its reference run now mispredicts 1,680 times,
   below the 2,000 at which a trace is judged, so `mpki_ackermann` passes
   without judging it.
3. Twelve of the twenty traces stay below the 2,000 reference
   mispredictions at which a 5% difference is outside run-to-run noise,
   so they are judged only through the suite total. On `calls` and
   `editdist` the ratio mostly measures when slot replacements land. Their
   hot windows hold four and three branches, two of which keep replacing
   each other in one slot. The immediate-update model writes each
   replacement before the next block is predicted, so it misses both on
   every pass (all 2,532 conditionals of calls that it sees, 5,704 of the
   6,078 mispredictions of editdist). The design predicts the next block
   before the write lands, which hides half of them.
4. Target 2 on `hashprobe` and `lzpack` moves by up to 4% between seeds
   (`doc/verification.rst`), more than the 2% measured on the first four
   traces.
5. Test `sweep_wait` reaches the case of design review S15 only once.
   In its 19 sweeps one sweep row waited both for reads and for a
   buffered write of its table. One thread in a one-window loop trains
   its tagged entries only until their counters saturate, so buffered
   writes to the table whose row it reads stay rare, and a run in which
   every oldest packet writes that table is not reached. The `wbuf`
   proof covers the bound for any sequence of requests.
6. `make pnr` fails, because only hc_arb has been laid out to the end
   and the gate-level test fails (Known issue 14). The other units
   synthesize with the pnr configuration (hc_regs 10,706 cells, hc_btb
   8,100 cells and 64 macros, hc_tage 8,464 cells and 60 macros, hc_upd
   31,705 cells, and at the reduced sizes hc_ghr 35,890 and hc_ftq
   39,506, where the FTQ payload RAM falls under the macro limit and
   becomes flops), but none has been run to the end with the final
   configuration. hc_tage first failed in clock tree synthesis with a
   2 um macro halo (no room for the clock buffers at the macro clock
   pins), then in hold repair while the port delays counted from the
   ideal clock. With the 4 um halo and the port delays of `syn/pnr.sdc`
   it passes clock tree synthesis with its hold repaired. After global
   routing (estimated wires, not a routed result) hc_tage showed +618 ps
   worst setup slack and 14 hold endpoints still failing, the worst a
   removal check of `rst_n` at the fast corner (-17 ps) that the hold
   repair left in place, and hc_regs +856 ps with no hold violation. The
   detailed router left 4,661 violations in hc_regs after its first pass
   (4,751 at 40% utilization). hc_arb went from 708 after the first pass
   to none after the fifth, so the first count alone says little. hc_ras synthesizes
   to 46,572 cells and has no size parameters, so it needs one (stack depth)
   or a whole-unit run.
7. A BTB entry holds two branch slots per 32-byte window. Windows with
   more branches (in `calls` and `ackermann`) keep evicting each other's
   slots, which is most of the return mispredictions of ackermann.
8. Verilator simulates two-state, so the checkers' assertions against
   unknown values on the fetch-target payload and the APB read data
   cannot fire in the top-level tests.
9. Verilator places no coverage point on a continuous assignment, and its
   expression coverage crashes on this testbench, so the coverage figure
   counts procedural lines and branches only (`doc/verification.rst`,
   Coverage). Most of the s2 prediction and the fold logic are
   continuous assignments.
10. The hc_ghr and hc_upd_tage unit testbenches were written by the
    designers of those units, with reference models of their own written
    from the specification. The hc_ftq and hc_upd testbenches, the
    top-level testbench, the C++ model and the checkers were written
    without reading the RTL they check, except that a search for the
    bound signal names of hc_upd_wbuf showed the writer of the wait
    checker a few of its wire declarations. The change of
    `hc_chk_wbuf` for the shared tagged port was written with that RTL at
    hand.
11. The formal proofs of the history and the FTQ run at small sizes (a
    32-bit buffer, eight entries). The full sizes are checked in
    simulation by the same properties as bound assertions.
12. Two mutants are waived (M009 and M010). The reasons are in
    `doc/mutants.rst`.
13. The aging sweep can clear a useful bit in the recent-row records
    while a packet computed from the old record is still in the write
    buffer, so that packet's useful write can set the bit again. The
    specification allows it and the model follows it.
14. The gate-level reset test fails after the restart: `ft_valid` is
    unknown from cycle 1,048. Reset itself is clean. hc_upd_tage marks a
    tagged write valid when the entry after training differs from the one
    before (`changed | final_alloc`), without `train_valid_u2`. Before the
    first retire the snapshot RAM output is unknown, so in simulation the
    compare is unknown too, and the unknown `tage_valid_u3` reaches the
    write buffer pointers in the first cycles after reset. The sweep hides
    the unknown write enables until it ends, and after that every table
    takes unknown writes. In silicon the RAM holds some value, the entry
    passes through untrained and no write is made, which the RTL tests
    (random RAM contents, every table write compared with the model)
    agree with. The write valid is now qualified with `train_valid_u2`,
    which every RTL test passes, but the netlist has not been synthesized
    and the gate-level test not run again since.
15. No top-level test runs on the netlist. The testbench compares the
    model at observation points that it reads by hierarchical name
    (`u_bpu.mon_*`), and the flow's synthesis (`opt_clean -purge`) keeps
    only the tagged-table port nets among them. Verilator 5.052 does
    compile and simulate the platform's cell models, flops included. A
    netlist that keeps the `mon_*` nets (a keep attribute set through the
    flow's `SYNTH_CANONICALIZE_TCL`) would allow the `bringup` test,
    built without the bound checkers, which cannot bind to a flat netlist.

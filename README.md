# Hogchoker-BPU

Hogchoker-BPU is a branch prediction unit for a four-thread SMT RV64GC core.
It predicts one 32-byte fetch block per cycle with up to two branches per
block, keeps speculative history per thread and repairs it exactly on every
flush, and trains its tables when blocks retire. The RTL is Verilog-2005, the
testbench SystemVerilog with a C++ reference model, and the target is ASAP7 at
333 MHz.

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
                                    +---------+  | wbuf,    |       +------------------+<-- retire
                                    | hc_ras  |  | LFSR     |
                                    | 16 x4   |  +----------+
                                    +---------+
```

## Release 1.0

Release 1.0 is the BPU alone, tagged `v1.0` (the commit "README for
release 1.0 with one results table"). It holds the RTL of all eight units and
the top level, the reference model with its testbenches and traces, the
formal proofs, the sign-off scripts, the register header and the documents.
Every feature below runs at the top level, bit-exact against the reference
model. Targets 1, 3 and 4 are met, and target 2 is met over the whole trace
suite but missed on two traces (Known issue 1).

Sign-off passed on the RTL of release 1.0. `make synth` left +964.3 ps of
setup slack on the full-size design, and `make gates` and `make gates-top`
passed on its netlist. `syn/pnr.sh`, the unit half of `make pnr`, routed every
unit at the sizes of `syn/pnr.mk` with no DRC violation and no negative slack,
each in a run of its own (Known issue 6). `.ci/run` passed on a clean clone
with an empty `HOME` in 28 min 24 s.

This tree adds the indirect-target predictor (section Indirect-target
predictor) and the BPU's port group for it. Of the sign-off runs,
`make synth`, `make gates` and `make gates-top` were repeated on this tree,
the last two with the predictor's netlist as well as the BPU's, and the
predictor and hc_arb were laid out. The other units' layouts stand on
release 1.0 (Known issue 19).

## Features

- Round-robin thread arbiter with FTQ credit reserved at grant (eight entries
  per thread) and a bypass, so one thread can issue on consecutive cycles
  across taken BTB hits.
- 4,096-entry, 4-way BTB with thread ID, 12-bit partial tag and two slots per
  32-byte window (offset, type, compressed flag, 20-bit target with a region
  delta). Slot insertion keeps a loop that branches back within its window.
- TAGE direction predictor: an 8,192-entry bimodal base of two 2-bit counters
  per entry and seven tagged tables of 2,048 entries (a 3-bit counter per
  slot, 2-bit useful counter, 12-bit tag, 2-bit thread ID) with history
  lengths 5, 11, 25, 57, 127, 285 and 640. Provider, alternate and a
  per-thread use-alternate-on-new counter decide in s2, and an override acts
  in s3 at a cost of two cycles of its thread.
- Per-thread 1,024-bit circular history buffer, 16-bit path history and 21
  folded histories (an index fold and two tag folds per table), updated in s1,
  restored by an override in s3 without a buffer read, and rebuilt from the
  buffer after every flush repair.
- Per-thread 16-entry return stacks with checkpointed pointer and top.
- 64-entry shared fetch-target queue with per-thread rings, storage split by
  reader, resolved bits and a cut per entry, flush records, protocol-error
  detection and four flush kinds (mispredict, replay, restart, not a branch).
- Training at retire through a three-stage pipeline: counter and useful
  updates, allocation on a mispredict with an LFSR choice, the last eight
  writes per table as a bypass, a four-packet write buffer that never writes a
  row read in the same cycle and whose waits are bounded by an empty grant
  cycle, useful-bit aging that shares each tagged table's write port with the
  buffer through a priority bit, and an initialization sweep.
- APB4 register block with enables, status and 64-bit counters.

## Indirect-target predictor

hc_itp is the first companion block. It predicts the targets of indirect
jumps and calls with five tagged target tables in the style of ITTAGE and
hands its target to the BPU in s3, where it replaces the BTB target of a
block that ends at an indirect slot. It keeps no history of its own, because
it hashes the BPU's folded and path histories, which the BPU repairs on every
flush. It shares the BPU's clock and reset and trains on the blocks the BPU
retires.

```
  BPU s1 lookup --> i1 hash, 5 x 512 x 64 tables --> i2 tag and thread compare,
  (thread, PC,      (write of the same cycle        provider, alternate,
   folds, path)      bypassed into i2)               confidence --> hit, target --> BPU s3
  BPU s3 allocation --> 64 per-handle records (lookup, used target)
  BPU u1 retire, u3 outcome --> t1 record read --> t3 training --> t4 four-packet buffer
                                                   (4 recent writes   --> table write ports,
                                                    per table, LFSR)      shared with aging
```

- Five tagged tables of 512 entries (47-bit target, 12-bit tag, 2-bit
  thread ID, 2-bit confidence, useful bit), hashed from the BPU's folds of
  its tagged tables 2 to 6 (11 to 285 bits of history), path, PC and thread.
- Provider and alternate with a confidence rule, a zero-target miss so that
  a swept entry never provides, and a same-row bypass, so that table writes
  never wait for lookups.
- Training at retire from per-handle records, with recent-write records,
  allocation on a wrong target with an LFSR choice, a four-packet write
  buffer whose writes wait at most one cycle for the aging sweep, a
  512-cycle initialization sweep, and an APB4 register block with enables
  and 64-bit counters (`sw/hc_itp_regs.h`).
- In the BPU: the lookup, allocation, retire and outcome exports, the
  indirect override in s3 (one override with a TAGE override, two cycles),
  and far slots (region delta 10) for indirect targets out of the BTB's
  reach.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Blocks killed per indirect override, and threads granted again in the override cycle | 2.000 (587 overrides), and 587 of 587 | 2 cycles (predictor target 1) | `make test`, `itp_override_cost` |
| Predicted blocks per cycle, four threads, predictor hitting | 1.00 | at least 0.95 (predictor target 1) | `make test`, `itp_throughput` |
| Indirect-target MPKI against the immediate-update reference, judged traces | interp 0.953, farcall 0.999, fnptr 1.056 (missed after two attempts, Known issue 20) | at most 5% above (predictor target 2) | `make test`, `itp_mpki_<trace>` |
| Target mispredictions with the predictor against without it, history traces | fewer on all eight (threaded 468 against 7,135) | fewer (predictor target 3) | `make test`, `itp_off_<trace>` |
| Largest four-thread indirect MPKI increase, judged threads | 17.9% (interp) | at most 20% (predictor target 4) | `make test`, `itp_mpki_four_a` to `_c` |
| Worst setup slack at 3.0 ns, slow corner, no wires | +506.6 ps, total negative slack 0 | no negative slack | `make synth` (hc_itp_top) |
| Netlist from unknown state in Icarus, unknown idle inputs | pass in 974 cycles, every control output known in every cycle | | `make gates` |
| Netlist beside the RTL, `itp_four_a` and `itp_reset_traffic` | every output equal in every cycle, with the BPU's RTL and with its netlist | | `make gates-top` |
| Line, branch and toggle coverage of the predictor's units | every line and branch, hash and compare-select toggles 100% | 90% | `make coverage` |
| Proofs: a record trains at most once and only after its allocation, write-buffer wait bound with the sweeps, a hit always has its thread | all passed, unbounded | | `make formal` (`itp_rec`, `itp_upd`, `itp_pred`) |
| Layout, whole block, both corners | pass, 41,642 cells and 25 macros, every net routed, no DRC, worst setup +118.2 ps and hold +26.9 ps | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` (hc_itp_top) |

The per-trace table and the method are in the verification plan, section
Indirect-target predictor, and the predictor's specification and interface
in `doc/itp_spec.rst` and `doc/itp_interface.rst`.

## Building and testing

The test command is

    make ci

It runs lint, elaboration, the gate-level testbenches on the RTL, every test,
the formal proofs, coverage and the mutants, and fails on any error. CI calls
it through `.ci/run`, which installs ccache from Debian. A test in
`dv/tests/known_failures.txt` that fails exactly as listed does not fail the
run. The sign-off targets (`make synth`, `make gates`, `make gates-top` and
`make pnr`) run outside CI, take hours and need `FLOW_HOME` set to the
OpenROAD flow scripts. `make help` lists every target.

Tools: Verilator 5.052, Yosys with slang, slang, SymbiYosys with yices and
bitwuzla, Icarus Verilog 13, the OpenROAD flow scripts, g++ and Python 3, all
on the machine image, and ccache from Debian. The workload traces in
`dv/tests/cases/traces` were built with `gcc-riscv64-unknown-elf` and run on
QEMU user mode (`qemu-riscv64`), because Spike is not served here
(`dv/scripts/build_traces.sh` rebuilds them).

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Predicted blocks per cycle, four threads, no redirects, and the same on one loop | 1.00 and 1.00 | at least 0.95 (target 1) | `make test`, `throughput` and `throughput_hotloop` |
| Taken BTB hits whose next block issued in the next cycle | 1490 of 1490 | no bubble (target 1) | `make test`, `zero_bubble` |
| Blocks killed per override, and overridden threads granted again in the override cycle | 1.999 (753 overrides), and 752 of 753 with the other held by FTQ credit | 2 cycles (target 1) | `make test`, `override_cost` |
| Flushes followed by the thread's next grant two cycles later, one thread | 1113 of 1113 | within two cycles (target 4) | `make test`, `repair_latency` |
| Flush processing cycles in which another thread lost a grant | 0 | never (target 4) | `make test`, `repair_others` |
| Conditional MPKI over the whole suite against the immediate-update model | 20.27 against 21.53 (ratio 0.94) | at most 5% above (target 2) | `make test`, `mpki_suite` |
| Judged traces within 5% of the immediate-update model | 6 of 8, lzpack (1.118) and hashprobe (1.053) missed | every judged trace (target 2) | `make test`, `mpki_<trace>` |
| Largest four-thread MPKI increase over one thread, judged traces | 0.4% (strsearch) | at most 20% (target 3) | `make test`, `mpki_four_a` to `_c` |
| Longest wait of a table write for reads | 5 cycles | the specification's bound, 6 | `make test`, `write_wait` and every test |
| Longest wait of a tagged write of the oldest packet, and of an aging sweep row, while sweeps run | 11 and 11 cycles | the specification's bound, 12 | `make test`, `sweep_wait` |
| Longest aging sweep, 19 sweeps back to back | 1,041 cycles | the specification's bound, 12,288 | `make test`, `sweep_wait` |
| Training packets dropped, four threads at full rate | 0 | | `make test`, `throughput` |
| Top-level tests, bit-exact against the model, predictor attached | 160 passed, 3 known failures (Known issues 1 and 20) | | `make test` (`dv/run_tests.sh`), in `.ci/run` on this tree |
| Unit tests (hc_ghr, hc_ftq, hc_upd, hc_upd_tage, hc_itp_upd) and model self-test | 10, 15, 23, 17, 16 and 52 passed | | `make test`, in `.ci/run` on this tree |
| RTL line and branch coverage over the top-level tests | 839 of 839 lines, 437 of 438 branches on release 1.0, and 1,134 of 1,134 lines, 571 of 572 branches with the predictor on this tree, every cover point hit | 90% | `make coverage` |
| Toggle coverage of the eight BPU modules that are mostly continuous logic | 95.2% (hc_upd_tage) to 100% | 90% | `make coverage` |
| Toggle coverage of the predictor's hash (hc_itp_hash) and compare and select (hc_itp_pred) | 100% and 100% | 90% | `make coverage`, in `.ci/run` on this tree |
| Formal proofs (arbiter, write buffer and wait bound, history and folds at a 32-bit buffer, return stacks, FTQ at eight entries; predictor records, hit thread, write-buffer wait bound and sweeps) | unbounded (k-induction or PDR), all passed, and the cover traces reached | | `make formal` |
| Mutants (48 one-line faults of release 1.0, and 30 rows M049 to M078 for the predictor and the changed BPU lines) | 64 killed, 12 proved equivalent, 2 waived, none survived | at most 2 waived | `make mutants`, in the two-core `.ci/run` on this tree |
| Worst setup slack of the full-size BPU at 3.0 ns, slow corner, no wires | +964.3 ps on release 1.0, +510.9 ps on this tree, total negative slack 0 | no negative slack | `make synth` |
| BPU netlist from unknown state, unknown idle inputs | pass in 2,597 cycles on release 1.0 and on this tree, on this tree with the predictor port group's valids, outcome fields and allocation flags known | | `make gates` |
| Predictor netlist from unknown state, unknown idle inputs | pass in 974 cycles on this tree | | `make gates` |
| BPU netlist beside the RTL, `four_thread_c` and `reset_traffic` | every output equal in every cycle on release 1.0 and on this tree | | `make gates-top` |
| Predictor netlist beside the RTL, `itp_four_a` and `itp_reset_traffic` | every output equal in every cycle on this tree, with the BPU's RTL and with its netlist | | `make gates-top` |
| Layout of hc_arb, full size, release 1.0 and this tree | pass, worst setup +458.2 ps and hold +35.8 ps on both | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` |
| Layout of hc_regs, full size | pass, worst setup +843.5 ps and hold +39.3 ps | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` |
| Layout of hc_btb, 256 sets | pass, worst setup +866.5 ps and hold +23.2 ps | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` |
| Layout of hc_tage, quarter rows, release 1.0 | pass, worst setup +1,366.8 ps and hold +18.3 ps, not repeated on this tree (Known issue 19) | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` |
| Layout of hc_ghr, 128-bit history | pass, worst setup +846.6 ps and hold +24.3 ps | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` |
| Layout of hc_ras, 4 entries per thread | pass, worst setup +1,120.2 ps and hold +38.8 ps | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` |
| Layout of hc_upd, full size | pass, worst setup +249.2 ps and hold +36.7 ps | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` |
| Layout of hc_ftq, 40 entries | pass, worst setup +1,107.9 ps and hold +32.7 ps | no DRC, no negative slack | `syn/pnr.sh`, part of `make pnr` |
| CI run on a clean clone | 28 min 24 s on eight cores on release 1.0 (198 passed, 2 known failures). On this tree 21 min 54 s on eight cores (`make mutants` 650 s, 294 passed) and 115 min 0 s on two (`taskset -c 0,1`, before the faster buffer proof), 291 passed, 0 failed, 3 known failures, every proof, coverage and mutant check passed (Known issue 28) | half an hour on eight cores, below 80 min on two | `.ci/run` (`make ci`) |

## Documents

- `doc/spec.rst`: the design, with the hashes, training rules and aging.
- `doc/interface.rst`: ports, registers and the outcome where requests meet.
- `doc/verification.rst`: observation points, tests, coverage and proofs.
- `doc/signoff.rst`: synthesis, gate-level tests, layout and CI run time.
- `doc/design_review.rst`: review findings and the runs that cover them.
- `doc/traces.rst` and `doc/mutants.rst`: workload traces and mutant campaign.
- `sw/hc_bpu_regs.h`: the register header.

## Known issues

Each line is a missed target, a failing test or a weakness that a test,
review or probe found, with its reason.

1. Target 2 is missed on `lzpack` (ratio 1.118) and `hashprobe` (1.053), both listed as known failures, because most of the gap is BTB slot insertion at retire, which lands after the next loop iteration is predicted (verification plan, section Target 2 per trace).
2. `ackermann` is at 1.063 against the immediate-update model but is not judged, because its reference run mispredicts 1,680 times, below the 2,000 at which a trace is judged (verification plan, section Target 2 per trace).
3. Twelve of the twenty traces are judged only through the suite total, because they stay below 2,000 reference mispredictions, and on `calls` and `editdist` the ratio mostly measures when slot replacements land (verification plan, section Target 2 per trace).
4. Target 2 on `hashprobe` moves by up to 4% between seeds, about twice the spread of the other judged traces, so its verdict depends on the seed (verification plan, section Targets 2 and 3).
5. Test `sweep_wait` reaches the case of design review S15 only once, because its one-thread loop rarely buffers writes to the table whose row it reads (verification plan, section Tagged tables).
6. Five units are laid out only at reduced sizes, because at full size they exceed what a detailed router can hold in 24 GB or finish in a few hours, and `make pnr` has not been run over all eight units in one go (Hogchoker-BPU sign-off, section Place and route).
7. A BTB entry holds two branch slots per 32-byte window, so windows with more branches (in `calls` and `ackermann`) keep evicting each other's slots (verification plan, section Return mispredictions).
8. The checkers' assertions against unknown values on the fetch-target payload and the APB read data cannot fire in the top-level tests, because Verilator simulates two states (verification plan, section Bound checkers).
9. Continuous assignments are measured by toggle coverage only, because Verilator places no line or branch point on them and its expression coverage crashes on this testbench (verification plan, section Coverage).
10. The wait checker of hc_upd_wbuf is not wholly independent of its RTL, because a few of its wire names were known from the RTL when it was written (verification plan, section Bound checkers).
11. The formal proofs of the history and the FTQ run only at small sizes (a 32-bit buffer, eight entries), so the full sizes are checked only in simulation, by the same properties as bound assertions (verification plan, section Formal proofs).
12. Two mutants are waived (M009 and M010), because each changes only what the interface leaves free, and hc_ghr_fold_push has no mutant row, because its logic sits in wire declarations that the draw never changes (Mutant campaign, sections Survivors and Rows of the tagged-table units).
13. The aging sweep can clear a useful bit that a packet already in the write buffer then sets again, which the specification allows and the model follows (specification, section Aging).
14. Unknown values on ignored inputs are driven only by `make gates` and `make gates-rtl`, on one small program, so X-pessimism in places that this traffic does not reach may remain (Hogchoker-BPU sign-off, section Gate-level tests).
15. No timing with wires covers the paths between units, because the top level is too large to lay out on our machine (Hogchoker-BPU sign-off, section Place and route).
16. Toggle coverage is gated only for the modules that are mostly continuous logic, and the BTB window-loop exclusions are checked only by the hc_upd unit testbench, because the top-level `window_loop` program holds only conditional branches (verification plan, section Coverage).
17. The mutant table departs from its rule twice, because its first run started before the table was committed and two rows changed their test after the draw (Mutant campaign, sections Survivors and Rows of the BTB and return-stack units).
18. Yosys 0.69 with slang died once by SIGSEGV in `make elab` for a cause not found, so `make elab` reruns Yosys once after a death by signal (Hogchoker-BPU sign-off, section Continuous integration).
19. Of the sign-off runs only `make synth`, `make gates` and `make gates-top`, the layout of hc_arb and the new layout of the predictor were run after the predictor port group changed hc_bpu_top, hc_tage, hc_btb_slots, hc_upd_pkt and hc_ftq, so the layouts of hc_tage, hc_btb, hc_upd and hc_ftq stand on release 1.0. The one attempt at hc_tage on this tree was stopped in detailed routing when the machine ran short of memory beside the predictor's layout (Hogchoker-BPU sign-off, sections Gate-level tests and Place and route).
20. Predictor target 2 is missed on `fnptr` (ratio 1.056, known failure `itp_mpki_fnptr`) after two attempts, because 113 of the 188 extra mispredictions are an indirect call that loses its BTB slot in a window of three branches and gets it back only at retire, so the predictor is not consulted, and no rule change of the predictor moved the seed-free ratio of 1.043 (verification plan, section Target 2 on fnptr).
21. Most predictor target 2 and 4 ratios are not judged, because the indirect traces give fewer reference mispredictions than the BPU's judging limits, which were reused without being measured again for indirect branches. Unjudged, vdispatch (1.105) and callbacks (1.130) would miss target 2, and threaded (1.63) and indhist285 (1.61) target 4 (verification plan, section Indirect-target predictor).
22. Returns into far code are missed although the return stack holds their address, because a return gets a BTB slot only while its target is in reach (1,038 of 3,099 returns of `farcall` mispredicted by design and reference alike) (verification plan, section Indirect-target predictor).
23. Dispatch-heavy code with little conditional history is poorly separated, because the predictor's index takes only nine path bits and its tag none (the reference run mispredicts 62% of the indirect branches of `interp`), and two indirect branches in one 32-byte window share a tag, because the tag takes `pc[28:5]` and no path bits (indirect-target predictor specification, section Lookup).
24. The hc_itp_upd unit testbench and its reference were written by the designer of the unit, so they are not independent of it, unlike the model and the top-level testbench (verification plan, section Indirect-target predictor).
25. The predictor's write-buffer checker follows only bounds on the packets held, because the packets are not observable, so during an aging sweep its buffer rules are weaker than the specification (verification plan, section Bound checkers).
26. Mutants M055 and M056 (record valid bits) pass every top-level test, because the BPU never retires a handle twice or before allocating it, so only the record proof kills them (Mutant campaign).
27. The predictor's sweep and buffer proofs (tasks `sweeps` and `buffer` of `itp_upd`) close by k-induction only with helper invariants that name the unit's row pointers, priority bits and write-buffer count, pointers and pending writes, so those parts of its harness were written with the RTL at hand, unlike the rest of the predictor's harnesses. On their own, `sweeps` took 2.5 to 3.9 s in five runs and `buffer` 2.3 to 3.5 s in eight, and `make -j2 formal-itp_upd` took 3 min 34 s and 4 min 20 s in two runs, nearly all of it the cover task (verification plan, sections Sweep proof of hc_itp_upd and Buffer proof of hc_itp_upd).
28. Two-core CI takes 115 min on this tree, above its 80-minute limit, after one attempt that cut the mutant rebuilds, because its 222 CPU minutes are spread over the top-level tests on a coverage build, the proofs and 78 mutant rows, each of which builds its own testbench. The `itp_upd` buffer proof has since moved from PDR (441 to 1,001 s) to a 3-second k-induction, which this figure does not include (Hogchoker-BPU sign-off, section Continuous integration).
29. The judging limit of target 2 (2,000 reference mispredictions) does not keep the seed spread of `fnptr` inside the 5% margin, because ten testbench seeds give ratios from 1.034 to 1.057 on that trace, so its verdict depends on the seed (verification plan, section Target 2 on fnptr).
30. The BPU and the predictor each synchronize `rst_n` with a two-flop synchronizer of their own, so when `rst_n` rises close to a clock edge their internal resets, and `bpu_ready` and `itp_ready`, can end a cycle apart, which simulation never shows and the testbench's check of equal ready signals cannot catch. Nothing crosses the blocks until the BPU's sweep ends, so no request is lost (indirect-target predictor specification, section Reset).
31. A lookup that reads a row in the cycle the aging sweep writes it misses in that table, because the bypass hands i2 an all-zero entry rather than the entry with its useful bit cleared, so during a sweep some lookups lose their provider and may allocate over a live entry (indirect-target predictor interface, section Where requests meet).
32. The fetch checker's `ft_not_discarded` sees a flush's discards only from the second cycle after the flush is presented, because its shadow of the FTQ marks a discarded handle at the end of the cycle that processes the flush, so a block presented in the first cycle after its flush, which the interface forbids, is not caught by that assertion (Hogchoker-BPU interface, section Fetch target).

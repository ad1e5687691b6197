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

Every feature below runs at the top level and agrees bit for bit with the
reference model, and targets 1, 3 and 4 are met. Target 2 is met over the
whole trace suite but missed on two traces (Known issue 1). Of the
sign-off runs, `make synth` gives positive slack on every path of the
full-size BPU and of the full-size indirect-target predictor. On the tree
before the predictor port group, `make gates` passed on the BPU netlist
from unknown state with unknown values on every input that the block
ignores, and `make gates-top` passed with every output of the netlist
equal to the RTL's in every cycle. Every one of the eight units passes layout at the
sizes of `syn/pnr.mk`, each in its own run, and five of them are laid
out smaller than their full size (Known issue 6).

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
macro build), `make elab` (Yosys elaboration with checks for latches,
loops and undriven or multiply driven nets) and `make gates-rtl` (the
gate-level testbench on the RTL in Icarus, see Gate-level tests). Lint
and elaboration also check every unit that `make pnr` lays out at a
reduced size, on its own and with the parameters and defines of its
layout, which `syn/pnr_params.sh` reads from `syn/pnr.mk`. Next come
`make test` (the reference model self-test, a replay check of the
committed traces, the unit testbenches of hc_ghr, hc_ftq, hc_upd and
hc_upd_tage, and the top-level tests) side by side with `make formal`
(SymbiYosys), then `make coverage` and `make mutants`. Every step uses
one job per core (`JOBS`, `MUTANT_JOBS`). CI calls it through
`.ci/run`, which installs ccache from Debian.

The top-level tests run once per CI run. `make test` builds their
testbench with coverage on and runs the whole list, and `make coverage`
takes its data from that run, as long as the sources and the test list
still match the digest the run recorded (otherwise it runs them again).
Every Verilator build of `make ci` compiles through ccache with its cache
in `build/ccache`. A mutant copy is built with its Verilated code split
into small files (`--output-split`, `--output-split-cfuncs`), so ccache
recompiles only the files that its fault changed, and the copy's
testbench is built once for all the tests of its row. A mutant's
top-level tests stop at their first failure that is not a known failure.

A clean clone of this tree with an empty `HOME` passed `.ci/run` on all
eight cores of an otherwise idle machine in 28 minutes 24 seconds,
measured with

    git clone <repository> ci && cd ci
    env HOME=$(mktemp -d) .ci/run

It ended with 198 passed, 0 failed and 2 known failures, every proof
passed, coverage met, and 36 mutants killed, 10 proved equivalent and 2
waived. `make mutants` took 979 s of it. Every mutant row took about
twice as long as in an eight-core run of an earlier tree (447 s for
`make mutants`, 16 minutes 47 seconds in all, with two layouts paused),
and we did not find why. With `taskset -c 0-4` (five cores, the other
three running the gate-level tests) a tree that lacked only the last
gate-level stimulus and the Yosys rerun of `make elab` took 28 minutes
8 seconds with the same results (`make mutants` 919 s).

On two cores (`taskset -c 0,1`), `.ci/run` took 59 minutes on an
earlier tree, with the same results, while the other six cores ran a
synthesis and two layouts. `make mutants` took 36 minutes of it. That
tree lacked `make gates-rtl` (25 s on one core, beside `make lint`), the
lint and elaboration of the layout sizes (a few seconds) and the newer
result checks, and was not measured again on two cores.

Sign-off runs outside CI and takes hours:

| Target | What it does |
|---|---|
| `make synth` | synthesis of the full-size BPU and indirect-target predictor with the OpenROAD flow scripts in `$FLOW_HOME`, and slow-corner timing before placement, failing on negative setup slack (`SYNTH_TOPS` picks one top) |
| `make gates` | the netlist of `make synth` from unknown state in Icarus, with traffic on all four threads and unknown values on idle inputs (`HC_NETLIST` names another netlist) |
| `make gates-top` | two top-level tests with the netlist of `make synth` beside the RTL in Verilator, every output compared in every cycle (`HC_NETLIST` names another netlist) |
| `make pnr` | `make gates`, then place and route of every unit and of the predictor (`HC_UNITS` picks a subset, `NUM_CORES` sets the threads of each step) |

The flow's own make rules follow only the RTL files and the clock period.
So each sign-off script keeps a stamp in its work folder (`syn/work_folder.sh`)
of the configuration, the SDC, the file list, the include files, the flow
scripts, the platform files and the tool versions, and clears the folder when
the stamp differs, so that a changed setting never reuses an old netlist or
layout.

A test that is listed in `dv/tests/known_failures.txt` and fails with the
message that the list gives for it, measured figures included, is reported
as a known failure with its reason and does not fail the run. Any other
failure of a listed test fails the run, and so does a pass or a changed
figure, until the list is brought up to date. Every
listed test is also in Known issues below.

Tools: Verilator 5.052, Yosys with slang, slang, SymbiYosys with yices and
bitwuzla, Icarus Verilog 13, the OpenROAD flow scripts, g++ and Python 3,
all on the machine image, and ccache from Debian. The workload traces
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
| fnptr | 721 | 0.25 | 0.57 |
| quicksort | 224 | 0.03 | 0.48 |
| ackermann | 1,173 | 0.78 | 0.66 |

Most ackermann return mispredictions are returns the BTB does not hold.
The window at 0x10020 holds six branches and an entry keeps two, so the
return at 0x10030 and the jump at 0x1003c keep replacing each other. The
rest come from recursion deeper than 16.

## Sign-off

### Synthesis

`make synth` synthesizes two tops at full size, one after the other, and
times each at the slow corner with an ideal clock and ideal wires. The
BPU (hc_bpu_top) is built from `syn/config.mk` and `syn/constraints.sdc`
in `build/syn`. The indirect-target predictor (hc_itp_top) is built from
`syn/itp.mk`, which includes `syn/config.mk` with its own top and file
list, and from `syn/itp.sdc`, in `build/syn_itp`. `SYNTH_TOPS` picks one
of them, for example `make synth SYNTH_TOPS=hc_itp_top`. Each design has
its own list of path groups in `syn/check_report.py`, and a report that
lacks one of them fails like negative slack.

BPU, on the RTL of this tree:

| Figure | Value |
|---|---|
| Standard cells | 274,597, and 47,438 buffers added by the flow's gain buffering before timing |
| Macros | 137 (124 fakeregfile_128x64, 13 fakeregfile_64x64) |
| Area | 71,253 um² (33,379 standard cells, 37,874 macros) |
| Worst setup slack at 3.0 ns | +510.9 ps (the u3 outcome flop to `itp_oc_ind`, against the predictor's 2,400 ps), total negative slack 0 |
| s1 to s0 loop, and the s1 BTB write enable | +1,625.8 and +1,331.0 ps |
| s1 TAGE hash to tagged RAM address | +1,851.3 ps |
| s2 TAGE compare and final block | +1,779.6 ps |
| s3 override kill | +2,625.9 ps |
| s3 override restore of history, folds and return stack | +1,737.9 ps |
| s3 override into the arbiter PC | +1,270.0 ps |
| Flush refold | +2,418.9 ps |
| s1 fold update and outgoing bits | +1,584.7 and +1,875.1 ps |
| u2 tagged training and other training | +988.5 and +877.3 ps |
| Write-buffer row compares, FTQ flush and free, registers | +977.5, +1,512.3 and +1,186.4 ps |
| s1 lookup export to `itp_lk_*` | +647.1 ps |
| `itp_target` to the s3 override kill, restore and next PC | +2,131.4, +1,243.4 and +1,499.1 ps |
| `itp_hit` to the FTQ payload write | +2,146.3 ps |
| Allocation, retire and outcome exports | +972.6 ps (`itp_target` through the s3 compare to `itp_al_ovr`), +849.9 and +510.9 ps |
| Run time | 37 min 44 s (30 min 47 s of it in Yosys, at 1.2 GB, and 2.2 GB at the most in timing) |

Indirect-target predictor, on the RTL of this tree:

| Figure | Value |
|---|---|
| Standard cells | 41,371, and 6,330 buffers added by the gain buffering |
| Macros | 25 (20 fakeregfile_128x64 for the five tables, 5 fakeregfile_64x64 for the records) |
| Area | 12,252 um² (5,464 standard cells, 6,788 macros) |
| Worst setup slack at 3.0 ns | +506.6 ps (the i3 flop to `itp_hit`, against the BPU's 2,400 ps), total negative slack 0 |
| i1 lookup hash to the table RAM read address | +1,179.2 ps |
| i1 same-row bypass compare | +975.5 ps |
| i2 RAM data, tag compare, provider and alternate to the i3 flops | +1,902.0 ps |
| i3 flops to `itp_hit` and `itp_target` | +506.6 ps |
| Allocation and retire inputs | +552.3 and +783.4 ps |
| Record RAM to the t3 record | +2,723.1 ps |
| t3 training to the packet, recent-write records and LFSR | +1,384.5 ps |
| Write buffer, sweeps and port sharing to the table write pins | +2,286.2 ps |
| Registers | +552.3 ps |
| Run time | 4 min 13 s (2 min 45 s of it in Yosys), 0.5 GB at the most |

No path has negative slack in either design, so no RTL change or timing
exception was needed. These figures have no wire delay and an ideal
clock. They are not sign-off figures, and the routed figures below are.
Both runs had four threads (`NUM_CORES=4`) on a machine that ran test
builds beside them, one run at a time. The three BPU export groups come
from a second timing run, 8 min 43 s long, on the same netlist.

The predictor's closest path inside its own logic is the allocation
input `itp_al_ind` into a 64-bit `USED` counter, whose increment enters
the counter's adder as its carry-in. It leaves 552 ps of the
predictor's 1,200 ps.

#### Predictor port budgets

Every path between the BPU and the predictor starts at a flop of one
block and ends at a flop or RAM pin of the other within one 3,000 ps
cycle. Each SDC gives the other block's share as the delay on its own
ports, so the two shares of every path add up to the cycle. For
example, the BPU has 1,500 ps for the lookup, which is the input delay
of `itp_lk_*` in `syn/itp.sdc`, and the predictor has the other 1,500 ps,
which is the output delay of the same ports in `syn/constraints.sdc`.
The minimum delays stay at 50 ps on both sides.

| Ports | Path | BPU | Predictor |
|---|---|---|---|
| `itp_lk_*` | s1 flops and thread multiplexer, then the i1 hashes, RAM read addresses and bypass compares | 1,500 ps | 1,500 ps |
| `itp_hit`, `itp_target` | i3 flops, then the s3 target compare, override kill, restore and next PC | 2,400 ps | 600 ps |
| `itp_al_*` | s3 and the FTQ's first-free search, then the record RAM write, valid bits and counters | 1,800 ps | 1,200 ps |
| `itp_rt_*` | the FTQ's u1 retire check, then the record RAM read and valid bits | 1,800 ps | 1,200 ps |
| `itp_oc_*` | u3 flops, then the t3 training | 600 ps | 2,400 ps |

`itp_al_target` and `itp_al_ovr` also depend on `itp_hit` and
`itp_target` of the same cycle, through the s3 target mux and compare.
That path crosses the port twice and has three shares: 600 ps in the
predictor up to its output, 1,200 ps in the BPU and 1,200 ps in the
predictor after its allocation input.

The flow maps each large module on its own (`SYNTH_HIERARCHICAL = 1` in
`syn/config.mk`). Over the flattened design, ABC took nearly all of a
three-hour run. Both settings were synthesized by the flow of
`make synth` on the RTL of the previous tree, which lacks the registered
training valid of this one. The flattened run used that tree's
`syn/config.mk`, which did not set `SYNTH_HIERARCHICAL` yet. Now it needs
`SYNTH_HIERARCHICAL = 0` edited into `syn/config.mk` by hand, so no make
target repeats it. The logs of both runs are not kept.

| Setting | Standard cells | Buffers added | Area (um²) | Worst setup slack | Run time |
|---|---|---|---|---|---|
| Flattened | 248,858 | 41,128 | 68,101 | +966 ps | about 3 h |
| Each module on its own | 275,783 | 48,016 | 71,456 | +923.4 ps | 1 h 36 min |

Both runs shared the machine with other jobs. Mapping each module on its
own gives 11% more cells and 5% more area, which we did not trace to its
causes, and keeps the worst slack positive, so we kept it. The cell
counts are taken before the gain buffering, which the flow adds to the
nets that Yosys leaves unbuffered (resets and the shared RAM address,
data and mask nets).

### Gate-level tests

`make gates` simulates the netlist of `make synth` in Icarus with the
platform's ASAP7 cell models (`*RVT*.v` and `empty.v` from
`$FLOW_HOME/platforms/asap7/verilog/stdcell`) and the macro models of
`rtl/hc_bpu_macros.f`. Nothing is initialized, so every flop and every RAM
word starts unknown. The testbench (`dv/gates/tb_gates.v`) holds `rst_n`
low with every valid and select low, reads `ID`, polls `STATUS` until the
initialization sweep has ended, then restarts all four threads and runs
1,500 cycles of traffic on a small looping program, with fetch
backpressure and holds, mispredicts, replays, and resolves and retires in
order, so the tables are trained. It checks in every cycle that the
control outputs `bpu_ready`, `ft_valid`, `apb_pready` and `apb_pslverr`
are known, and on every transferred block that the payload is known and
the start PC is the expected one. At the end it reads the retired and
mispredict counters, `PROTO_ERR` and `STATUS`.

During traffic, every input in the table below is unknown (every bit X)
in each cycle that its row names, in which `doc/interface.rst` lets the
block ignore it. Known values are driven only while the valid or select
is high. The resolve, flush and retire valids are held low, not unknown,
until `bpu_ready` rises, although the interface ignores them until then.

| Inputs | Unknown while |
|---|---|
| `rs_tid`, `rs_handle`, `rs_offset`, `rs_type`, `rs_rvc`, `rs_taken`, `rs_target` | `rs_valid` is low |
| `fl_tid`, `fl_kind`, `fl_pc` | `fl_valid` is low |
| `rs_type`, `rs_rvc`, `rs_target` | always, because the block ignores them |
| `fl_handle`, `fl_offset`, `fl_type`, `fl_rvc`, `fl_taken` | `fl_valid` is low, or the flush is a restart |
| `fl_type`, `fl_rvc`, `fl_taken` | the flush is a replay or not a branch |
| `rt_tid`, `rt_handle`, `rt_count` | `rt_valid` is low |
| `apb_pwrite`, `apb_paddr`, `apb_pwdata`, `apb_pstrb` | `apb_psel` is low |
| `apb_pprot` | always, because the interface ignores it |

The test counts the clock edges during traffic at which each group of
the table was unknown, and fails if one group never was or if any of the
four restarts carried known fields. It also fails if a group had a
known bit at any clock edge during traffic that its row names.

`make gates-rtl` runs the same testbench on the RTL in Icarus, four-state,
with the macro models and with `HC_ASAP7` and `SYNTHESIS` defined. It is
part of `make ci`. On a copy of the RTL whose hc_ftq retire one-hot is
the retire bit shifted by the retire handle, without the mask by the
retire (the shift that the specification, section Unknown values after
reset, rules out), it fails from cycle 1,047 on the start PC check and
with `ft_valid` unknown from cycle 1,060, while the testbench that held
idle inputs at their last values passes on the same copy. No make target
repeats this run.

| Phase | RTL, `make gates-rtl` | Netlist of `make synth` on the tree before the predictor port group, `make gates` |
|---|---|---|
| Reset | `bpu_ready` high 3 cycles after `rst_n`, every control output known | the same |
| `ID` read, sweep polled through `STATUS` | `ID` correct, sweep ended by cycle 1,037 | the same |
| 1,500 cycles of traffic after the four restarts | every check passed, every control output known in every cycle | the same |
| Blocks delivered, dropped and retired per thread | 250, 249, 250 and 254 delivered, 5 to 15 dropped by flushes, 219 to 227 retired | the same |
| Counters at the end | retired instructions and conditional mispredicts as executed, `PROTO_ERR` and `STATUS` zero, no training packet dropped, 126 overrides | the same |
| Unknown inputs during traffic, clock edges | 1,094 idle resolve, 1,355 idle flush, 4 restart, 612 idle retire, 1,468 idle APB, 418 resolve and 130 replay or not-a-branch flush fields | the same |
| Result | pass in 2,597 cycles | pass in 2,597 cycles |
| Run time | 25 s for the whole target | 759 s of simulation, 13 min 29 s for the whole target |

The netlist run had one core of its own. The netlist that `make synth`
gave before the top level passed zeros for the ignored fields of a
restart failed this test. The restart of thread 0, with its handle,
offset, type, compressed flag and taken unknown, left 29 bits of the
thread's history buffer unknown two cycles later, and the unknown bits
reached `ft_valid` about 40 cycles after that. This was X-pessimism of
the cell simulation, not a path from an ignored input into the state. A
one-off Yosys `sat` run on the 355 cells in front of one of those flops,
with the known inputs of that cycle fixed, proved its D input 0 (the
cleared value) for every value of the 44 unknown inputs. So hc_bpu_top
now hands hc_ftq zeros for the handle, offset and branch fields of a
restart. No make target repeats the `sat` run.

The previous netlist failed this test after the sweep, even with the
idle inputs held known, because unknown read data of the never-written
snapshot RAM reached the write buffer's control state through gates
that did not mask it. The training valid of u3 now has a reset flop of
its own (`train_valid_u3`), which gates the u3 packet and every push,
and the use-alternate counters and the allocation LFSR take their change
at the end of u3 under the same flop (specification, section Unknown
values after reset).

`make gates-top` builds the top-level testbench in Verilator with the
netlist as a second instance beside the RTL. Both get the same inputs in
every cycle, the RTL is checked against the model as in every test, and
every output of the netlist is compared with the RTL's in every cycle
(control outputs always, the fetch-target payload while `ft_valid` is
high, `apb_prdata` when a read completes). It runs `four_thread_c` (four
programs with mispredicts, replays, holds and overrides, 2,000 retired
trace lines per thread) and `reset_traffic` (a reset in mid-traffic).
Every bound checker stays on the RTL instance, and none binds to the
netlist. Verilator simulates two states, so the netlist's flops and RAM
words start from random values, as in the RTL tests.

The simulated netlist is a cell-function copy. Verilator's front end did
not get through the platform's cell models at 276,000 instances, so
`syn/gates_top.sh` has Yosys read the flow's WC Liberty files with
`read_liberty -ignore_miss_func`, which turns every cell into its logic
function, read the netlist with the RAM macros as black boxes, flatten it
and write it out as plain gates and flops (603,692 of them). The macros
run on the models of `rtl/hc_bpu_macros.f`, as in every other build.

On the netlist of `make synth` on the tree before the predictor port
group, both tests pass with every netlist output equal to the RTL's in
every cycle:

| Step or test | Cycles | Result | Run time | Peak memory |
|---|---|---|---|---|
| Yosys cell-function copy | | | 4 min 28 s | 6.0 GB |
| Verilator build at `-O0` | | | 10 min 15 s | 3.4 GB |
| `four_thread_c`, seed 4 | 24,531 | pass | 1 min 30 s | |
| `reset_traffic`, seed 11 | 16,740 | pass | 1 min 3 s | |

The whole target took 16 min 24 s on two cores of its own.

With a renamed copy of the RTL in the netlist's place
(`HC_NETLIST=rtl make gates-top`), which checks the harness itself, both
tests pass. To see the comparison fail on a real netlist, we edited a
copy of the cell-function netlist of the previous tree by hand so that bit 1 of `ft_next_pc`
is inverted on every block whose next PC has bits 6:1 equal to 0x2a, and
ran `four_thread_c` on it with the same build settings. It stopped at the
first such block, in cycle 1,181 (RTL 0x10054, netlist 0x10056). No make
target repeats that check.

### Place and route

The top level synthesizes to about 276,000 cells and 137 macros, far more
than a layout on this machine can hold in 24 GB, so `make pnr` lays out
the units one at a time. Every unit is built from one configuration,
`syn/pnr.mk` with the unit named by `HC_UNIT`, and one SDC, `syn/pnr.sdc`.
The SDC has the 3,000 ps clock and on every other port a maximum delay of
600 ps and a minimum of 50 ps, in and out, counted from the clock at one
of the unit's own flops. A unit's `rst_n` is the synchronized reset, so it
gets recovery and removal checks like any other input. The flow repairs
hold to a margin of 20 ps (`HOLD_SLACK_MARGIN`) rather than zero, because
it repairs on estimated parasitics and the routed ones move fast-corner
hold and removal slack by some tens of ps. This is what keeps the removal
checks of `rst_n`, a port with thousands of flops on it, positive at the
fast corner.

The indirect-target predictor (hc_itp_top) is a block of its own and is
laid out whole as `HC_UNIT=hc_itp_top`. `syn/pnr.mk` then takes its file
list from `syn/itp.mk` and its SDC from `syn/itp.sdc`, so its ports carry
the budgets of the port group (section Synthesis) instead of 600 ps,
counted from the clock at one of its own flops as in the units. Its
`rst_n` is the raw reset into its own synchronizer and is false-pathed,
as in synthesis. At 41,371 cells and 25 macros it is a little past the
limits below, but hc_upd at 32,000 cells peaked at 13.5 GB in detailed
routing, so we lay out all 20 table macros and the 5 record macros
rather than split the predictor into its units. Its core, 150 by 200 um,
holds three rows of nine macro places with their 4 um halos, and room
for the standard cells of synthesis at 50%.

A unit larger than about 25,000 standard cells or 16 macros is laid out
at a reduced size, set through its own parameters, so that its detailed
routing fits in memory and ends in a few hours. The limit does not apply
to a unit that already passes at a larger size, so hc_upd is laid out at
its full size. Each reduction is stated in `syn/pnr.mk` with its reason:

| Unit | Full size | At full size | Laid out at |
|---|---|---|---|
| hc_btb | 1,024 sets of 4 ways | 7,877 cells, 64 macros | 256 sets (`SETS` 256, `SET_W` 8), 16 macros |
| hc_tage | 512 bimodal rows, 1,024 rows per tagged table | 8,493 cells, 60 macros | 128 bimodal and 256 tagged rows, 15 macros |
| hc_ghr | 1,024-bit history per thread, lengths up to 640 | 103,231 cells | 128-bit history, lengths 5, 11, 25, 57, 84, 104 and 124 |
| hc_ras | 16 entries per thread | 46,572 cells | 4 entries per thread (`PTR_W` 2) |
| hc_ftq | 64 entries, 32 per thread | 41,570 cells | 40 entries, 16 per thread, 13 macros |
| hc_upd, hc_arb, hc_regs | | 31,925, 2,243 and 10,341 cells after routing (table below) | full size |

The full-size counts of the reduced units were taken with `syn/pnr.mk`
on an earlier tree, before their reductions were set, so no make target
repeats them now, and their logs are not kept. They are synthesis counts
for hc_ghr, hc_ras and hc_ftq. For hc_btb and hc_tage they come from a
full-size layout that reached global routing before its detailed router
ran out of memory.

The core of a macro unit is sized from its macros packed in rows with
their 4 um halos, plus its standard cells at 50% (40% in hc_ftq), and not
from a utilization. The timing of the full-size design is the `make synth`
figure above, without wires.

`syn/check_pnr.py` reads the routed report of a unit and the router's
DRC report, and fails the unit on any unrouted net, any violation left by
the detailed router, negative setup or hold slack at the slow (WC) or
fast (BC) corner, or a report that is missing or cannot be parsed. Timing
is taken from the routed design with extracted parasitics and a
propagated clock. A unit also fails when any step of the flow fails,
including the power grid check of its final report.
`build/pnr/summary.txt` collects the verdicts.

Every figure below was measured by `syn/pnr.sh` (the unit half of
`make pnr`) with `HC_UNITS` naming the unit. For every unit, Cells are
the logic cells of the routed design as its final report counts them,
without fillers, tap cells and decaps. Areas are in um² (standard cells,
macros and the core), and slack is in ps. Run times are wall time with
`NUM_CORES` threads on a machine that ran other layouts beside each one.
hc_arb and hc_regs were laid out again on this tree, one after the other
in one run, and gave the same cells, area and slacks as on the previous
tree. hc_ghr was laid out before its buffer write indexes were sized to
the buffer. A one-off Yosys equivalence check (`equiv_make`,
`equiv_simple`, `equiv_induct`) proved the old and new hc_ghr equal at
the layout size, and no make target repeats it.

| Unit | Size | Cells | Macros | Area: cells, macros, core | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Run time | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| hc_arb | full | 2,243 | 0 | 275, 0, 648 | +458.2 | +43.5 | +1,177.0 | +35.8 | 0 | 10 min, 4 threads | pass |
| hc_regs | full | 10,341 | 0 | 1,318, 0, 4,347 | +843.5 | +50.9 | +1,358.2 | +39.3 | 0 | 45 min, 4 threads | pass |
| hc_btb | 256 sets | 6,595 | 16 | 702, 4,494, 14,117 | +866.5 | +40.2 | +1,341.6 | +23.2 | 0 | 79 min, 2 threads | pass, first attempt |
| hc_tage | quarter rows | 8,234 | 15 | 1,039, 4,213, 12,502 | +1,366.8 | +32.7 | +1,603.0 | +18.3 | 0 | 93 min, 2 threads (17 min of it paused) | pass, second attempt |
| hc_ghr | 128-bit history | 22,662 | 0 | 2,868, 0, 9,632 | +846.6 | +42.7 | +1,310.8 | +24.3 | 0 | 108 min, 4 threads (17 min of it paused) | pass, first attempt |
| hc_ras | 4 entries per thread | 12,734 | 0 | 1,582, 0, 5,279 | +1,120.2 | +53.6 | +1,486.0 | +38.8 | 0 | 140 min, 2 threads (17 min of it paused) | pass, first attempt |
| hc_upd | full | 31,925 | 0 | 4,610, 0, 14,775 | +249.2 | +58.1 | +1,387.4 | +36.7 | 0 | 75 min, 6 threads | pass, first attempt |
| hc_ftq | 40 entries | 29,554 | 13 | 3,908, 3,043, 16,337 | +1,107.9 | +32.7 | +1,648.1 | +36.9 | 0 | 64 min, 7 threads | pass, first attempt |

The first attempt at hc_tage routed with no violation and positive slack
at both corners (7,818 cells, WC setup +1,282.3 and hold +25.6, BC setup
+1,560.2 and hold +17.7), but its final report failed the power grid
check, because a 2 um piece of row between the last macro of a row and
the core edge had no ground strap. The second attempt ends the rows at
the placement halo. The detailed router peaked at 9.4 GB on hc_ghr, 7.0 GB
on hc_tage, 5.9 GB on hc_btb, 5.8 GB on hc_ras, 13.5 GB on hc_upd and
11.8 GB on hc_ftq. hc_ftq ran alone beside single-core test builds.

A path between two units is checked here only as two halves against the
port budgets, so the unit results do not cover the paths that cross
units. `make synth` times those at the top level, without wires.

## Verification

The reference model (`dv/model`) is a C++ transaction-level model written
from the specification. The SystemVerilog testbench (`dv/tb`) drives the
ports from a fetch-unit model and a backend model that walks per-thread
branch traces, fetches wrong paths from the program image, resolves out
of order, injects every flush kind and retires in order. Every grant,
tagged-table read row, override, fetch-target block and table write is
compared with the model in cycle order. Bound checkers (`dv/checkers`)
hold the handshake, credit, write-buffer, wait-bound, fold, provider and
train-once invariants. The four unit testbenches (hc_ghr, hc_ftq, hc_upd
and hc_upd_tage) were written from the specification without reading
the RTL of their unit, with expected values from the model's training
rules or from models of their own. The test list and the cover points
are in `doc/verification.rst`.

| Check | Result | Measured by |
|---|---|---|
| Top-level tests, bit-exact against the model | 99 passed, 2 known failures (Known issue 1) | `dv/run_tests.sh`, part of `make test` |
| Unit tests (hc_ghr, hc_ftq, hc_upd, hc_upd_tage) and model self-test | 10, 15, 22, 17 and 34 passed | `make test` |
| RTL line and branch coverage over the top-level tests | 839 of 839 lines, 437 of 438 branches, every cover point hit | `make coverage` |
| Toggle coverage of the modules that are mostly continuous logic, gated at 90% | hc_btb_slots 99.4%, hc_ghr_fold_push 100%, hc_ghr_fold_tree 100%, hc_ras_restore 100%, hc_tage_hash 100%, hc_tage_pred 99.6%, hc_upd_tage 95.2%, hc_upd_tage_slot 98.1%, with the constant bits listed in `dv/tb/toggle_exclusions.txt` left out | `make coverage` |
| Formal proofs (arbiter, write buffer and wait bound, history and folds at a 32-bit buffer, return stacks, FTQ at eight entries) | unbounded, k-induction, all passed | `make formal` |
| Mutants (48 deliberate one-line faults) | 36 killed, 10 proved equivalent, 2 waived | `make mutants` |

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
   failures. This is after two attempts. Before the BTB window-loop rule
   the same tests gave 1.10 and 1.036, and hashprobe, which passed on its
   own seed, ranged from 1.033 to 1.077 over seeds 1 to 4 in a sweep run
   by hand. The second attempt added the BTB window-loop rule and the
   allocation exception for a right new provider (specification, BTB
   update and Training), which brought ackermann (`mpki_ackermann`) from
   1.145 to 1.063 and made `provider_t2` pass, but left these two traces
   where they were. The split of the gaps below was measured once on an
   earlier tree, with a timed copy of the reference run that is not in
   the tree and that no make target repeats. That copy reproduced the
   design's MPKI within 2% and put 87 to 96% of both gaps on BTB slot
   insertion at retire. A window with three branches keeps two of them,
   and after a replacement the next loop iteration is predicted two or
   three cycles after the flush, before the retired re-insertion reaches
   the BTB. In that copy, delayed tagged and bimodal training cost 12 to
   42 mispredictions of the 270 to 300 on lzpack. The lzpack gap is now
   324 mispredictions (3,077 against 2,753 in `mpki_lzpack`). In the same
   copy a per-thread overlay that lets lookups see a flushed taken branch
   before its write lands brought every judged ratio to 1.021 or less,
   but raised the suite MPKI by 6.7% (calls and editdist lose what the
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
   every pass. It mispredicts all 2,532 conditionals of calls that it
   sees (`mpki_calls`), and an earlier run, whose log is not kept,
   counted 5,704 of the 6,078 mispredictions of editdist
   (`mpki_editdist`) as such misses. The design predicts the next block
   before the write lands, which hides half of them.
4. Target 2 on `hashprobe` moves by up to 4% between seeds
   (`doc/verification.rst`), about twice the spread of 2.1% or less
   measured on the other traces with over 2,000 mispredictions.
5. Test `sweep_wait` reaches the case of design review S15 only once.
   In its 19 sweeps one sweep row waited both for reads and for a
   buffered write of its table. One thread in a one-window loop trains
   its tagged entries only until their counters saturate, so buffered
   writes to the table whose row it reads stay rare, and a run in which
   every oldest packet writes that table is not reached. The `wbuf`
   proof covers the bound for any sequence of requests.
6. The layouts do not cover the full-size units. hc_btb, hc_tage, hc_ghr,
   hc_ras and hc_ftq are laid out at the reduced sizes of the Place and
   route section, because at full size they exceed what a detailed router
   can hold in 24 GB or finish in a few hours, and their full-size timing
   is only the `make synth` figure, which has no wires. Every unit passed in its
   own run of `syn/pnr.sh` (hc_arb and hc_regs in one run), and
   `make pnr` has not been run over all eight units in one go. The runs
   in the table took about ten hours of wall time between
   them.
7. A BTB entry holds two branch slots per 32-byte window. Windows with
   more branches (in `calls` and `ackermann`) keep evicting each other's
   slots, which is most of the return mispredictions of ackermann.
8. Verilator simulates two-state, so the checkers' assertions against
   unknown values on the fetch-target payload and the APB read data
   cannot fire in the top-level tests.
9. Verilator places no line or branch point on a continuous assignment,
   so `make coverage` adds toggle coverage for the modules that are
   mostly continuous logic, and its expression coverage crashes on this
   testbench. Signals wider than 256 bits carry no toggle points (the RAM
   arrays, `rows` of hc_tage_pred and `train_snap_u2` of hc_upd_tage),
   and the narrower wires through which those modules read them are
   measured instead.
10. The wait checker of hc_upd_wbuf is not wholly independent of its RTL.
    A few wire declarations of the unit were known from a search for its
    bound signal names when the checker was written, and the change of
    `hc_chk_wbuf` for the shared tagged port was written with that RTL at
    hand. Every other checker, the model, the top-level testbench and the
    four unit testbenches were written without reading the RTL they check.
11. The formal proofs of the history and the FTQ run at small sizes (a
    32-bit buffer, eight entries). The full sizes are checked in
    simulation by the same properties as bound assertions.
12. Two mutants are waived (M009 and M010). The reasons are in
    `doc/mutants.rst`. hc_ghr_fold_push has no mutant row, because the
    draw script finds no candidate line in it (its logic sits in wire
    declarations, which the script never changes). Its folds are checked
    by the fold checker in every top-level test, by the hc_ghr unit
    testbench and by the `ghr` proof.
13. The aging sweep can clear a useful bit in the recent-row records
    while a packet computed from the old record is still in the write
    buffer, so that packet's useful write can set the bit again. The
    specification allows it and the model follows it.
14. Only `make gates` and `make gates-rtl` drive unknown values on the
    inputs that the block ignores, on one small program and 1,500 cycles
    of traffic. The top-level tests run in Verilator, which simulates two
    states (see 8). The netlist passes because hc_bpu_top hands hc_ftq
    zeros for the ignored fields of a restart. Without them, the cell
    simulation made history bits unknown through gates whose other inputs
    drop the unknown value (Gate-level tests), and other such places may
    exist that this traffic does not reach.
15. No timing with wires covers the paths between units. `make synth`
    times the full-size design at the slow corner for setup only, with
    ideal wires and an ideal clock, and the unit layouts check a path
    that crosses units only as two halves against the port budgets of
    `syn/pnr.sdc`. The top level is too large to lay out on this machine,
    so there is no routed top-level timing and no top-level hold check.
16. Toggle coverage is gated only for the modules that are mostly
    continuous logic. The other modules, whose lines and branches are all
    covered, were not analysed for toggles (lowest hc_regs at 64.2%, then
    hc_upd_recent at 82.7%, hc_upd_age at 89.1% and hc_upd at 89.4%). The
    top-level test `window_loop` reaches neither exclusion of the BTB
    window-loop rule, because its program holds only conditional
    branches, so only the hc_upd unit testbench checks them (its
    `window_loop` test and random runs).
17. The mutant table departs from its rule twice (`doc/mutants.rst`). Its
    first run started three minutes before the table was committed,
    although the committed table is the drawn file unchanged and every
    verdict comes from a run after the commit. The test column of M038
    and M048 was changed after the draw from top-level tests to the
    testbenches of their units, which also fail on those faults and run
    in about a minute.
18. Yosys 0.69 with slang died once by SIGSEGV in `make elab`, in a
    `.ci/run` on all eight cores, on a tree that then passed `make elab`
    55 times in a row (40 of them eight at a time). The cause was not
    found. `make elab` now starts a Yosys run that dies by a signal once
    more and says so, and a second such death fails it.
19. The indirect-target predictor port group and the far slots (region
    delta 10) are built but not yet checked at the top level. The
    reference model does not know far slots, and the testbench ties
    `itp_hit` and `itp_target` low and leaves the predictor outputs
    open. Far slots in training are checked only by the hc_upd unit
    testbench, against its own reading of the BTB update rule, and the
    retire export only by the hc_ftq unit testbench. `make synth` times
    the override compare only against the budget of `itp_target`, without
    wires, and no layout covers it.

# ucalegon-switch

A cycle-accurate, synthesizable Verilog-2005 replacement for the Fairisle 4x4 ATM switching
element (original, front and back variants) and the 16x16 fabric built from eight of them,
after P. Curzon's Fairisle switching element verification case study. The element is meant
to be indistinguishable at the pins from the original: four byte-wide data links in and out,
acknowledgement lines both ways, frame start, the front element's route-swap input, one
clock and an active-low asynchronous reset. There is no register bus.

The specification is [doc/spec.rst](doc/spec.rst): pins, frame timing, routing byte,
arbitration, bad input, reset, the fabric, the pipeline and every unit's ports.

## Variants

| top | parameters (FS_DELAY, NIBBLE_SEL, STRIP_ROUTE, ROUTE_SWAP_EN) |
|---|---|
| `ucs_element`, original | 0, 0, 1, 0 (the defaults) |
| `ucs_element`, front | 5, 0, 0, 1 |
| `ucs_element`, back | 8, 1, 1, 0 |
| `ucs_fabric_board` | two fronts and two backs, on-board links and the board connector |
| `ucs_fabric16` | two boards, the second with its route-swap strap high |

Every parameter combination is legal.

## Layout

| path | what |
|---|---|
| `rtl/` | one module per file; `rtl/include/ucs_defs.vh` holds the shared localparams |
| `rtl/element.f`, `rtl/fabric.f` | file lists used by every tool (run from the repository root) |
| `rtl/checkers/` | bound SystemVerilog checkers (`checkers.f`, bind file `ucs_bind.sv`); simulation only |
| `tb/` | reference model (`ucs_model_pkg.sv`), element and fabric benches, the test runner |
| `tb/gate/` | gate-level reset bench for the synthesized element (used by `make pnr`) |
| `tests/cases/` | simulation configurations and the test lists (project-written inputs) |
| `formal/` | SymbiYosys harness and tasks, eqy check of the swap tie-off |
| `flow/` | OpenROAD flow configuration per block, SDC, report check |
| `doc/spec.rst` | the specification |

## Build and test

Tools: Verilator 5.052 (`.ci/run` accepts 5.040 or newer), slang, Verible, Yosys with `read_slang`,
Python 3, GNU make and a C++ compiler; `sby`, `eqy` and the abc/yices engines for
`make formal`; the OpenROAD flow scripts (`FLOW_HOME`) and Icarus Verilog for `make pnr`.

The test command, which CI runs through `.ci/run`:

    make ci

It runs `lint`, `test` and `elab`, records one result per check under `build/results/`
and ends with the line `N passed, N failed`. `.ci/run` first checks that every tool is
present (installing the Debian packages it can after `apt-get update`) and fails when one is
missing.

| target | what it runs | in CI |
|---|---|---|
| `lint` | Verilator `-Wall --lint-only` and slang on each element variant, the fabric with its checkers, both benches and the formal harness; Verible's format check on every HDL file | yes |
| `test` | every run of `tests/cases/element.list`, `element_fuzz.list` and `fabric.list` under Verilator with `--assert` and the bound checkers | yes |
| `elab` | Yosys `read_slang` of each element variant, the board and the fabric; fails on any latch, combinational loop, undriven or multiply driven net | yes |
| `coverage` | every run of both test lists rebuilt with line and cover-point coverage; fails below 90% of the lines or branches of `rtl/*.v`, on an exclusion without a reason (`tests/cases/coverage_waivers.txt`), or on a checker or bench cover point never hit | not yet |
| `mutants` | the thirty one-line RTL faults of `tests/cases/mutants.tsv` (deliberate test bugs, each applied to a copy under `build/mutants/`), each run against the test the table names; a fault marked equivalent is re-proved by eqy; fails on a survivor, an error or more than two waivers | not yet |
| `formal` | every task of `formal/ucs_element.sby` (abc pdr proofs, cover tasks) and `formal/ucs_swap_tieoff.eqy` | not yet |
| `pnr` | the stock OpenROAD flow on ASAP7 for `ucs_element` (front variant) and `ucs_fabric16`, `flow/check_reports.py`, the gate-level reset check | release only |

Build products go to `build/` (`/tmp/ucs_pnr` for the flow); nothing is written into the
source tree.

### What `make test` checks

- Element bench (`tb/ucs_element_tb.sv`), built for the configurations in
  `tests/cases/configs.list`: original, front, back, FS_DELAY 0 with STRIP_ROUTE 0,
  NIBBLE_SEL 1 at FS_DELAY 0, ROUTE_SWAP_EN 1 at FS_DELAY 0 with the swap pin toggling.
  The reference model predicts all eight output pins on every cycle and the mismatch count
  must be zero. Directed cases cover frame start on the first edge after reset, inactive
  frames, mixed priorities on one output, all route/input pairs, every output contested,
  swap, frames of 1 to 5 cycles after ta, every bad input of the specification, reset
  mid-frame and inside the decision window, random initial state with and without reset;
  random streams run on fixed seeds. The fairness runs (4,000 frames, four equal-priority
  inputs on one output) require exactly 1,000 wins each and a longest wait of 3 frames,
  measured from the design's pins; the random runs count every decision with a
  high-priority requester and require zero priority violations.
- Element fuzz bench (`tb/ucs_element_fuzz_tb.sv`, `tests/cases/element_fuzz.list`):
  unconstrained pins on every element configuration, 20,000 edges a run, against the same
  model: random and held frame starts, resets at any edge (also while a frame start is in
  the delay line), active bits in any cycle, random swap and acknowledgements. A run fails
  on any mismatch and when it exercised too few decisions, commits, cuts or resets with a
  frame start in flight.
- Fabric bench (`tb/ucs_fabric_tb.sv`): the composed model predicts every fabric pin, and an
  independent end-to-end cell checker requires every delivered cell's bytes over
  [ta+8, te+6) on the output its nibbles name and nothing else. The run
  `fabric_back5 path` builds a copy of the RTL with the back elements at frame-start delay 5
  (a deliberate test bug, applied to the copy only) and passes only if the end-to-end
  checker alone fails it: the runner requires the failure reason to come from that checker.
- The bound checkers (`rtl/checkers/`) run in every simulation: one winner per output, grant
  only to a requester, priority, round robin, the round-robin bound of three lost committed
  decisions, pointer moves only on commit, window enables
  only inside their frame intervals, outputs idle outside their windows, legal FSM state,
  and the pin-level interval twins of the formal properties.

### Figures

Figures below are what the named target printed on this tree (`make ci` from a clean clone:
209 checks, about 3 minutes on 8 cores); the machine is shared, so wall-clock times are
indicative only.

| figure | value | target | measured by |
|---|---|---|---|
| pin mismatches against the reference model, every cycle, all element configurations and the fabric | 0 | 0 | `make test` |
| fairness: wins per input over 4,000 frames, four equal-priority inputs on one output (every output, every configuration) | 1,000 each | 1,000 each | `make test` (`fairness` runs) |
| fairness: longest wait | 3 frames | at most 3 | `make test` |
| priority: decisions with a high-priority requester checked / violations | 3,504 in the random runs, 55,846 over all runs / 0 | 0 violations | `make test` (`random` runs) |
| end-to-end cells delivered wrongly through the fabric | 0 | 0 | `make test` (fabric runs) |
| back elements at frame-start delay 5 (deliberate test bug, copy only) | fails from the end-to-end checker | must fail | `make test` (`fabric_back5 path`) |
| proofs at FS_DELAY 0, 5, 8 and FS_DELAY 0 with STRIP_ROUTE 0, with reset and from arbitrary power-up state | proved (abc pdr), 8 of 8 tasks | all proved | `make formal` |
| cover tasks of the proofs' premises | 5 of 5 reached | all reached | `make formal` |
| front element with swap tied low equals the element built without swap logic | equivalent | equivalent | `make formal` (eqy) |
| 500 MHz on ASAP7, `ucs_element` front variant: worst setup slack WC / BC, worst hold slack WC / BC | +678 / +826 ps, +2.5 / +27.5 ps | >= 0 | `make pnr` |
| 500 MHz on ASAP7, `ucs_fabric16`: worst setup slack WC / BC, worst hold slack WC / BC | +610 / +788 ps, +18.7 / +23.5 ps | >= 0 | `make pnr` |
| routed nets left unrouted, router DRC violations (both blocks) | 0, 0 | 0, 0 | `make pnr` |
| routed element netlist from X in Icarus: outputs known after reset | yes | yes | `make pnr` |
| RTL line / branch coverage over both test lists | 100% (111 lines) / 100% (45 branch arms), no exclusions | 90% / 90% | `make coverage` |
| cover points: checker `cover property` points / bench cover counts hit | 52 of 52 / 46 of 46 | all | `make coverage` |
| one-line RTL faults (15 control, 15 data, drawn once with shuf) | 29 killed, 1 proved equivalent (eqy), 0 waived, 0 survived | no survivor, at most 2 waived | `make mutants` |

What the proofs contain (`formal/ucs_element_props.sv`, one property file for every task,
one-expression assertions on monitor logic that recomputes frame timing, decode and round
robin from the pins): the data and ack intervals of both STRIP_ROUTE columns, one winner
per output and the winner a requester at ta, priority, round-robin order, pointer moves only
on commit (the decision-window property), the round-robin bound of three lost frames, and
invariants tying the harness to the pipeline registers. The `rec_*` tasks start from
arbitrary register contents with reset never asserted and check from the specification's
recovery point. Each task has a 900 s limit; a time-out fails.

## Known issues

Each line: what, and why.

- Fabric acknowledgements in the first cycles of a frame: when ta < ts+3, a front winner
  sees the back element's acknowledgement of the previous frame on that link over
  [ta+5, ts+8). This follows from the element's ack table applied per element (the
  specification, section "The 16x16 fabric"); a port controller takes its acknowledgement
  from [ta+10, te+3).
- `make coverage`, `make formal` and `make mutants` are not yet part of `make ci`; they
  belong in CI now that every unit runs at the top level. On 8 cores shared with a layout
  run, `make formal` took 13 minutes (13 sby tasks in 3 minutes, the longest prove task
  2.9 minutes; eqy 10 minutes with the sby strategy alone); `make coverage` took about
  2.5 minutes and `make mutants` about 8.5 minutes on a less loaded machine.
- Mutants: every element fault was caught by a bound checker, which fires before the model
  scoreboard, so whether the scoreboard alone would catch each was not measured. 13 of the
  30 drawn lines are fabric wiring, because most data lines of the RTL are. The candidate
  list and the seed file of the draw are not committed; the table header gives the rule
  and the commands.
- Coverage: Verilator's line coverage does not measure continuous assignments, so
  `ucs_element.v`, `ucs_fabric_board.v` and `ucs_fabric16.v` have no points and of
  `ucs_decode.v` only the swap select is measured; toggle and expression coverage were not
  measured. Cover counts are summed over all configurations, and the swap cover points
  follow the pin, so they also count where the swap logic is not built. The deliberate
  test-bug run is not part of the coverage run.
- Outside the mutants table, an earlier probe found two one-line faults that the element
  bench does not catch: reset value 1 instead of 0 of the ack window enable and of the
  route-swap input flop. By reasoning they are invisible at the pins, since nothing is
  decided before the first frame start after reset; not proved by eqy or mcy.
- A wrapping since-ta counter is caught only by the formal harness's internal invariant and
  the timing checker, not at the pins; probably pin-equivalent, not proved. (Decide not
  blocked by a frame start is pin-invisible only with STRIP_ROUTE = 1; in the forward
  variants the model scoreboard catches it.)
- The eqy check relies on Yosys removing the tied-off swap flop (D and reset value both 0);
  the flop's value before the first clock edge is not part of the check. Both eqy checks
  decide with the sby strategy (k-induction) only: eqy's sat strategy proved a
  non-equivalent probe equivalent. A probe with the swap pin tied high in gold was shown
  not equivalent.
- Reset is asserted and released only between clock edges for whole cycles, in simulation
  and in the proofs; a reset pulse inside a cycle is not exercised.
- Without any reset, the element checker's in-window data and ack checks for an output wait
  until a decision with a single eligible requester has fixed that output's pointer; the
  zero checks and unit checks run from the recovery point.
- The element bench never plans a frame start that a reset would swallow and never puts
  ta later than ts+4; those cases run only in the fuzz bench (and in random initial state
  and the fabric's reset runs), which has no directed cover counts of its own.
- The element bench drives its plan for a fixed number of edges, so its cycle budget cannot
  run out on a design that stops making progress; such a design fails on the scoreboard
  instead. The fabric bench also fails a run that completes no frame for 2,000 edges.
- `ucs_decode` and `ucs_fs_delay` have no unit checker of their own; the element checker,
  the model scoreboard and the proofs cover them.
- The fabric's end-to-end checker accepts any winner priority allows (the exact rotation is
  left to the model and the dedicated contention phases), skips the frames in flight after
  a reset inside a frame, needs a reset first (fabric recovery without reset is checked by
  the model only), and is only exercised with one common ta on all front elements.
- The SDC assumes a minimum input delay of 100 ps: the neighbour is an element or a port
  controller on the same board clock with outputs straight from flops (about 120 ps clock
  tree plus clock-to-output at BC). With 0 ps, hold repair at the inputs did not close.
  `rst_n` is constrained from placement on, as the flow's reset buffering requires.
- `make pnr` builds the element only as the front variant; the original and back variants
  (less logic) and a gate-level simulation of the fabric were not run. The gate-level bench
  checks outputs only, so an unreset control flop masked before the pins goes unnoticed.
- The fabric bench is built without C++ optimisation (it builds in about a minute that
  way, over ten minutes optimised).

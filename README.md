# ucalegon-switch

A cycle-accurate, synthesizable Verilog-2005 replacement for the Fairisle 4x4 ATM switching
element (original, front and back variants) and the 16x16 fabric built from eight of them,
after P. Curzon's Fairisle switching element verification case study. The element is meant
to be indistinguishable at the pins from the original: four byte-wide data links in and out,
acknowledgement lines both ways, frame start, the front element's route-swap input, one
clock and an active-low asynchronous reset. There is no register bus.

**Release 1.0** covers the element, the board and the 16x16 fabric: every feature of their
specification is built, and every figure of its table below was measured by the make
target it names on the released RTL, which has not changed since. Companion blocks for the same user (port controllers, frame start
generator, traffic generator and checker, trace capture and replay) grow beside it, each a
block of its own with its own specification, file list, tests and flow settings; the
released RTL does not change for them.

| block | specification | state |
|---|---|---|
| `ucs_element`, `ucs_fabric_board`, `ucs_fabric16` | [doc/spec.rst](doc/spec.rst) | release 1.0 |
| `ucs_fsgen`: frame start generator with per-link skew measurement | [doc/fsgen.rst](doc/fsgen.rst) | built and tested; in lint, test and elab |
| `ucs_trace`: trace capture and replay of one element's pins | [doc/trace.rst](doc/trace.rst) | built and tested; in lint, test and elab |
| library cells: `ucs_lib_sync`, `ucs_lib_async_fifo`, `ucs_lib_crc8`, `ucs_lib_ram_sp`, `ucs_lib_prbs31` | [doc/lib.rst](doc/lib.rst) | built and tested; FIFO proofs in formal |
| fabric cell format and link protocol; `ucs_lnk_tx` and `ucs_lnk_rx`, the fabric-link transmitter and receiver | [doc/fabric_link.rst](doc/fabric_link.rst) | built and tested alone and end to end through an element and the fabric |
| `ucs_ipc`: input port controller (UTOPIA receive, HEC, lookup, priority queues, link transmitter) | [doc/ipc.rst](doc/ipc.rst) | built and tested alone, with an element and with the fabric; in lint, test and elab |
| `ucs_opc`: output port controller (link receiver, acknowledgement from buffer space, queue, HEC, UTOPIA transmit) | [doc/opc.rst](doc/opc.rst) | built and tested alone, with an element and with the fabric; in lint, test and elab |
| `ucs_tgen`: cell traffic generator, one stream per fabric input link | [doc/tgen.rst](doc/tgen.rst) | built and tested; in lint, test and elab |
| `ucs_tchk`: cell traffic checker, one checker per fabric output link | [doc/tchk.rst](doc/tchk.rst) | built and tested; in lint, test and elab |
| system benches: port controllers around the fabric and the element; generator, fabric and checker | -- (benches only) | in test |

## Variants

| top | parameters (FS_DELAY, NIBBLE_SEL, STRIP_ROUTE, ROUTE_SWAP_EN) |
|---|---|
| `ucs_element`, original | 0, 0, 1, 0 (the defaults) |
| `ucs_element`, front | 5, 0, 0, 1 |
| `ucs_element`, back | 8, 1, 1, 0 |
| `ucs_fabric_board` | two fronts and two backs, on-board links and the board connector |
| `ucs_fabric16` | two boards, the second with its route-swap strap high |

Every parameter combination is legal. Integration requirements (reset release, input delay
budget, frame length for a full cell, common injection edge, acknowledgement windows) are in
the specification's section "Integration".

## Layout

| path | what |
|---|---|
| `rtl/` | one module per file; `rtl/include/` holds the localparam include files |
| `rtl/element.f`, `rtl/fabric.f`, `rtl/<block>.f` | file lists used by every tool (run from the repository root); each companion block's list names the library and link files it uses |
| `rtl/checkers/` | bound SystemVerilog checkers, one checker list and bind file per block (`checkers.f` for the element and fabric); simulation only |
| `tb/` | element and fabric reference model (`ucs_model_pkg.sv`), element and fabric benches, the test runner, the coverage and mutants scripts |
| `tb/<block>/`, `tb/common/` | each companion block's model and benches; in `tb/common/` the APB master and the two UTOPIA PHY models shared by their benches, the element-or-fabric wrapper of the system benches (`ucs_switch_dut.sv`), the APB writes ended by a reset pulse that the traffic generator and checker benches include (`ucs_apb_pulse.svh`), and the two system benches' shared reporting, APB bus, counter readout and independent HEC, CRC and routing computations (`ucs_sys_tb_if.sv`, `ucs_sys_tb_pkg.sv`) |
| `tb/gen_filelist.py` | writes the RTL file lists of the benches that hold several blocks (`tb/pcsys/pcsys_rtl.f`, `tb/bringup/bringup_rtl.f`, `tb/opc/opc_sys_extra_rtl.f`, each saying so in its first line) from the block lists, each file once; `make lint` fails on a stale list |
| `tb/pcsys/`, `tb/bringup/` | the port-controller system bench and the bring-up system bench |
| `tb/gate/` | gate-level reset bench for the synthesized element (used by `make pnr`) |
| `tests/cases/` | benches and configurations (`configs.list`, `<block>.configs`), test lists (`*.list`), the mutants table, coverage exclusions, project-written trace files (`trace/`) |
| `formal/` | SymbiYosys harnesses and tasks of the element and of the asynchronous FIFO, eqy check of the swap tie-off |
| `flow/` | OpenROAD flow configuration and SDC per block, report check, layout and synthesis scripts |
| `doc/` | one specification per block |

## Build and test

Tools: Verilator 5.052 (`.ci/run` accepts 5.040 or newer), slang, Verible, Yosys with
`read_slang` and its `yosys-smtbmc`, `sby`, `eqy`, `yices-smt2` and `yosys-abc`, Python 3,
Perl, GNU make, a C++ compiler and ccache (every simulation build compiles through it; its
cache is `build/ccache/`, capped at 4 GB); the OpenROAD flow scripts (`FLOW_HOME`) and Icarus
Verilog for `make pnr` and `make synth-<block>`. `.ci/run` installs from Debian what Debian
packages at usable versions (make, g++, python3, perl, ccache, python3-click, yosys-abc, yices2 where
the release has it; Debian 13 does not) after `apt-get update`, and fails on any tool still
missing: Verilator, slang, Verible, Yosys with `read_slang`, sby, eqy and yices are not Debian
packages at the versions the checks need.

The test command, which CI runs through `.ci/run`:

    make ci

It runs `lint` and `elab`, then `formal` beside `test`, `coverage` and `mutants` (these three
one after another, under `nice`, so that the proofs keep their cores and their time limits),
records one result per check under `build/results/` and ends with the line `N passed, N failed`.
The simulation builds go longest first and share one compiler cache, so the Verilator runtime
library and what a patched copy or a mutant leaves unchanged are compiled once.

| target | what it runs | in CI |
|---|---|---|
| `lint` | Verilator `-Wall --lint-only` and slang on each element variant, the fabric with its checkers, every companion top, every bench and the formal harness; Verible's format check on every HDL file | yes |
| `test` | every run of every test list (`tests/cases/*.list`) under Verilator with `--assert` and the bound checkers; `test-<block>` runs one block's lists | yes |
| `elab` | Yosys `read_slang` of each element variant, the board, the fabric and every companion top; fails on any latch, combinational loop, undriven or multiply driven net | yes |
| `formal` | every task of `formal/*.sby` (abc pdr proofs, cover tasks) and `formal/ucs_swap_tieoff.eqy`; a fail, unknown or time-out fails | yes |
| `coverage` | the released element and fabric test lists rebuilt with line, toggle and cover-point coverage; fails below 90% of the lines, branches or toggle bits (both directions) of the element and fabric RTL, on an exclusion without a reason (`tests/cases/coverage_waivers.txt`), or on a checker or bench cover point never hit | yes |
| `mutants` | the thirty one-line RTL faults of `tests/cases/mutants.tsv` (deliberate test bugs, each applied to a copy under `build/mutants/`), each run against the test the table names twice, with the bound checkers and without them; a fault marked equivalent is re-proved by eqy; fails on a survivor, an error or more than two waivers in either column | yes |
| `pnr` | the stock OpenROAD flow on ASAP7 for `ucs_element` (front variant) and `ucs_fabric16`, `flow/check_reports.py`, the gate-level reset check | release only |
| `synth-<block>` | the stock flow through floorplan for `flow/<block>/config.mk` (`fsgen`, `trace`, `ipc`, `opc`, `tgen`, `tchk`), worst setup and hold slack per clock at WC and BC | outside CI |

Build products go to `build/` (`/tmp/ucs_pnr` and `/tmp/ucs_synth` for the flow); nothing is
written into the source tree.

### What `make test` checks

Element and fabric:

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
- Asynchronous reset (`arst` on every configuration): 48 pulses a run at random points
  inside a cycle, short ones that span no edge, ones across one edge and long ones over
  several, also while a frame start is in the delay line; every output must be at its reset
  value before the next edge, the release is at a falling edge (half a period from either
  rising edge), and the model scoreboard checks every pin from there, with a frame start
  that survived in the delay line showing up as data. The bound checkers stay on.
- Element fuzz bench (`tb/ucs_element_fuzz_tb.sv`, `tests/cases/element_fuzz.list`):
  unconstrained pins on every element configuration, 20,000 edges a run, against the same
  model: random and held frame starts, resets at any edge (also while a frame start is in
  the delay line) and, with `+arst`, pulses inside cycles, active bits in any cycle, random
  swap and acknowledgements. A run fails on any mismatch and when it exercised too few
  decisions, commits, cuts, resets or pulses of each kind.
- Fabric bench (`tb/ucs_fabric_tb.sv`): the composed model predicts every fabric pin, and an
  independent end-to-end cell checker requires every delivered cell's bytes over
  [ta+8, te+6) on the output its nibbles name and nothing else, with a ta of its own on each
  front element and late inputs at a front or at a back. Over each input's port-controller
  window [ta+10, te+3) its acknowledgement must equal its output's acknowledgement four
  cycles earlier when the cell was delivered and 0 when it lost anywhere. The `skew` runs
  give each front its own first active edge and start inputs late; `async_reset` runs put
  reset pulses inside cycles, in the cell, in the decision window and while a frame start is
  in the front or only in the back delay line. The run `fabric_back5 path` builds a copy of
  the RTL with the back elements at frame-start delay 5 (a deliberate test bug, applied to
  the copy only) and passes only if the end-to-end checker alone fails it.
- The bound checkers (`rtl/checkers/`) run in every simulation: one winner per output, grant
  only to a requester, priority, round robin, the round-robin bound of three lost committed
  decisions, pointer moves only on commit, window enables only inside their frame intervals,
  outputs idle outside their windows, legal FSM state, and the pin-level interval twins of
  the formal properties. Their history checks pause for three edges after a reset pulse that
  no clock edge sampled; their reset-state checks do not.

Companion blocks (each block's model and benches were written from its specification alone,
independently of the RTL, and never read the RTL for expected values):

- `ucs_fsgen` (`tests/cases/fsgen.list`, 53 runs): an edge-by-edge model predicts the frame
  start outputs, `irq` and `pready` at every edge and every APB response, at 4 outputs and 16
  links, 1 and 1, 8 and 32, 2 and 4: register map, every test mode (also while stopped), tap
  changes in and around the decision cycle, every skew pattern, clears on the edge of their
  hardware update, start and stop, reset mid-frame, random initial state, random sessions, every
  counter taken to saturation from a deposit just below it, APB writes ended by a reset pulse
  between two edges; frames generated equal frames measured. A second bench drives a real
  `ucs_fabric16` from the generator with per-link skews, reads every skew back and checks every
  fabric pin with the composed element model, also under the test modes. Two deliberate test
  bugs on copies (the model's commit latency, the back elements at delay 5) must be caught.
- `ucs_trace` (`tests/cases/trace.list`, 91 runs): an edge-by-edge model checks every pin and
  APB response at three memory geometries: every trigger, pre-trigger depths 0 to full,
  post-trigger lengths, count saturation, runs of one, every run length in clocks, loop modes,
  every alignment delay, masks, the first-mismatch record, memories read back while idle and
  refused with PSLVERR in each state of the engine that owns them (every transfer done by access
  cycle 4), a replay of exactly the full memory, every comparator counter taken to saturation
  from a deposit, misuse, reset (also pulses between two edges that end an APB write), random
  sessions; the text format through `tb/trace/trace_text.py`. The system bench captures a
  running front element, reads the capture out, converts it to text and back, replays it into a
  second element with compare on (zero mismatches) and into a back and an original element on
  copies (deliberate test bugs), whose mismatch counts and first-mismatch records must equal the
  element model's.
- Library cells (`tests/cases/lib.list`, 125 runs): the asynchronous FIFO against a cycle model
  and a queue at clock ratios 1:5, 1:2, 1:1, near 1 and the reverse, random phase, full
  throughput at the specified minimum depths, every reset pattern the specification allows,
  unqualified enables; the synchronizer against a shift-register model; the CRC-8 step on all
  65,536 register and byte pairs against two independent computations and the I.432 HEC
  values; the RAM wrapper against a memory model; the PRBS-31 step (below). Six deliberate
  test bugs (three in the FIFO bench, three in the PRBS-31 bench and a copy of its RTL) must
  be caught.
- `ucs_lnk_tx` (`tests/cases/lnk.list`): an edge-by-edge model checks every output against a
  cell source and a link-side responder with programmable acknowledgements (both
  deployments, cuts, retries and drops, the replacement of a retried cell by `cell_new` and
  the withdrawal of an offer, back-to-back frames, invalid settings, resets, random
  traffic), and a bit-serial CRC checks the link image; an end-to-end bench puts four
  transmitters in front of an original element and requires "delivered" exactly when the
  cell left on its routed output. Deliberate test bugs in copies of the model and bench must
  be caught.
- `ucs_lnk_rx` (`tests/cases/lnk_rx.list`, run by `make test-lnk`): a cycle model predicts
  all 14 outputs at every edge and a frame-level judge with its own framing and CRC checks
  every frame's cell, bytes, result, stray bytes, take edge and held level, over good,
  corrupted and truncated cells, stray bytes, cells at both window edges, frame starts before
  the boundary and at the take edge, `RX_OFFSET` 2, 56 and invalid, offset changes, resets and
  random traffic. End to end, transmitters drive an original element (`RX_OFFSET` 3) or the
  16x16 fabric (`RX_OFFSET` 11) with receivers behind every output: "delivered" exactly when
  the cell is received good in a frame with a positive level, with the sent bytes, priority
  and route, truncations only of cut cells, no stray byte.
- `ucs_ipc` (`tests/cases/ipc.list`, `ipc_sys.list`): a cell-level model with the transmitter's
  model inside checks the UTOPIA enable at every line edge and the link, `irq` and every APB
  response at every clk edge, at four parameter sets (UNI default, NNI with other index bits,
  small queues, one slot per queue): register map, back to back at full line rate with no loss,
  all 40 single-bit header errors with correction on and off, double-bit errors and the I.432
  mode changes, unassigned cells with any GFC and PT bits and idle cells, misses with the
  last-miss header, table writes during traffic, both queues full, CLP discard at the threshold
  and either side, nacks to the retry limit, frame too short, cuts, short, long and orphan
  cells, PHY gaps, strict priority with a retried low cell replaced by a high one, `PORT`
  written while a cell is held, replaced or withdrawn, while a second cell waits to be first
  offered at the held one's pop, and in the same `CTRL` write that sets `ENABLE` while cells
  wait (every send of a cell under the port of its first offer), `QRAM_DATA` reads at the worst
  port use around cuts (completion by `s + 7`), `LAUNCH` written just before frame starts one or
  two edges apart (no offer change while a launch is pending), the unassigned rule's boundary
  headers in both formats, UTOPIA realignment by a start flag after a reset, resets of both
  domains, of each alone (during a transfer, between cells, with cells queued, during retries,
  across the window in which a cell may be kept or abandoned) and of both in either order with
  any overlap, compared exactly through the reset with the bound checkers on, every counter
  taken to saturation from a deposit, `line_clk` at 50, 100, 490 and 500 MHz with random phase,
  random traffic. The system bench puts four controllers in front of an original element and
  sixteen in front of the fabric, each scored by its own model with the real acknowledgements:
  every cell delivered exactly once at its connection's port, translated, in order per
  connection, or dropped at the retry limit; with `+unlooked_pct`, unassigned, idle and VPI 0 /
  VCI 0 cells counted as the specification's rule says.
- `ucs_opc` (`tests/cases/opc.list`): a model checks `ack_from_output`, `irq` and `pready` at
  every edge, every APB read, and the cells on UTOPIA in acceptance order with an independently
  computed HEC, the latency from commit to the first octet and back-to-back cells at their
  specified edges, at queue sizes 2, 16 and 64: queue to full with the level negative exactly
  when no slot is left for a promise, refused cells never stored, CRC errors, truncations and
  stray bytes counted, long back-pressure, slow and late-`TxClav` PHYs, the port disabled,
  offset changes, clock ratios 2 to 10, resets of both domains, of each alone (a line reset
  cutting a cell, between cells, with a full queue, under back-pressure; a clk reset during a
  cell, which must be completed with 0x00) and of both in any order, pulses between clock edges
  (also ending an APB write), compared exactly with the bound checkers on, every counter taken
  to saturation from a deposit, random traffic. A system bench puts an OPC and a PHY model
  behind every output of an original element or the fabric.
- `ucs_tgen` (`tests/cases/tgen.list`): a model with the transmitter's model for every stream
  checks every link byte, `pready`, `irq` and every read at every edge, at 16 and 4 links: the
  test cell against both worked examples, every destination, priority and load mode, count
  limits, retries and drops, start and stop with settings changed while running, cuts, held and
  close frame starts, the 4x4 deployment, invalid settings, resets (also pulses between two
  edges that end an APB write), random runs, also at 1 link; load periods up to 255, pushes at
  the edge of a pop, clears at the edge of an increment; the counters taken to saturation and
  the frame and sequence numbers across their wrap from deposits just below their limits.
- `ucs_tchk` (`tests/cases/tchk.list`): a model with the receiver's model for every link checks
  every pin and read; a link-side driver acting as generator and fabric carries an independent
  fault injector (corrupted byte, corrupted tag, header and payload errors under a good CRC,
  dropped, duplicated, reordered, misrouted and truncated cells, stray bytes), and its own judge
  of what it sent checks every counter, the lost-cell gaps, the latency statistics (modulo 2^32)
  and the first-error record; each injected fault must be reported as its class. Every register
  is also cleared while cells commit; large and future-frame latencies, misroutes onto every
  link; the counters, the latency statistics and `FRAME_COUNT` taken to saturation and
  `FRAME_NUM` and the flows across their wrap from deposits; APB writes ended by a reset pulse
  between two edges.
- PRBS-31 step (`tests/cases/lib.list`): every step against a bit-serial register, the
  sequence as a power of x modulo the characteristic polynomial and a closed form, on random
  and single-bit registers, chains and the worked values.
- Port-controller system (`tests/cases/pcsys.list`): 16 `ucs_ipc`, `ucs_fabric16`, 16 `ucs_opc`
  and `ucs_fsgen`, and a 4x4 system of 4 `ucs_ipc`, an original element and 4 `ucs_opc`, with a
  UTOPIA PHY model on every line: every cell from its input PHY to the output PHY its connection
  names with the translated header and a correct HEC (both computed by the bench), no duplicate,
  order kept per connection; deliberately bad cells with the I.432 modes, unassigned cells with
  any GFC and PT bits, idle cells and VPI 0 / VCI 0 misses; at the end every counter and status
  of every block read over APB, and cells sent equal to cells delivered plus the named drop
  counters, port by port. Loads of 25, 50 and 100 percent of line rate, uniform, hot-spot and
  permutation traffic with high-priority cells, CLP discard, retry-limit drops, output
  back-pressure, per-port line clock phases, random power-up contents, the shortest frame.
- Bring-up system (`tests/cases/bringup.list`): `ucs_fsgen`, `ucs_tgen`, `ucs_fabric16`, a fault
  injector on the output links and `ucs_tchk`: every launch checked as a test cell, every
  cell the fabric delivers and every acknowledgement level predicted by the bench, every
  verdict, counter, latency statistic and first-error record of the checker and every counter
  of the generator compared with the bench's own counts; uniform, incrementing, permutation,
  hot-spot and priority traffic at 25, 50 and 100 percent load, acknowledgement patterns
  forcing retries, the shortest frame; the traffic checker specification's round-robin bound
  on every flow it applies to; injected corrupted bytes, dropped cells and misroutes each
  reported as its class.

### Figures

Release 1.0 of the element and fabric, then the companion blocks. Each figure is what the
named target printed; the release rows were measured on the released RTL, which has not
changed since (`make pnr` in an earlier run; `make test`, `formal`, `coverage` and `mutants`
passed again in the CI run below). The CI line is `.ci/run` on a clean clone with an empty
HOME, at the commit before the one that wrote these figures (which changed only this file),
on a machine with nothing else running. The `ucs_ipc` row's counts were read from that run's
results; the other companion rows' counts come from the CI run before it, and their RTL and
benches have not changed since. The machine is shared, so wall-clock times are indicative
only.

| figure | value | target | measured by |
|---|---|---|---|
| CI, all six targets | 1,126 passed, 0 failed, and 1 known failure listed and not counted, 22.3 minutes (1,337 s) on 8 cores, empty HOME, minutes from its start: lint and elab done at 0.6, then formal beside the simulations (done at 15.2), test done at 18.0, coverage at 19.6, mutants at 22.3; build folder 1.3 GB at the end | under 30 minutes on 8 cores (the requirements' half hour) | `.ci/run` |
| pin mismatches against the reference model, every cycle, all element configurations and the fabric | 0 | 0 | `make test` |
| fairness: wins per input over 4,000 frames, four equal-priority inputs on one output (every output, every configuration) | 1,000 each (24 runs) | 1,000 each | `make test` (`fairness` runs) |
| fairness: longest wait | 3 frames | at most 3 | `make test` |
| priority: decisions with a high-priority requester checked / violations | 3,504 in the random runs, 56,422 over all runs / 0 | 0 violations | `make test` |
| asynchronous reset pulses inside a cycle: outputs at their reset value before the next edge, then every pin against the model | every pulse of the `arst`, fuzz `+arst` and fabric `async_reset` runs; 0 violations | 0 | `make test` |
| end-to-end cells delivered wrongly through the fabric, acknowledgements that disagree with delivery over [ta+10, te+3) (also with skewed fronts and late inputs) | 0, 0 | 0 | `make test` (fabric runs) |
| back elements at frame-start delay 5 (deliberate test bug, copy only) | fails from the end-to-end checker | must fail | `make test` (`fabric_back5 path`) |
| proofs at FS_DELAY 0, 5, 8 and FS_DELAY 0 with STRIP_ROUTE 0, with reset and from arbitrary power-up state | proved (abc pdr), 8 of 8 tasks | all proved | `make formal` |
| cover tasks of the proofs' premises | 5 of 5 reached | all reached | `make formal` |
| front element with swap tied low equals the element built without swap logic | equivalent | equivalent | `make formal` (eqy) |
| RTL line / branch / toggle coverage over the released test lists | 100% (111 lines) / 100% (45 branch arms) / 100% (1,304 bits both ways, 2 excluded with reasons) | 90% each | `make coverage` |
| cover points: checker `cover property` points / bench cover counts hit | 52 of 52 / 69 of 69 | all | `make coverage` |
| one-line RTL faults (15 control, 15 data, drawn once with shuf), with the bound checkers | 29 killed, 1 proved equivalent (eqy), 0 waived, 0 survived | no survivor, at most 2 waived | `make mutants` |
| the same faults with the bound checkers compiled out | 29 killed, 1 proved equivalent (eqy), 0 waived, 0 survived | no survivor, at most 2 waived | `make mutants` |
| 500 MHz on ASAP7, `ucs_element` front variant: worst setup slack WC / BC, worst hold slack WC / BC | +678 / +826 ps, +2.5 / +27.5 ps | >= 0 | `make pnr` |
| 500 MHz on ASAP7, `ucs_fabric16`: worst setup slack WC / BC, worst hold slack WC / BC | +610 / +788 ps, +18.7 / +23.5 ps | >= 0 | `make pnr` |
| routed nets left unrouted, router DRC violations (both blocks) | 0, 0 | 0, 0 | `make pnr` |
| routed element netlist from X in Icarus: outputs known after reset; asynchronous reset pulses inside cycles at gate level; `arst` on the netlist in Verilator | yes; 8 of 8 pulses; passed | yes | `make pnr` |

Without the checkers every element fault is caught by the model scoreboard alone; the
fabric faults are caught by the end-to-end checker and the composed model in both columns
(no bound checker sees a fabric wiring fault).

Companion blocks:

| figure | value | target | measured by |
|---|---|---|---|
| `ucs_fsgen`: mismatches against the model, every output pin and every APB response | 0 over 1,113,642 edges (44 block-bench runs; the deliberate model fault and `FRAME_COUNT` without saturation fail as required) | 0 | `make test` (fsgen runs) |
| `ucs_fsgen`: frames measured | 7,896 of 8,139 generated, the other 243 dropped by a reset as specified | every frame | `make test` (fsgen runs) |
| `ucs_fsgen` driving `ucs_fabric16`: generator and fabric pin mismatches | 0, 0 over 29,393 edges, every programmed skew read back | 0 | `make test` (fsgen runs) |
| `ucs_fsgen` at 500 MHz, after synthesis and floorplan: worst setup slack WC / BC, worst hold slack WC / BC | +808.7 / +886.8 ps, +67.2 / +30.8 ps (23,785 cells) | >= 0 | `make synth-fsgen` |
| `ucs_trace`: mismatches against the model, every pin and APB response | 0 over 9,236,676 edges (82 block runs) | 0 | `make test` (trace runs) |
| `ucs_trace`: replay rate | 4,276,020 vectors in 4,276,020 clocks, every run length, runs of one included; capture of every run length at one vector per clock | one vector per clock | `make test` (trace runs) |
| `ucs_trace`: capture of a running front element replayed into a second one / into a back and an original element (deliberate test bugs on copies) | 0 mismatches / mismatches with the first-mismatch record equal to the element model's | 0 / reported | `make test` (trace runs) |
| `ucs_trace` at 500 MHz, after synthesis and floorplan, with 24 `fakeram7_256x32` macros | +435.0 / +704.0 ps, +71.6 / +32.6 ps (12,055 cells) | >= 0 | `make synth-trace` |
| library cells: FIFO words scored, throughput at the slower clock | 226,826 words, one word per slower clock at every ratio tested, no wait on the slow side | no gap | `make test` (lib runs) |
| asynchronous FIFO proofs (DEPTH 2 and 4, 2 and 3 synchronizer stages) and covers | proved (abc pdr), 3 of 3 prove tasks; 2 of 2 cover tasks reached | all proved | `make formal` |
| `ucs_lnk_tx`: mismatches against the model; cells on the link against an independent image with a bit-serial CRC; in front of an element, "delivered" exactly when the cell left on its routed output | 0; 0 wrong cells; 0 disagreements (87 runs, 7 deliberate test bugs caught) | 0 | `make test-lnk` |
| `ucs_lnk_rx`: mismatches against the model and the frame-level judge; end to end through an element and the fabric, cells delivered but not received, received but not delivered, stray bytes, CRC errors | 0, 0; 0, 0, 0, 0 (59 runs, 5 deliberate test bugs caught) | 0 | `make test-lnk` |
| `ucs_ipc`: mismatches against the model on every link byte, UTOPIA enable, `irq` and APB response; system runs: cells lost without a named drop, duplicated, misrouted or out of order | 0 over 8.4 million clk edges, 19,469 cells into single controllers (one run is a listed known failure of its test's own delivered count, with no mismatch against the model); 0, 0, 0, 0 for 7,800 cells through the element and the fabric (135 runs, 10 deliberate test bugs caught) | 0 | `make test-ipc` |
| `ucs_opc`: mismatches against the model (level, `irq`, `pready`, reads, UTOPIA cells with an independent HEC, latencies); accepted cells lost other than where a reset loses them as specified | 0 over 2.0 million edges, 6,911 cells on UTOPIA; 0 (73 runs, 5 deliberate test bugs caught) | 0 | `make test-opc` |
| `ucs_tgen`: mismatches against the model, every link byte, `pready`, `irq` and read at every edge | 0 (53 runs, 4 deliberate test bugs caught) | 0 | `make test-tgen` |
| `ucs_tchk`: mismatches against the model and the injector's judge; injected faults reported as another class or not at all | 0; 0 (45 runs, 4 deliberate test bugs caught) | 0 | `make test-tchk` |
| port-controller system (16 ports through the fabric, and the 4x4 system): cells lost without a named drop, duplicated, reordered per connection, with a wrong header or HEC; counter sums of all blocks | 0, 0, 0, 0; equal in every run (26 runs, 4 deliberate test bugs caught) | 0 | `make test-pcsys` |
| port-controller system: high-priority latency, PHY to PHY, worst measured against the bound derived in the bench; a high cell alone on its output | 9,160 ns against 10,308 ns; 870 ns against 922 ns | within the bound | `make test-pcsys` |
| bring-up system (`ucs_tgen`, `ucs_fabric16`, `ucs_tchk`, `ucs_fsgen`): checker errors without an injected fault; delivered counts against the generator's; injected faults reported as their class | 0; equal; every one (34 runs, 4 deliberate test bugs caught) | 0, equal, every one | `make test-bringup` |
| bring-up system: latency of equal-priority flows contending at one element, against the traffic checker specification's bound | at most 3 frames, reached at full load | at most m - 1 <= 3 | `make test-bringup` |
| `ucs_ipc` at 500 MHz (`clk`) and 100 MHz (`line_clk`), after synthesis and floorplan, 3 `fakeram7_256x32` macros: worst setup slack WC / BC per clock, worst hold slack WC / BC | `clk` +500.1 / +732.4 ps, `line_clk` +1,800.5 / +1,910.6 ps; `clk` +47.3 / -2.3 ps (before clock tree synthesis and hold repair), `line_clk` +67.2 / +28.7 ps (9,087 cells) | >= 0 | `make synth-ipc` |
| `ucs_opc` at 500 / 100 MHz, after synthesis and floorplan, 1 macro: setup WC / BC on `clk`, on `line_clk`; hold WC / BC on `clk`, on `line_clk` | +395.5 / +688.1 ps, +1,620.0 / +1,831.1 ps; +47.9 / -1.9 ps (before clock tree synthesis and hold repair), +67.2 / +30.8 ps (3,852 cells) | >= 0 | `make synth-opc` |
| `ucs_tgen` at 500 MHz, 16 links, after synthesis and floorplan: setup WC / BC, hold WC / BC | +334.2 / +656.5 ps, +67.2 / +30.8 ps (87,980 cells) | >= 0 | `make synth-tgen` |
| `ucs_tchk` at 500 MHz, 16 links, after synthesis and floorplan: setup WC / BC, hold WC / BC | +603.0 / +785.8 ps, +67.2 / +30.8 ps (136,870 cells) | >= 0 | `make synth-tchk` |

The synthesis figures are timed on the floorplan database (ideal clocks, no wire
parasitics); each was printed by its make target on the block's current RTL, except
`ucs_fsgen`, `ucs_tgen` and `ucs_tchk`, whose figures are from before a textual cleanup of
their RTL (constants for literals, shown netlist-equivalent unit by unit with Yosys's
`equiv_make`, `equiv_simple` and `equiv_induct`; the `ucs_fsgen` top itself was not
compared, and its new parameter range check adds no logic).

## Known issues

Each line: what, and why.

- Fabric acknowledgements in the first cycles of a frame: when ta < ts+3, a front winner
  sees the back element's acknowledgement of the previous frame on that link over
  [ta+5, ts+8). This follows from the element's ack table applied per element (the
  specification, section "The 16x16 fabric"); a port controller takes its acknowledgement
  from [ta+10, te+3).
- 16x16 fabric, equal-priority flows that contend at both the front and the back element
  have no latency bound and can starve: each element's round robin rotates among its own
  requesters every frame, and the two rotations can lock in phase (inputs 0, 1, 4 and 5 all to
  output 0: inputs 1 and 4 never deliver; the bring-up bench sees it). The element's bound of
  three frames holds at every element; the traffic checker specification, "The round-robin
  bound", states where a flow's bound exists, and the system benches check it only there.
- Mutants: 13 of the 30 drawn lines are fabric wiring, because most data lines of the RTL
  are; no bound checker sees those faults (the checkers look at one element at a time), only
  the end-to-end checker and the composed model. The candidate list and the seed file of the
  draw are not committed; the table header gives the rule and the commands.
- Coverage: expression coverage is not measured. Toggle coverage counts a bit when one
  instance of its module was seen both rising and falling over all runs (per instance:
  99.4%, the misses being the swap path inside fabric instances, where the strap is constant);
  transitions caused by the first reset after random power-up contents still count. Cover
  counts are summed over all configurations, and the swap cover points follow the pin, so
  they also count where the swap logic is not built. The deliberate test-bug runs are not
  part of the coverage run, and the companion blocks are not yet in it (they join at their
  release).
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
- The proofs assert and release reset only at clock edges; reset pulses inside a cycle are
  exercised in simulation only (element, fuzz, fabric and gate-level benches).
- The element and fabric unit checkers pause their history checks for three edges after a
  reset pulse that no clock edge sampled, because their history predates the pulse; over
  those edges the model scoreboard, the end-to-end checker and the pin-level element
  checker still check. Long pulses cannot tell an internal flop's synchronous reset from an
  asynchronous one; the short pulses do.
- Formal run time: each sby task has a wall-clock limit of 900 s (30 minutes for the FIFO
  tasks). In CI the proofs run beside the simulation phases, which run under `nice` so that
  the proofs keep their cores; the longest, the FIFO's DEPTH 4 task with three synchronizer
  stages, took 760 to 1,070 CPU seconds in measurements on a loaded machine (pdr's effort
  varies with its timing), and the front-variant tasks fs5 and rec_fs5 about 220 and 180. A
  machine loaded by other work beyond what `nice` holds off can still time a proof out, and
  that fails CI. The FIFO proof at DEPTH 8 passed once outside CI in 37 minutes and is not a
  CI task; the FIFO proofs are safety properties only (flags stuck at full or empty would
  pass them; the FIFO tests catch that).
- Without any reset, the element checker's in-window data and ack checks for an output wait
  until a decision with a single eligible requester has fixed that output's pointer; the
  zero checks and unit checks run from the recovery point.
- The element bench never plans a frame start that a reset would swallow and never puts
  ta later than ts+4; those cases run only in the fuzz bench (and in random initial state
  and the fabric's reset runs), which has no directed cover counts of its own. The fuzz
  bench's short and long pulse counts can be slightly off when a random synchronous reset
  lengthens a pulse.
- The element bench drives its plan for a fixed number of edges, so its cycle budget cannot
  run out on a design that stops making progress; such a design fails on the scoreboard
  instead. The fabric bench also fails a run that completes no frame for 2,000 edges.
- `ucs_decode` and `ucs_fs_delay` have no unit checker of their own; the element checker,
  the model scoreboard and the proofs cover them.
- The fabric's end-to-end checker accepts any winner priority allows (the exact rotation is
  left to the model and the dedicated contention phases), skips the frames in flight after
  a reset, needs a reset first (fabric recovery without reset is checked by the model only),
  and, where several inputs of a front were eligible and none was delivered, accepts a zero
  acknowledgement from any of them over the full front window (the port-controller window
  check is exact).
- The SDC assumes a minimum input delay of 100 ps: the neighbour is an element or a port
  controller on the same board clock with outputs straight from flops (about 120 ps clock
  tree plus clock-to-output at BC). With 0 ps, hold repair at the inputs did not close.
  `rst_n` is constrained from placement on, as the flow's reset buffering requires.
- `make pnr` builds the element only as the front variant; the original and back variants
  (less logic) and a gate-level simulation of the fabric were not run. The gate-level bench
  checks outputs only, so an unreset control flop masked before the pins goes unnoticed.
- Most benches are built without C++ optimisation (`cxx=O0` on their bench lines), where
  the optimised build costs more than their runs would gain; the input port controller block
  bench, the element system bench of the input port controller, the trace block bench and the
  library benches are built optimised. Most of the test time is still builds, not runs.
- Bench code is written for Verilator's build size: Verilator 5.052 copies a module's functions
  and tasks, and package functions, into every call site with their constant-bound loops
  unrolled, so the larger benches keep plan and stimulus builders in classes, reach the APB
  master through a virtual interface handle, or mark loops `unroll_disable`. Such a mark before
  a loop that Verilator would not unroll anyway applies to a later loop instead; the bring-up
  and OPC system benches keep only marks that build, and a mark that lands on another loop
  changes the generated code, not what the bench does. A bench module that declares a class (the
  frame start generator benches) is not flattened into the top, and Verilator seeds each random
  power-up value by its scope: moving such a class changes the power-up contents that a seed
  gives. A `#` delay whose value is known only at run time (Verilator's ZERODLY warning) makes
  Verilator schedule the design for zero delays and grew the traffic generator bench by a sixth,
  so the benches' reset-pulse tests count such delays out in 1 ps steps.
- `ucs_fsgen` and `ucs_trace` are timed after synthesis and floorplan only (ideal clocks, no
  wire parasitics, `rst_n` not yet constrained); neither has been placed and routed.
  `ucs_lnk_tx` and the library cells have not been synthesized on ASAP7; the crossing
  constraints that the library specification gives integrators have not been run in a flow.
- Counter saturation (2^32 events) and the test cells' sequence and frame number wraps are
  out of reach by counting: the `saturate` and `wrap` tests of `ucs_fsgen`, `ucs_trace`,
  `ucs_ipc`, `ucs_opc`, `ucs_tgen` and `ucs_tchk` deposit the counters and numbers just below
  their limits (force and release by the design's flop names, which a rename breaks at the
  bench build). Verilator refuses a deposit into a checker's own `always_ff` copies, so the
  traffic generator's stream checker and the traffic checker's verifier checker are paused
  for the `wrap` runs (the models check every byte there); in the trace bench every
  assertion is off for the one edge of each deposit, since Verilator 5.052 ignores the scope
  of `$assertoff`. The trace comparator checker accepts a counter wrapping from 0xFFFF_FFFF
  to 0; only the bench's reads catch it. After 2^32 frames `ucs_fsgen` reports every frame as
  number 0xFFFF_FFFF (its `FRAME_COUNT` saturates, as specified).
- `ucs_trace`: an APB access to a memory that its engine owns is refused with PSLVERR in
  access cycle 2 (specification, "Indirect memory access"); software repeats it once the
  engine has ended. The random sessions reach such refusals rarely (10 in 10 runs); the
  directed `mem_refused` runs cover each engine state. No deliberate test bug in the RTL
  shows that those tests fail on a waiting bus; they failed on the register file from
  before the change in a run outside the list.
- Style: port widths in the module headers of the trace, frame start generator, traffic
  generator and checker units are literals: their named constants come from include files
  read inside the module body, which Verilog-2005 port lists cannot use.
- Library cells: the unknown-value checks of the RAM and CRC checkers cannot fire in
  Verilator, which is two-state; the synchronizer checker skips a multi-bit input's change to
  all zeros (a source reset). The RAM wrapper's undefined read data stays the same from one
  idle cycle to the next, so a design relying on it holding would not be caught.
- `ucs_lnk_tx`: in the 4x4 deployment with frames of 57 or 58 cycles every result (delivered,
  dropped or retry) leaves the next frame empty (a frame start can still cut the cell until
  ta+55, so the next offer cannot be taken in time); from 59 cycles, and in the fabric
  deployment from 57, a cell, new or retried, goes out in every frame (the fabric link
  specification, section "Throughput"). After a change of deployment between frames a launch
  can come one frame late. Its `frame_start` input reaches the link register's next-value
  logic through a few gate levels (a cut or a launch at LAUNCH 1 acts at that edge) and must
  come from a flop.
- A cell sent to an output that never acknowledges is retried without end when the retry
  limit is 0 (the reset value of `ucs_ipc` and `ucs_tgen`), and every cell queued behind it at
  that input waits: an output port controller acknowledges nothing until it is enabled (its
  `CTRL.EN` resets to 0). Enable the output side first, or program a retry limit; only a
  high-priority cell can pass a retried low one (`cell_new`).
- `ucs_ipc` and `ucs_opc`: a reset of either clock domain alone is defined (each
  specification's "Reset"): a crossing reset per domain, asserted at once by either pin and
  released through a reset synchronizer, clears both sides of the crossing together; the
  benches check it exactly with the bound checkers on. Its limits: (1) the assertion reaches
  flops of the other domain without a synchronizer, so at its fall one flop of the running
  side may sample a changing value once (the IPC's stage-s1 valid and `STATUS.LINE_OVF`; the
  OPC's transmitter start), a reset-domain crossing that simulation cannot show and no CDC
  tool here checks; (2) an OPC `rst_n` reset during a cell on UTOPIA completes it with 0x00
  octets, so the PHY forwards one corrupted cell (valid header and HEC if the reset fell after
  octet 5); (3) an OPC line reset needs `clk` running (its specification, "Reset"); (4) an IPC
  `rst_n` reset raises RxEnb* at an arbitrary point of the `line_clk` cycle, which the PHY must
  tolerate; (5) a cell that an IPC line reset abandons is counted nowhere, one an OPC line
  reset cuts is counted in `ACCEPTED` only; (6) the false paths from each reset pin to the
  other clock cover every path of the pin, not only its clears, and were not timed (the
  blocks are timed before placement only). The IPC bench judges the specification's window
  of either outcome through copies of its model with the reset moved across the window.
- `ucs_ipc`: strict priority is decided at selection edges (specification, "Offer and strict
  priority"); with `LAUNCH` 1 to 3 (the 4x4 default is 1), and in a frame that starts two or
  three edges after a `LAUNCH` write lowering it below 4, a high cell committed while a low cell
  is already offered goes out after that low cell's result. `STATUS.LINE_OVF` (line clock faster
  than the specified ratio) is never set by a test. The crossing is modelled for an ideal
  simulation; the extra synchronizer edge the library specification allows in silicon is not
  exercised. The IPC system bench uses one line clock for all ports, one connection table, and
  no resets.
- `ucs_opc`: a line clock at or above clk/2 is outside its specified ratio and not run; the
  receive offset and deployment must not change while the port is enabled. Near a full queue
  the block bench follows the design's level at 1 to 3 percent of takes, since it bounds the
  edge at which the line side frees a slot instead of modelling it edge by edge.
- `ucs_tchk`: its block bench's own judge is off in frames that span an `RX_OFFSET` change or a
  held frame start; only the model checks those frames.
- `ucs_tgen`: a drawn cell is never withdrawn, so with no retry limit a cell to a destination
  that never acknowledges is resent until reset (its specification, "Misuse").
- `ucs_fsgen` skew measurement in the fabric deployment with frames shorter than 62 cycles
  (`LAUNCH + 56`): the last bytes of a cell lie on the input links after the next frame start
  and count as that frame's arrival (offset 1 to 5), so every link reports an expect error; the
  element itself ignores them. Skew readings are meaningful from 62 cycles.
- The port controllers' specifications state no high-priority latency bound. The
  port-controller system bench derives two: about 0.92 us for a high cell alone on its output,
  checked on every such cell, and about 10.3 us where a port's high cells are spaced wider
  than that, dominated by the output controller's single FIFO of 16 cells (no priority
  there); high flows that contend at both elements have none. High-priority latency through a
  congested output is therefore up to about 9 us.
- The system benches run the blocks at their default parameters only (no NNI format, other
  table or queue sizes), with no reset in operation and none of the frame start generator's
  test modes; their latency bounds are not checked in the runs with output back-pressure. The
  input controller's retry-limit drops are not counted per priority, so with a retry limit the
  port-controller bench checks losses per port only. The bring-up bench's test-cell decode
  repeats the traffic benches' test-cell package on purpose (an independent computation);
  the four block-level system benches keep their own reporting code.
- Reset pulses between two edges in the companion checkers: the APB protocol checker's one-edge
  checks and the asynchronous FIFO checker's Gray-step checks are not judged at the edge after a
  pulse that no clock edge sampled (the pulse ends the transfer or clears the pointer unseen).
  The unit checkers that pause with `disable iff` and their pulse guard also drop any check that
  starts inside the pause, including real activity just after the pulse (found by reasoning and
  shown on a scratch bench; the APB checker therefore excuses only the consequence at that one
  edge); the models check those edges. The benches' APB writes ended by such a pulse run with
  the block idle only, not under traffic; the frame start generator and trace benches (10 ps
  clock) can place such a pulse in only three ways.
- `ucs_ipc` checkers: `a_tx_offer_held_in_flight` covers the offer's valid, priority, slot,
  destination and `cell_new`, not `cell_src` (the transmitter's checker `a_user_hold` covers
  that). The UTOPIA checker's enable assertions check one direction only: an enable that fails
  to fall where the cycle model says (a missing back-to-back cell) is caught by the block
  bench's model, not by an assertion.
- `ucs_ipc` queue RAM port: the head-word deadline when two selections in a row change the
  offered cell rests on delineation's entry spacing (specification, "Prefetch and byte
  schedule"); no test is known to reach that case. The block bench accepts a `QRAM_DATA` read
  anywhere from `s + 4` to `s + 7` (it does not model the port edge by edge), and its
  cut-and-read runs each use one setup offset. No test aims a `PORT` write to complete exactly
  at a cell's first offer, at which the cell keeps the old port (`port_enable` places first
  offers one edge after such a write). The system benches run the unassigned-cell rule in the
  UNI format only. `a_que_one_user` states an invariant that the grant equations give by
  construction, and `a_que_port_three_of_four` can fire only with `a_que_read_spacing` or
  `a_que_write_spacing`. With one slot per queue (`ipc_one`) the `priority` test fails its own
  delivered count, which assumes room for its bursts, while the design drops cells for a full
  queue as specified and agrees with the model at every edge: that run is listed as a known
  failure (`xfail`); the `back_to_back`, `nack_retry` and `enable` tests make the same
  assumption and are not run there. The runner takes any failure of an `xfail` run as the
  known one, so another fault shown only by that run would be hidden.
- `ucs_ipc` source port: only the block bench's port tests (`port_hold`, `port_corners`,
  `port_pop`, `port_enable`) change `PORT` while cells are present; the other block runs and
  the system benches write it once, before traffic, and `port_hold` exercises one queue, the
  one its seed draws. No bound assertion relates a cell's port to `PORT` at its first offer:
  the transmitter's checker compares later sends with the offer at the first launch, so a
  wrong but stable port, a wrong port at the first launch (with `LAUNCH` 4 or more the re-offer
  at `t0 + 1` comes before it) and a wrong port on a replaced low cell's return are seen by the
  model's comparison and the tests' tag checks only; a resend wrongly marked `cell_new` with
  another port would pass every bound check (reasoning, not run). The port-controller system
  bench does not check the tag's source field; the IPC system bench's own check compares it
  with the sending port on acknowledged sends only (each controller's model compares every
  send) and does not check the tag's priority bit.
- `ucs_ipc` supports a line clock up to `clk` only (its specification, "Clock crossing and
  clock ratio"). Its block bench compares queue RAM window reads only for words the model knows
  were written (the rest are undefined) and checks their completion edge only against the
  specified bound.
- `ucs_ipc`, `ucs_opc`, `ucs_tgen`, `ucs_tchk` and `ucs_lnk_rx` are timed after synthesis and
  floorplan only (ideal clocks, no wire parasitics); none has been placed and routed. The
  worst hold slack at the fast corner is -2.3 ps (IPC) and -1.9 ps (OPC) into a RAM macro's
  write data at that stage, before clock tree synthesis and hold repair. None of them is in
  coverage or mutants yet (they join at their release); the traffic checker's coverage build
  stops on a Verilator UNOPTFLAT warning in the first-error record tree of `ucs_tck_ferr`,
  which only the coverage instrumentation raises (its normal build is clean).

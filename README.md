# yellowwood-mma

yellowwood-mma is the matrix unit of a compute tile. It takes 256-bit commands from a vector core,
moves 4-D tensor tiles between AXI memory and a 256 KiB swizzled tile memory, computes
D = A·B + C on an 8 x 8 array of fused dot units into 128 KiB of accumulator memory, and stores
results through an epilogue. Software sees it through an APB4 register port and one interrupt.

```
 command port (256-bit)          APB4              interrupt
        |                          |                   ^
  +-----v--------------------------v-------------------+--+     +-----+
  |  cmd: queues, validation, dispatch, retire, registers |<--->| bar |
  +-----+----------------------+---------------------+----+     +-----+
        | LOAD                 | MMA                 | STORE, STORE_ACC
  +-----v------+      +--------v-------+      +------v------+
  | tdma load  |----->|      tmem      |----->| tdma store  |
  +-----^------+      | 64 x 4 KiB     |      +--^------+---+
        |             +--------+-------+         |      |
        |                      | operands        |      |
        |              +-------v------+          |      |
        |              | seq, opc,    |   +------+--+   |
        |              | dot 8 x 8    |<->|   acc   |   |
        |              +--------------+   +----+----+   |
        |                                      | rows   |
        |                                 +----v----+   |
        |                                 |   epi   |---+
        | AR, R                           +---------+   | AW, W, B
  +-----+-----------------------------------------------v-----+
  |                 AXI4 manager, 512-bit data                 |
  +------------------------------------------------------------+
```

The design is described in five documents under `doc/`. Interface covers the ports, commands,
registers and ordering, and Numerics gives the fused step and the epilogue arithmetic to the bit.
Architecture, Design review and Verification complete the set. Software uses `sw/ywm_regs.h`.

## Features

- Command port with three 32-entry queues and per-queue free counts, validation of every command
  at dispatch, dispatch and retire pointers, in-order retirement, 32 transaction barriers with
  phase, arrival and byte counts, a watchdog per queue, fault halt and clear, error log and
  interrupt.
- LOAD and STORE of 4-D tensor boxes with zero fill, burst merging, 4 KiB splits, 32 read and
  16 write tags, out-of-order completion, swizzled tile memory with a stated stall bound for
  every port, AXI error handling.
- MMA in FP16, BF16, TF32, E4M3 and E5M2 (mixable between A and B), INT8 with INT32
  accumulation, and FP4 (E2M1) with E8M0 block scales per 32 elements: M = 64, N = 8 to 256,
  K any multiple of the format's K-slice, C zero or from either accumulator tile at any column
  offset, double-buffered operand fetch, forwarding between chained MMAs, one array step per
  cycle in every format.
- 2:4 structured sparsity on A in every format: metadata fetched with the A slice, B selected per
  A element in opc and the dot units, four FP4 block paths for the sparse FP4 step, and a
  duplicate index faulting the MMA with ERR_SPARSE_IDX, the failing row and group in the error
  log and the region left exactly as Interface states.
- STORE_ACC through the epilogue: raw words, or per-column FP32 scale and bias with one
  rounding, optional ReLU and conversion to FP32, FP16, BF16, E4M3 or E5M2, INT32 words
  converted first, 32 values per cycle, and the absolute maximum of the in-bounds values
  written to its own one-element box.
- The default build and the builds without sparsity, FP4 or FP8 output pass lint and
  elaboration, and each has its own top-level test.

## Build and test

The tools are Verilator 5.052, slang, Verible's `verible-verilog-format`, Yosys with read_slang,
SymbiYosys, and Python 3.11 or later with the packages pinned in `dv/requirements.txt`. CI runs:

```
make lint test elab coverage formal mutants
```

The latest run of `.ci/run` on a clean clone with an empty HOME used all eight cores with no other
jobs beside it and passed in 817 s (717 passed, two known failures). An earlier run of the same
RTL and tests, beside four layouts, passed in 3,616 s. The last two-core run
(`taskset -c 0,1 .ci/run`), on an older tree of 634 tests, passed in 2,932 s against the
half-hour aim, and the cases added since then take about 4.5 minutes more on two cores
(Measured results).

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the default and the three reduced builds, and a check that every RTL source equals the output of `verible-verilog-format`, failing on each file that differs |
| `make test` | model tests, unit tests and the top-level tests of all four builds, with assertions on. It also measures the GEMM, chained-MMA, step-rate and accuracy targets and fails below them, and leaves line and branch coverage data of its runs in the build folder |
| `make elab` | Yosys elaboration of every build with opc and the 64 dot units as black boxes, and of each of their parameter sets alone with a proof that no output depends combinationally on an input, failing on latches, loops, undriven or multiply driven nets. cmd is also elaborated alone at full size, with a proof that its command ready, free counts and interrupt depend on no input and its APB response on no input but the barrier status. `ywm_rst_sync` is also read with `SYNTHESIS` defined, with a proof that its output is the last of its two flops, which `rst_ni` clears, and that no input reaches it through logic. One Yosys job per core, at most one per 4 GB of memory (`ELAB_JOBS` sets the count) |
| `make formal` | SymbiYosys proofs of barrier phase and counts, of the tile DMA's burst accounting, of LOAD and STORE completion and byte counts, of Store ordering in the write tags over the whole 40-bit address space, and of the stage bounds of LOAD progress, side by side, failing on any proof that is undecided or times out |
| `make mutants` | every row of the mutation table in `dv/mutants/mutants.tsv` (30 deliberate test bugs: 29 killed, 1 proved equivalent by an unbounded SymbiYosys miter proof, see Verification, Mutation testing). The named test cases and the equivalence proofs run first on the unchanged tree, then each fault is applied to a copy of the tree and run against its named cases. It uses half as many copies as cores, at most one per 4 GB of memory less one (`MUTANT_JOBS` sets the count), and one copy takes in turn the four rows whose cases run on the dot array testbench. It prints the wall and CPU time of the baseline and of every row |
| `make formal-long` | the SymbiYosys proofs too long for CI: the retire bound of LOAD progress (about 12 CPU-minutes) |
| `make test-top-long`, `make test-gemm` | the long random top-level streams, the soak of mixed command streams and the random error soak (`YWM_SOAK_SEEDS` seeds each, 100 unless set, from `YWM_SOAK_FIRST_SEED` and `YWM_SOAK_FIRST`), one soak stream from every random initial state of simulator seeds 1 to `YWM_INITIAL_STATES` (64 unless set), and the GEMM utilization runs alone |
| `make coverage` | reads the Verilator line and branch coverage and the cover points that `make test` left in the build folder, and checks them against the targets |
| `make -C syn synth-unit`, `make synth` | ASAP7 synthesis and per-stage timing of one dot unit, and synthesis of every unit with timing of the whole block and of every unregistered path between units, setup at WC and hold at BC, failing on any negative slack, and a breakdown of seq's cells |
| `make -C syn seq-breakdown` | the generic-gate part of seq's breakdown alone, without the flow (about 4 minutes and 1.2 GB) |
| `make pnr`, `make pnr-UNIT` | ASAP7 layout of every unit with the stock OpenROAD flow, or of one of them (`make pnr-bar`), outside CI. It fails when any layout misses (Layout) |
| `make netlist-xcheck` | every unit netlist of `make synth` alone in Icarus with the ASAP7 cell models, started from unknown state, failing on an unknown control output or a missing netlist (`NETLIST_VARIANT=pnr` takes the layout builds of bar, cmd and tdma) |
| `make netlist-top` | one top-level case in Verilator against the model with each unit in turn as its `make synth` netlist (the 64 dot units together), and ten cases of the dot unit test on the dot unit netlist, failing on any failed run or missing netlist (`NETLIST_WHOLE=1` runs the top-level case once with every unit as netlist) |

## Layout

`make pnr` lays out every unit through the stock OpenROAD flow scripts (`FLOW_HOME`, platform
asap7), from the one configuration in `syn/config.mk` and the one constraint file
`syn/constraint.sdc`, one after another, and fails if any of them misses. The block is far past
the 40,000 cells at which the requirements allow reduced sizes or a layout unit by unit, so each
unit is laid out alone, at a reduced size where it has a size parameter, or from its own
submodules as blocks. `make pnr-UNIT` runs one of them, and a unit that fails does not stop
the ones after it. `make synth` synthesizes and times the whole block at full size.

| Unit | How `make pnr` lays it out | Rule |
|---|---|---|
| dot | one dot unit alone, which writes its abstract | `pnr-dot` |
| dot array | `ywm_dot_array` at `Rows` = `Cols` = 2 with the unit abstract placed four times | `pnr-array` |
| bar | `Barriers` = 4 (of 32) | `pnr-bar` |
| cmd | `Depth` = 4 (of 32 entries per queue), `Barriers` = 4 | `pnr-cmd` |
| tdma | `ReadTags` = 4 (of 32), `WriteTags` = 4 (of 16) | `pnr-tdma` |
| tmem | full size, its 64 banks on a fixed grid (`syn/tmem_macros.tcl`) | `pnr-tmem` |
| acc | full size, its 128 banks on a fixed grid (`syn/acc_macros.tcl`) | `pnr-acc` |
| epi | unit by unit: `ywm_epi_lane`, `ywm_epi_vec`, `ywm_epi_amax` and `ywm_epi_pack` alone, each writing its abstract, then `ywm_epi` with them placed as macros, the lane 32 times | `pnr-epi_lane`, `pnr-epi_vec`, `pnr-epi_amax`, `pnr-epi_pack`, `pnr-epi` |
| opc | full size | `pnr-opc` |
| seq | full size | `pnr-seq` |

Only bar and the lane, maximum and packer blocks of epi have been laid out to a passing report
on the present configuration, and the dot unit on an earlier one. The table below gives the best
stage of each of the others, and `make pnr` fails (Known issues).

The dot array is laid out hierarchically. `make pnr-dot` lays out `ywm_dot_unit` alone and writes
its abstract (LEF and a Liberty model per corner) with the flow's `generate_abstract` step.
`make pnr-array` lays out `ywm_dot_array` at `Rows` = `Cols` = 2 with that abstract placed four
times as a macro, so it adds the operand broadcast and the array's clock tree to what the unit run
has timed. It fails at once when the abstract is missing or the unit RTL differs from the RTL the
unit was laid out from, by a SHA-256 digest that `make pnr-dot` keeps beside the abstract only
once the unit layout has passed its report. `syn/macro_params.tcl`
removes the unit instances' parameters, because a macro has none.

- **Dot unit.** Its grid (`syn/pdn_dot_unit.tcl`) is M1 and M2 rails with M5 and M6 straps every
  5.4 um and a VDD and a VSS strap on M7 every 10.8 um. The M7 straps are its power pins. Its
  signals route on M2 to M7, so the abstract blocks M1 to M7. Its 4,935 signal pins sit on M2 to
  M5, four tracks apart, each port on the edge that faces its wires in the array
  (`syn/dot_unit_pins.tcl`), and the die is sized for 30% utilization to give them room.
- **Array.** Its grid (`syn/pdn_array.tcl`) gives the channels the unit's own grid and runs VDD
  and VSS straps on M8, 0.96 um wide every 10.8 um, across the core, with M7 to M8 vias onto every
  unit's M7 pins. Its signals route on M2 to M7 in the channels, on M8 between the straps and on
  M9 over the units. The platform sets no RC on M8 and M9, so before extraction the array takes
  them from `syn/array_rc.tcl` (resistance from the platform's extraction rules, capacitance
  scaled from M7's by those rules).
- **Array floorplan.** The channel between the two columns carries the B pins of both units
  beside it, 3,617 wires that each run the height of the grid, and each side margin carries
  half as many, so the channels and margins are sized for those wires and not for area. The
  second row is mirrored about the x axis, which turns the A edges of both rows to the top and
  bottom margins and leaves only the accumulator and result wires in the channel between the
  rows. `syn/array_macros.tcl` places the units on the grid of `syn/array_grid.tcl`, and
  `syn/config.mk` sizes the die from the same widths.

  | Space | Width | Wires |
  |---|---|---|
  | Channel between the columns | 120 um | B of both columns' facing edges (3,617) |
  | Left and right margins | 60 um | B of the outer edges (1,825 and 1,792) |
  | Channel between the rows | 24 um | accumulator, result, clock, reset and step ports |
  | Top and bottom margins | 48 um | A of one row (1,251) |

  Every port of the array is held to the die edge at the end of the space its wires run in
  (`syn/array_pins.tcl`). The B ports of a channel are split between the top and bottom edges
  across its width, the A ports of a row sit under its units, and the accumulator, result and
  step ports are on the side edges beside the channel between the rows. The port buffers are
  placed at a density of 0.30, because they gather at the ends of the channels.
- **Constraints.** Every run uses the 3,125 ps clock. Inputs have a maximum delay of 150 ps and a
  minimum of 20 ps, and outputs a maximum of 150 ps and a minimum of 0 ps, because each unit port
  meets a register of a neighbouring unit. That register sits behind a clock tree like the unit's
  own, so a unit layout launches its inputs from the clock pin of one of its own registers (the
  first by name, `a_q[0]` in the dot unit) and the launch follows the insertion delay at each
  corner. A neighbour register can sit earlier on its tree than that one, so once the tree is built
  `syn/cts_input_launch.tcl` lowers the minimum input delay by the largest gap over both corners
  between that pin and the earliest register clock arrival, and hold repair in the CTS and global
  route stages and the final timing see the earliest launch. The
  array's neighbour sits behind the array's tree and a unit's, so its inputs launch at a unit's
  clock pin plus the unit layout's earliest register clock arrival at BC (minimum) and its latest
  at WC (maximum), read from the unit's report. One input delay serves both corners, so the
  array's WC hold is timed against the BC launch and its BC setup against the WC launch, both
  on the safe side. Hold is repaired to a margin of
  20 ps at both corners.
- **Report.** After the final report, `syn/pnr_corners.tcl` reads the constraints back from the
  timer and records the clocks, the data ports without their own minimum or maximum delay, and
  every other constraint. It records the timer's own constraint checks (unconstrained endpoints,
  register pins without a clock, ports without a delay, combinational loops), the Liberty files
  of each corner and the maximum slew, capacitance and fanout violations. It runs OpenROAD's
  antenna check and `check_power_grid` on VDD and on VSS, and counts the macros with a grid via on both supplies.
  At each corner it also moves the minimum input delay of the placed layout earlier by the gap
  between the launch register's clock arrival and the earliest register clock arrival, times the
  hold of the paths from the data inputs and sets the constraint back. The array and `ywm_top`
  launch their inputs otherwise, so their table says that this hold is not timed.
  `syn/pnr_report.py` then prints these checks with cells, area, slack, the register clock
  arrivals and the early-launch hold slack at the WC and BC corners, unrouted nets,
  router DRC violations, the power checks, wall time and peak memory.
- **Pass.** A run passes when all of the following hold:
  - the one clock is `core_clock` on `clk_i` with a period of 3,125 ps, and it is propagated
  - every data port has a minimum and a maximum delay of its own, and no other constraint or
    exception is set, apart from the false path from `rst_ni` in `ywm_top`
  - the timer finds no unconstrained endpoint, unclocked register or loop, and the WC corner
    reads the SS libraries and the BC corner the FF libraries
  - every net is routed, and the router reports no violation
  - no setup or hold slack is negative at either corner, and no slew, capacitance or fanout
    limit is exceeded
  - both power checks pass and every expected macro is on both supplies

  The ASAP7 technology files give no antenna rules and the libraries no fanout limit, so these
  two rows read n/a. A missing report, figure or power line, a line the script cannot read, a
  report that did not run to its end, or a check with no timed path fails the run.
- **Stale results.** Every file that the table reads must come from the run that wrote the final
  layout. The stage results must be in flow order, the route log and DRC report must lie between
  the global route and the final layout, the corner report must be newer than the final layout,
  and the time file must be of a run that succeeded and wrote the final layout. The flow's copy
  of the constraints must equal `syn/constraint.sdc`. The flow remakes a stage only when its RTL
  or constraint file changes, so `make pnr-UNIT` keeps a SHA-256 digest of every layout input
  (the unit's RTL, `syn/config.mk`, the constraint file and the layout scripts) with the layout
  and lays the unit out afresh when the digest of the last run differs. The report fails a
  layout whose digest differs from that of the present inputs. A run that finds the layout up to
  date keeps the wall time and peak memory of the run that made it. `make pnr` fails unless
  each unit's own rule ran to a passing report in that run, and it takes neither a changed
  `PNR_UNITS` nor `-i`.
- **Rerun.** `make -C syn pnr-corners-UNIT` runs both scripts again on the final layout in the
  work folder (`6_final.odb`, `.sdc` and `.spef`, and `3_place.sdc`) without a new layout.

| Layout | Cells, area | WC setup / hold slack | BC setup / hold slack | Early-launch input hold, WC / BC | Routing, power | Wall time, peak memory | Measured by |
|---|---|---|---|---|---|---|---|
| Dot unit, inputs launched from its register `a_q[0]` and hold repaired against its earliest register (register clock arrival 261.2 to 314.8 ps at WC, 157.2 to 194.3 ps at BC) | 65,156 cells, 8,372.4 um2 | 93.0 ps / 23.6 ps | 1,737.1 ps / 14.2 ps | 22.4 ps / 18.9 ps, from the earliest register at 261.2 and 157.2 ps against `a_q[0]` at 282.7 and 172.8 ps | every net routed, 0 DRC violations, VDD and VSS checks pass with 0 unconnected instances and shapes | 9,378 s on 6 threads and 2 router threads, 20.77 GiB peak resident, reached in the detailed route (6,332 s) | `make pnr-dot PNR_CORES=6 PNR_ROUTE_CORES=2` |
| bar at 4 barriers, inputs launched from its own register and hold repaired against its earliest register (register clock arrival 108.8 to 123.7 ps at WC, 59.4 to 69.8 ps at BC) | 8,064 cells, 957.0 um2 | 10.2 ps / 41.4 ps | 1,582.6 ps / 27.0 ps | 41.9 ps / 28.0 ps, from the earliest register at 108.8 and 59.4 ps against 111.5 and 61.6 ps | every net routed, 0 DRC violations, VDD and VSS checks pass with 0 unconnected instances and shapes | 2,906 s on 2 threads beside other layouts and a CI run, 3.34 GB | `make pnr-bar PNR_CORES=2` |
| epi lane block `ywm_epi_lane` (register clock arrival 118.2 to 140.9 ps at WC, 66.7 to 82.5 ps at BC) | 9,940 cells, 1,269.1 um2 | 1,629.7 ps / 55.5 ps | 2,426.4 ps / 32.4 ps | 55.2 ps / 34.1 ps | every net routed, 0 DRC violations, both power checks pass | 2,280 s on 2 threads, 3.32 GB | `make pnr-epi_lane PNR_CORES=2`, reported by `make -C syn pnr-corners-epi_lane` |
| epi maximum block `ywm_epi_amax` (register clock arrival 105.1 to 123.1 ps at WC, 58.0 to 70.4 ps at BC) | 9,652 cells, 1,056.8 um2 | 1,539.1 ps / 49.3 ps | 2,326.8 ps / 24.7 ps | 56.3 ps / 31.9 ps | every net routed, 0 DRC violations, both power checks pass | 1,914 s on 2 threads, 3.08 GB | `make pnr-epi_amax PNR_CORES=2`, reported by `make -C syn pnr-corners-epi_amax` |
| epi packer block `ywm_epi_pack` (register clock arrival 161.0 to 195.2 ps at WC, 90.1 to 115.9 ps at BC) | 16,917 cells, 2,317.7 um2 | 1,852.2 ps / 37.1 ps | 2,423.3 ps / 19.3 ps | 37.4 ps / 20.0 ps | every net routed, 0 DRC violations, both power checks pass | 4,275 s on 2 threads beside other layouts and a CI run, 5.64 GB | `make pnr-epi_pack PNR_CORES=2` |

The lane and maximum blocks of epi were laid out by their rules on the present configuration,
and their corner reports were then written again with `make -C syn pnr-corners-UNIT`, because
the report of the layout run failed on two faults of the report itself that were mended after it
(a constraint file that the flow copies after the final report, and an open count that read 7,134
on the lane inside the flow and 0 on the same layout loaded again, which was dropped, Known
issues). Those reruns pass every check. The packer block passed its rule on the present configuration
with the mended report. The dot unit row is of a layout made before the report's checks of
constraints, slew, capacitance and stale files were added, and its inputs digest is of an
earlier `syn/config.mk`, so `make pnr` lays it out afresh. bar passed
its rule on the present configuration with every check of the report, with the same figures as
its earlier layouts.

The other layouts stopped short of a routed layout. The best stage of each:

| Layout | Cells after the flow's synthesis | Best stage reached | Figures there | Why it stopped |
|---|---|---|---|---|
| Dot unit, present configuration | not recorded | global route, where the abstract that the array runs from was written | | route ended twice by the kernel while another layout ran beside it |
| 2 x 2 dot array | 4 unit macros and the array's own cells | clock tree synthesis, from an abstract written at the global route stage of a unit layout of the present unit RTL and configuration, whose run did not finish | 4,787 endpoints below the hold margin at WC, 5,660 hold buffers inserted, worst hold slack still -220.2 ps (`err_q[0]`), total -15.8 ns | the resizer's buffer limit, so the run failed in clock tree synthesis |
| cmd | 95,990 | global route, no overflow | worst setup slack 936.4 ps at WC, worst hold 20.05 ps at BC, 1,261 hold buffers, 2.55 GB | detailed route not run |
| tdma | 120,382 | global route, no overflow | worst setup / hold slack 409.5 / 30.1 ps at WC and 1,821.1 / 20.0 ps at BC, 3,041 hold buffers, 3.15 GB | detailed route ended by the kernel at 16.36 GB in its first pass. What else ran on the 24 GB machine then was not recorded |
| tmem | 192,829 and 64 banks | floorplan, every bank on both supplies | die 529.2 um square | placement not run |
| acc | 154,460 and 128 banks | placement | worst setup slack 1,181.8 ps with ideal clock, 237,821 instances at 47%, 2.42 GB | clock tree and route not run |
| epi block `ywm_epi_vec` | 91,278 | synthesis | | not laid out |
| epi | 35 block macros and about 16,000 cells of its own | not run | | needs the four block abstracts |
| opc | 357,244 | not run | | |
| seq | 967,494 | not run | | |

The figures of cmd, tdma and acc come from the flow's logs and reports of those stages, not from
the corner report. The size parameters of cmd and tdma change only the queue entries, the barrier
flags and the tag tables, so both stay past 90,000 cells. At the layout size of bar, a wait on a
barrier from 4 up is never released and ends only through the queue watchdog.

Because every unit port is budgeted as if a register of the neighbouring unit drove or captured
it, a path from logic in one unit into logic of another is timed in no layout. The timer of
`make synth` lists these crossings in its report and times each one in the whole block, for setup
at WC and for hold at BC, and a negative slack of either fails the target, as does one of the
whole block or of any unit's endpoints. `syn/check_crossings.py` fails the target when a crossing
has no row in the architecture notes (Unit boundaries, Block ports), when the two crossing lists
differ, or when the report has no crossing list or a line that it cannot read. The architecture notes say what counts as a crossing and give the reason for each unit
output that leaves no register.

`make synth` also appends a breakdown of seq to its report. The ASAP7 netlist keeps a name only on
the flops, so it gives seq's total cells and its flops by submodule and register. The rest is
split on a generic netlist of seq from Yosys without technology mapping, by submodule, by register
and by RTL section, with the multiplexers of each section counted. The two parts are not
comparable gate for gate.

## Netlist simulation

`make netlist-xcheck` runs every unit netlist of `make synth` alone in Icarus 13 with the
platform's RVT cell models (`NETLIST_RESULTS` names another set of netlists, and `NETLISTS` a
list of units). The flip-flops start unknown, the inputs stay unknown while reset is asserted and
go idle when it is released, and every control output must be known from the last cycle of reset
through the eighth cycle after it. The check also fails if the control outputs are already known
before reset, because the netlist would then not have started from unknown state. A missing
netlist fails its unit.

| Unit | Control outputs |
|---|---|
| cmd | command ready and free counts, APB ready and slave error, the three engine request valids, the aborts, the barrier init and arrival valids, the interrupt |
| bar | every output |
| tdma | LOAD and STORE request readys and done valids, tile memory lane enables, epilogue request valid and beat ready, every AXI valid and ready |
| tmem | reserved banks, operand response valid, DMA write readys and done flags, DMA and epilogue read readys and response valids |
| acc | MMA and epilogue read readys and response valids |
| epi | request ready, accumulator read valid, tile memory lane enables, beat valid |
| opc | step valid |
| seq | MMA request ready and done valid, operand request valid, step and C valids, accumulator read and write valids |
| dot unit | `d_o` from the seventh cycle after reset |

Data outputs and the fields that travel with a valid are not checked, because reset clears
neither the RAMs nor the operand registers. opc's error flag is one of these fields. The dot unit
has no control output and no flop with reset, because the array carries the step valid in its
own pipeline. Its check is that idle operands clear every unknown from `d_o` within the unit's
latency of seven cycles, its pin registers and six stages (`DotStages`, the step latency of 8
less opc's cycle). seq's accumulator write valid comes from its write register, which has a
reset, so it is checked from the last cycle of reset like the other outputs.

`NETLIST_VARIANT=pnr` runs the layout builds of bar, cmd and tdma instead, which it synthesizes
first with `make -C syn pnr-netlist-UNIT`. The tile memory and accumulator netlists instance the
RAM macros directly, so they run with our models of the two macros (`dv/netlist/fakeram_256x128.v`
and `fakeregfile_128x64.v`, written from the platform's Liberty pin lists). The target also sizes
the whole block from the unit netlists and runs `ywm_top_xcheck_tb` on the block netlist only
when Icarus would need less than `NETLIST_MEMORY_GIB` (3 by default). It then also checks the
values that Interface (Reset) gives.

`make netlist-top` runs one top-level case of `dv/top/tb_top.py`, `store_acc_n8_unaligned_start`,
in Verilator with one unit at a time as its netlist and the others as RTL. The 64 dot units are
replaced together. The case loads A and B, runs an FP16 MMA at N = 8 and K = 32 and two raw
STORE_ACCs, and the scoreboard compares memory, the error log and the barriers with the model. The
target then runs ten cases of the dot unit test on a 1 x 1 dot array whose unit is the netlist. The
accuracy cases are left out, because each takes about 10 minutes on the netlist, and so are
`c_zero_flag` and `fp4_block_masking`, which read unit (1,1). `NETLIST_WHOLE=1` runs the top-level
case once with every unit as its netlist. The top level itself (`ywm_top`, the reset synchronizer
and the step pipeline of the dot array, 299 cells in `make synth`) stays RTL in every run.

Each unit netlist is verilated and compiled alone into a library (Verilator's `--lib-create`), and
the top level instances the wrapper that Verilator generates for it, inside a module that takes
the unit's parameters and stops the run if any differs from the synthesized default. We do not
use hierarchical blocks for the netlists, because Verilator's top-level pass links every cell of
every instance before it replaces the block. The dot unit netlist as a hierarchical block passed
2.4 GB at 16 instances, against 0.7 GB at one. A library is the same mechanism that a
hierarchical block uses underneath, and each one is built and measured on its own. The libraries
are kept in the build folder, so a run with `NETLIST_WHOLE=1` after the unit runs builds only the
top level around them.

Verilator 5.052 decides whether to inline each cell instance after counting every instance of the
same cell model, so its inline stage takes time in the square of that count. Each library
therefore instances copies of the platform's cell models, which the script writes to the build
folder under the model's name with a `_copyN` suffix, at most 1,000 instances to a copy. A copy is
the platform's module text under another name, so the simulated logic does not change.

seq is verilated as eight libraries, because its 967,494 cells would take one library about 16 to
19 GiB at the per-cell figures below. The script orders the flops by name, with the flops that
have an asynchronous set or reset first, and gives each combinational cell the place of the first
flop in its fan-out cone. It cuts that order into eight parts of equal cell counts and writes
each part as a module whose nets to and from the other parts are port bits, and `ywm_seq_gates`
joins the parts. Every cell and net of the synthesized netlist is kept. A combinational path can
only cross from a lower part to a higher one, but flop outputs cross both ways, so Verilator
reports the wrappers of the parts as a combinational loop (UNOPTFLAT) and evaluates them until
they settle. The flops with asynchronous pins all go to the first part, with the tie cell that
drives those pins. The script fails if a clock, set or reset pin would take a net from another
part, because the Verilator manual warns that a clock passed from one hierarchical block to
another may not simulate correctly. `--split UNIT=N` on the script splits any unit for a trial,
and tdma in three and in eight libraries passed the top-level case
(`dv/netlist/netlist_sim.py top --units tdma --split tdma=8`), both with the generated wrappers
described below.
`NETLIST_LIBRARY_JOBS` sets how many libraries of one unit are built at once (1 by default), each
with the C++ compile jobs of `YWM_BUILD_JOBS`.

Verilator breaks a loop of wrappers at variables of its own choice and evaluates the loop again
while any of them changes. The wrapper that `--lib-create` generates picks its library's clocked or
combinational outputs by comparing two values of the library's call counter, which goes up on
every call, so a loop broken at that counter never settles (DIDNOTCONVERGE at time 0). The top level therefore takes a copy of each generated wrapper
(`NAME_wrapper.sv` beside the library) without the counter. The copy counts clock events, runs
the combinational update again after each one and always gives its outputs. The count changes
only at an edge, so it never enters a loop. The script fails if
the wrapper text is not the form that it expects, and it fails the run if Verilator reports a
loop through a call counter in the top-level build.

seq also drives the dot units and reads their results. Verilator takes a library's outputs as
combinational from all its inputs, so with the dot unit as a hierarchical block the seq parts
close a loop through the dot unit's own generated wrapper, which the script cannot replace. The
top level of the seq run therefore keeps the dot unit inlined as RTL (`DOT_LOOP_UNITS` in the
script), which makes it the largest top-level build of these runs.

Verilator 5.052 updates the platform's UDP flip-flops with blocking assignments, which lets data
pass two flops on one edge. The two flip-flop cells that the netlists use (`DFFHQx4_ASAP7_75t_R`
and `DFFASRHQNx1_ASAP7_75t_R`) are therefore replaced by nonblocking models in
`dv/netlist/asap7_dff_verilator.v`, and the combinational cells stay the platform's. The script
fails if a netlist holds any other sequential cell. Verilator has no unknown values, so these
runs start from random flop values and say nothing about X.

We measured the figures below under `/usr/bin/time -v`, which gives the peak of the largest
process, on the netlists of an earlier `make synth` run, whose cell counts the table gives. Both targets print them. Per cell the Icarus
figures are nearly the same for every unit (9.4 to 12.4 KiB to compile and 3.2 to 4.7 KiB to
run), and a Verilator library takes 17.6 to 21 KiB per cell to verilate. The C++ compile of a
library at two jobs takes 0.30 to 0.66 GiB, and 1.36 GiB for opc. The last column is the whole
`make netlist-top` run of one unit, which includes the ten dot unit cases.

| Netlist | Cells | Icarus compile | Icarus run | Verilator library | Top level around it | `make netlist-top` |
|---|---|---|---|---|---|---|
| bar | 41,473 | 0.49 GiB, 7 s | 0.18 GiB, 3 s | 0.78 GiB, 35 s | 0.43 GiB, 72 s | 0.78 GiB, 158 s |
| dot unit | 60,361 | 0.65 GiB, 7 s | 0.24 GiB, 4 s | 1.21 GiB, 59 s | 0.44 GiB, 107 s | 1.21 GiB, 283 s |
| tdma | 131,806 | 1.50 GiB, 16 s | 0.55 GiB, 11 s | 2.34 GiB, 144 s | 0.43 GiB, 78 s | 2.34 GiB, 310 s |
| acc with the 128 RAM macro models | 154,460 | 1.63 GiB, 20 s | 0.61 GiB, 17 s | 3.07 GiB, 212 s | 0.43 GiB, 62 s | 3.07 GiB, 362 s |
| tmem with the 64 RAM macro models | 192,829 | 1.86 GiB, 29 s | 0.64 GiB, 10 s | 3.51 GiB, 380 s | 0.42 GiB, 66 s | 3.51 GiB, 561 s |
| cmd | 234,634 | 2.45 GiB, 27 s | 0.87 GiB, 16 s | 3.95 GiB, 398 s | 0.43 GiB, 68 s | 3.95 GiB, 584 s |
| opc | 357,244 | 3.43 GiB, 162 s | 1.21 GiB, 27 s | 6.96 GiB, 869 s | 0.40 GiB, 52 s | 6.96 GiB, 1,177 s |
| epi | 463,695 | 4.50 GiB, 48 s | 1.59 GiB, 27 s | 8.06 GiB, 1,070 s | 0.31 GiB, 43 s | 8.06 GiB, 1,449 s |
| seq in eight libraries | 960,121 | 8.62 GiB, 125 s | 2.92 GiB, 51 s | 1.87 to 2.25 GiB and 99 to 146 s each, after a split of 1.58 GiB and 49 s | 2.30 GiB, 379 s, with the dot unit inlined | not measured in one run |
| whole block, the sum of the unit runs | 6,399,366 in the units | about 66 GiB, not run | about 24 GiB | one library at a time, epi the largest | | |

The peak of a library is reached when Verilator builds its scopes, before the optimizations
that options turn off. On the dot unit netlist, `-fno-dfg` with `-fno-gate`, and `--no-timing`,
left it at 1.21 GiB, and `-fno-inline` and `-O0` raised it to 1.57 and 1.92 GiB.
The Verilator figures in the table were measured before the libraries took copies of the cell
models, except those of seq. Its eight libraries were built three at a time
(`NETLIST_LIBRARY_JOBS=3`), and their C++ compiles at two jobs took 0.30 to 1.14 GiB and 48 to
218 s each. Its top level was measured with `netlist_sim.py top-build`, the step of `make
netlist-top` that builds it, around the same libraries.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| FP16 256 x 256 x 256 GEMM from memory, 160-cycle latency, store included, raw FP32 output | 87.8% of peak MAC slots | 85% | `make test` |
| FP16 GEMM as above, FP16 output through the epilogue | 88.3% | 85% | `make test` |
| E4M3 GEMM as above, FP16 output through the epilogue | 83.0% | 80% | `make test` |
| E4M3 GEMM as above, raw FP32 output | 82.2% | reported only | `make test-top-long` |
| Chained K = 16, N = 8 MMAs on one tile | 8 cycles per MMA, no idle array cycle | at most one idle cycle | `make test` (seq unit test and top level) |
| Long MMA of every format and the mixed FP8 pair | one array step per cycle | one per cycle | `make test` (top level) |
| Dependent chains of 2 and 6 MMAs at N = 8, 16 and 24 over one to four passes, FP16, E4M3, INT8 and sparse FP16 | no idle array cycle in any of the 48 shapes (8 cycles per one-pass N = 8 MMA) | at most one idle cycle at K = 16, and none in every shape (Interface, MMA issue) | `make test` (top level) |
| Soak: random streams of 30 to 200 mixed commands of every kind and format, under random memory timing and backpressure | 320 streams (39,102 commands): every byte, retirement count, error log and barrier equal to the model's, no hang | every output bit equal to the model, every command retired once in queue order | `make test-top-long` (soak cases) |
| One soak stream of 30 commands from the random initial state of each simulator seed from 1 to 64, with assertions on | 64 of 64 passed | every case passing from random initial state, with assertions on | `make test-top-long` (initial-state cases, eight of them in `make test`) |
| Long sparse MMA at N = 8 and N = 256, FP16 and FP4 | one array step per cycle | one per cycle | `make test` (top level) |
| Chained MMAs at N = 8 and K = 32, sparse FP16 (one pass) and dense FP16 (two passes), beside a 48 KiB LOAD into tile memory, apart from the banks of B and in them | one array step per cycle in both cases (8 and 16 cycles per MMA) | one per cycle apart from B, at most 5 cycles per 4 steps in the banks of B | `make test` (top level) |
| Chained two-pass sparse FP4 MMAs with scales at N = 8 and K = 256 beside a 48 KiB LOAD into tile memory, apart from the banks of B and in them | 16.00 and 16.71 cycles per MMA of 16 steps | at most 5 cycles per 4 steps in both cases | `make test` (top level) |
| Operand-port bytes per cycle, worst sparse case (FP4 with scales, N = 8, 16 passes) | 484 of 1,024 | no idle array cycle | `make test` (seq unit test) |
| Operand-port bytes per cycle, sparse FP16, N = 8, 16 passes | 448 of 1,024 | no idle array cycle | `make test` (seq unit test) |
| One operand read denied once, in turn each read of a sparse FP4 and a sparse FP16 MMA at N = 8 with 8 passes | no idle array cycle in any of the 108 runs | no idle array cycle | `make test` (seq unit test) |
| One operand read denied once, in turn each read of four two-pass sparse FP4 MMAs at N = 8 and an 8-pass one chained behind them | no idle array cycle in any of the 124 runs | no idle array cycle | `make test` (seq unit test) |
| The B read before a four-read A unit and then that unit's scale read denied, sparse FP4, N = 8, 8 passes | 65 cycles for 64 steps (known failure) | no idle array cycle | `make test` (seq unit test) |
| One 64-byte LOAD beat into the banks of B, moved over 32 cycles of a sparse FP4 MMA at N = 8 with 8 passes | 101 cycles from the gate to the interrupt at every position, as without the LOAD | no lost array cycle | `make test` (top level) |
| FP16 fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| BF16 fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| TF32 fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| E4M3 fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| E5M2 fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| E4M3 x E5M2 fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| FP4 with E8M0 scales fused steps correctly rounded, 100,032 random steps over 40 binades | 100%, none beyond the bound | 99.9% | `make test` (dot unit test) |
| Cells per dot unit, ASAP7 | 59,153 | | `make synth` |
| Dot unit alone at 3,125 ps, ASAP7, after synthesis | worst setup slack 618.4 ps at the slow corner (stage 2, `c_q` into `s2_path_sum_q`), worst hold slack 12.1 ps at the fast corner (`a_i[0]` into `a_q[0]`) | 0 ps or more | `make synth` |
| Whole block after synthesis at 3,125 ps, ASAP7, data pins only | worst setup slack 227.0 ps at the slow corner (seq's accumulator write register into the write data of the acc banks), worst hold slack 15.7 ps at the fast corner (`m_axi_arready_i` into tdma), and no negative slack at the endpoints of any unit | 0 ps or more | `make synth` |
| Unregistered paths after synthesis (crossings), each timed in the whole block | 34 crossings, each with its row in the architecture notes. Between units the worst setup slack is 905.4 ps (seq `acc_rd_req_o` into acc) and the worst hold slack 61.9 ps (cmd `store_req_o` into tdma). At the block ports they are 1,280.5 ps (`m_axi_bid_i` into tdma) and 15.7 ps (`m_axi_arready_i` into tdma) | 0 ps or more | `make synth` |
| Cells of the whole block after synthesis, ASAP7 | 6,340,540 and 192 RAM macros: 64 dot units 3,785,792, seq 967,494, epi 463,695, opc 357,244, cmd 234,634, tmem 192,829, acc 154,460, tdma 142,620, bar 41,473, top-level glue 299 | | `make synth` |
| `make synth` from an empty work folder, 3 jobs (the default `NUM_CORES=3`), beside the placement of the array layout and test jobs | 3,347 s wall time, 13.4 GB peak of its largest process (the timer, 647 s). Unit synthesis 42 minutes for opc (9.2 GB), 28 for seq (3.1 GB) and 26 for epi (3.0 GB) | | `make synth` |
| seq in generic gates, an estimate before technology mapping | 446,509 gates, 97,606 of them flops, 78,418 of those in the operand buffer. The generic synthesis took 103 s inside `make synth` | | `make synth` |
| Dot unit laid out alone, ASAP7, 3,125 ps, routed on M2 to M7 with M7 power pins, inputs launched from one of its own registers and hold repaired against its earliest register (Layout) | 65,156 cells, 8,372.4 um2, worst setup slack 93.0 ps (WC) and 1,737.1 ps (BC), worst hold slack 23.6 ps (WC) and 14.2 ps (BC), every net routed, no router DRC violation, VDD and VSS power checks pass | 0 ps or more, none unrouted, none, every instance connected | `make pnr-dot` |
| Dot unit layout above, hold of its input paths with the inputs launched from its earliest register | 22.4 ps at WC, 18.9 ps at BC | 0 ps or more | `make pnr-dot` |
| Dot unit layout run as above, 6 threads and 2 detailed-route threads, beside test jobs and a CI run in its last minutes | 9,378 s wall time, 20.77 GiB peak resident (detailed route 6,332 s, 21,784 MB peak in its log) | fits in 24 GB | `make pnr-dot PNR_CORES=6 PNR_ROUTE_CORES=2` |
| 2 x 2 dot array from a unit abstract, inputs launched at a unit's clock pin plus the unit's register clock arrivals | fails in clock tree synthesis, worst hold slack -220.2 ps after 5,660 hold buffers (Known issues) | 0 ps or more, none unrouted, none, every instance connected | `make pnr-array` |
| epi lane and packer blocks laid out alone (Layout) | 9,940 and 16,917 cells, worst setup slack 1,629.7 and 1,852.2 ps (WC), worst hold slack 32.4 and 19.3 ps (BC), every net routed, no router DRC violation, both power checks pass | 0 ps or more, none unrouted, none, every instance connected | `make pnr-epi_lane`, `make pnr-epi_pack` |
| bar at 4 barriers laid out, ASAP7, 3,125 ps, inputs launched from one of its own registers and hold repaired against its earliest register | 8,064 cells, 957.0 um2, worst setup slack 10.2 ps (WC) and 1,582.6 ps (BC), worst hold slack 41.4 ps (WC) and 27.0 ps (BC), no negative slack, every net routed, no router DRC violation, VDD and VSS power checks pass | 0 ps or more, none unrouted, none, every instance connected | `make pnr-bar` |
| bar layout above, hold of its input paths with the inputs launched from its earliest register | 41.9 ps at WC, 28.0 ps at BC | 0 ps or more | `make pnr-bar` |
| bar layout run on 2 cores (`PNR_CORES=2`) beside other layouts and a CI run | 2,906 s wall time, 3.34 GB peak memory | | `make pnr-bar PNR_CORES=2` |
| Synthesized bar at 4 barriers, from unknown state through reset | every output known from the last cycle of reset on | every control output known | `make netlist-xcheck NETLIST_VARIANT=pnr` |
| Synthesized cmd at its layout size (`Depth` 4, `Barriers` 4), from unknown state through reset | every control output known from the last cycle of reset on | every control output known | `make netlist-xcheck NETLIST_VARIANT=pnr` |
| cmd at its layout size (`Depth` 4, `Barriers` 4) after the flow's synthesis, ASAP7 | 95,990 cells, 12,671 um2, 130 s wall time and 1.06 GB beside other layouts. An earlier run of this target gave 91,349 cells and 12,262 um2 | under 40,000 cells | `make -C syn pnr-netlist-cmd` |
| tdma at its layout size (`ReadTags` 4, `WriteTags` 4) after the flow's synthesis, ASAP7 | 120,382 cells, 15,164 um2, 171 s wall time and 1.96 GB beside `make synth` and a layout | under 40,000 cells | `make -C syn pnr-netlist-tdma` |
| Synthesized cmd, bar, tdma, tmem, seq, opc, epi, acc and dot unit (`make synth` netlists), each alone from unknown state through reset | every control output known from the last cycle of reset on, and the dot unit's `d_o` from the seventh, on the netlists of the present RTL | every control output known | `make netlist-xcheck` |
| Synthesized whole block, from unknown state and in a top-level test | not run, Icarus would need about 75 GiB to compile the 6,340,241 cells of its units | both pass | `make netlist-xcheck`, `make netlist-top NETLIST_WHOLE=1` |
| Synthesized dot unit behind the RTL opc, ten cases of the dot unit test, Verilator | all ten pass, on the present netlist | every result equal to the model | `make netlist-top` |
| Top-level case `store_acc_n8_unaligned_start` with cmd, bar, tdma, tmem, opc, acc, epi and the 64 dot units each in turn as netlist, Verilator | all eight pass, each checked against the model, on netlists of earlier RTL. Again on the present netlists, with tdma as netlist only: pass | every result equal to the model | `make netlist-top`, `make netlist-top NETLISTS=tdma` |
| Top-level case as above with seq as netlist, in eight libraries | pass, checked against the model, in one `make netlist-top NETLISTS=seq` run with the wrapper copies, on the netlist before the accumulator write register: libraries 1.87 to 2.25 GiB each, built two at a time beside a CI run, top level 2.30 GiB in 679 s, case 4 s. The ten dot unit cases that the target runs after it were stopped unfinished | every result equal to the model | `make netlist-top NETLISTS=seq` |
| CI run (`make lint test elab coverage formal mutants`) on a clean clone with an empty HOME, all eight cores, no other jobs | 817 s (14 minutes), passed: tests 717 passed and two known failures in 388 s, proofs 22 passed in 63 s, mutants 29 killed and 1 proved equivalent in 112 s (four copies); 4,129 s user CPU time, largest process 3.66 GiB | half an hour (aim) | `.ci/run` |
| CI run (`make lint test elab coverage formal mutants`) on a clean clone with an empty HOME, all eight cores, beside four layouts on two threads each | 3,616 s (60 minutes), passed: tests 717 passed and two known failures in 2,687 s, proofs 22 passed in 136 s, mutants 29 killed and 1 proved equivalent in 237 s (four copies) | half an hour (aim) | `.ci/run` |
| CI run (`make lint test elab coverage formal mutants`) on a clean clone with an empty HOME, two cores at nice 10 beside the dot unit layout and other test runs, on an older tree of 634 tests without the Verible format check | 2,932 s (49 minutes), passed: environment 32 s, lint 149 s, tests 1,547 s (634 passed, six known failures), elaboration 560 s, coverage 11 s, proofs 233 s (20 passed), mutants 403 s (27 killed, 3 proved equivalent, one copy); 4,929 s user CPU time, largest process 3.9 GB | half an hour (aim) | `taskset -c 0,1 .ci/run` |
| Cases added since that two-core run, each group timed on two cores with its build ready | about 4.5 minutes of wall time in all: 174 s for the store ordering, write error and burst shape cases, 21 s for the random sweeps, and 76 s for the bank-stride and address cases, the write tag harness and its proof, and the model tests | | `make test` and `make formal` cases run with `taskset -c 0,1` |
| 64 x 256 STORE_ACC, FP16 output with scale and bias, no stalls | 512 beats in 559 cycles | at most 592 cycles (Interface, Store from the accumulator) | `make test` (epilogue unit test) |
| 128 KiB LOAD at 160-cycle latency | 58.3 bytes per cycle | | `make test` (tdma unit test) |
| 64 x 256 raw STORE_ACC | 1,206 cycles | | `make test` (tdma unit test) |

## Known issues

- A chain of one-pass sparse FP4 MMAs (K = 128) at N = 8 loses array cycles: each MMA needs nine
  operand-port accesses for its eight steps, and the B chunk columns and B scales of eight rows
  are not conflict-free together under the descriptor rules. A long chain loses one cycle per
  MMA. The seq unit test measures 4 idle cycles over the last 7 MMAs of a chain of 8
  (`sparse_fp4_one_pass_chain`, a known failure), fewer because the operands fetched before the
  first step cover the first MMAs. Every other sparse case without other traffic, two-pass sparse
  FP4 chains included, measures none.
- Two denied operand reads at the start of a pass can cost an array cycle at N = 8 although the
  rule of one denial in 5 cycles allows them. With the B read just before a four-read A unit and
  then that unit's scale read denied, five cycles apart, a sparse FP4 MMA of 8 passes takes 65
  cycles for its 64 steps (`two_denials_at_a_unit`, a known failure). A LOAD streaming into the
  banks of B could cause such pairs in long sparse FP4 MMAs, and no test streams a LOAD beside
  one. Interface promises full rate only for a single denied read.
- A chain of two-pass sparse FP4 MMAs (K = 256) at N = 8 beside a LOAD streaming into the banks
  of B loses 0.71 array cycles per MMA of 16 steps (`mma_rate_fp4_load_same_banks`). The LOAD's
  heads age behind the B reads and the A, metadata and A scale reads, which take every bank, and
  deny reads, and the chain leaves the port no idle cycle in which to make them up. The operand
  bound allows one denial in 5 cycles, so the case passes. With the LOAD kept off the banks of B
  the chain keeps 16 cycles per MMA (`mma_rate_fp4_load_other_banks`).
- `make synth` times the block after synthesis only, so wires, placement and the buffering of resets
  and of the operand fan-out from seq and opc to the 64 dot units are not in its slack. It needs
  about 14.5 GB free. Its largest process is the timer at 13.4 GB, and the synthesis of opc (9.2 GB)
  runs beside that of seq (3.1 GB) and the generic synthesis of seq. If the machine runs out of
  memory, the kernel ends the largest job, opc's Yosys, and the run fails.
- The unregistered paths between units (Architecture, Unit boundaries) are timed only by
  `make synth`, before placement, because `make pnr` lays out each unit alone and budgets every
  unit port as a register of the neighbouring unit.
- seq is 967,494 ASAP7 cells (`make synth`), a seventh of the block. In generic gates it is
  446,509. Most of that is the 64-to-1 row multiplexers that pick the eight rows of a step from
  the banks and the row multiplexer of the B returns, and the double-buffered A slice and
  metadata with the kept scale chunk. A sparse FP4 step uses all 128 bits of a
  metadata chunk, so metadata is kept whole.
- A LOAD or STORE of rows shorter than 64 bytes that are contiguous in memory, at a tmem stride
  that puts several lanes of one beat in one bank (16-byte rows at stride 64 with no swizzle),
  needs several grants of that bank per beat. It then runs below one beat per cycle, and the DMA
  head bound of Interface is not shown for it (design review, M4). The `bank_rows_*` top-level
  cases run 16-byte and 32-byte rows at stride 64 without swizzle and at stride 65 with SWZ_2,
  and their data and bursts are right. A 2 KiB LOAD of 16-byte rows at stride 64 takes 304
  cycles from acceptance to retirement, against 213 at a conflict-free stride, and the other
  three shapes lose at most 29 cycles. The cases log the rate and do not check it.
- `make pnr` fails. Of its layouts only bar and the lane, maximum and packer blocks of epi have
  passed on the present configuration, and the dot unit on an earlier one. The others stopped at
  the best stages that Layout gives, and the 2 x 2 dot array failed in clock tree synthesis (its
  own item below). Only two of them ran a stage past their best. The kernel ended the route of
  the dot unit on the present configuration twice while another layout ran beside it, and tdma's
  detailed route at 16.36 GB, about 10% into its first pass. What else ran beside tdma's route
  was not recorded. Neither run shows how much memory its route needs alone. epi, opc and seq
  have not been laid out. epi needs the abstracts of its four blocks, and `ywm_epi_vec` has only
  been synthesized.
- The layout report does not look for opens beyond the router's own unrouted and DRC counts. The
  disconnected mark that OpenROAD's antenna check leaves on a net read 7,134 nets on the epi lane
  layout inside the flow and 0 on the same layout loaded again, so it depends on what ran before
  it in the process, and the check was dropped. ASAP7 has no antenna rules, so the antenna check
  itself finds nothing to check.
- The 2 x 2 dot array fails in clock tree synthesis. After the tree is built, 4,787 endpoints,
  among them the array's own pipeline registers, are below the hold margin, the worst at
  -275.8 ps, and the resizer reached its buffer limit after 5,660 hold buffers with -220.2 ps
  left at `err_q[0]`. Part of this comes from the array's one input delay for both corners
  (Layout, Constraints), which times WC hold against the BC launch. Why the array's own
  registers fall so far below has not been analysed. The earlier runs on 80 um channels stalled in global route instead, and the
  present floorplan (Layout, Array floorplan) has not reached global route. The constraint has
  not been changed.
- Operand-port denials are not seen at the block ports, so no top-level case shows which read a
  LOAD beat denies. `mma_rate_fp4_beat_same_banks` moves one LOAD beat into the banks of B over
  32 cycles of a sparse FP4 MMA and loses no cycle. The seq unit test denies operand reads
  directly (Verification, Not covered yet).
- One unit output still reaches logic in the next unit without a register on either side, so the
  unit-by-unit layouts of `make pnr` do not time that path whole: seq's accumulator read request
  into acc. `make synth` times it in the assembled block, without wires. The architecture notes
  (Unit boundaries) give the reason and the cost of registering it.
- The synthesized whole block has not been simulated, neither from unknown state nor in the
  top-level case (Netlist simulation). Icarus would need about 75 GiB to compile the 6,340,241
  cells of its units. `make netlist-top NETLIST_WHOLE=1` builds one Verilator library at a
  time, epi's at 8.06 GiB the largest, but it has not been run. The top level's own reset
  synchronizer and wiring are therefore not checked from unknown state.
- `make netlist-top` has not run on every netlist of the present RTL. `make netlist-top
  NETLISTS=tdma` passed with the wrapper copies on the present netlists, its top-level case with
  tdma as netlist and the ten dot unit cases on the dot unit netlist (327 s, 2.54 GiB peak).
  seq's top-level case passed with the copies on a netlist before its accumulator write
  register, and bar's on the netlist of an earlier run. The other units passed with the
  generated wrappers, before the copies, on netlists of earlier RTL (Netlist simulation). Both
  targets need the netlists of `make synth` and fail without them.
- `make coverage` over the runs of `make test` gives 97.8% of lines (807 of 825) and 98.6% of
  branches (1,069 of 1,084) of the RTL, every unit above 90%, and every cover point bin hit (per
  unit in Verification). The error log's overflow count saturating at 0xFFFF and opc's branch
  of the build without FP4, which no coverage build contains, are not tested. Verilator 5.052
  does not count 14 case items and if branches of seq and tdma functions that return from
  inside them, although they run.
- The LOAD and STORE completion and byte-count proofs of `make formal` hold for small boxes only
  (at most 64 elements a row and 1 or 2 in each outer dimension) and for engines built with two
  read or write tags, leave STORE_ACC out, and show that a command completes at most once and
  only after its work has landed, not that it completes.
- The LOAD progress proofs are bounded and hold for a box of one row, two read tags, at most two
  LOADs in the engine and a fair subordinate and tile memory (Verification, LOAD progress).
  `make formal` proves, to a depth of 29 cycles from reset, that a live LOAD at the head has
  left the walker, the cutter and AR and ended its read bursts within 13, 17, 19 and 26 cycles.
  That the first LOAD after reset retires within 55 cycles is proved to a depth of 58 cycles by
  `make formal-long` only, because it takes about 12 CPU-minutes. That budget is not exact, and
  the longest retire found is 41 cycles, an aborted head that waited for the read bursts of the
  LOAD behind it. Later LOADs are argued, not proved, to meet the same bounds. STORE progress
  and the release of a waiting command once its barrier's phase flips are not proved.
- The epilogue's scale and bias buffer is 16 Kbit of flops, because every cycle reads a whole
  32-word group.
- softfloatpy has no FP8 formats, so the model's E4M3 and E5M2 conversions are checked through
  softfloat FP32 rounding at the FP8 quantum and against ml-dtypes.
- The top level supports only the 8 x 8 array; the array parameters serve the dot array's own
  builds.
- Mutation rows 2, 4, 10, 28, 29, 31 and 43 name a tdma case that fails on an RTL assertion
  (`done_within_expected`, `r_last_matches_len`, `write_within_expected`, `out_beats_cover`,
  `pipeline_empty_at_start`, `lane_held`, `done_in_order`), and row 42 the command unit test,
  which fails on `outstanding_matches`, not on a check of the testbench. Row 9 is caught by
  the cycle watchdog of `load_fill_both_sides`, which is set to 1,000 cycles, about eight
  times the length of the case, because the load never finishes.
- CI misses its half-hour aim on two cores. On eight cores the latest run passed in 817 s with no
  other jobs beside it, and an earlier one in 3,616 s beside four layouts (Build and test).
  `taskset -c 0,1 .ci/run` passed in 2,932 s (49 minutes) on an older tree of 634 tests, and the
  cases added since then take about 4.5 minutes more on two cores, measured group by group. The suite keeps both cores busy, so only
  less CPU time can shorten it (Verification, Run time).
- Survivors of `make mutants` are proved equivalent by SymbiYosys miter proofs instead of eqy or
  mcy, which the requirements name. Verification (Mutation testing) gives the reason.
- A barrier wait reads the level of the phase bit, so two completions of a barrier ahead of a
  wait on it are not seen (Interface, Waits), and the wait ends only through the watchdog or a
  third completion. `barrier_two_phases_then_wait` in `dv/top/test_chain.py` runs both.

Verification
============

We verify yellowwood-mma against one transaction-level reference model,
written in Python from Interface and Numerics by engineers who do not read
the RTL bodies. The model takes the same command stream as the engine and
predicts every byte written to memory, every register value, every
retirement and every error record. Where the model and the RTL disagree,
the specification decides which one is fixed. Expected values always come
from the model or from an independent implementation, never from the
design.

Model
-----

The model lives in ``dv/model``. It decodes commands, keeps the queues,
tensor tables and barriers, walks boxes, and computes MMA steps bit for bit
with the contract of Numerics.

* ml-dtypes decodes the element formats.
* Python fractions give the exact sum of every step, which the accuracy
  check compares against.
* NumPy float64 matmul cross-checks whole MMAs where float64 is exact
  enough to do so.
* softfloatpy checks the epilogue conversions.

Testbench
---------

Top-level tests drive ``ywm_top`` with cocotb 2.1 and pyuvm, built with
Verilator with assertions on (``--assert``). cocotbext-axi provides the
memory subordinate, cocotbext-apb the register master, and cocotb-coverage
the cover points. The hardest units also get a testbench of their own. The
dot array has one in ``dv/unit/dot``.

Every top test runs these checkers.

* An AXI protocol checker watches all five channels, including W beats
  owed on accepted AWs and the IDs of outstanding bursts.
* A box checker fails any burst that addresses a byte outside its
  command's box or the tensor bounds, any write strobe outside them, any
  burst over 16 beats and any burst crossing 4 KiB.
* A retirement checker reads RETIRED and POINTERS and matches every
  retirement, in order and exactly once, against the model.
* When the stream has drained, memory and the error log are compared with
  the model.

Every test uses a fixed seed and has a cycle watchdog that fails it. The
memory model adds random latency and random ready and valid gaps on all
AXI channels, so backpressure is present in every test. Tests start from a
random initial state (Verilator ``--x-initial unique``), and the RAM models
start with random contents.

Reset is tested alone, in mid-traffic with reads and writes outstanding,
and with a command and an APB access in the first accepted cycle after
reset ends. The memory model is reset with the block, as the shared
ARESETn requires.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Checks
   * - ``test_r1_double_buffer``
     - Double-buffered loads at long memory latency. No operand is read
       before its barrier and no buffer is overwritten under a running MMA.
   * - ``test_r2_store_error_tags_full``
     - SLVERR on a B response with all 16 write tags in use. Owed W beats
       go out with WSTRB zero and no AW follows the error.
   * - ``test_r3_full_queue``
     - MMA queue full of waiting MMAs while the LOAD they wait for still
       enters, and the blocked stream ending through the watchdog.
   * - ``test_r4_barrier_overshoot``
     - Arrivals that overshoot the bytes, an extra arrival, an arrival on an
       uninitialized barrier. Each faults once and is not applied.
   * - ``test_r5_reset_mid_traffic``
     - Reset with bursts outstanding, then a command and an APB access at
       the third rising edge after reset.
   * - ``test_r10_gemm_utilization``
     - 256 × 256 × 256 GEMM from plain row-major operands at 160 cycles of
       memory latency, store included. Reports utilization and STORE_ACC
       cycles per tile.
   * - ``test_r11_axi_box_checker``
     - Boxes over every tensor edge, negative starts, absolute maximum
       inside and outside the bounds, under the box checker.
   * - ``test_s1_store_order``
     - Overlapping STOREs with bursts outstanding. The later data stands.
   * - ``test_s2_load_error_older_intact``
     - Read error on a younger LOAD while older LOADs are in flight. Older
       data lands in full and the faulting and younger LOADs write nothing
       more.
   * - ``test_s4_store_acc_unaligned``
     - STORE_ACC at element offsets that are not 16-byte aligned, over
       tensor edges, with the absolute maximum.
   * - ``test_s5_barrier_init_order``
     - BARRIER_INIT behind running commands of its queue, and an INIT in
       the same cycle as arrivals on the same barrier.
   * - ``test_mma_chain_k16``
     - Chained K = 16 MMAs into one tile at N = 8 and larger. Counts idle
       array cycles between MMAs.
   * - Dot unit tests
     - Accuracy runs per format, directed numeric corners, INT8 corner
       a = b = −128 and the FP4 case of the design review (when those
       formats land).

Random top tests run mixed command streams across all three queues with
random boxes, swizzle modes, barrier graphs, AXI errors and APB traffic,
and check everything against the model.

Corner cases
~~~~~~~~~~~~

The requirements name these cases, and each has a directed test.

* Subnormal products cancel to zero, and the result is +0.
* E4M3 specials meet E5M2 specials in mixed MMAs.
* Duplicate 2:4 indices are reported as ``ERR_SPARSE_IDX``.
* Tile edges are zero filled, on every side of the box.
* An AXI error arrives in mid-load while the MMA and store queues run, and
  those queues drain normally.

Accuracy
~~~~~~~~

For each float format, 100,000 random fused steps with exponents spread
over 40 binades are run through the dot array and the model. At least
99.9% must be correctly rounded against the exact sum, every miss is printed
with its inputs, and no miss may exceed the bound of Numerics,
(terms + 1)·2\ :sup:`emax−48` plus half an ulp of the result. Every output
must also equal the model bit for bit. INT8 must be exact.

Performance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 46 20 34

   * - Target
     - Required
     - Measured by
   * - GEMM utilization, FP16
     - ≥ 85%
     - ``test_r10_gemm_utilization``
   * - GEMM utilization, FP8
     - ≥ 80%
     - ``test_r10_gemm_utilization``
   * - Idle array cycles between chained K = 16 MMAs
     - ≤ 1
     - ``test_mma_chain_k16``

Measured values are reported by ``make test``.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Bins
   * - Commands
     - Each opcode in each queue it may enter, with and without wait,
       arrival and interrupt flag
   * - Validation errors
     - Every code of the validation table, on every command kind that can
       raise it
   * - Barriers
     - Phase flip 0 to 1 and 1 to 0, wait met at once and after waiting,
       ``ERR_BAR_UNINIT``, ``ERR_BAR_COUNT``, ``ERR_BAR_BYTES``, arrivals
       of two and three queues in one cycle, INIT and arrival in one cycle
   * - Queues
     - Each queue full, empty, going empty, halted, accepting while halted
   * - Watchdog
     - Expiry in each queue, limit changed while a head waits
   * - Halt and clear
     - HALT_CLEAR before and after the queue drains, on a queue that is not
       halted
   * - AXI errors
     - SLVERR and DECERR on an R beat and on a B response, first, middle
       and last beat of a burst
   * - Zero fill
     - Box over the low and high side of each dimension, box entirely
       outside the tensor
   * - Row ends
     - In-bounds row end not 64-byte aligned (16-byte-beat burst)
   * - Bursts
     - Rows merged into one burst, burst split at 4 KiB, 16-beat bursts
   * - Tags
     - All 32 read tags in use, all 16 write tags in use, AW held by an
       overlapping burst
   * - tmem
     - Aged-priority grant of each 4-lane port over the operand port, two
       aged lanes on one bank, every swizzle mode
   * - acc
     - MMA and epilogue alternating on one tile, reads of different tiles
       in one cycle
   * - Forwarding
     - Result forwarded into C at N = 8, within an MMA and across chained
       MMAs
   * - Numeric classes
     - For each format: zero of each sign, subnormal, normal, largest
       finite, infinity and NaN where the format has them, for A, B and C,
       and results that are subnormal, overflow or cancel exactly
   * - Error log
     - Log full, overflow count, pop on empty, fault and pop in one cycle
   * - Interrupt
     - Each IRQ_STATUS bit set, cleared, and set in the cycle it is cleared

CI targets
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Contents
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang on each shipped build, every
       waiver with a written reason
   * - ``make test``
     - Model, unit and top tests with pytest, directed and random on fixed
       seeds, with the performance figures
   * - ``make elab``
     - Yosys reads the whole design and finds no unintended latch,
       combinational loop, undriven or multiply driven net

Once every unit runs at the top level, CI adds three more targets.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Contents
   * - ``make coverage``
     - 90% of RTL lines and branches and every cover point above, every
       exclusion with a reason
   * - ``make formal``
     - SymbiYosys proofs of barrier phase and counts and of burst accounting
       (every tag freed exactly once, no beat lost or duplicated), each with
       its depth stated, and the same properties as concurrent SVA in
       Verilator
   * - ``make mutants``
     - 30 one-line RTL faults drawn across the units, half in control
       logic, each applied to a copy and run against the test that should
       catch it

``make synth`` times the full-size design and ``make pnr`` lays out a
2 × 2 dot array build. Both run outside the per-landing CI.

Not yet covered
---------------

* TF32, E4M3, E5M2, INT8 and FP4 operands, 2:4 sparsity and the epilogue
  arithmetic are not built, so their tests, cover points and accuracy runs
  are not run yet. Only FP16 and BF16 MMAs and raw STORE_ACC are checked.
* The FP8 utilization target cannot be measured until FP8 is built.
* ``make coverage``, ``make formal`` and ``make mutants`` are not in CI
  yet, so no coverage figure, proof or mutant result is claimed here.
* The synthesized netlist has not been simulated, and no layout has been
  run.

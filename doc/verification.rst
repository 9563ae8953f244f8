Verification
============

We verify yellowwood-mma against one transaction-level reference model,
written in Python from Interface and Numerics without reading the RTL
bodies. The model takes the same command stream as the engine and predicts
every byte written to memory, every retirement, every error record and
every barrier state. Where the model and the RTL disagree, the
specification decides which one is fixed. Expected values come from the
model or from an independent implementation, never from the design.

Model
-----

The model is in ``dv/model``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Contents
   * - ``commands.py``
     - Command encoding and decoding, field for field as in Interface
   * - ``formats.py``
     - Element formats, decoded with ml-dtypes
   * - ``numerics.py``
     - The fused step of Numerics, one step at a time, and the exact sum
       in Python fractions
   * - ``engine.py``
     - Queues, validation, tensor tables, barriers, box walker, tile
       memory with swizzle, accumulator, error log and a vectorized fused
       step for whole 8 × 8 blocks
   * - ``stimulus.py``
     - Random operands with exponents spread over a chosen number of
       binades, exact-value operands for NumPy checks, and the tile-memory
       byte layout of operand and scale rows

The model does not model time. It runs the queue heads in turn, which
gives the same result as the engine whenever every access shared by two
queues is ordered by a barrier, as Interface requires. Reading tile or
accumulator memory that was never written, or that a cancelled or faulted
command may have left partly written, raises an error in the model instead
of predicting a value.

A command cancelled behind a decode error or a watchdog expiry has no
effect, because its queue dispatched nothing after the faulting command.
An AXI or barrier error is found after younger commands may have started,
so the model leaves the destinations of the LOADs, STOREs and STORE_ACCs
cancelled behind it undefined. A TENSOR among them, up to the
first command that waits, may already have written its entry. The model
keeps both values of such an entry, gives a cancelled LOAD or store behind
it the union of both footprints, and raises an error if a later command
uses the entry before a TENSOR writes it again. A byte of the faulting
store itself holds its old value or the stored one, and a byte that two
faulting stores wrote with different values is left undefined.

A byte left open in memory, by a faulting or cancelled store, a cut MMA
(below) or a reset, is compared exactly again once a later store that
completes writes it. Interface defines the byte at that point. A store that
completes after a fault in its queue entered after HALT_CLEAR, and the halt
ends only when every started store has reported done. Its AWs also wait for
the B response of every overlapping burst still outstanding (Store
ordering), so its data stands over anything the earlier stores left. A
reset drops every burst in flight at the memory.

MMAs cancelled behind a barrier error follow the cut rule of Interface
(Younger MMAs). The model lists their steps in issue order with the block
each one writes. A STORE_ACC that reads a word one of them may have
written leaves that word's bytes open in memory, and the test passes the
words it reads back to ``resolve_cut``. That call returns the cuts that
explain every word read back so far, and an empty list fails the test.

The model runs a fault as soon as its inputs allow, while the engine finds
an AXI or barrier error later. A command submitted after the model's fault
may therefore still have been accepted, and even started, before the queue
halted, and the model treats it as queued behind the fault. A testbench
that has read the halted bit of QSTATUS can call ``halt_seen``, and from
then on a command sent to the halted queue has no effect, as Interface
states. ``clear_halt`` ends the halt in the model. Note that whether a
younger command waits is judged on the barriers as the model holds them at
its fault, and for a late fault the engine may have seen more arrivals by
then, so a TENSOR behind a waiting command can be missed.

A sparse MMA reads K/2 stored values per A row, the metadata rows and B at
64 bytes per row and pass, and forms each pass from the B elements that the
metadata selects. When a pass holds a duplicate index, the model writes the
blocks that Interface says were issued before the faulting step, logs
``ERR_SPARSE_IDX`` with the row and group of the detail, and leaves the
regions of the younger MMAs it cancels unchanged.

The model follows the built feature set. ``BUILT_FORMATS``, ``SPARSE_BUILT``
and ``EPILOGUE_RAW_ONLY`` at the top of ``engine.py`` (and the matching
arguments of ``Engine``) hold the built set, and the model tests of the
``ERR_FEATURE`` rule pass a smaller set explicitly.

Test files
----------

Every test runs under pytest. cocotb test modules are named ``tb_*.py`` and
are built and run with Verilator through ``dv/common/ywm_build.py``, with
assertions on (``--assert``), random initial values (``--x-initial
unique``) and a fixed seed. Every cocotb test has a cycle watchdog that
fails it.

The random initial values are drawn from the simulator seed
(``+verilator+rand+reset+2``). Every register that no reset sets, and
every port until the testbench first drives it, starts from the value that
the seed draws for it. Each case runs from a fixed seed, 1 unless its test
file names another, and the initial-state cases of the soak run one stream
from seeds 1 to 64 (Soak).

The top-level testbench (``dv/tb/ywm_tb_top.sv``) holds the engine in
reset from time zero until it has seen ``rst_n`` low. Without the hold, the
assertions of the engine are evaluated at time 0 on the drawn values, before
the testbench has driven a clock edge or its reset. The unit testbenches
drive the reset of their module directly and have no such hold.

A simulator build is named after its configuration (toplevel, sources,
parameters and options), so every test file that asks for the same
configuration uses one build. A file lock around the build lets pytest
workers share it, so the first one compiles and the others find it up to
date. Each test module and case runs in a directory of its own under
``run/`` in the build folder, so cases running side by side never write
the same file. The top-level test files get the shipped builds from
``ywm_build.top()`` or the ``top_runner`` fixture.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - What it covers
   * - ``dv/model/tests/test_engine.py``
     - Encoding round trips, swizzle, box walker and zero fill, barriers,
       waits and watchdog, every decode error and its rule order, the
       ``ERR_FEATURE`` rule for features left out of a build, AXI error handling,
       what commands cancelled behind early and late faults and after a
       seen halt leave behind, a later store making those bytes exact
       again, the cut of younger MMAs after a barrier
       error (every cut found, a region no cut explains refused), MMA results against float64 matmul and
       against the scalar fused step
   * - ``dv/model/tests/test_numerics.py``
     - Format decoding of every code, FP32 and TF32 rounding, product
       exponents, window truncation, specials and zero signs, INT8 wrap,
       sparse selection, FP4 block masking, and the accuracy check of
       100,000 random steps per float format against the exact sum
   * - ``dv/model/tests/test_sparse_mma.py``
     - Metadata bit order, sparse row layout, every index pattern, sparse
       MMAs of every format against float64 matmul with A expanded to dense
       and against the scalar fused step, FP4 scales by logical position,
       duplicate ordering, the partial update and the detail of
       ``ERR_SPARSE_IDX``, and the metadata descriptor rules
   * - ``dv/model/tests/test_epilogue_math.py``
     - Epilogue FMA, every output conversion, INT32 to FP32 and the whole
       chain against softfloatpy, over random words and the subnormal range
       of each output format. Ties to even, saturation, NaN and infinity.
       The FMA's single rounding against fractions. ReLU and the absolute
       maximum.
   * - ``dv/model/tests/test_mma_formats.py``
     - MMAs of TF32, E4M3, E5M2, both mixed FP8 pairs, INT8 and FP4 through
       LOADs of their byte layout: chained with C from the accumulator
       against float64 matmul, the block path against the scalar step with
       specials, INT8 wrap and integer C zero, TF32 operand rounding, the FP4
       nibble order and the design review's R9 case, and the decode rules of
       the scale descriptors and of the largest box
   * - ``dv/model/tests/test_store_acc.py``
     - STORE_ACC in every output format with ReLU, scale and bias from FP32
       and INT32 words, against the word epilogue and against NumPy on exact
       values, edge boxes, the absolute maximum (NaN, empty, out of bounds,
       inside the tile's own box), and the scale and bias range rule
   * - ``dv/unit/common/test_common.py``
     - FIFO, RAM wrappers and reset synchronizer
   * - ``dv/unit/bar/test_bar.py``
     - Each barrier rule, same-cycle arrival order, random INITs and
       arrivals against a model, with the answers registered
   * - ``dv/unit/cmd/test_cmd.py``
     - Reset and first access at the fourth edge (an APB access phase that
       waits through the third), an APB access phase in reset (no PREADY,
       PSLVERR or read data, and a write that changes nothing), a write to
       WDOG_LIMIT0 and a read whose setup phase falls in the first cycle
       after the release, PSLVERR and PRDATA in every cycle of back-to-back
       transfers, register map, routing, full queues and free counts, a
       command for a full queue held at the port (ready low, its count at 0
       and its occupancy not counted, a command for another queue blocked
       behind it, and ready rising in the cycle after the retirement shows
       at ``irq_o``), ready unchanged by changes of ``cmd_valid_i`` and
       ``cmd_data_i`` within a cycle, the watchdog of a held command, waits,
       pointers, watchdog, halt and HALT_CLEAR (also written while an
       aborted LOAD is still in its engine), every validation rule and every
       opcode under every ``qsel`` (default and reduced builds), engine faults and abort, barrier errors, error
       log overflow, BARRIER_INIT order, same-cycle arrivals, arrival and
       retirement cycles, a BAR_STATUS read right after a BAR_SELECT write
       with the arrival in the cycle before, in and after the read's setup
       cycle, a failed arrival ahead of a ready one, a reused load slot's
       arrival bytes, interrupt events, random traffic
   * - ``dv/unit/tmem/test_tmem.py``
     - Random traffic on all four ports against a model with the stall
       bounds of Interface checked, lanes of one port on one bank, a full
       sweep of every bank row, reset in mid-traffic, the operand-port
       starvation case, one lane of each port held to its stall bound, all
       twelve lanes on one bank held to the shared bound, a lane's ready
       held low to its bound, and a B read granted in every cycle while
       aged lanes drain on another bank. The lane readys, the write done
       bits and the read responses are compared with the model in every
       cycle, and the bank grants are checked through them
   * - ``dv/unit/acc/test_acc.py``
     - Every block written once, random block and segment traffic on both
       tiles, the MMA and epilogue ports alternating on one tile, held
       epilogue reads with writes to their words in the cycles of acceptance
       and read, reset in mid-traffic, requests on both ports during reset
       and in the first cycle after it
   * - ``dv/unit/tdma/test_tdma.py``
     - LOAD edges and zero fill for every element size, merged rows, the AR
       and AW shapes of LOAD and STORE boxes against bursts cut from the
       Interface rule (contiguous rows at any tmem stride, unaligned rows,
       runs ending short of, at and past a 64-byte boundary, a 2 KiB run and
       one row more, rows split by out-of-bounds rows, rows clipped on
       either side), with every byte a STORE burst addresses inside the box,
       overlapping tmem ranges, unaligned row ends, 4 KiB page edges, 4-D
       walks, rows filled on both sides, STORE from tmem, raw STORE_ACC and
       its absolute-maximum write, STORE_ACC with WREADY toggling every
       cycle and at random (every byte strobed exactly once), overlapping
       STOREs and a STORE_ACC's absolute maximum that end at 2\ :sup:`40`
       (Interface, Store ordering), AXI errors with the tags full and with
       older LOADs in flight, a write error while a younger AW waits for
       AWREADY, a write error in the cycle in which the engine takes a
       waiting STORE or STORE_ACC (``store_in_fault_cycle``, with a
       STORE_ACC after the queue's abort that completes in full), aborts
       (also in the first cycles after a LOAD is taken, and with the LOAD's
       writes held in the tile memory lanes before a LOAD of its range in
       the same context), reset in mid-traffic, and load, store and
       STORE_ACC bandwidth. Five of the cases run again on the tile memory
       of the design.
   * - ``dv/unit/tdma/test_tdma_progress.py``
     - The LOAD progress harness in Verilator with a random fair driver
       (see LOAD progress)
   * - ``dv/unit/tdma/test_tdma_write_tags.py``
     - The Store ordering harness in Verilator with a random driver of
       overlapping write bursts (see Store ordering under Formal proofs)
   * - ``dv/unit/seq/test_seq.py``
     - Single and chained MMAs with forwarding, two tiles, backpressure,
       abort, reset in mid-traffic, the K walk of every format, FP4 scale
       descriptors, sparse MMAs of every format with duplicate indices and
       the partial update, the idle-cycle and operand-port cases of MMA
       issue in Interface (among them the denied reads of
       ``b_denied_before_a_unit``, ``single_denial_sweep``,
       ``single_denial_after_two_pass_chain`` and
       ``two_denials_at_a_unit``), the ``ERR_FEATURE`` path of the builds
       without FP4 and without sparsity, and seq with the real accumulator
       and epilogue. The forwarding window and the abort with steps in the
       array have cases of their own, listed below the table.
   * - ``dv/unit/epi/test_epi.py``
     - The epilogue alone, described under Verification in Numerics, and
       its beat rate (see Store from the accumulator in Interface). The
       build without FP8 output repeats the format and random-tile cases.
   * - ``dv/unit/dot/test_dot.py``
     - The numeric cases described under Verification in Numerics, and
       infinities and NaNs of B in unselected sparse positions. The timing
       cases put garbage on every opc and array input but the
       step valid, and on the C words and zero flag with ``c_valid_i``
       low, in each cycle that carries no step or C: bubbles of 1, 2 and
       3 cycles (``idle_noise_bubbles``), back-to-back steps that change format
       pair and multiplier mode in every step, dense and sparse mixed
       (``mode_change_back_to_back``), a new C word and zero flag in every
       cycle (``c_every_cycle``, which also fails unless C taken one cycle
       early or late would change at least 90% of its results), and resets
       of 1 to 3 cycles in mid-stream, with steps in flight and at the
       input, followed by steps from the first cycle after the release
       (``reset_mid_stream``). The 2 x 2 array without sparsity runs the
       dense random, directed, C-zero, FP4 masking, back-to-back, bubbled
       and timing cases again, the timing cases with dense steps only.
   * - ``dv/top/test_top.py``
     - The top-level tests listed below
   * - ``dv/top/test_burst_rule.py``
     - The burst rule of ``dv/top/bursts.py`` on its own, without a
       simulator: the exact lists of the burst cases below, lists that
       break the rule, the cut of a 3 KiB chain into runs, rows too long to
       share a run, runs ended by an out-of-bounds row, and rows and runs
       that pass 2\ :sup:`40`
   * - ``dv/top/test_formats.py``, ``test_epilogue.py``, ``test_gemm.py``
     - The format, timing, epilogue and GEMM tests listed under Formats
       and the epilogue
   * - ``dv/top/test_errors.py``
     - The error-path tests listed below (``tb_errors.py``,
       ``tb_errors_decode.py``, ``tb_errors_sparse.py``) and the random error
       soak (``tb_errors_soak.py``) on the default build
   * - ``dv/top/test_store_order.py``
     - The Store ordering and write-error cases of ``tb_store_order.py``,
       the random sweeps of ``tb_store_sweep.py`` and the cases at the top
       of the address space of ``tb_address_top.py`` (listed under
       Top-level tests and Error paths) on the default build
   * - ``dv/top/test_bank_stride.py``
     - The cases of ``tb_bank_stride.py`` with short rows at bank-colliding
       tmem strides (listed under Top-level tests) on the default build
   * - ``dv/top/test_builds.py``
     - One short test per reduced build (``tb_builds.py``), each on its own
       Verilator build
   * - ``dv/top/test_port.py``
     - The command port, APB and reset cases and the decode matrix of
       ``tb_port.py`` (listed under Command port and APB) on the default
       build, and the MMA and STORE_ACC cases of the decode matrix on each
       reduced build
   * - ``dv/top/test_sparse.py``
     - Sparse MMAs at the top level (``tb_sparse.py``) on the default build:
       every format and mixed FP8 pair, the sparse step rate of FP16 and FP4
       at N = 8 and N = 256, dependent sparse FP16 chains, duplicate indices,
       and two long random sparse streams (see Sparsity)
   * - ``dv/top/test_coverage.py``
     - Tests written to reach cover points that the others miss
       (``tb_coverage.py``, listed under Coverage closure)
   * - ``dv/top/test_traffic.py``
     - Concurrent traffic across the handshakes between units
       (``tb_traffic.py``, listed under Concurrent traffic)
   * - ``dv/top/test_chain.py``
     - Dependent MMA chains into one accumulator region, STORE_ACC ordering
       behind an MMA and a wait after two barrier completions
       (``tb_chain.py``, listed under Accumulator chains and ordering)
   * - ``dv/top/test_soak.py``
     - The soak streams, the initial-state cases and the reduced soak case
       (``tb_soak.py``, listed under Soak) on the default build
   * - ``dv/formal/test_formal_bar.py``
     - SymbiYosys proof of barrier phase and counts
   * - ``dv/formal/test_formal_burst.py``
     - SymbiYosys proofs of read and write burst accounting, of LOAD and
       STORE completion and byte counts, of Store ordering in the write
       tags and of LOAD progress, in the load and store engines of the tile
       DMA (see Formal proofs)
   * - ``dv/formal/test_formal_long.py``
     - The retire bound of LOAD progress, run by ``make formal-long``
       instead of ``make formal``
   * - ``dv/formal/mutants``
     - Equivalence proofs of mutants that no simulation can kill

The seq bench models the write register. It expects each result to be
written in the cycle after it leaves the array, unless it carries a 2:4
index error or leaves the array during a flush or an abort, and it checks
every done of a completed MMA to come in the cycle after the MMA's last
write. The seq cases of the forwarding window take the C and the result of
every step from the model, block by block in issue order, and compare each
word with the C that seq sends and the word it writes to acc. Each
recurrence of a block 10 cycles or less after its step before must read C
through forwarding, and the count of such reads must equal the count of
those recurrences.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case (``dv/unit/seq``)
     - What it checks
   * - ``forward_window_recur_8_and_9``
     - Twelve chained K = 16, N = 8 MMAs on one region, every block
       recurring 8 cycles after its step before, with no idle cycle. The
       chain runs again with the acc read of the first step of three MMAs
       refused once, so that the blocks of those MMAs recur 9 cycles
       later. Each refusal must cost exactly one idle array cycle, every
       recurrence must read C through forwarding, and every distance must
       be 8 or 9 as the refusals place them.
   * - ``forward_window_recur_8_to_11``
     - The same chain with one, two and three refusals at the first step
       of three MMAs, so that their blocks recur 9, 10 and 11 cycles later
       and the rest 8. C comes from the write register at 8 cycles, from
       the held copies at 9 and 10 and from acc at 11. The run must have 6
       idle array cycles, one per refusal.
   * - ``forward_window_denied_read``
     - The same chain of ten MMAs with the first read of one MMA's A unit
       denied in three cycles. A two-read unit has two cycles to spare at
       N = 8, so the MMA must start exactly one cycle late and its blocks
       recur 9 cycles later.
   * - ``chained_alternating_tiles``
     - 32 chained K = 16, N = 8 MMAs on one block column of both tiles,
       the first 12 alternating tiles, so that a block of one tile sits in
       the write register while the same block of the other tile reads C,
       and the rest in a random order of tiles (recurrences of 8 to 32
       cycles). No array cycle may be idle.
   * - ``write_register_overlap``
     - Nine chained K = 16 MMAs of N = 8 to 24 whose first column block is
       the last column block of the MMA before, so that their first C
       reads meet that MMA's results in the write register and the held
       copies. The chain runs once without refusals, with no idle cycle,
       and once with one and two refusals at the first step of two MMAs,
       with one idle cycle per refusal and recurrences of 9 and 10 cycles.
   * - ``abort_with_steps_in_array``
     - An abort raised in a cycle in which a step issues, at 13 places of
       a chain of three MMAs (both MMA boundaries, a pass boundary and the
       last step), and released in the cycle after the last done. No
       result that leaves the array from the first cycle of the abort on
       may be written, also after a new MMA has been handed over, every
       aborted MMA must report done after the cycle in which its last step
       would have been written, and the MMA offered in the release cycle
       must run normally.
   * - ``abort_write_register_full``
     - Five chained K = 16, N = 8 MMAs on one block column, so that every
       C comes from the write register. The chain is aborted in the cycle
       in which the write register holds the result of step *p*, for nine
       values of *p* from the first step to the last, and faulted by a 2:4
       index error on step *q*, for six values of *q*. The result in the
       write register must be written in the cycle of the abort or fault,
       and no later result of the chain. Every MMA completed before the
       cut must report done normally, and an MMA offered at the release
       chains on the same blocks. Both tiles are compared word for word
       with the model, which applies exactly the steps before the cut and
       then the new MMA.
   * - ``cut_*`` of ``dv/unit/seq/test_seq_cut.py``
     - A second set of write register cases, written from Interface alone:
       16 chained K = 16 MMAs on one block column and a chain at N = 8 to
       256 whose columns overlap the MMA before in part, each run again
       with 30 to 35 % of acc reads refused, an abort or a 2:4 fault in
       each cycle from three before to four after the last result leaves
       the array, a one-cycle reset in the same cycles, and the real acc
       with an epilogue read of the same tile in every cycle. Every acc
       write must equal A·B + C with C as the earlier writes left it, the
       written steps must form one prefix, and each done must come in the
       cycle after the MMA's last write, or after its last step left the
       array when it was aborted.
   * - ``store_read_at_done`` (seq with the real acc)
     - In the cycle of every MMA's done, a segment read of the last row of
       the block that the MMA wrote last, as a STORE_ACC released by the
       MMA's arrival would make it at the earliest. It must return the
       MMA's result from the model. The MMAs run alone, then chained on
       both tiles.

Top-level environment
~~~~~~~~~~~~~~~~~~~~~

The top-level environment is built on pyuvm. ``TopTest`` builds ``TopEnv``,
which holds one agent per port and the scoreboard that their monitors
feed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Component
     - Role
   * - ``CommandAgent``
     - ``VectorCoreDriver`` plays the vector core. It takes each command
       stream from ``CommandStreamSequence`` and offers the oldest command
       whose queue has room, so a full queue never blocks the other two.
       ``CommandMonitor`` publishes every accepted command, numbered within
       its queue.
   * - ``ApbAgent``
     - ``ApbDriver`` runs ``RegisterSequence`` reads and writes through the
       cocotbext-apb host. ``ApbMonitor`` publishes every completed
       transfer.
   * - ``AxiAgent``
     - ``AxiMonitor`` samples the manager port at every edge and publishes
       each handshake. ``AxiResponder`` is the memory subordinate.
   * - ``Scoreboard``
     - Feeds accepted commands to the box checker and the cover points,
       checks every burst as it is seen, and at the end of a stream
       compares retirements, the error log, halts, barriers and memory with
       the model.

The test bodies in ``tb_top.py`` and the other top-level modules act as
virtual sequences. They reach the agents and the scoreboard through
``Env`` in ``env.py``, which starts ``TopTest`` and offers the stream,
register and check steps (``send``, ``run_stream``, ``wait_retired``,
``scoreboard`` and so on).

The memory subordinate uses the cocotbext-axi channel models (AR, R, AW, W
and B) with their pause generators for ready and valid gaps, but keeps its
own scheduling instead of cocotbext-axi's ``AxiRam``. ``AxiRam`` serves
one read burst at a time, in order and with no added latency, so it cannot
hold 32 reads in flight at 160 cycles of latency, interleave R beats of
different bursts or complete bursts out of order, which the tests need.
A test can give the memory a commit rule that sets each write burst's B
cycle from its address and the cycle of its last W beat. The memory then
drives the B channel itself, one cycle after the commit, because the
cocotbext-axi source presents a response a cycle later after a busy cycle
than after an idle one.

Cover points
~~~~~~~~~~~~

The cover points of ``dv/top/cover_points.py`` are collected with
cocotb-coverage in every top-level test. Each test writes them to
``coverage_<seed>.yml`` in its run folder when it reaches the scoreboard's
final comparison, so a test that ends before that adds nothing. They are
sampled at four places:

* the commands that the command monitor sees accepted;
* the model, as it executes each command and records each fault. The
  model reads a sparse MMA's metadata at that moment, because a later LOAD
  may overwrite it before the stream ends;
* the AXI port: every AR and AW as the checker matches it to its
  command, every R last beat and B response, and every error response of
  the memory subordinate;
* the command port's free counts at every edge, the APB transfers, and
  the traffic outstanding when a test asserts reset.

The points below are visible at the ports or in the model. A tile-memory
port stalled to its bound is seen only inside the engine, so it is
sampled by the tile-memory unit test (``unit.tmem.stalled_to_bound``),
which drives the ports of ``ywm_tmem`` directly. Two more points would
need a probe inside the engine and are sampled from the ports instead:

* the forwarding distance. The stream fixes how many array steps lie
  between a block's write and its next C read only while seq issues back
  to back, so ``top.mma.recurrence_steps`` counts that distance as the
  stream gives it. Whether a given step was forwarded is not seen;
* an MMA in flight at reset. The ports show only that the MMA queue held
  commands (its free count below 32) while no AXI burst was outstanding.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Bins
   * - ``top.command.opcode``, ``top.command.barriers``
     - Every opcode, and each combination of the wait and arrive flags
   * - ``top.mma.format_pair``, ``top.mma.sparse`` and their cross
     - The seven formats with themselves, E4M3 with E5M2 and E5M2 with
       E4M3, each dense and sparse
   * - ``top.mma.n``, ``top.mma.passes``, ``top.mma.c_zero``,
       ``top.mma.tile``, ``top.mma.offset``
     - N = 8, 16 to 248, and 256 (crossed with dense and sparse), K of
       one pass or many, C zero or from the accumulator (crossed with the
       format pair), both tiles, a column offset or none
   * - ``top.mma.recurrence``, ``top.mma.recurrence_steps`` and their
       cross
     - A block read again one pass later within an MMA, or by the next
       MMA of the queue on the same tile and columns with C from the
       accumulator, at 8, 16, and 24 or more array steps after its write
   * - ``top.sparse.index_pattern``
     - The 16 pairs of metadata positions in a group (stored element
       2\ *g*, stored element 2\ *g* + 1), the four equal pairs being
       duplicates. Each pair counts once per MMA in which any row holds it.
   * - ``top.sparse.duplicate_pass``, ``top.sparse.duplicate_row_block``
     - A duplicate reported by ``ERR_SPARSE_IDX``: in the first pass or a
       later one, and the row block of the row named in the detail
   * - ``top.epilogue.converted_format``, ``top.epilogue.raw``
     - Every output format of a completed STORE_ACC, raw included
   * - ``top.epilogue.format_x_scale``, ``format_x_bias``,
       ``format_x_relu``
     - Each converted output format with and without scale, with and
       without bias, and with and without ReLU
   * - ``top.amax.nan``, ``top.amax.edge_box`` and their cross
     - An absolute maximum written with and without NaN, from a box
       inside the tensor and from a box clipped at its edge
   * - ``top.load.zero_fill_dimension``
     - A completed LOAD whose box leaves the tensor in dimension 0, 1, 2
       and 3
   * - ``top.axi.ar_size``, ``top.axi.ar_beats``, ``top.axi.aw_size``
     - Burst sizes and read burst lengths
   * - ``top.axi.burst_channel_x_kind``
     - On AR and on AW, a narrow burst (16-byte beats), a burst that
       merges box rows (a row other than its first starts inside it) and a
       burst split at a 4 KiB page (it ends on the page while the
       in-bounds run of its box goes on)
   * - ``top.axi.completion_channel_x_order``
     - R last beats and B responses in issue order and out of it
   * - ``top.axi.error_channel_x_beat``
     - The first error response of a read burst on its first, a middle
       and its last beat, and the failing beat of a write burst in the
       same places
   * - ``top.port.queue_full``
     - The free count of each queue at 0 on the command port
   * - ``top.reset.traffic``
     - A reset with reads outstanding, with writes outstanding, and with
       commands in the MMA queue and no burst outstanding
   * - ``top.apb.register``, ``top.apb.write``, ``top.apb.slverr``
     - Every register, reads and writes, and PSLVERR
   * - ``top.fault.code_in_queue``
     - Every error code of the default build in every queue that can
       raise it. ``ERR_OPCODE``, ``ERR_ALIGN``, ``ERR_TMEM_RANGE``,
       ``ERR_FORMAT``, ``ERR_BAR_INIT``, ``ERR_BAR_UNINIT``,
       ``ERR_BAR_COUNT`` and ``ERR_WATCHDOG`` in all three,
       ``ERR_QUEUE`` in the load and MMA queues, ``ERR_SHAPE`` in the MMA
       and store queues, ``ERR_BOX``, ``ERR_AXI_SLVERR`` and
       ``ERR_AXI_DECERR`` in the load and store queues,
       ``ERR_SPARSE_IDX`` in the MMA queue and ``ERR_BAR_BYTES`` in the
       load queue, since only a LOAD brings bytes. ``ERR_FEATURE`` needs a
       reduced build, whose top-level tests ``make coverage`` leaves out.
   * - ``top.error_log.overflow``
     - A fault recorded with the log full and without
   * - ``unit.tmem.stalled_to_bound``
     - The operand port and each lane port (DMA write, DMA read, epilogue
       read) granted exactly at its stall bound of Interface, and a lane
       ready low for exactly its bound

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

With ``YWM_COVERAGE=1``, ``dv/common/ywm_build.py`` builds every
testbench with Verilator's ``--coverage-line`` and ``--coverage-user``, and
each run writes ``coverage.dat`` in its run folder.
``scripts/coverage.py --build DIR`` finds every ``coverage*.dat`` in the
run folders under ``DIR/run``, merges them with ``verilator_coverage --write`` and counts the
bins itself, because Verilator's ``get_coverage()`` returns 0. It reports
line and branch points (Verilator's ``line`` and ``branch`` types) per
unit and for the whole RTL, and fails below 90% of lines or of branches
over the whole RTL. A unit below 90% is marked in the table but does not
fail the run on its own.

* A point is one line or branch record of one source position. Every
  instance of a module, in the engine or in a unit testbench, carries its
  own copy, and the point counts as hit when any copy in any run was hit.
  The 64 dot units therefore count once, and a unit test and a top-level
  test add to the same points.
* The units are the folders of ``rtl/``. The package and the assertion
  macros count as ``common``.
* Every exclusion is a ``coverage_off`` line of
  ``dv/common/coverage_waivers.vlt`` with its reason in the comment above
  it. Verilator reads the file in every coverage build, and the script
  applies the same lines to the merged data, so data built before a
  waiver was added is judged the same way. The script fails on a waiver
  without a reason, on a line it cannot parse, on a point outside
  ``rtl/`` that no waiver covers, and when no data file or no line or
  branch point is found.
* Every unhit point is listed, one per line, in
  ``coverage_report/unhit.txt`` under the build folder, which is what we
  read to find the missing stimulus.

The cover point files (``coverage_*.yml``) under the same folder are
merged with cocotb-coverage. The script prints every cover point with its
hit and total bins and each unhit bin, and fails on any unhit bin. A bin
that no test reaches yet is listed, with its reason, in
``dv/common/cover_points_unhit.yml`` and in the README's known issues, the
same way as a known test failure. It is reported but does not fail the
run, and once a run hits it the script fails until the entry is removed.

The table gives the figures of the ``make test`` run (717 passed, two
known failures) of an eight-core CI run on the present tree, read by
``make coverage``: 395 runs of the unit and top-level testbenches, the full
dot array and the default top-level build included. The reduced top-level
builds are built without coverage and add nothing. Every unit is above 90%
of lines and of branches, and every bin of the 50 cover points was hit.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Lines
     - Branches
     - Unhit, in short
   * - cmd
     - 139 of 139, 100%
     - 171 of 172, 99.4%
     - the error log's overflow count saturating at 0xFFFF
   * - bar
     - 23 of 23, 100%
     - 24 of 24, 100%
     -
   * - tdma
     - 145 of 146, 99.3%
     - 343 of 348, 98.6%
     - a kill reaching the walker while it starts, the walker's default
       state, and 4 if branches that return from a function
   * - tmem
     - 44 of 45, 97.8%
     - 60 of 62, 96.8%
     - an age counter and a lane wait counter at their maximum, and a
       full lane's ready held low
   * - seq
     - 127 of 137, 92.7%
     - 178 of 180, 98.9%
     - 8 case items and 2 if branches that return from a function, and
       two loops over the stages between the fire and the opc input, which
       never run because that delay is one cycle
   * - opc
     - 78 of 78, 100%
     - 41 of 42, 97.6%
     - the branch of the build without FP4, which no coverage build
       contains
   * - dot
     - 92 of 98, 93.9%
     - 50 of 54, 92.6%
     - two constant functions of the select stage (a parameter and a
       static assertion), which run only at elaboration
   * - acc
     - 10 of 10, 100%
     - 18 of 18, 100%
     -
   * - epi
     - 131 of 131, 100%
     - 158 of 158, 100%
     -
   * - top
     - no points
     - no points
     - ``ywm_top`` holds only instances and continuous assignments
   * - common
     - 18 of 18, 100%
     - 26 of 26, 100%
     -
   * - all
     - 807 of 825, 97.8%
     - 1,069 of 1,084, 98.6%
     -

Verilator 5.052 never counts a case item or an if branch whose statement
returns from a function, although it counts the function. A small test
case shows it: a function called 11 times reports 0 for each of its case
items. The functions of cmd decode and opc assign their result and return
once, so their case items are counted. Those of seq and tdma still return
from points that the report counts as 14 (seq 10, tdma 4). The report
names them but does not exclude them, because the logic is reachable.

Top-level tests
~~~~~~~~~~~~~~~

The top-level tests drive ``ywm_top`` through the environment above. The
memory adds random latency, random ready and valid gaps and out-of-order
completion. Every test runs these checks:

* an AXI checker on every AR, AW and W beat: burst type, size, length,
  4 KiB crossing, 16-byte beats only in a tail that ends inside its
  64-byte line, the constant AxCACHE, AxPROT, AxLOCK and AxQOS values,
  tag range and reuse, payload and W data held stable until ready, WLAST,
  and no W beat presented before its AW has been accepted;
* a box checker that matches every burst to one command, the oldest
  accepted LOAD (for AR) or store (for AW) whose box holds the burst's
  bytes and has not had them yet. Commands that the model completes are
  taken before faulted and cancelled ones, so a retry of a faulted
  command's box after HALT_CLEAR keeps its own bursts. A command that has
  retired when the scoreboard compares a stream takes no later burst, so a
  cancelled store that never wrote its box cannot take the bursts of a
  later faulted or cancelled store over the same bytes. A burst outside
  that box, a byte read or written twice by one command, a strobe outside
  the command's bytes and, for a command that completes, a strobe missing
  from them all fail.
  Every completed command must have moved each in-bounds byte of its box.
  The one exception is the absolute-maximum word of a STORE_ACC, which
  may land on an element of its own tile and is then written a second
  time. A one-beat burst at the word's address is taken as that word once
  its STORE_ACC has addressed the whole tile box, so that a younger
  STORE_ACC over the same box does not take the word as bytes of its own.
  A write that meets an earlier write still awaiting its B response
  fails too, and so does an AW accepted while its in-bounds byte range
  overlaps that of a burst still awaiting its B response (Interface, Store
  ordering). The in-bounds range of a STORE_ACC burst is cut at the end of
  its box row, because a beat may reach into the next row with strobes
  low, so the model keeps the row spans of a cancelled STORE_ACC as well
  as of a completed one. Both checks keep byte ranges in Python integers,
  so a range that ends at 2\ :sup:`40` keeps its end. The model takes element
  addresses modulo 2\ :sup:`40` (Interface, Tensor descriptors), so the
  part of a box row past 2\ :sup:`40` is placed from address 0 in the box
  and in memory;
* no AXI valid sampled high at an edge in reset from the second on, and no
  AXI valid, ``cmd_ready_o`` or ``pready_o`` sampled high at an edge before
  the fourth after the release. The two readies in reset are checked by
  assertions in cmd;
* at the end of the stream, RETIRED, the error log, the halted bits,
  barrier state and memory compared with the model.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``registers_after_reset``
     - Reset values, the ignored zero watchdog limit, PSLVERR on an
       unmapped address
   * - ``mma_jobs_directed``
     - FP16 and BF16 jobs over the N and K range, C zero and from acc,
       both tiles, column offsets
   * - ``mma_full_size_and_exact``
     - N = K = 256 on each tile, against the model and float64 matmul
   * - ``box_loads_edge_fill_and_swizzle``
     - 4-D LOAD boxes with zero fill on every side, read back by STORE
       through other swizzle modes
   * - ``random_stream_seed_11``, ``random_stream_seed_12``
     - Random jobs under random latency and backpressure
   * - ``double_buffer_long_latency``
     - Double-buffered A behind 160 to 200 cycles of latency
   * - ``full_mma_queue_load_gets_in``
     - 40 waiting MMAs, and the LOAD they wait for still enters
   * - ``blocked_queue_ends_by_watchdog``
     - A wait that is never met ends through the watchdog, then
       HALT_CLEAR and a clean job
   * - ``reset_in_mid_traffic``
     - Reset with reads and writes outstanding, then a command and an APB
       access at the first accepting edge
   * - ``two_stores_to_one_address``
     - Two STOREs to one box, the later data stands
   * - ``slverr_on_younger_load``
     - SLVERR on a younger LOAD while an older one still receives
   * - ``store_acc_n8_unaligned_start``
     - STORE_ACC of N = 8 at a start 12 bytes into a chunk, rows clipped
   * - ``barrier_init_behind_inflight_load``
     - BARRIER_INIT behind a LOAD that arrives on the same barrier
   * - ``axi_error_mid_load_other_queues_drain``
     - Read error in mid-load while the MMA and store queues run and drain
   * - ``store_slverr_with_write_tags_full``
     - SLVERR on a B response with the write tags full, no hang
   * - ``barrier_overshoot_and_extra_arrival``
     - Overshooting bytes and an extra arrival, each faulting once
   * - ``halt_clear_then_immediate_command``
     - A command sent right after HALT_CLEAR runs
   * - ``chained_k16_idle_cycles``
     - Two chains of dependent K = 16, N = 8 MMAs on one accumulator
       region, timed from the NOP that opens each to the first AW of the
       STORE_ACC behind it. The difference over the 32 extra MMAs gives the
       array cycles per MMA, and the test fails above 9 (one idle cycle).
   * - ``store_acc_one_burst_per_row``
     - A 64 × 8 FP32 STORE_ACC whose rows are contiguous in memory still
       writes each row in a burst of its own (64 bursts)
   * - ``store_order_top_row``
     - Two STOREs of one 64-byte row at 0xFF_FFFF_FFC0 from different
       tmem rows. B comes 60 cycles after the first burst's last W beat and
       40 after the second's. The second AW waits for the first B, and the
       later data stands.
   * - ``store_order_top_kib``
     - The same with a 1 KiB row ending at 2\ :sup:`40`
   * - ``store_order_below_top``
     - The same 64-byte pair into rows ending 16, 64 and 4,096 bytes below
       2\ :sup:`40` and at 2\ :sup:`32`, 2\ :sup:`36` and 2\ :sup:`39`
   * - ``store_order_top_store_acc_amax``
     - A raw STORE_ACC of 64 rows of 64 bytes whose last row ends at
       2\ :sup:`40`, with the absolute maximum in its last 4 bytes. The
       amax burst waits for that row's B, and the amax word stands.
   * - ``store_order_random_sweep`` (``tb_store_sweep.py``)
     - Three rounds of ten random STOREs and raw STORE_ACCs, some with an
       absolute maximum, over seven tensors of 4-byte elements. Five
       overlap in the last 4 KiB below 2\ :sup:`40`, with rows ending at
       2\ :sup:`40` and 16 and 64 bytes below it, and two overlap across
       the 4 KiB boundary at 2\ :sup:`39`. Half of the stores reuse the
       tensor of the one before. B comes 4 to 40 cycles after a burst's
       last W beat, or 100 to 400 cycles for 15% of the bursts. Each round
       ends with a store-queue NOP arrival, a LOAD of one zone that waits
       for it, and a STORE of what the LOAD read. Every later AW of an
       overlapping pair must be accepted after the earlier B, at least 5
       AWs must be accepted within 4 cycles of the B they overlap, and
       bursts must end at 2\ :sup:`40`, 2\ :sup:`40` − 16 and
       2\ :sup:`40` − 64. The zones must equal the expected image after
       every round.
   * - ``top_boxes_to_2_40`` (``tb_address_top.py``)
     - Three LOADs of boxes ending at 2\ :sup:`40` (a 48-byte row whose
       beat starts inside its line, 192 contiguous 16-byte rows in two
       2 KiB runs, and a box past the end of its tensor in two dimensions),
       STOREs of other rows into the same boxes and STOREs of what was read
       to low memory. The bursts of each command must follow the Interface
       rule, and memory must match the model.
   * - ``load_error_last_beat_below_2_40``
     - SLVERR on the last beat of a 1 KiB LOAD burst ending at
       2\ :sup:`40`. The log detail must be 2\ :sup:`40` − 64, and after
       HALT_CLEAR the LOAD runs again and its copy matches the model.
   * - ``store_acc_row_before_0``
     - A raw 64 × 16 STORE_ACC into a tensor at address 0 whose box starts
       3 columns and 2 rows before it, so box element 0 of its first
       in-bounds row lies at 2\ :sup:`40` − 12 modulo 2\ :sup:`40`. The
       first burst must start at address 0, and memory must match the
       model.
   * - ``row_past_2_40_wraps``
     - A LOAD and a STORE of one 128-byte row from 2\ :sup:`40` − 64.
       Software must not place in-bounds elements past 2\ :sup:`40`, but
       the engine takes their addresses modulo 2\ :sup:`40` (Interface,
       Tensor descriptors). The upper 64 bytes must be read from and
       written to address 0, in bursts that follow the rule above, and
       memory must match the model.
   * - ``bursts_rows_16b_tmem_stride_2``
     - LOAD and STORE of 64 contiguous 16-byte rows at a tmem stride of 2
       chunks, one burst of 16 64-byte beats each
   * - ``bursts_rows_64b_tmem_stride_8``
     - LOAD and STORE of 16 contiguous 64-byte rows at a tmem stride of 8
       chunks, one burst of 16 beats each
   * - ``bursts_row_16b_to_line_end``
     - One 16-byte row at 0x30, one 64-byte beat (AxSIZE 6) at 0x30
   * - ``bursts_row_976b_from_0x50``
     - One 976-byte row at 0x50, a burst of 15 64-byte beats at 0x50 and
       a tail of two 16-byte beats at 0x400
   * - ``bursts_clipped_rows_merge``
     - A box over every edge of a tensor of contiguous 64-byte rows, its
       32 in-bounds rows read and written as one 2 KiB run of two bursts
   * - ``bursts_clipped_rows_apart``
     - Rows clipped 16 bytes into each tensor row, one burst of one 64-byte
       beat per row from its first in-bounds byte
   * - ``bursts_run_limit``
     - 3 KiB of contiguous 16-byte rows from 0x450 over a 4 KiB boundary,
       cut into runs of up to 2 KiB
   * - ``bursts_sweep_seed_41``, ``bursts_sweep_seed_42``,
       ``bursts_sweep_seed_43``
     - Sixteen random LOAD and STORE pairs each, queued back to back,
       with the bursts of every command checked against the rule and the
       STORE strobes against the bytes of each burst (see below)
   * - ``bank_rows_16b_tmem_stride_64`` (``dv/top/tb_bank_stride.py``)
     - LOAD and STORE of 128 contiguous 16-byte rows from 0x30 at tmem
       stride 64 without swizzle, every row in bank 0
   * - ``bank_rows_16b_tmem_stride_65_swz2``
     - The same rows from a 64-byte boundary at stride 65 with SWZ_2, two
       chunks of every beat in one bank (banks 0, 0, 2, 2 in the first)
   * - ``bank_rows_32b_tmem_stride_64``
     - 64 contiguous 32-byte rows from 0x10 at stride 64 without swizzle,
       every row in banks 0 and 1
   * - ``bank_rows_32b_tmem_stride_65_swz2``
     - 64 contiguous 32-byte rows from a 64-byte boundary at stride 65 with
       SWZ_2 (banks 0, 1, 0, 3 in the first beat)
   * - ``gemm_fp16_256`` (``dv/top/tb_gemm.py``)
     - 256 × 256 × 256 FP16 GEMM from plain row-major operands at 160
       cycles of latency, store included. ``test_gemm_utilization``
       fails below 85%.

Each directed ``bursts_*`` case runs a LOAD of a box and then a STORE of
the same box, from the same tmem rows, into a copy of the tensor, under
random latency and backpressure. The copy is compared with the model, so the
data of both is checked. The AR bursts of the LOAD and the AW bursts of
the STORE are checked against the rule of Interface, Bursts, which
``dv/top/bursts.py`` holds as a Python function written from that text
alone:

* The in-bounds part of a box row joins the run of the row before it
  where it starts at the byte after that run's end, whatever tmem rows the
  two use. A row without in-bounds bytes ends the run, and a row that
  would take the run past 2 KiB starts the next one.
* A run is read in 64-byte beats up to its last 64-byte boundary, each
  burst as long as the 16-beat and 4 KiB rules allow, and a run that ends
  off that boundary ends with one burst of 16-byte beats.
* Addresses are taken modulo 2\ :sup:`40`. Because 2\ :sup:`40` is a
  4 KiB boundary, a run that passes it is cut there, and its bursts above
  it start again from address 0. A row at address 0 never joins a run that
  reaches 2\ :sup:`40`.

The seen bursts of every command must equal the list that these rules
give.

The ``bursts_sweep_seed_*`` cases draw 16 boxes each from a fixed seed.
Each box is loaded from a tensor of its own and stored again, from the
same tmem rows, into a second tensor that has its own element size, its
own split of the rows over dimensions 1 to 3 and its own clipping. Every
tensor sits in a region of its own, so each AR or AW names its command.
The draw covers:

* element sizes of 1, 2 and 4 bytes and rows of 16 bytes to 3 KiB;
* row strides equal to the tensor row and larger, in every dimension;
* bases on any 16-byte boundary, across 4 KiB pages;
* boxes that cover a tensor row, lie inside it, hang over either end or
  miss it, and outer dimensions that hang over either end;
* tmem strides of the row length and up to three chunks more, under
  every swizzle mode, each box on 1 KiB lines of its own.

The first three pairs of every case hold a row over 2 KiB, a chain of
contiguous rows over 2 KiB and contiguous rows with out-of-bounds rows
between them. A case fails if its draw lacks one of these, a run of
several rows, a run with a 16-byte tail or a run that starts off a
64-byte line. Rows that overlap in tmem or in memory are not drawn. The
memory adds random latency and backpressure, and memory, barriers and
retirements are compared with the model as in every top-level test. On
two cores with two workers and their build ready, the three cases took 16
to 29 s of wall time and 21 to 25 s of CPU time in three runs on a shared
machine.

The two sweeps of ``tb_store_sweep.py`` compare the zones of their tensors
byte by byte with an expected image after every round, beside the
scoreboard. A second
run of the model without AXI errors gives the bytes that every store would
write, those of cancelled stores included. A completed store sets its
bytes exactly. A byte written by the faulting store or a younger one may
keep its value from before or take the value of any of those stores
(Interface, What stands after a fault), and a later completed store makes
it exact again.

The requirements' corner cases map to these tests: tile edges with zero
fill to ``box_loads_edge_fill_and_swizzle``, and an AXI error in mid-load
to ``axi_error_mid_load_other_queues_drain``. Subnormal products cancelling
to zero are in ``directed_corners`` of the dot unit test and in the model's
numerics tests. E4M3 against E5M2 specials are in ``format_e4m3_e5m2`` and
``format_e5m2_e4m3`` and in the model's numerics tests. Duplicate 2:4
indices are in the ``sparse_duplicate_*`` tests of Sparsity and Error
paths.

Bank-colliding tmem strides
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``bank_rows_*`` cases place short rows that are contiguous in memory
at a tmem stride that puts two or four chunks of one 64-byte beat in one
bank (Design review, M4). Each case sends its commands one at a time, each
after the one before has retired:

* a LOAD of every 1 KiB line that the rows touch, whole;
* a STORE of the rows, which reads them from those lines;
* a LOAD of new data into the rows and a STORE of them again;
* a STORE of every line, whole;
* a LOAD and a STORE of the same rows elsewhere in tmem at the
  conflict-free stride (the row length, mode none), for comparison.

The lines and the rows of a case use one swizzle mode, so the expected
bytes follow from Interface, Placement in tile memory, without the bank
map. The first STORE must give the old line data at the row places, the
second the new rows, and the line STORE the old lines with the row chunks
replaced. The test compares each of these byte by byte, and the
scoreboard compares memory, barriers and retirements with the model. The
bursts of every command are checked against the burst rule as in the
``bursts_*`` cases.

Each command carries its irq flag and is timed from its acceptance to
``irq_o``, with 16 cycles of read and write latency and no backpressure.
The times are logged and written to a file in the case's run folder, but
not checked, because Interface gives no rate for these rows. In the last
run they were as follows, for 2 KiB of rows each.

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 18 18

   * - Case
     - Beats
     - LOAD (cycles), case stride / conflict-free
     - STORE (cycles), case stride / conflict-free
     - LOAD of the lines (beats per cycle)
   * - ``bank_rows_16b_tmem_stride_64``
     - 35
     - 304 / 213
     - 307 / 216
     - 0.976
   * - ``bank_rows_16b_tmem_stride_65_swz2``
     - 32
     - 209 / 208
     - 213 / 212
     - 0.976
   * - ``bank_rows_32b_tmem_stride_64``
     - 33
     - 176 / 147
     - 180 / 149
     - 0.953
   * - ``bank_rows_32b_tmem_stride_65_swz2``
     - 32
     - 145 / 144
     - 149 / 148
     - 0.954

The STORE column gives the second STORE of the rows. Four chunks of a beat
in one bank cost about 90 cycles per 2 KiB, two chunks at stride 64 cost
about 30, and at stride 65 with SWZ_2 the cost is one cycle. Note that even
at the conflict-free stride these rows move at 0.15 to 0.22 beats per
cycle from acceptance to retirement, while the whole lines of the same
cases move at 0.95 beats per cycle or more. On two cores with the build
ready and one worker, the four cases took 40 and 42 s with the coverage
counters of ``make test`` and 32 and 35 s without them, in two runs each,
with as much CPU time as wall time. Most of it goes to the LOAD and the
STORE of the whole lines.

Command port and APB
~~~~~~~~~~~~~~~~~~~~

The cases in ``tb_port.py`` check the port rules of Interface (Reset,
Command port, Registers) from the ports alone. Most of them drive the
command port and the APB target at pin level from the test body, so that
the edge of every acceptance and the value of every output between edges
are known. The agents' monitors and the scoreboard keep their usual
checks meanwhile.

A check inside a cycle writes an input between two edges and reads the
outputs 1 ns later. Verilator evaluates the model whenever cocotb writes an
input, so a path from an input to an output shows as a change before the
next edge. The list of outputs watched this way holds ``cmd_ready_o``, the
three free counts, ``pready_o``, ``prdata_o``, ``pslverr_o``, ``irq_o``, the
three AXI valids, ``m_axi_rready_o`` and ``m_axi_bready_o``.

The expected free counts are computed from the rule of Command port, from
the accepting edges and the retire cycles. Only NOPs, TENSORs and
BARRIER_INITs without a wait or an arrival retire within the counted
window. Each becomes the head 5 cycles after its accepting edge, or in the
cycle after the command ahead of it started if that is later, and retires
in the next cycle (Watchdog). A BARRIER_INIT is sent only where the command
ahead of it in its queue has retired before it becomes the head. Commands
behind a head that waits on a barrier that is never initialized do not
retire in the window.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``ready_ignores_inputs_within_cycle``
     - With the MMA queue full and the other two not, ``cmd_valid_i`` and
       ``cmd_data_i`` change six times in each of 60 cycles, to commands for
       the full queue and for queues with room. No watched output moves
       within a cycle, and NOPs left at the edge for queues with room are
       accepted.
   * - ``back_to_back_free_counts``
     - 146 commands on consecutive edges: the three queues in turn, then
       the load and store queues once the MMA queue is full, then the load
       queue alone. Each is accepted at its first edge, and every free count
       equals the rule at every edge.
   * - ``full_mma_queue_then_load``
     - Design review R3 through the port. 32 MMAs wait for a LOAD, and a
       33rd MMA is sent to the full queue. It is accepted and held,
       ``cmd_ready_o`` stays low and ``cmd_free_mma_o`` reads 0 while it is
       held, and the LOAD is accepted exactly 2 cycles after the watchdog
       retires the head. The held MMA is cancelled in the halted queue.
   * - ``held_command_enters_after_retirement``
     - A NOP held for the full MMA queue behind a head that waits for a
       slow LOAD, with a store NOP waiting behind it. The head sets its
       ``irq`` flag, so ``irq_o`` gives its retire cycle, and the store NOP
       must be accepted 2 cycles after it. POINTERS1, read back to back,
       shows an occupancy of 32 up to the retirement and 31 in the cycle
       after it, and ``cmd_free_mma_o`` reads 0 throughout. Every command
       then runs.
   * - ``held_command_dropped_by_reset``
     - A command held at the port is gone after reset, and the first
       command after the release enters at the fourth edge.
   * - ``first_access_after_reset_alone``
     - Reset of an idle block, once per queue, with random command and APB
       inputs while it is asserted. The reset values hold from the
       asynchronous assertion and at every edge in reset, no output moves at
       the release, both readies are low at edges 1 to 3 and high from edge
       4, and a command and an APB write, presented through reset or raised
       later, complete at edge 4 or at their first edge after it. A write
       whose access phase lies wholly in reset changes nothing.
   * - ``reset_mid_traffic_ports``
     - Reset asserted in mid-cycle, twice, while a command is offered in
       every cycle and APB reads of FREE run back to back. No edge in reset
       accepts a command or completes an access, the first of each
       completes at edge 4 with FREE reading 0x20_2020, and every queue is
       empty after it.
   * - ``apb_back_to_back``
     - 26 transfers with no idle cycle between them, then with one: every
       access phase completes at its first edge with the data and PSLVERR of
       the register map, a read right after a write of the same register or
       of BAR_SELECT sees the write, ``pready_o`` is high at every edge, and
       ``prdata_o`` and ``pslverr_o`` are 0 at every edge but that of a
       completing read (``prdata_o`` also when a write completes).
   * - ``bar_status_beside_init``
     - A BARRIER_INIT enters at edge *e*, so it is applied in cycle *e* + 6.
       BAR_STATUS reads with their setup cycle at *e* + 4 to *e* + 7 see
       it from a setup cycle of *e* + 6 on.
   * - ``apb_outputs_ignore_access_inputs``
     - ``paddr_i``, ``pwrite_i``, ``psel_i`` and ``penable_i`` change within
       the access cycle of a read. No watched output moves, and the read
       returns the register named in the setup phase.
   * - ``apb_beside_commands``
     - Reads of FREE, POINTERS and QSTATUS whose access edge, or setup
       edge, accepts a command, and a write of WDOG_LIMIT in the accepting
       cycle. A read returns the value before the update of its access
       cycle.
   * - ``decode_per_queue_default``, ``decode_per_queue_no_sparse``,
       ``decode_per_queue_no_fp4``, ``decode_per_queue_no_fp8_out``
     - Every opcode with every ``qsel`` in one build: each command kind
       with legal fields, with a broken rule, and again with every reserved
       bit of its header and payload set, the sparse and FP4 MMAs and the
       E4M3 STORE_ACC, and the nine reserved opcodes. The default build runs
       all 131 cases and a reduced build the 36 MMA and STORE_ACC cases
       (see below). Each case runs through ``run_cases`` of
       ``tb_errors_decode.py``, which checks the code against Validation and
       the model, the log word for word, the retirements, the interrupt bits
       and the NOP cancelled behind the command. The test then reads BUILD.

A BARRIER_INIT with no arrivals and ``qsel`` = 3 breaks two rules, and
Validation leaves free which of them is logged, so the matrix leaves that
pair out.

Validation (Interface) gives ``ERR_FEATURE`` in two rules only: a sparse
or FP4 MMA, and a STORE_ACC with E4M3 or E5M2 output. The decode of the
other kinds reads no build parameter, and neither does the model outside
those two rules. A reduced build therefore runs only the MMA and STORE_ACC
cases of the matrix, 36 of the 131, at every ``qsel``:

* the plain MMA, the same with every reserved bit set, the MMA with K = 24,
  the sparse MMA and the FP4 MMA;
* the plain STORE_ACC, the same with every reserved bit set, the STORE_ACC
  with output format 7 and the E4M3 STORE_ACC.

The build without sparsity expects ``ERR_FEATURE`` for the sparse MMAs,
the build without FP4 for the FP4 MMAs, and the build without FP8 output
for the E4M3 STORE_ACCs. The other cases of each build, the two features it
keeps among them, must decode as in the default build, which shows that
leaving one feature out does not change the rules of the others. The NOP,
LOAD, TENSOR, STORE and BARRIER_INIT cases, their waits and the reserved
opcodes run in the default build only. Their rules read no field or format
that a build can leave out, and no decode case reaches an engine, because
every legal command waits on a barrier that is never initialized and ends
through the watchdog. Their outcome is therefore the same in every build.
Each reduced build also runs its build test (``dv/top/test_builds.py``).

The full matrix takes about 13,000 cycles, the longest case of
``dv/top/test_port.py`` (see Run time).

Formats and the epilogue
~~~~~~~~~~~~~~~~~~~~~~~~

These tests run on the same build and environment as the others. They give
the model every feature, whatever the built set says, so a command that the
design faults with ``ERR_FEATURE`` fails the comparison. A fault that the
model does not expect ends the test at once and writes the stream and the
log entry to a case file.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``format_<a>`` and ``format_<a>_<b>`` (``tb_formats.py``)
     - For FP16, BF16, TF32, E4M3, E5M2, both mixed FP8 pairs, INT8 and FP4
       with block scales: LOAD, three chained MMAs with specials on tile 0,
       two chained MMAs on exact values on tile 1, a third MMA taking C from
       tile 0 after it was stored, and raw STORE_ACCs. Every byte against
       the model, and the exact job against float64 matmul.
   * - ``formats_random_stream_built``, ``formats_random_stream_seed_71``,
       ``formats_random_stream_seed_72`` (``tb_formats.py``)
     - Seven random jobs of every format pair under random latency and
       backpressure: random K, N, tile and offset, chains with C from the
       accumulator, specials, and a store through a random epilogue with a
       random edge and the absolute maximum. The first draws only FP16 and
       BF16 jobs with raw stores. The seeded two are long runs.
   * - ``step_rate_<a>`` (``tb_formats.py``)
     - One step per cycle in a long MMA of each format, measured at the
       ports (see below)
   * - ``chained_k16_n8_fp16`` (``tb_formats.py``)
     - Chained K = 16, N = 8 FP16 MMAs on one block, at most one idle array
       cycle between them, measured at the ports
   * - ``chain_sweep_fp16``, ``chain_sweep_e4m3``, ``chain_sweep_int8``
       (``tb_formats.py``)
     - Dependent MMAs into one region per chain, the first with C zero, in
       five sets, each stored raw and compared byte for byte with the model.
       Chains of 4 at N = 8, 16 and 24 over one to four passes. A chain of 8
       that changes N and offset on three blocks, so that a block is read
       again 8, 16 or 24 steps after its last write. One-pass N = 8 chains of
       3 whose MMAs are accepted 1 to 20 cycles apart (the spacing is
       checked), each chain timed from its first acceptance to ``irq_o``.
       The span stays flat up to a spacing of 8 (52 cycles in FP16, 55 in
       sparse FP16) and then grows by 2 cycles per cycle of spacing, so a dependent MMA starts from 0 to 12
       idle array cycles after the last step of the one before (8 to 20
       cycles after the step it depends on). The case fails if the widest
       spacing leaves fewer than 8 idle cycles before each MMA. Chains that
       alternate the two tiles on one column block, or two neighbouring
       blocks of one tile.
       Chains of 6 at N = 8 and 16 over one and two passes while two raw
       STORE_ACCs read a 64 × 192 region of the same tile, so that the
       epilogue reads take turns with the C reads and hold steps. At least
       one store burst must fall within the chains (78 bursts in
       ``make test``, with the chains taking about 827 cycles for their 432
       steps).
   * - ``chain_rate_fp16``, ``chain_rate_e4m3``, ``chain_rate_int8``
       (``tb_formats.py``)
     - Chains of 2 and 6 dependent MMAs for each of the 12 shapes above,
       timed at the ports as ``step_rate_<a>``. The 4 extra MMAs must add
       exactly their steps (Interface, MMA issue), and the one-pass N = 8
       chain (K = 16 in FP16) also fails above one idle cycle per MMA. The
       regions are stored and compared with the model.
   * - ``epilogue_formats_fp32_acc``, ``epilogue_formats_int32_acc``
     - Every output format with each combination of ReLU, scale and bias,
       from FP32 words and from INT32 words of INT8 MMAs above 2\ :sup:`24`
   * - ``epilogue_widths_and_offsets``,
       ``epilogue_raw_widths_and_offsets``
     - Every column offset with N = 8 and with the widest N that fits, in
       every output format and in raw mode (the raw-only one is a long run)
   * - ``epilogue_every_width_and_offset``
     - Every N from 8 to 256 at every offset that fits (long run)
   * - ``epilogue_edge_tiles``
     - Boxes with rows and columns outside the tensor on every side, in every
       format, with the absolute maximum over the in-bounds values only
       (Design review, S6)
   * - ``epilogue_amax_nan``
     - A NaN in bounds gives a NaN maximum, and the same rows clipped away
       do not
   * - ``epilogue_amax_positions``
     - The amax element at every in-bounds position of a 4-D tensor and in
       every 4-byte lane of a beat, and at out-of-bounds positions
   * - ``epilogue_amax_inside_tile_box``
     - The amax element inside the tile's own output box, written after the
       tile
   * - ``gemm_fp8_256``, ``gemm_fp16_256_fp16_out``, ``gemm_fp8_256_fp32_out``
       (``tb_gemm.py``)
     - The GEMM of ``gemm_fp16_256`` with E4M3 inputs and FP16 output, with
       FP16 inputs and FP16 output, and with E4M3 inputs and raw FP32 output

The step rate is measured from the command port and ``irq_o`` only. An MMA
of N = 128 with its interrupt flag waits on a barrier, and a NOP in the load
queue opens it. We count the cycles from the NOP's acceptance to ``irq_o``
for an MMA of 2 K-slices and one of 10, and the difference must equal the
1,024 extra array steps. Dispatch, operand fetch and pipeline latency are
the same in both and cancel. The chained test uses the same method with
chains of 8 and 24 MMAs queued behind the barrier, and the 16 extra MMAs
must take at most 16 × 9 cycles.

Sparsity
~~~~~~~~

The sparse tests in ``tb_sparse.py`` run on the default build and
compare every byte with the model, as the format tests do. A sparse A is
staged as its stored values, its metadata rows and, for FP4, scale rows of
logical K, each loaded by a LOAD of its own.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``sparse_<a>`` and ``sparse_<a>_<b>``
     - The jobs of ``format_<a>`` with a 2:4 sparse A in every format pair,
       N from 8 to 256 and one to five passes across the formats. The
       exact job is checked against float64 matmul with A expanded to dense.
   * - ``sparse_step_rate_<a>_n<N>``
     - One step per cycle in a long sparse MMA, FP16 and FP4 with scales at
       N = 8 and N = 256, measured at the ports as ``step_rate_<a>``
   * - ``sparse_chain_sweep_fp16``, ``sparse_chain_rate_fp16``
     - The cases of ``chain_sweep_<a>`` and ``chain_rate_<a>`` with a 2:4
       sparse FP16 A, one pass being K = 32
   * - ``sparse_duplicate_second_pass``,
       ``sparse_duplicate_first_pass_c_zero``
     - Duplicate 2:4 indices: the log detail, the region left by the
       faulting MMA (stored after the MMA queue halts) and a younger MMA that
       writes nothing
   * - ``sparse_random_stream_seed_151``, ``sparse_random_stream_seed_152``
     - Eight random sparse jobs of every format pair under random latency
       and backpressure, with chains and C from the accumulator (long runs)

Concurrent traffic
~~~~~~~~~~~~~~~~~~

The cases of ``tb_traffic.py`` run the units against each other through
the handshakes between them: the lane grants of tmem to the DMA engine and
the epilogue, the accumulator read ports of the MMA engine and the
epilogue, and the epilogue beats into the store engine. They use the same
environment and checks as the other top-level tests and compare every
stored byte with the model. Where a case needs random gaps between
commands, the vector core idles in 40% of the cycles at random
(``command_gaps`` of ``Env``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``mma_rate_load_other_banks``, ``mma_rate_load_same_banks``
     - Chains of 6 and 30 MMAs at N = 8 and K = 32, sparse FP16 (one pass,
       8 steps) and dense FP16 (two passes, 16 steps), each timed while a
       LOAD of 48 KiB streams into tmem. Each B lies in banks 0 to 31, and the A and metadata reads take
       every bank. The LOAD writes banks 32 to 63 in the first case and the
       banks of B, in other rows, in the second. The array cycles per MMA
       are measured at the ports as for ``step_rate_<a>``. The first case
       must keep one step per cycle (8 and 16 cycles per MMA). The second
       may take up to 5 cycles for every 4 steps, which is what one operand
       denial in any 5 cycles (Interface, Tile memory arbitration) allows.
       A LOAD that ends before its chain fails the case. The loaded rows
       are stored back and the regions of the chains stored raw.
   * - ``mma_rate_fp4_load_other_banks``, ``mma_rate_fp4_load_same_banks``
     - The same measurement for chains of 6 and 30 sparse FP4 MMAs with
       block scales at N = 8 and K = 256 (two passes, 16 steps). The A
       chunk column, metadata and A scale reads take every bank. In the
       first case B lies in lines 0 and 1 at stride 16 with SWZ_16 (banks
       0 to 7, 16 to 23, 32 to 39 and 48 to 55, its scales in banks 0 to
       7), and the LOAD writes 128-byte rows at stride 16 into the other 32
       banks. The case fails if a chunk of B or of its scales shares a bank
       with the LOAD. In the second B lies at stride 8 with SWZ_8 (every
       bank) and the LOAD writes banks 0 to 31. The lanes of the LOAD meet the A reads in both cases,
       so Tile memory arbitration promises only its operand bound, and both
       cases allow up to 5 cycles for every 4 steps (20 cycles per MMA).
   * - ``mma_rate_fp4_beat_same_banks``
     - One sparse FP4 MMA at N = 8 and K = 1,024 (8 passes, 64 steps),
       timed from the gate to its interrupt 34 times: once without a LOAD,
       then beside a one-beat LOAD (64 bytes on four banks of B) at each
       of 32 memory read latencies, which move the beat over 32
       consecutive cycles of the MMA, and once more without. Every span
       must equal the first. Whether a beat causes a denial, and which
       read it meets, is not seen at the ports.
   * - ``store_acc_beside_traffic_seed_231`` to ``_233``
     - A STORE_ACC of one tile while a long chain accumulates into the
       other tile and a LOAD and a STORE run, under random R, W and B gaps
       and random gaps between commands. On the store tile an MMA writes a
       region, a STORE_ACC waiting for it reads it, and a second MMA that
       waits for the STORE_ACC's arrival takes the region as C, so both
       orders of Interface (Shared resources and ordering) are used. A
       chain of three MMAs on another region of that tile, the later two
       taking C from the accumulator, runs while the STORE_ACC reads it. The output formats, ReLU, scale and bias are random. The
       first STORE_ACC, the STORE and the LOAD must each have issued bursts
       before the long chain's region is stored.
   * - ``mixed_stream_w_ready_stretches_seed_241``
     - Eight jobs of LOADs into two slots, a STORE reading A back, chained
       MMAs and a STORE_ACC in a random format, with their barriers
       initialized in mid-stream, while WREADY is held low for 64 to 400
       cycles at a time, toggles every cycle, runs free or pauses at
       random. Every R and W beat that an AR or AW asked for must be
       handshaken exactly once, and every command must retire as completed
       within the cycle watchdog. A W beat must have waited out a whole low
       stretch, and at least 100 beats must be taken in the cycle after a
       refusal.

Both FP16 rate cases measure one step per cycle, 8 cycles per sparse MMA
and 16 per dense MMA, while the LOAD receives 60 to 393 R beats during a chain.

The sparse FP4 chain loses cycles only with the LOAD in the banks of B
(``make test``). Each case runs in about 11 to 14 s on one core.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Cycles per MMA (16 steps)
     - Limit
     - R beats during the chains of 6 and 30
   * - ``mma_rate_fp4_load_other_banks``
     - 16.00
     - 20
     - 94 and 310
   * - ``mma_rate_fp4_load_same_banks``
     - 16.71
     - 20
     - 86 and 288

Accumulator chains and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of ``tb_chain.py`` run chains of MMAs whose C reads meet the
writes of the steps before them, through forwarding or from acc, and the
orders of Interface (Shared resources and ordering) between an MMA and the
commands around it. Every stored byte, every retirement count, the error
log and the barriers the case names are compared with the model. A chain's
MMAs take three A operands in turn, so a C taken from the wrong step
changes the sum.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``chain_<a>`` and ``chain_e4m3_e5m2``
     - For FP16, BF16, TF32, E4M3, E5M2, E4M3 with E5M2, FP4 with E8M0
       scales and INT8, one K-slice per MMA: chains of 4 and then 12 MMAs
       at N = 8 on one block of tile 0, each ended by a raw STORE_ACC that
       waits for the last MMA's arrival, and a chain of 4 at N = 64 on tile
       1 stored the same way. The two N = 8 chains are timed as
       ``step_rate_<a>``, and the 8 extra MMAs must add no more than their
       64 steps, which is what Interface (MMA issue) gives. At K = 16 the
       case also fails above one idle array cycle per MMA, the requirement.
   * - ``chain_alternate_tiles``
     - Chains that switch tile with every MMA on the same columns of both
       tiles: FP16 at N = 8 (16 MMAs) and N = 16 (8 MMAs), and E4M3 on tile
       0 against INT8 on tile 1 at N = 8 (12 MMAs), all queued behind a
       gate. Each MMA depends on the one two places ahead.
   * - ``chain_overlap_columns``
     - A chain of ten MMAs on three column blocks whose N and offset change
       with every MMA, so each reads columns that the one before has just
       written at another offset, with one pass and with two. Then 24 pairs
       of an N = 16 MMA and an N = 8 MMA on its second block, the second
       offered 1 to 24 cycles after the first. The span from the first
       acceptance to ``irq_o`` stays at 52 cycles up to a spacing of 16 and
       then grows by one cycle per cycle, so the second MMA starts 0 to 8
       idle array cycles after the first. The case fails if the widest
       spacing opens fewer than 4.
   * - ``chain_beside_store_acc``
     - Three FP16 chains of 16 MMAs (N = 8, 16 and 8) on tile 0 while two
       raw STORE_ACCs read a 64 × 224 region of the same tile, so that the
       epilogue reads hold C reads at random. At least one store burst must
       fall within the chains (86 bursts in 726 cycles for 512 steps).
   * - ``store_acc_behind_mma``
     - Seven jobs, each an MMA or short chain followed at once by a raw
       STORE_ACC of its region that waits for the last MMA's arrival: FP16,
       BF16, INT8 and FP4 at N = 8 to 248 and K of one to four slices. Two
       STORE_ACCs start at box row −56, so only the rows written by the last
       steps land. The last region is written again by an MMA that waits
       for its STORE_ACC's arrival and then stored again.
   * - ``barrier_two_phases_then_wait``
     - Two NOPs complete a barrier of one arrival twice, so its phase bit is
       back at 0, and a STORE_ACC then waits on it with parity 0
       (Interface, Waits). It must still be waiting after 200 cycles and
       retire faulted with ``ERR_WATCHDOG`` exactly WDOG_LIMIT + 5 cycles
       after it entered, with the log word for word, the halt, the
       interrupt status and the barrier as in the model and nothing
       written. After HALT_CLEAR a second STORE_ACC waits the same way and
       runs once a third completion flips the phase to 1.

The model reads the level of the phase bit when a head is tried, as
Interface states.

Every ``chain_<a>`` case measured 8.00 cycles per MMA, no idle array
cycle, in runs of those cases alone (``dv/top/test_chain.py``, which
``make test`` runs).

Soak
~~~~

The soak runs long random streams that mix every command kind and format of
the default build, to look for data corruption and hangs beyond the fixed
streams. ``dv/top/soak_stream.py`` builds a stream from a seed, and
``tb_soak.py`` runs it in the environment above with every check of the
other top-level tests. The model runs the queues in turn, so the stream
orders every access that two queues share through a barrier.

A stream is built from jobs, about seven in ten of them MMA jobs:

* An MMA job draws a format pair (every pair, E4M3 with E5M2 both ways,
  INT8 and FP4 with block scales), 2:4 sparsity in three jobs of ten, 1 to
  8 passes, N from 8 to 256, a tile and a column offset. Its operands,
  metadata and scales are loaded into one of two tile-memory slots at
  random conflict-free strides and swizzles. Each LOAD takes a box of one to
  four dimensions that may hang over every side of its tensor, so parts
  come in as zero fill. Metadata boxes stay in bounds, because a zero
  nibble is a duplicate index.
* The job runs a chain of 1 to 4 MMAs into one region, or of 8 to 40 in
  about one job of seven whose MMAs take at most 128 steps, which can fill
  the MMA queue. The first takes C from zero or, where the region holds
  words of an earlier job, from the accumulator. Later ones take it from
  the accumulator, some on part of the region with a shorter K.
  Descriptors that the format ignores carry random values.
* One or two STORE_ACCs read the region or part of it, in a random output
  format with random ReLU, scale, bias and absolute maximum, into a tensor
  whose edges clip the tile. One in twenty takes ``acc_int`` against the
  words the region holds. The maximum goes to its own element, out of
  bounds or onto the tile's own box. Three jobs in ten also STORE A back
  from tile memory.
* A copy job loads random bytes at any stride and swizzle into a third
  slot and stores them back through one or two clipped boxes. Four in ten
  load instead a box over the tensor that the last copy job stored, after
  that job's B responses.

Each job has a barrier that its LOADs arrive on with their bytes. Where
the barrier is initialized up front, a NOP of a random queue arrives on it
too in three jobs of ten. Each MMA slot has a barrier that the last MMA of
every job in it arrives on and one that its last store arrives on, and
the copy slot has the latter. These count one phase
per use of the slot, so their phase bit flips many times in a stream. An
MMA that overwrites columns still being stored waits, through a NOP, for
the store of the latest MMA job. Barriers are initialized again between
epochs, which start once every command has retired. In half the streams
the first epoch initializes the barriers of its jobs in mid-stream.

Each stream also draws its memory timing: a read latency whose upper bound
is 8, 40, 120 or 250 cycles, a write latency of up to 4, 30 or 100 cycles,
ready and valid gaps in 0, 10, 30 or 50% of the cycles on each of the five
channels, interleaved R beats and out-of-order completion each in eight
streams of ten, and WREADY stretches (as in
``mixed_stream_w_ready_stretches``) in one of five. The vector core idles
in 0, 20 or 60% of the cycles. A quarter of the streams are sent in job
order regardless of the free counts, so commands for a full queue are
held at the port. Three streams in ten place their tensors in the top 4 GiB
of the 40-bit address space. Three in ten keep to MMAs of at most two
passes at N of 8 or 16 and copies of at most four rows of four chunks, so
that more commands are in flight and the queues and barriers turn over
faster.

Beside the checks of every top-level test, a soak case checks:

* every 256 cycles, RETIRED and POINTERS of each queue: RETIRED never
  falls and never passes the commands accepted, the retire pointer
  follows it and the occupancy stays within what is accepted and not
  retired;
* a hang: no retirement for 60,000 cycles while commands are outstanding,
  and the cycle watchdog of 100,000 cycles plus 4,000 per command;
* at the end, every queue empty with its dispatch and retire pointers on
  the accepted count, RETIRED, the error log, the halted bits and the state
  of all 32 barriers equal to the model, IRQ_STATUS equal to the model's,
  and no fault.

The port does not show which command retires, so retirement in queue
order is seen only through these counts and through the results. The
soak injects no error and no reset.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test (``test_soak.py``)
     - Stream
   * - ``soak_seed_5``, ``soak_seed_9``
     - The streams of seeds 5 and 9, of 40 commands each (``make test``)
   * - ``initial_state_<n>`` of ``test_soak_initial_state``
     - The stream of seed 5 cut to 30 commands, from the random initial
       state of simulator seeds 5, 10, 12, 16, 19, 38, 44 and 50 instead
       of 1 (``make test``). These are the eight seeds from which an
       assertion failed at time 0 without the reset hold of the testbench
       (Test files).
   * - ``initial_state_<n>`` of ``test_soak_initial_state_long``
     - The same stream from each of the other simulator seeds from 1 to
       ``YWM_INITIAL_STATES`` (64 by default), with ``make test-top-long``
       only
   * - ``store_acc_over_own_amax``
     - Reduced from seed 1111: a raw STORE_ACC of 64 columns whose absolute
       maximum lands on an element of its own box, then a raw STORE_ACC of
       40 columns into the same box. The box checker must take the first
       one's amax burst as its word, not as bytes of the second, and must
       not count the second one's row over it as a second write of the
       first.
   * - ``soak_seed_<n>`` of ``test_soak_long``
     - ``YWM_SOAK_SEEDS`` streams (100 by default) from seed
       ``YWM_SOAK_FIRST_SEED`` (1000), each of 30 to 200 commands as its
       seed draws, with ``make test-top-long`` only

We ran the soak cases of ``make test-top-long`` alone, through pytest
with two workers on two cores, in two runs:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Run
     - Streams (commands)
     - AR and AW bursts checked
     - Streams with a full load, MMA and store queue
     - Time per stream, median and longest
   * - Seeds 1000 to 1199, before the long chains and the short streams
       were added
     - 200 (24,736, 35 to 212 a stream)
     - 323,346 and 205,696
     - 136, 15 and 50
     - 26 s and 92 s
   * - Seeds 2000 to 2119, the generator as it stands
     - 120 (14,366, 33 to 206 a stream)
     - 145,005 and 100,650
     - 77, 44 and 23
     - 19 s and 71 s

Seeds 1111, 1135, 1159 and 1167 of the first run passed when run again with
the box checker that ``store_acc_over_own_amax`` checks, and every other
stream passed at once. In all 320 streams every command retired as the
model retired it, with no unexpected fault and no hang, and every byte in
memory equal to the model's. The second run had 72 long chains in 50
streams, 31 streams of short MMAs and 25 sent in job order. Over both runs
the soak hit 198 of the 282 cover point bins. The others are those of
faults, AXI errors, the error log, resets, duplicate 2:4 indices, PSLVERR
and the APB registers that the soak does not read.

We ran the 64 initial-state cases of ``make test-top-long`` alone, through
pytest with two workers, and all 64 passed, in 7 to 15 s each. The eleven
cases of ``test_soak.py`` in ``make test`` took 112 s in all with one worker
on two cores. These times and the times per stream above are those of a
machine that other work shared.

Error paths
~~~~~~~~~~~

The error-path tests use the same environment and checks as the other
top-level tests. Each one also reads the error log word by word (queue,
opcode, code, sequence number, all 40 detail bits and the unlisted bits,
which must be zero) and compares IRQ_STATUS with the bits that the model's
retirements imply.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``load_slverr_*_beat``, ``load_decerr_*_beat``
     - SLVERR and DECERR on the first, a middle and the last beat of a LOAD
       while MMAs and stores are queued. The older LOAD stands (read back by
       a STORE), the younger one is cancelled, the log detail is the beat
       address, and the load queue runs again after HALT_CLEAR.
   * - ``younger_tensor_after_read_error``
     - As above with the younger LOAD's TENSOR behind the faulting LOAD, so
       its entry holds either value
   * - ``store_error_mid_burst_store``, ``store_error_mid_burst_store_acc``
     - An error response on a write burst in the middle of a STORE and of
       a STORE_ACC. The detail is the burst's AWADDR, the older store
       stands, and the store runs again after HALT_CLEAR.
   * - ``write_error_allocation_store_acc``
     - STOREs S1 (4 rows of 1 KiB), S2 (2 rows), S3 and S4 (1 row each)
       fill the store engine, and a raw STORE_ACC of 8 rows of 1 KiB waits
       for room while a LOAD runs. SLVERR on S2's second burst, with S1's
       last B swept from 6 cycles before to 3 after it (every offset from
       -4 to +2 that the shared B channel allows must be reached). No AW
       rises and no newly presented W beat has a strobe after the error
       response. S2 is logged, S1 arrives, S3, S4 and the STORE_ACC do
       not, and the LOAD retires. A run without the error times the fifth
       command's first AW from S1's last B.
   * - ``write_error_allocation_store``
     - As above with a STORE of 8 rows of 1 KiB as the fifth command
   * - ``write_error_random_sweep`` (``tb_store_sweep.py``)
     - Ten rounds of seven stores under the B latencies of
       ``store_order_random_sweep``, each arriving on the round's barrier.
       Even rounds take random STOREs and STORE_ACCs over its tensors.
       Odd rounds take one-row STOREs in 8 KiB bands of their own of a
       separate tensor and at most one small STORE_ACC, so that no AW
       waits for another burst and the engine takes a store as soon as it
       has room.
       In most rounds the second or third store gets SLVERR on one byte of
       its first row, and half of those rounds add one in a younger store.
       The older stores' bursts still open at the error burst's last W beat
       are answered up to the error response, the last of them 4 cycles
       before to 1 after it (most often 2 before, where the engine takes
       the next store in the error cycle), and the other bursts of the
       round 3 to 20 cycles after it. The first store that writes a
       failing byte must be logged, with the AWADDR of its first error
       response, and the barrier must count only the stores before it. No
       AW may rise and no newly presented W beat may carry a strobe after
       the first error response. HALT_CLEAR follows a faulted round. At
       least five rounds must fault, and in at least three an older
       store's last B must lie within 8 cycles of the error response.
   * - ``barrier_arrival_uninitialized``
     - A LOAD, an MMA and a STORE arriving on barriers never initialized.
       Their own writes stand and are read back through later stores.
   * - ``barrier_count_and_byte_overshoot``
     - An arrival with no arrivals left and one bringing too many bytes.
       Neither is applied.
   * - ``barrier_init_while_phase_open``
     - BARRIER_INIT of a half-counted barrier restarts it, and a waiter
       sees only the completion of the new phase.
   * - ``younger_mmas_after_decode_error``,
       ``younger_mmas_after_watchdog``
     - Three MMAs queued behind an MMA that faults at dispatch, chained on
       regions written before. After HALT_CLEAR the regions read back
       unchanged.
   * - ``younger_mmas_after_barrier_error``,
       ``younger_mmas_after_nop_barrier_error``
     - The same behind an MMA of 256 steps, or a NOP, whose arrival fails.
       The faulting MMA's region stands, and the younger regions agree with
       one cut of the younger MMAs' steps.
   * - ``halt_clear_steps_in_array``,
       ``halt_clear_steps_in_array_lead_8``,
       ``halt_clear_steps_in_array_lead_16``
     - A barrier error of an MMA of 256 steps halts the MMA queue while the
       MMAs behind it issue a step in every cycle. HALT_CLEAR is written
       back to back at pin level from before the fault, and irq gives the
       halt cycle, so one run of each case accesses it in the cycle after
       the halt and the other in the cycle after that. The younger regions
       must agree with one cut, which must lie inside their steps, and two
       MMAs and a STORE_ACC sent once the halted bit has cleared must match
       the model. An MMA of 8 or 16 steps ahead of the long younger one
       moves the MMA boundary among the steps in the array.
   * - ``watchdog_load_queue``, ``watchdog_mma_queue``,
       ``watchdog_store_queue``
     - Expiry in each queue while the other two run, with the head
       accepted into an empty queue and retiring in the exact cycle of
       Watchdog in Interface, the halt, commands accepted and cancelled
       while halted (a TENSOR and a BARRIER_INIT without effect),
       HALT_CLEAR and a job after it
   * - ``watchdog_behind_nop_load_queue``,
       ``watchdog_behind_nop_mma_queue``,
       ``watchdog_behind_nop_store_queue``
     - A head that becomes the head when the NOP ahead of it retires, and
       retires in the exact cycle of Watchdog in Interface
   * - ``watchdog_limit_lowered_while_waiting``
     - A head that has waited longer than a new limit faults within 8 cycles
   * - ``error_log_full``
     - Eighteen faults on a 16-record log, the overflow count, the oldest
       records kept, the error bit set by a lost record, and a pop making
       room for one more
   * - ``interrupt_bits_enable_and_clear``
     - Every IRQ_STATUS bit from its event, masked by IRQ_ENABLE, cleared one
       at a time, and no retirement bit from a cancelled command
   * - ``interrupt_event_in_clear_cycle``
     - Every bit (a fault, and a flagged retirement and a queue going empty
       in each queue), cleared one cycle before, in and after the cycle of
       its event
   * - ``reset_during_loads``, ``reset_during_stores``,
       ``reset_during_store_acc``, ``reset_during_mmas``
     - Reset with each kind of traffic in flight, a command and an APB write
       held through the release and completing at the fourth edge, register
       and barrier reset values, tensor entries reset to zero, and a job
   * - One test per row of Validation in ``tb_errors_decode.py``
     - Each broken rule alone, with a legal neighbour where the rule has a
       boundary, the rule order of MMA and STORE_ACC, and the rows of the
       FP4 scale descriptors, the sparse K and metadata descriptor, the
       largest box and the epilogue vectors
   * - ``sparse_duplicate_middle_pass``
     - A sparse FP16 MMA (K = 256, N = 64, eight passes) with a duplicate
       index in pass 4, while three LOADs and four STOREs run. The MMA
       retires faulted with the row and group of Interface in the detail,
       two younger MMAs with the interrupt flag are cancelled and set no
       retirement bit, the STORE_ACC waiting on the MMA ends through the
       store watchdog and writes nothing, and the other queues' results
       match the model. After HALT_CLEAR a raw STORE_ACC reads the partial
       update.
   * - ``sparse_duplicate_first_step``, ``sparse_duplicate_last_step``
     - The same with the duplicate in the first step (the region keeps its
       old content under ``c_zero``) and in the last step of an N = 8 MMA
   * - ``sparse_duplicate_first_reported``
     - Seven duplicates over three passes. The log names the lowest pass,
       then the lowest row in it, then that row's lowest group.

The sparse error tests compare the faulted region with two further model
runs on the same data, whose metadata has its duplicates replaced by legal
positions. One covers passes 0 to *p* − 1 and the other passes 0 to *p*. The
blocks of the first column block above the faulting row block must match
the second and every other block the first, with *p* = 0 meaning the old
content.

A decode case waits on a barrier that nothing initializes. A command that
breaks a rule faults at once, and a legal one ends through the watchdog, so
no decode case moves any data. Every case also asks for an arrival, which
must not be applied, and the command queued behind it must be cancelled.

The reduced-build tests check BUILD, that the left-out feature's commands
fault with ``ERR_FEATURE`` after the format and shape rules and ahead of the
descriptor rules (the metadata descriptor included), and that a small FP16
and BF16 job matches the model.

Random error soak
~~~~~~~~~~~~~~~~~

``tb_errors_soak.py`` runs random streams of four episodes each, with faults
placed at random points. An episode first initializes its barriers and
writes its tensor entries with the queues idle, so no TENSOR sits behind a
fault. It then sends a mixed stream over the three queues:

* a dense FP16 job of two LOADs, one or two chained MMAs and a raw
  STORE_ACC, ordered by barriers;
* a LOAD that a STORE copies out, and a LOAD that nothing reads;
* in some episodes a sparse FP16 job (K = 128), a load-queue NOP that waits
  on both stores, and 28 to 40 NOPs behind the first waiting command of one
  queue, which can fill it to its 32 entries.

Memory latency, channel stalls, gaps between commands, the interrupt
enables and the ``irq`` flags are random, and the watchdog limit of every
queue is lowered to between 2,000 and 3,000 cycles for the whole stream.
Each episode gets one fault, or two with a chance of 0.3, drawn from:

* SLVERR or DECERR on a random 16-byte chunk of the box of a LOAD, a STORE
  or a STORE_ACC;
* a command that breaks one validation rule, placed anywhere in any queue,
  half of them with an arrival that must not be applied;
* a legal command, or a NOP, waiting on a barrier that is never initialized;
* an arrival on a barrier never initialized, from a NOP or from a command of
  the job;
* a second arrival on a barrier whose arrival count ran out with bytes
  still expected;
* a LOAD that brings more bytes than its barrier expects;
* duplicate 2:4 indices in the sparse job;
* a reset after 20 to 700 cycles of traffic.

The model takes the episode's stream before the port does and settles it,
so the testbench knows which queues fault. HALT_CLEAR is written to random
queues before the stream and at random times during it to the queues that
do not fault, and none of these writes may change anything. In some
episodes with one faulting queue, HALT_CLEAR of that queue is written at a
random time once all its commands are in, with only the error interrupt
enabled. ``irq_o`` then gives the halt cycle, and a write more than two
cycles after it must end the halt, while one more than one cycle before it
must leave the queue halted.

At the end of an episode we compare with the model the halted bits,
IRQ_STATUS and ``irq_o``, the error log word for word (the detail of an AXI
error is the beat or burst that the memory answered with the error), every
barrier of the episode and BAR_PHASES, RETIRED, POINTERS (both pointers
equal to RETIRED modulo 32), QSTATUS, FREE and memory. The halts are then
cleared, and the region of an MMA that faulted on a duplicate index is read
back raw where it held data before. A monitor on the AXI pins checks that
every W beat not yet presented when the first write error response arrives
carries WSTRB zero, and that no AR or AW is presented while its queue's halt
has been read and not yet cleared. It counts the addresses presented after
the error edge and by how many cycles, and fails on an AR that rises more
than two cycles after a read error edge (Interface, AXI errors). A reset
episode holds a BARRIER_INIT and a WDOG_LIMIT write through the release,
checks that both complete at the fourth edge, checks the reset values and
starts a fresh model, with the boxes of every earlier store left open in
memory. Each episode runs under a cycle watchdog of 8·WDOG_LIMIT + 40,000
cycles, so a stream that hangs the engine fails.

Three fixed seeds (``error_soak_seed_1`` to ``error_soak_seed_3``) and
``read_error_ar_reaction`` (below) run in ``make test``.
``make test-top-long`` adds ``test_error_soak_long``, which runs
``YWM_SOAK_SEEDS`` seeds (100 unless set) from ``YWM_SOAK_FIRST`` (1000
unless set) up, with ``YWM_SOAK_EPISODES`` episodes each (4 unless set). Each run writes the
faults it placed and the codes it logged to ``soak_seed*.txt`` in its run
folder. The soak does not check the writes of started stores aborted behind
a barrier error at the pins, because Interface leaves their bytes either old
or new, and it does not fill the error log, which ``error_log_full`` covers.

We ran seeds 1000 to 1099 (400 episodes, 931,495 cycles of traffic) with
``YWM_TOP_LONG=1 YWM_SOAK_SEEDS=100 pytest -n 2 -k error_soak_long
dv/top/test_errors.py`` on two cores (``taskset -c 0,1``) of a loaded
machine. All 100 passed in 1,281 s, 25 s per seed on average. They placed
86 write errors, 77 read errors, 90 decode errors, 55 duplicate-index
faults, 49 watchdog commands, 49 byte overshoots, 45 count overruns, 44
arrivals on uninitialized barriers and 28 resets, and filled a queue with
NOPs in 100 episodes. Outside the reset episodes the engine logged 452
``ERR_WATCHDOG`` (most of them waits on a queue that had faulted), 71
``ERR_AXI_SLVERR``, 64 ``ERR_AXI_DECERR``, 43 ``ERR_BAR_BYTES``, 35
``ERR_SPARSE_IDX``, 33 ``ERR_BAR_COUNT``, 30 ``ERR_BAR_UNINIT`` and 78
decode errors of eight codes, each as the model predicted. HALT_CLEAR was
written 1,104 times to queues that were not halted and 43 times to a
faulting queue in mid-traffic. 14 of the resets hit AXI bursts in flight.
Two AR were presented in the cycle after a read error response. On the
present tree, with runs merged across tmem rows, seeds 1000 to 1099 passed
again with two workers in 860 s, beside a layout on the 8-core machine.

A second run took seeds 2000 to 2099 with six episodes each
(``YWM_SOAK_FIRST=2000 YWM_SOAK_EPISODES=6``, 600 episodes, 1,393,673 cycles),
and all 100 passed in 1,263 s on the same two cores. It placed 139 write
errors, 112 read errors, 106 decode errors, 81 arrivals on uninitialized
barriers, 79 byte overshoots, 76 count overruns, 71 duplicate-index faults,
71 watchdog commands and 41 resets, and filled a queue in 149 episodes.
After a read error response, five AR were presented one cycle later and two
(seeds 2009 and 2087) two cycles later. No AW was presented after a write
error response.

A third run took seeds 3000 to 3099 with four episodes each
(``YWM_SOAK_FIRST=3000``, 942,037 cycles), and all 100 passed in 706 s on
the same two cores. It placed 76 decode errors, 74 write errors, 67 read
errors, 64 byte overshoots, 59 duplicate-index faults, 53 arrivals on
uninitialized barriers, 46 count overruns, 46 watchdog commands and 31
resets. One HALT_CLEAR of a faulting queue fell within a cycle of the halt,
where either outcome is accepted. Two AR were presented one cycle and one
(seed 3052) two cycles after a read error response.

``read_error_ar_reaction`` reproduces these addresses in a short case. A
LOAD of 32 rows of 1 KiB is followed by a younger one at two to three cycles
of read latency, and six trials put SLVERR on a beat of the older LOAD's
rows 0 to 8. Every trial must match the model, and the case writes the
cycles after the error edge at which AR were presented. In four of the six
trials the engine presented one or two more AR, one and two cycles after the
error edge. Their beats were dropped and every result matched the model.
The monitor checks the bound of two cycles that Interface (AXI errors)
gives, in this case and in the soak.

The three fixed seeds take 21, 13 and 15 s on two cores (``taskset -c 0,1``),
and ``read_error_ar_reaction`` 9 s.

Coverage closure
~~~~~~~~~~~~~~~~

The cases of ``tb_coverage.py`` were written for bins of the cover points
that the tests above leave unhit. They use the same environment and checks
and run in ``make test`` and ``make coverage`` with the rest.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - ``load_queue_full_at_port``, ``mma_queue_full_at_port``,
       ``store_queue_full_at_port``
     - Each queue filled to a free count of 0 at the command port by NOPs
       waiting on a barrier that another queue arrives on
   * - ``store_error_last_beat``
     - SLVERR on the B response of a STORE burst whose failing bytes are in
       its last beat
   * - ``version_and_unmapped_addresses``
     - VERSION reads 0x0001_0000. A write and a read of 19 unmapped
       addresses: the holes of the map while AXI bursts are in flight and,
       once the queues have drained, addresses that differ from a writable
       register only in unused address bits. Every access gets PSLVERR and
       every read returns 0, as the APB host and the pins both show. The
       written registers (WDOG_LIMIT0 and 1, IRQ_ENABLE, BAR_SELECT) keep
       their values, and IRQ_STATUS, the error log, the halt and the
       barriers match the model, so the aliases of IRQ_STATUS, ERR_POP and
       HALT_CLEAR changed nothing. The job of the stream matches the model,
       and after HALT_CLEAR a LOAD and a STORE run again.
   * - ``barrier_count_load_and_store``
     - A LOAD and a STORE each arrive on a barrier whose arrival count ran
       out with bytes still expected, and each faults with
       ``ERR_BAR_COUNT`` and the barrier in the detail, while an MMA
       completes in the third queue. Their own writes stand. The commands
       behind them and those sent while halted are cancelled (a LOAD over
       tmem that stays unchanged, a STORE that writes nothing, no arrival,
       no retirement bit). IRQ_STATUS, ``irq_o``, the log and the barriers
       match the model. After HALT_CLEAR the rows of the faulted and the
       cancelled LOAD and the MMA region are stored and checked against
       the model and the source data.
   * - ``sparse_duplicate_lower_row_blocks``
     - Three sparse FP16 MMAs whose first duplicate is in row blocks 4, 5
       and 6, in passes 1, 0 (with ``c_zero``) and 3 of 4, each with a
       later or higher duplicate beside it. Each logs the row and group of
       Interface, cancels the MMA behind it and leaves its region partly
       updated as the model gives, and after HALT_CLEAR the next one starts
       from a clean queue.

Formal proofs
~~~~~~~~~~~~~

``make formal`` runs the proofs in ``dv/formal`` with SymbiYosys, side by
side, one per core that the process may use (``FORMAL_JOBS``). The
equivalence proofs of mutants in ``dv/formal/mutants`` are left to
``make mutants``. Every proof but LOAD progress is a k-induction with the
smtbmc engine, using bitwuzla for the barrier, burst-accounting and Store
ordering proofs and yices for the completion proofs, whose invariants were
developed with yices. Such a proof passes only on the k-induction success
line of sby. LOAD progress is a bounded proof with yices, which passes only
when smtbmc returns pass at its full depth. The cover tasks of LOAD
progress and Store ordering pass only when every cover statement is
reached. The retire bound of LOAD progress is left to
``make formal-long``. A failed step, an
undecided result, a crash and a time-out all fail the test, and a time-out
also ends the solvers.
Each harness resets the design in the first cycle and drives every other
input freely, errors and aborts included, within the assumptions stated
below.

.. list-table::
   :header-rows: 1
   :widths: 40 14 8 16 22

   * - Proof
     - Kind
     - Depth
     - Time limit
     - Process time
   * - Barrier phase and counts (``ywm_bar``)
     - Induction
     - 2
     - 1,200 s
     - 101 s
   * - Read burst accounting (``ywm_tdma_load``)
     - Induction
     - 3
     - 600 s
     - 12 s
   * - Write burst accounting (``ywm_tdma_store``)
     - Induction
     - 3
     - 600 s
     - 6 s
   * - LOAD completion and byte count (``ywm_tdma_load_done``, 10 tasks)
     - Induction
     - 2
     - 300 s a task
     - 203 s
   * - STORE completion and byte count (``ywm_tdma_store_done``, 5 tasks)
     - Induction
     - 2
     - 300 s a task
     - 48 s
   * - LOAD progress (``ywm_tdma_load_progress``, task ``bmc``)
     - Bounded
     - 29
     - 300 s
     - 82 s
   * - LOAD progress covers (``ywm_tdma_load_progress``, task ``cover``)
     - Cover
     - 28
     - 300 s
     - 23 s
   * - Store ordering (``ywm_tdma_write_tags``, task ``prove``)
     - Induction
     - 3
     - 120 s
     - 3 s
   * - Store ordering covers (``ywm_tdma_write_tags``, task ``cover``)
     - Cover
     - 8
     - 120 s
     - 2 s

The process times are the CPU times that sby reported for its Yosys and
solver processes, from one run of ``make formal`` with ``FORMAL_JOBS=6``
beside other jobs on the 8-core machine (a load average of about 20). All
18 proofs of that run passed. The run took 199 s and 386 CPU-seconds in
all, pytest included, which is about 6.5 CPU-minutes, so two cores need at
least three and a half minutes for it. The barrier proof is the longest, at
179 s of wall time. In an earlier run of the same proofs the process time
of a single task differed by up to 40%. The two LOAD progress tasks were
measured on their own, with two workers on two cores (``make formal`` cases
run with ``taskset -c 0,1``) beside other jobs (a load average of about 9
to 11). Both passed in 131 s of wall time with the process times in the
table, and in 68 s with 67 s and 19 s in a second run, so they add at most
about a minute to a two-core run. The two Store
ordering tasks were measured the same way on two cores (pytest with two
workers) and passed in 5 s of wall time and 7 CPU-seconds, pytest included.

The barrier proof (``dv/formal/bar``) runs ``ywm_bar`` with two barriers
against a reference of INIT and arrivals.

Burst accounting
^^^^^^^^^^^^^^^^

The burst-accounting proofs (``dv/formal/burst``) take the load engine
(``ywm_tdma_load``) and the store engine (``ywm_tdma_store``) one at a
time, each against a model of the AXI subordinate written in its harness.
The subordinate may answer bursts of different IDs in any order and answers
those of one ID in order. It sends an R beat only for an open read burst,
ARLEN + 1 beats with RLAST on the last, and holds a presented beat until it
is taken. It sends a B response only for an open write burst whose W beats
have all been taken. Error responses may come on any beat.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Properties proved
   * - ``ywm_tdma_load``
     - * An AR never carries the ID of a read burst whose RLAST beat has not
         been taken, so at most 32 read bursts are outstanding.
       * Every AR is INCR with ARLEN at most 15 and a size of 4 or 6.
       * The engine's count of beats left on each tag equals the
         subordinate's, the beat held in the R register belongs to a live
         tag, and the engine frees a tag exactly when it takes its RLAST
         beat.
       * RREADY drops only while the beat buffer is full.
   * - ``ywm_tdma_store``
     - * An AW carries an ID from 0 to 15 that no open write burst holds,
         so at most 16 write bursts are outstanding.
       * Every AW is INCR with AWLEN at most 15 and a size of 4 or 6.
       * W beats are sent only for accepted AWs, in AW order, AWLEN + 1
         beats for each, with WLAST on the last beat and only there, and
         no W beat is sent while no burst is open.
       * BREADY stays high and the engine frees a write tag exactly at its
         B response, so each AW gets one B.

To keep these two proofs small, the scripts replace some internal signals of the
engine with free values (the ``cutpoint`` pass of Yosys). This only adds
behaviour, so a property proved this way holds for the real design. In the
load engine the free signals are the burst offered by the cutter, the fault
flag, the decision to drop an R beat and the pop of the beat buffer. In the
store engine they are the burst offered by the cutter, the kill and
STORE_ACC flags of the contexts, the address-overlap check of Store
ordering (which the Store ordering proof below takes instead), the pop of
the burst queue and the valid signals of the two W data sources (tmem
reader and epilogue realigner). The two assumptions made
on free signals, that a queue is popped only while it holds an entry,
restate what the RTL does.

Completion and byte counts
^^^^^^^^^^^^^^^^^^^^^^^^^^

The completion proofs (``ywm_tdma_load_done`` and ``ywm_tdma_store_done``
in ``dv/formal/burst``) keep the walker, the row merge and the cutter of
each engine in the proof, with all four contexts and the 4-entry beat
buffer, zero-fill queue and burst queues of the RTL. The engines take the
number of read or write tags as a parameter (``NumTags``, 32 and 16 by
default), and the proofs build them with two tags each, so that a tag is
freed and taken again within a few cycles. The properties are proved by
k-induction of depth 2, which covers every trace from reset, not only a
bounded one.

The harnesses give the engine requests that follow the alignment rules of
decode (innermost start, size and extent in whole 16-byte chunks) and keep
the box small:

* the innermost box size is 1 to 64 elements (at most 256 bytes a row),
  and each outer box size is 1 or 2, so a box has at most 8 rows and
  2,048 bytes;
* start coordinates, extents, strides, the tensor base and the tile-memory
  descriptor are free, so rows may lie partly or wholly out of bounds and
  bursts may meet a 4 KiB boundary;
* the store proof takes STOREs from tile memory. STORE_ACC, with its
  epilogue stream and its second walk for the absolute maximum, is left
  out.

The load harness keeps the AXI subordinate of the burst-accounting proof
and lets tile memory accept any subset of the requested lanes and report
any of the writes it holds done, with room for at most two writes a lane. The store
harness sends a B response for any open write burst and leaves the W data
path free (the tmem reader, the epilogue realigner and the pop of the
burst queue are cutpoints), which only adds behaviour.

.. list-table::
   :header-rows: 1
   :widths: 58 14 28

   * - Property
     - Engine
     - RTL assertion
   * - Every done names the oldest request without a done, and no done
       comes without one, so each command completes exactly once and in
       order
     - Load, store
     - ``done_in_order``
   * - A LOAD that completes without error brings its box in bytes to its
       barrier, zero fill included
     - Load
     - ``done_box_bytes``
   * - A LOAD completes only after every one of its read bursts has taken
       its RLAST beat
     - Load
     - ``done_after_bursts``
   * - A LOAD completes only after tile memory has reported done for
       chunk writes, beats and zero fill together, of exactly its box in
       bytes (in simulation, also with none of its writes still held in
       tile memory)
     - Load
     - ``done_after_writes``, ``done_after_landing``
   * - A STORE completes only after the B response of every one of its
       write bursts, with none of them still waiting for AW
     - Store
     - ``done_after_b``
   * - The bytes of a completed STORE's good B responses equal the
       in-bounds bytes of its box
     - Store
     - ``done_box_bytes``

Together these show that no burst of a command is lost or counted twice
across the tags. A lost beat, fill or B response leaves its command's
count short, so it never completes. A beat or chunk write counted twice,
or a chunk written again after its burst has ended, breaks the balance of
the stage it passes, which the invariants below rule out.

The harness computes the box bytes and the in-bounds bytes from each
request on its own, and the RTL assertions compute them the same way
without the size limits. The RTL checks run in every Verilator test that
includes the engines. The cases of the tdma unit test and the top-level
tests of ``make test`` pass with them and with the ID range checks. The
checks keep their own copies of the request order, the box bytes and the
accepted chunks, which exist only for the checks and are left out of
synthesis.

Invariants
""""""""""

The byte counts are kept for one context, an arbitrary one held constant
by assumption, so the proof covers every context while the solver sums for
one only. They are counted in 16-byte chunks on 10 bits, which no state
within the box limits can overflow. For the watched context the harness
counts the chunks that have entered each stage since the context was
allocated, and asserts that each stage holds what entered it less what
left it. Each invariant then speaks of one stage, which keeps the solver's
work small:

* the walker: the box equals the chunks the engine has counted plus the
  rows still to send (rows left times chunks a row, from the index
  registers, or the in-bounds rows left for a STORE) and the row in its
  output register;
* a LOAD row splits into the merge register and the zero-fill queue, the
  merge register feeds the cutter, the cutter the read tags (by the bytes
  of each burst), the tags the beat buffer (beats left times beat size,
  less the lanes below the start of a first 64-byte beat, the beat in the
  R register included), the zero-fill queue (lead and tail pieces apart) the piece
  being filled, and the beat buffer and the fill piece the tile-memory
  write stage, which ends in the chunks tile memory accepts, and those
  end in the chunks it reports done;
* a STORE row enters the merge register, then the cutter, the AW register
  and the write tags, which end in the good B responses.

With them the harness asserts that no stage holds work of the watched
context while it is not live, that the valid contexts form the ring from
head to tail, that a context is killed exactly when it carries an error
code, that the walker's registers match its command, that pending rows
and segments are whole, non-empty chunks, and the tag invariants of the
burst-accounting proofs. The engines assert the range of the AXI IDs
(``ar_id_in_range``, ``r_id_in_range``, ``aw_id_in_range``,
``b_id_in_range``) as facts of the design.

Proof tasks
"""""""""""

With every invariant in one induction step, no solver finished in trials
run by hand outside ``make formal``. With 32 read tags, smtbmc with
bitwuzla, yices and boolector was undecided after 5 to 7 minutes of wall
time, and with four and two tags yices was undecided after 10 and 8
minutes. ``abc pdr`` with four tags had proved 14 of about 230 assertions
after 900 s. Tried one at a time, with the others assumed, the invariants
close in under a minute of process time each, most of them in 4 to 6 s,
with two tags and the zero-fill balance split into its lead and tail
pieces.

The proofs are therefore split into tasks. Each task asserts its own group
of invariants and assumes every other group one cycle earlier
(``chformal -delay 1`` and ``-assert2assume`` in the scripts). No task
assumes another group in the cycle that it checks, so the tasks together
form one induction over all the invariants. In the first cycle of a trace
in which some invariant fails, every invariant held in the cycle before,
which is all that the task of that invariant assumes, so that task would
fail. Each script
fails if its group is empty or if an assertion belongs to no task. The
groups are the invariants shared by both engines (``shared``), the rest of
each harness (``main``), and the stage balances and bounds that take
longest together with the rest.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Task
     - Invariants it proves
     - Process time
   * - ``shared``
     - Request order, the context ring, the walker's registers, pending
       rows and segments (the include file of both harnesses), LOAD
     - 6 s
   * - ``main``
     - The properties, the done register, live stages, the row split,
       the zero-fill and beat buffers and the read tags, LOAD
     - 31 s
   * - ``walk``, ``rows``
     - The walker's balance and the split of rows into the merge register
       and the zero-fill queue, LOAD
     - 14 s, 17 s
   * - ``stages``, ``bounds``
     - The balances of the merge register, the cutter, the fill piece and
       the write stage, and the bounds of every count, LOAD
     - 14 s, 5 s
   * - ``tags``, ``beats``, ``lead``, ``tail``
     - The balances of the read tags, the beat buffer and the lead and tail
       pieces of the zero-fill queue, LOAD
     - 5 s, 7 s, 57 s, 47 s
   * - ``shared``
     - As for the LOAD, STORE
     - 8 s
   * - ``main``
     - The properties, live stages, the bounds, the balances of the merge
       register, the cutter and the AW register, and the write tags, STORE
     - 8 s
   * - ``walk``, ``range``, ``tags``
     - The walker's balance, the walker's in-bounds bytes against the
       request, and the balance of the write tags, STORE
     - 17 s, 7 s, 8 s

We checked that the completion proofs can fail, on copies of the RTL with
one fault each and a bounded run of 18 cycles from reset with abc's bmc3
(the invariants left out). A STORE that completes once it is walked,
without waiting for its B responses, failed at cycle 15. A LOAD that
completes once it is walked, before its beats and zero fill are written,
failed at cycle 15. On the same copies the ``main`` task of each proof
failed its induction step on a completion property (``done_after_writes``
for the LOAD, ``done_after_b`` and ``done_box_bytes`` for the STORE).

The proofs do not cover the following:

* Progress. The completion proofs show that a done comes at most once and
  only after the work has landed, not that it comes. LOAD progress below
  bounds the first LOAD after reset at small sizes, and the cycle
  watchdogs of the simulations cover the rest.
* STORE_ACC completion, boxes larger than the limits above, and more than
  two tags in the completion proofs. The burst-accounting proofs take all
  32 read and 16 write tags.
* The split of a box into bursts against its bounds and the 4 KiB rule,
  which remain RTL assertions (``ar_no_page_cross``, ``aw_no_page_cross``)
  checked in simulation.
* WSTRB, including the zero strobes after a write error, and the stability
  of a presented AW, which the free overlap check does not keep.
* Reset in mid-traffic.

We checked that the burst-accounting proofs can fail, on copies of the RTL
with one fault each: a read tag loaded with one beat too few, a read tag freed one beat
early, WLAST one beat early, and a write tag kept after an error response.
Each fault made its proof fail. The RTL carries the
tag rules as concurrent assertions that run in every Verilator test
(``tag_alloc_free`` and ``r_last_matches_len`` in the load engine,
``tag_alloc_free`` and ``b_tag_known`` in the store engine).

The store engine also checks the W rule with concurrent assertions. They
keep the AWLEN of every accepted AW in a small queue that exists only for
the checks and is left out of synthesis. The AXI checkers of the tdma unit
test and of the top-level tests check the same rule at the ports.

* ``w_after_aw`` holds that a W beat is presented only while a burst is
  open, which means its AW was accepted in an earlier cycle and its WLAST
  beat has not been taken. W never runs ahead of AW in this design,
  because the burst queue is written on the AW handshake.
* ``w_last_on_len`` holds that WLAST is asserted on beat AWLEN of the
  oldest open burst and on no other beat, so every burst gets AWLEN + 1
  beats in AW order.
* ``open_bursts_max`` allows at most five open bursts, the four of the
  burst queue and one whose WLAST beat waits in the W register.

We ran the tdma unit test on copies of the RTL with one fault each, and
each fault failed the test on its own assertion: WLAST dropped on 16-beat
bursts (``w_last_on_len``), W beats sent for a burst whose AW was dropped
after a kill (``w_after_aw``) and a burst queue two entries deeper
(``open_bursts_max``).

Store ordering
^^^^^^^^^^^^^^

The Store ordering proof (``ywm_tdma_write_tags`` in ``dv/formal/burst``)
takes the write tags of the store engine alone, built with four tags
(``NumTags``), and checks the rule of Interface, Store ordering over the
whole 40-bit address space. The case that matters is a burst whose bytes
end exactly at 2\ :sup:`40`. An end formed in 40 bits wraps to 0, and such
a burst then overlaps nothing. The harness forms every range itself, in 48
bits, from the address and byte count that the burst brings into the AW
stage. It never reads the ends that the RTL keeps to decide the property.

Every input is free within these assumptions:

* a burst offered to the AW stage has any 40-bit address and 1 to 16 beats
  of 16 or 64 bytes, the bytes AXI assigns to it lie in one 4 KiB page
  (Interface, Bursts), and it writes 1 or more of them from its address on;
* a B response comes only for an open burst, at any time after its AW
  handshake and with any response code;
* the W queue is popped only while it holds a burst.

The kill and STORE_ACC flags of the contexts, AWREADY and the ready of the
read queue may change in every cycle. An open burst is one whose AW has
been accepted and whose B response has not arrived.

.. list-table::
   :header-rows: 1
   :widths: 72 28

   * - Property
     - Harness assertion
   * - An AW is never presented while its range [AWADDR, AWADDR + *b*)
       overlaps the range of an open burst
     - ``aw_after_overlap_b``
   * - An AW carries the address of the burst in the AW stage and an ID
       that no open burst holds
     - ``aw_carries_staged``, ``aw_takes_free_tag``
   * - A burst that stays in the AW stage for a cycle in which it overlaps
       no open burst, a tag is free and both burst queues have room is
       presented in the next cycle, unless its context is killed then
     - ``aw_issue_bound``

The last property keeps the first from passing on a stage that holds
bursts it need not hold. No document states a cycle bound for the AW, so
the bound is that of the RTL, which registers the check. The room in the
burst queues is read from the full flags of the RTL, because the queues are
not the subject of this proof.

To close the induction, the harness also asserts that the AW stage and
every open tag hold the context, address, byte count and exclusive end of
the burst that the harness recorded for them (``stage_matches`` and
``tags_match``), and that a cleared AW stage holds a free tag. All of these
are proved by k-induction of depth 3, which covers every trace from reset.
The cover task reaches, within 8 cycles, an AW that ends at 2\ :sup:`40`
while a burst is open, an AW released after waiting behind an open burst
that ends at 2\ :sup:`40`, and an AW that starts where an open burst ends or
ends where one starts. We also ran both tasks once by hand with all 16
tags. They passed in 23 s and 4 s of process time, against 3 s and 2 s
with four tags, so CI keeps four.

The properties are also written as concurrent assertions in the harness,
and the assumptions as concurrent assumptions.
``dv/unit/tdma/test_tdma_write_tags.py`` runs the harness in Verilator for
40,000 cycles with a random driver (``ywm_tdma_write_tags_tb.sv``) that
keeps every assumption. Most of its bursts lie in the last 256 bytes of the
top page or of page 0, or start where the burst before ended. The run
fails unless each count below exceeds its minimum.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Count
     - Minimum
     - Seed 1
   * - AWs accepted
     - 5,000
     - 10,606
   * - B responses
     - 5,000
     - 10,606
   * - AWs that end at 2\ :sup:`40`
     - 800
     - 1,618
   * - AWs released from behind an open burst that ends at 2\ :sup:`40`
     - 300
     - 593
   * - AWs that start where an open burst ends or end where one starts
     - 600
     - 1,198
   * - Cycles in which the staged burst overlaps an open burst
     - 3,000
     - 6,128

We checked that the checks can fail, on copies of ``ywm_tdma_write_tags``
with one fault each:

.. list-table::
   :header-rows: 1
   :widths: 40 36 24

   * - Fault
     - Proof
     - Verilator run
   * - Exclusive end of the AW stage and the tags kept in 40 bits
     - ``stage_matches`` fails in the base case at step 2
     - ``stage_matches``
   * - The same, with the invariants taken out of a copy of the harness
     - ``aw_after_overlap_b`` fails at step 5 (bounded, depth 10)
     - ``aw_after_overlap_b``
   * - Overlap taken with ≤ in place of < against the end of an open
       burst, so a burst that starts where it ends is held
     - ``aw_issue_bound``
     - ``aw_issue_bound``
   * - AW check without the overlap
     - ``aw_after_overlap_b``
     - Not run
   * - Tag 0 always taken as free
     - ``aw_takes_free_tag``, ``stage_matches``
     - Not run
   * - AWADDR rounded down to 16 bytes
     - ``aw_carries_staged``
     - Not run
   * - Tag kept after an error response
     - ``tags_match``
     - Not run
   * - AW check never met
     - ``aw_issue_bound``, and no cover is reached
     - Not run

The bounded run on the 40-bit copy found this trace. A 1-byte burst at
0xFF_FFFF_FFFF in one 64-byte beat enters the stage in step 1, and its AW
is accepted with ID 0 in step 3. A second 1-byte burst at the same address
enters in step 3, and its AW is presented in step 5 while ID 0 still waits
for its B response. The RTL assertion ``aw_no_overlap`` tests the RTL's
own overlap signal, so it cannot catch this fault. In a Verilator run on
that copy that we let go on past 1,000 failures of the harness assertion,
it never fired.

The proof leaves out the store engine around the write tags, so it does
not show that the cutter's bursts keep the assumptions. The 4 KiB rule on
them remains the RTL assertion ``aw_no_page_cross``, checked in
simulation. W beats, the B decode and reset in mid-traffic are not
covered.

LOAD progress
^^^^^^^^^^^^^

The progress proof (``ywm_tdma_load_progress`` in ``dv/formal/burst``)
shows that a LOAD at the head of the load engine moves through the walker,
the merge register, the cutter, AR and its read bursts within a bound of
cycles, when the subordinate and tile memory are fair. It keeps the whole
load engine, built with two read tags, and models the subordinate and tile
memory in the harness with these assumptions:

* an AR is accepted within 2 cycles of the cycle it is first presented
  (``ArBound``);
* the RLAST beat of every read burst is taken within 6 cycles with RREADY
  high after its AR handshake (``RBound``), with bursts of different IDs
  answered in any order, those of one ID in order, and a presented beat
  held until it is taken;
* a presented tile-memory lane is accepted within 2 cycles (``LaneBound``),
  and every write that tile memory holds is reported done in the next
  cycle;
* the load queue follows its halt rule (Interface, Faults). It sends no
  request while it asserts the abort, and it holds the abort until the
  engine has reported every LOAD done.

Error responses may come on any beat, and aborts at any time the halt rule
allows. RBound is the smallest window that two bursts of the box can share
without the assumption ruling out an engine behaviour, because a burst of
this box has at most 3 beats and the engine has two tags.

The box is small, so the proof stays within its time:

* one row of 16 to 64 bytes (box sizes 1 in dimensions 1 to 3), with the
  alignment rules of decode;
* a tensor base in the first 4 KiB, extents below 256 elements in
  dimension 0 and below 4 in the others, and small start coordinates, so
  the row may lie partly or wholly out of bounds;
* at most two LOADs in the engine at a time.

The script also replaces the serial multipliers of the walker that compute
the row base and the tile-memory range (``coord_acc_q``, ``range_acc_q``,
``range_mcand_q`` and ``range_mplier_q``) with free values. This only adds
behaviour, so a bound proved this way holds for the real walker. It also
leaves the row base free, so the row may start at any 16-byte address and
its bursts may meet a 4 KiB boundary.

The harness counts the cycles in which the current head context has been
valid without retiring, from 0 in its first cycle as the head. Each bound
is the number of cycles, that first cycle included, after which a live
head holds no work in the stage. A head that is killed drops its work
instead, so the bounds are stated for live heads.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - The head's work
     - Bound (cycles)
     - Budget
   * - Row left the walker (``walk_in_bound``)
     - 13
     - The LOAD is accepted the cycle before, and the walker is idle then
       (``req_ready_o`` waits for it). Setup takes cycles 0 to 9, the start
       gate opens in cycle 10 because no older LOAD is left, the row is
       loaded in cycle 11 and taken from the row register in cycle 12.
   * - Bytes left the merge register and the cutter (``cut_in_bound``)
     - 17
     - The row is closed in the merge register in cycle 13, and the cutter
       loads its first burst into the AR register in cycle 14. It steps
       over that burst's chunks in cycle 15 and loads the second burst in
       cycle 16, since the first AR is accepted by then (``ArBound``).
   * - Last AR accepted (``addr_in_bound``)
     - 19
     - The second AR is presented by cycle 17 and accepted by cycle 18.
   * - Every read burst ended and its tag freed (``bursts_in_bound``)
     - 26
     - The RLAST beat of the burst accepted in cycle 18 is taken by cycle
       24, because the head's beats fit the beat buffer and RREADY stays
       high. It enters the R register in cycle 25, which frees the tag.

The proof is bounded. smtbmc with yices checks every trace of 29 cycles
from reset, which covers the 26 cycles of a first LOAD that is accepted in
the first cycle after reset, with a second LOAD behind it. A cover for each
bound reaches a live head that still holds work in the stage one cycle
before the bound, so every bound is exact. We argue, but have not
proved, that later LOADs meet the same bounds: a LOAD becomes the head only
when every older one has retired, the completion proofs show that a live
LOAD retires only after its bursts have ended, and a younger LOAD's rows
and bursts follow the head's through the walker, the merge register and
the cutter.

The properties are also written as concurrent assertions in the harness,
and the assumptions as concurrent assumptions.
``dv/unit/tdma/test_tdma_progress.py`` runs the harness in Verilator for
40,000 cycles with a random driver (``ywm_tdma_progress_tb.sv``) that keeps
every assumption, so the assumptions check the driver and the properties
check the engine. The run fails unless more than 2,000 LOADs complete, with
more than 20 AXI errors, 20 aborts and 1,000 zero-fill writes.

We checked that the checks can fail, on copies with one fault each. With a
walker setup one cycle longer, the proof failed ``walk_in_bound`` at step
15. With an AR register that takes a new burst only when it was empty in
the cycle before, it failed ``cut_in_bound`` at step 19. With a burst bound
of 20 cycles in the harness, the Verilator run failed ``bursts_in_bound``.

Retire bound
""""""""""""

A third task of the same file (``bmc_retire``) proves that the head
retires within 55 cycles (``retire_in_bound``), a budget that we derive
from the stage bounds:

* A live head retires in the cycle tile memory reports its last write
  done. Its last beat is in the beat buffer from cycle 26, behind at most
  three entries. The write stage takes at most one fill write between two
  beat writes, and the head and the one younger LOAD have at most four
  fill writes, so at most nine writes, the one in the write register
  included, hold the write register for up to 2 cycles (LaneBound) each.
  The last write is accepted by cycle 44 and reported done in cycle 45.
* A head that is killed in cycle 44 or earlier retires only when the engine
  holds no work (``pipe_empty``), the read bursts of the younger LOAD
  included. No AR is loaded after the kill cycle, so the last AR is
  accepted by the kill cycle plus 2 (ArBound), its RLAST beat is taken 6
  cycles (RBound) later, and its tag is freed 2 cycles after that. The
  head retires by cycle 54.

The task assumes the four stage bounds and checks every trace of 58 cycles
from reset, enough for the first LOAD to wait 55 cycles as the head. Only
the last step can break the bound, so the earlier ones are skipped. The
``bmc`` task proves the stage bounds to a depth of 29 cycles, by which the
first LOAD has left every stage, and its work never comes back to a stage
it has left, so the assumptions hold for it in the later cycles too. For a
later head they can only remove traces in which the first LOAD has already
retired, and in those the bound cannot fail. ``make formal-long`` passed it
in 715 s of wall time and 714 s of process time, on one core beside other
jobs, with a peak of 1.2 GB. That does not fit the time of ``make formal``,
so ``make formal-long`` runs it (``dv/formal/test_formal_long.py``, with a
limit of 1,800 s).

The budget is not exact. With a bound of 40 cycles in place of 55, the same
task took 210 s of process time on one core and found a head that retired
after 41 cycles. The head was aborted in its 32nd cycle, while its writes
still waited on the lanes and the younger LOAD had two read bursts under
way, and it then waited for both of them. No bound between 41 and 55 cycles
has been tried on this harness. The Verilator run checks the same budget.

STORE progress is not proved, and neither is the release of a waiting
command within a bound once the phase of its barrier flips. That release is
made by the dispatch stage of each queue in cmd (``head_wait_met``), which
the barrier proof does not include.

Elaboration check
~~~~~~~~~~~~~~~~~

``make elab`` reads every shipped build in Yosys (``read_slang``, ``proc``
and ``flatten``) and fails on any latch, on any problem that ``check``
reports and on any named net that is undriven or driven only by x. The
problems of ``check`` are combinational loops, nets with more than one
driver and nets used without a driver. Note that the frontend turns a
variable that an ``always_comb`` block leaves unassigned on some path into
a loop through its own multiplexer, not into a latch. Such a latch fails
the check as a loop. A wide one can produce thousands of loop reports and
take longer than the 900 s limit of a job, which fails the check as well.

The 64 dot units (``ywm_dot_unit``) and opc (``ywm_opc``) are most of the
netlist, and the frontend elaborates every dot unit instance again. Each
build therefore reads them as black boxes. Every parameter set of the two
modules that the builds instantiate is then read once on its own, with the
parameters taken from the black-box instances, and gets the same checks.
The four builds use three sets of each module, because both take
``EnSparse`` and ``EnFp4``.

A black box hides any loop that passes through it. Such a loop enters the
unit at an input port and leaves it at an output port, which takes a
combinational path from that input to that output inside the unit. The
unit run proves that there is none. It follows the input cone of the output
ports through combinational cells and stops at flip-flops
(``select o:* %cie*``), and the cone must hold no input port. The unit run also fails if
the unit holds a memory or an unresolved instance, because the search
cannot see through either. If an output comes to depend on an input without a register
between them, the unit run fails and names both ports. That module must
then come off the black-box list in ``scripts/elab.py``.

The reset synchronizer (``ywm_rst_sync``) is also read alone with
``SYNTHESIS`` defined, as the flow reads it, and mapped to single-bit flops.
Its output must be the Q of an asynchronously cleared flop behind a chain of
two such flops that ``rst_ni`` clears, and no input may reach it through
logic. The simulation view keeps an ``rst_ni`` gate on the output
(Architecture, Reset), which is why this run defines ``SYNTHESIS``.

cmd drives the command and APB outputs of the block, and a third kind of run
checks its ports. ``ywm_cmd`` is read alone at full size (32 entries per
queue, 32 barriers) and must hold no memory or unresolved instance, as in a
unit run. The input cone of ``cmd_ready_o``, ``cmd_free_o`` and ``irq_o``
must hold no input port, and that of ``apb_rsp_o`` none of ``apb_req_i``,
``cmd_valid_i``, ``cmd_data_i`` and ``rst_ni``. The APB response still
depends on ``bar_status_i`` and ``bar_phase_i``, which bar drives from
registers. The run takes about 6 s and 190 MB. On a copy of the tree with
a ready formed from ``cmd_data_i`` and ``rst_ni`` it fails and names both
inputs, and with the read multiplexer on ``paddr`` instead of the address
register it fails and names ``apb_req_i``.

A second driver on a unit output is still found at the top level, because
``check`` knows the port directions of the black boxes. A black-box input
that is left unconnected or tied to x fails the build, as the flattened
unit would have carried it as an undriven net. A net that feeds only a unit
input which the unit leaves unused is reported as undriven, although a
flattened read would have removed it.

Each check is an assertion in the Yosys script (``select -assert-none``
and ``check -assert``), so Yosys stops on the first one that fails and
prints what it found. ``scripts/elab.py`` writes the scripts, runs the
four builds side by side and then the unit runs, and compares the unit
ports with the connections of every black-box instance. It runs one job
per core, but no more than one per 4 GB of memory, because an opc run
peaks at 3.9 GB (``ELAB_JOBS`` sets the count). A job that exits with an
error, runs past 900 s or leaves no output fails the check, and so does a
run that finds no black-box instance.

Netlist simulation
~~~~~~~~~~~~~~~~~~

The requirements ask that the synthesized netlist pass one top-level test
and leave reset with every control output known when started from unknown
values in Icarus. ``make netlist-xcheck`` does the second for each unit
netlist of ``make synth`` alone, and ``make netlist-top`` the first with one
unit at a time as its netlist. Both run the driver
``dv/netlist/netlist_sim.py``, and the README (Netlist simulation) lists the
control outputs of each unit, the results and the memory figures.

Each unit has its own X-start testbench (``ywm_UNIT_xcheck_tb`` in
``dv/netlist``). It holds every input unknown for two cycles and checks
that some control output is unknown, which shows that the flops started
unknown. It then asserts reset for four cycles with the inputs still
unknown, so that reset alone must clear the state, drives the inputs idle
and releases reset. A control output that is unknown in the last cycle of
reset or in any of the next eight cycles fails the run. seq's accumulator
write valid comes from its write register, which has a reset, so it is
checked in reset like the other control outputs. The dot unit has no control output and no flop with
reset, so its testbench checks ``d_o`` from the seventh cycle after reset,
the unit latency, through the sixteenth. A copy of that testbench checking
from the first cycle found every bit of ``d_o`` unknown through the sixth.
The testbenches run only on netlists. Icarus 13 cannot run them on the
RTL, because it stops on the RTL of every unit (parse errors in epi,
unsupported ``inside`` expressions in cmd, unsupported variable lifetimes
in tmem and tdma, and variable indices in constant expressions in acc,
seq, opc, bar and the dot unit).

The RAM macro models are written from the port lists and timing arcs of the
platform's Liberty files. The platform's own Verilog models cannot be used,
because its ``fakeregfile_128x64`` has the pins of a single-port RAM and its
``fakeram_256x128`` ORs the write data into the old word. Both models read
on the rising clock edge with a read enable and return the old word on a
read of an entry written in the same cycle. They hold their output while no
read is enabled, which the Liberty files leave open. The register file
writes only the bits whose mask bit is 1 (the netlist ties the mask high).
An unknown enable, address or mask bit makes every bit that it might have
written unknown, and an unknown read makes the output unknown, so an X that
reaches a RAM is kept. The tmem and acc checks run on them.

The whole block is sized from the cells of the unit netlists at the
largest per-cell Icarus figures of the README (12.4 KiB to compile and
4.7 KiB to run) and runs in Icarus only when it fits in
``NETLIST_MEMORY_GIB``. ``ywm_top_xcheck_tb`` then checks the outputs of
every unit that reach the block ports, and also the values that Interface
(Reset) gives while reset is held and in the first cycle after it. That
branch has not run. At those figures the 6,340,241 cells of the units of
``make synth`` need about 75 GiB to compile, and the measured unit runs add
up to about 66 GiB.
The target prints that the block was not run and still passes, so the
block stands among the known issues of the README.

The top-level case is ``store_acc_n8_unaligned_start`` of the top-level
test, on the unchanged environment of ``dv/top``. Each unit netlist is
verilated alone into a library (``--lib-create``) with the platform's
combinational cell models and our flip-flop models, and the top level
instances a copy of the generated wrapper inside a module that declares the
unit's parameters and stops the run if an instance sets another value. The
copy runs the combinational update again after every clock event and gives
its outputs, in place of a select by the library's call counter, which
changes on every call and kept a loop of wrappers from settling (README,
Netlist simulation). The
rest of the block is the RTL build of ``make test``, including the dot unit
as a hierarchical block where it stays RTL. The seq run is the exception,
because its netlist drives the dot units and reads their results, so its
top level inlines the dot unit. The netlists are not hierarchical blocks,
because Verilator's top-level pass links every cell of every instance of a
block before it replaces the block (README, Netlist simulation).

Verilator 5.052 updates the platform's sequential UDPs with blocking
assignments in its generated code, so a flop can take the new value of the
flop before it on the same edge. With the platform's flop, one dot unit
netlist behind the RTL opc failed the dot unit test's ``random_fp16_bf16``
on 207 of 300 results, each a mix of two consecutive steps.
``dv/netlist/asap7_dff_verilator.v`` holds nonblocking models of
``DFFHQx4_ASAP7_75t_R`` and of the asynchronous set and reset flop
``DFFASRHQNx1_ASAP7_75t_R`` (set wins when both are low, as in the
platform's UDP), and the driver fails if a netlist holds any other
sequential cell. A planted fault in a copy of the dot unit netlist (bit 3
of ``d_o`` left undriven) failed the top-level case with 720 bytes of the
stored result different from the model. A copy of the acc netlist whose
ready buffer took an unknown input failed its X-start check.

``make netlist-top`` also runs ten cases of the dot unit test on a 1 × 1 dot
array whose unit is the dot unit library, behind the RTL opc (``DOT_CASES``
in the driver). The accuracy cases are left out, because each takes about
10 minutes on the netlist, and ``c_zero_flag`` and ``fp4_block_masking``
read unit (1,1), which a 1 × 1 array does not have.

Mutation testing
~~~~~~~~~~~~~~~~

The mutation table ``dv/mutants/mutants.tsv`` holds deliberate test bugs,
one RTL line each. A row gives the unit, file and line, the old and new
text, the pytest cases that catch the fault and its status, which is
``killed`` or ``equivalent``. The lines were drawn with ``shuf`` by
``scripts/mutants.py draw``, half of them in control logic, and each fault
was picked from a fixed list of operators (comparison, arithmetic and
logic operators swapped, a reset value or a bit constant flipped, a
constant raised by one, a condition inverted). A draw only adds rows. A row
leaves the table only if its line is gone or its fault does not build.

``make mutants`` runs every row in three steps:

* Every named case and every equivalence proof runs on the unchanged tree,
  with ``--runxfail`` and the build folder of ``make test``. If any of them
  fails, the run stops and fails, because a failure on a fault would not
  then show a kill.
* Each ``killed`` row is applied to one of several copies of the tree under
  ``build/mutants``, which then runs the row's cases with ``pytest -x`` in
  an empty build folder of its own. The file is restored afterwards.
* A fault counts as killed only when a cocotb case failed on a testbench
  check, on the cycle watchdog of the testbench or on an RTL assertion. An
  assertion stops the simulator early, which cocotb reports as
  ``SimFailure``, as it does a crash. Such a failure therefore counts only
  when the log holds Verilator's assertion message. A build error, a
  crash, a case that passes or a run past 3,600 s leaves the fault not
  killed, and ``make mutants`` then fails.

The run uses half as many copies as the process has cores, and no more
than one per 4 GB of memory less one, because a dot array or top-level
build peaks at about 4 GB. The compiler jobs of each copy share the cores
evenly. ``MUTANT_JOBS`` sets the number of copies. The four opc rows run
dot unit cases, so the dot array testbench is verilated and compiled again
in their copy. One copy takes these rows in turn from the start, so that
no two array builds run at once, and the other copies take the rest. The run prints the wall and CPU time
of the baseline and of every row.

Verilator writes the name of every source file into the model, in its
assertion and coverage records. The builds name the sources relative to
the repository root, so a copy of the tree generates the same C++ as the
tree itself, and the compiler cache of ``make test`` serves every file
that the fault leaves unchanged. The opc faults leave few of them
unchanged (see Run time).

A fault that no test can catch is proved equivalent, and no row is waived.
The equivalence proof of a row is a SymbiYosys miter of the mutated module
and its original, driven by the same inputs, with reset asserted in the
first cycle. The miter asserts every output of the module and every one of
its registers equal in both copies, in every cycle. Each proof is unbounded,
so the faulty module can never be told apart from the original at its
ports. These proofs stand in for eqy and mcy, which the requirements name.
We use miters because eqy, run by hand on row 1, took about 758 s, since
the walker's multiplies defeat its partition proofs, against 198 s for the
miter in ``make mutants``. The proofs are in
``dv/formal/mutants`` and run in the baseline of ``make mutants`` only.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Rows
     - Miter compares
     - Proof
   * - 1
     - Every output and register of ``ywm_tdma_walker``
     - The fault changes the clamp of the tile memory range, which gives
       16'hFFFF for an end of 16'hFFFF either way. The walker's
       digit-serial multiplies defeat register correspondence, so the
       miter is proved by k-induction (``smtbmc`` with bitwuzla), whose
       induction step holds at a depth of two. It is the longest proof
       (198 s, see Run time).

The miter of the cutter with the 16-beat limit of a burst reversed (``>``
for ``<``), which changes the cut, must fail
(``test_miter_finds_cutter_fault``). It shows that a miter can fail.

Thirteen rows have left the table because their lines are gone, and
their numbers are not reused:

* rows 8 and 15, two bounds of the cutter's 16-byte-beat rule, proved
  equivalent before runs took 64-byte beats from their first byte;
* rows 16, 18 and 20, reset values in the tdma walker, the load engine and
  the W register of the store engine, which are data registers without
  reset;
* rows 22, 23 and 25, reset values in the command decoder, whose registers
  have no reset because the queue reads them only while the stage holds a
  command;
* row 27, a reset of the command queue payload, which has no reset;
* rows 34 and 35, two conditions of seq's fetch before it was rebuilt for
  full rate;
* row 36, the reset of seq's 2:4 error detail, which had survived, and the
  detail is now a data register without reset;
* row 37, a condition of opc's unpack loop, which is gone.

Rows 42 (the outstanding count of a command queue) and 43 (the retire
pointer of the store engine) were drawn across the units with seed 4101.
Row 42 is caught by the RTL assertion ``outstanding_matches`` of the
command unit test, and row 43 by ``done_in_order`` in
``store_top_of_memory``.

The table holds 30 rows (29 killed, 1 proved equivalent).

To find the case that catches a new row, ``scripts/mutants.py run --ids N
--tests CASES`` runs the fault against the given cases in turn until one
fails, and ``build/mutants/mutant_N.log`` names it. Short cases of the
testbench that builds fastest are given first, and each tdma row names the
first of thirteen tdma cases, the shortest first, that fails on it. Rows 2,
4, 10, 28, 29 and 31 are caught by RTL assertions
(``done_within_expected``, ``r_last_matches_len``,
``write_within_expected``, ``out_beats_cover``, ``pipeline_empty_at_start``
and ``lane_held``). Row 9 is caught by the cycle watchdog of
``load_fill_both_sides``, because the load never finishes. That case takes
128 cycles, and its watchdog is set to 1,000 cycles, about eight times its
length, so the hang ends within seconds. The other tdma cases keep the
200,000-cycle watchdog.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 44 16 20 20

   * - Target
     - Required
     - Measured
     - Run by
   * - GEMM utilization, FP16
     - ≥ 85%
     - 87.8%
     - ``make test`` (``gemm_fp16_256``)
   * - GEMM utilization, FP16, FP16 output through the epilogue
     - ≥ 85%
     - 88.3%
     - ``make test`` (``gemm_fp16_256_fp16_out``)
   * - GEMM utilization, FP8 (E4M3), FP16 output
     - ≥ 80%
     - 83.0%
     - ``make test`` (``gemm_fp8_256``)
   * - GEMM utilization, FP8 (E4M3), raw FP32 output
     - Reported only
     - 82.2%
     - ``make test-top-long`` (``gemm_fp8_256_fp32_out``)
   * - Idle array cycles between chained K = 16 MMAs (N = 8)
     - ≤ 1
     - 0 (8 cycles per MMA)
     - ``make test`` (``chained_k16_n8`` in the seq unit test, and
       ``chained_k16_n8_fp16``, ``chained_k16_idle_cycles`` and
       ``chain_rate_<format>`` at the top level)
   * - Array steps per cycle in a long MMA, every format and the mixed
       FP8 pair
     - 1
     - 1 (1,024 cycles for 1,024 steps)
     - ``make test`` (``step_rate_<format>``)
   * - Array steps per cycle in a long sparse MMA, FP16 and FP4 with
       scales, N = 8 and N = 256
     - 1
     - 1 (128 cycles for 128 steps at N = 8, 1,024 for 1,024 at N = 256)
     - ``make test`` (``sparse_step_rate_<format>_n<N>``)
   * - Correctly rounded fused steps, every float format and E4M3 with
       E5M2
     - ≥ 99.9%, none beyond the bound
     - Passes (counts under Verification in Numerics)
     - ``make test`` (``accuracy_<format>`` in the dot unit test)
   * - Cycles of a raw 64 × 256 STORE_ACC
     - Reported only
     - 1,206
     - ``make test`` (``store_acc_bandwidth`` in the tdma unit test)

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Contents
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang on the default and the
       three reduced builds, every waiver with a written reason. Every
       ``.sv`` and ``.svh`` file under ``rtl/`` must also equal the output
       of ``verible-verilog-format``, and the target names each file that
       differs or cannot be parsed
   * - ``make test``
     - Every pytest file under ``dv`` but the formal proofs: model, unit and
       top-level tests, with the targets above. The cases are spread one by
       one over ``TEST_JOBS`` workers (every usable core by default). The
       four shipped top-level builds start in the background at once. The
       model and unit tests go out first and the top-level cases follow, in
       each part the longest cases first. The long random streams are left
       out (see ``make test-top-long``). Every build but the three reduced
       top-level builds counts line and branch coverage, and each run writes
       ``coverage.dat`` to its own folder under ``run/`` in the build folder.
   * - ``make elab``
     - Yosys reads each shipped build with the dot units and opc as black
       boxes, and each of their parameter sets alone, and finds no
       unintended latch, combinational loop, undriven or multiply driven
       net. cmd and the synthesis view of the reset synchronizer are also
       read alone and their output cones checked (see Elaboration check)
   * - ``make formal``
     - The proofs in ``dv/formal``, side by side: barrier phase and
       counts, the burst accounting, completion and byte counts of the
       load and store engines, and the stage bounds of LOAD progress (see
       Formal proofs). A proof that is undecided or times out fails. The
       mutant equivalence proofs are left to ``make mutants``.
   * - ``make formal-long``
     - The retire bound of LOAD progress, too long for ``make formal``.
       It is not part of CI.
   * - ``make mutants``
     - Every row of the mutation table: the named cases and the
       equivalence proofs on the unchanged tree, then each fault on a copy
       of the tree against its named cases (see Mutation testing)
   * - ``make test-top-long``
     - Every top-level test, including ``random_stream_seed_11`` and
       ``random_stream_seed_12``, which take over 100 s of simulation each,
       the long soak streams and initial-state cases (see Soak) and the
       long random error soak (see Random error soak)
   * - ``make test-gemm``
     - The GEMM utilization runs alone, with their figures printed
   * - ``make test-model``, ``make test-unit``, ``make test-top``
     - The model tests, the unit tests or the top-level tests of
       ``make test`` alone
   * - ``make coverage``
     - ``scripts/coverage.py`` merges the coverage data that ``make test``
       left in the build folder (testbench files are waived in
       ``dv/common/coverage_waivers.vlt``, every waiver with its reason) and
       fails below 90% of lines or branches or on a cover point bin that no
       test hit. It runs no simulation, so ``make test`` must come first.
   * - ``make synth``
     - Synthesis of every unit once on ASAP7 and timing of the whole block
       in OpenSTA, the 64 dot units as one unit's timing model. The timer
       also lists and times the unregistered paths between units. Setup is
       checked at the slow corner and hold at the fast corner, for the
       whole block, for the endpoints of every unit (the dot unit in its
       own run), for the paths into every unit and for every crossing.
       Only data pins are timed. ``rst_ni`` of ``ywm_top`` is a false
       path, because the synchronizer releases it, and the reset pins of
       the units and their recovery and removal checks are left out,
       because resets stay unbuffered until placement. The target fails on a negative slack or a group without a timed path,
       and when a crossing has no row in Architecture (Unit boundaries,
       Block ports) or the report lacks a crossing list or has a line that
       the check cannot read. The report breaks seq down into its ASAP7 flops
       by register, from the timer's register list, and its generic gates
       as ``make -C syn seq-breakdown`` does
   * - ``make -C syn synth-unit``
     - Synthesis and timing of one unit alone (``UNIT``, by default
       ``ywm_dot_unit``), failing on a negative setup or hold slack as
       ``make synth`` does
   * - ``make -C syn seq-breakdown``
     - A quick area estimate of seq: Yosys maps it to generic gates without
       a library, and ``syn/seq_breakdown.py`` counts the gates by
       submodule, the flops by register and the other gates by the RTL
       section (capitalized comment) they come from
   * - ``make pnr``, ``make pnr-UNIT``
     - Layout of every unit, or of one of them, in the stock OpenROAD flow
       on ASAP7, each at the size or from the blocks in ``syn/config.mk``,
       and the table of ``syn/pnr_report.py`` for each run. It fails when
       any layout misses, and it is not part of CI.
   * - ``make netlist-xcheck``
     - Every unit netlist of ``make synth`` alone in Icarus with the ASAP7
       cell models, from unknown state through reset, failing on an unknown
       control output or a missing netlist (see Netlist simulation). It is
       not part of CI.
   * - ``make netlist-top``
     - The top-level case ``store_acc_n8_unaligned_start`` in Verilator
       with each unit in turn as its netlist, and ten cases of the dot unit
       test on the dot unit netlist, failing on any failed run or missing
       netlist. It is not part of CI.

CI runs ``make lint test elab coverage formal mutants``.

Run time
~~~~~~~~

The eight-core runs of ``.ci/run`` are in the README (Build and test).
The last complete two-core run is older than both. We ran ``.ci/run`` on a clean
clone of the repository with a new, empty HOME, restricted to two cores at nice 10
(``taskset -c 0,1 .ci/run``, under GNU time), on the 8-core, 24 GB machine.
The tree held 634 passing tests, but not the Verible format check of
``make lint`` or the assertions of the dot unit's select stage. The run
passed in 2,932 s (49 minutes), which misses the half-hour aim. It used
4,929 s of user and 418 s of system CPU time, 1.82 of the two cores on
average, so its length follows the CPU time of the suite. The largest process (GNU time's
maximum resident set) held 3.9 GB. The stage times are taken from the
moment each make target started its first command.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Stage
     - Two cores
     - Share
     - Run by
   * - Python environment and tool checks
     - 32 s
     - 1%
     - ``.ci/run``
   * - Lint of the four builds, two at a time
     - 149 s
     - 5%
     - ``make lint``
   * - Tests (634 passed, six known failures), with coverage counters
     - 1,547 s
     - 53%
     - ``make test``
   * - Elaboration, four builds and the three opc runs
     - 560 s
     - 19%
     - ``make elab``
   * - Coverage report
     - 11 s
     - 0%
     - ``make coverage``
   * - Proofs (20 passed)
     - 233 s
     - 8%
     - ``make formal``
   * - Mutation table (27 killed, 3 proved equivalent, one copy, before rows 8 and 15 left)
     - 403 s
     - 14%
     - ``make mutants``
   * - Whole run
     - 2,932 s (49 minutes), passed
     -
     - ``.ci/run``

Other work ran on the other six cores throughout: the layout of the dot
unit from global placement into detailed route (OpenROAD on up to eight
threads, 19 GB in detailed route), top-level and unit test runs, lint and
elaboration in other working copies, at a load average of 5 to 14. The
figures are therefore above those of an idle two-core machine.

A second two-core run, on the tree with the Verible format check and the
select-stage assertions, took 175 s for lint, format check included, and
1,611 s for its tests (634 passed, six known failures). It was stopped
ahead of ``make elab``, because a layout held 19 GB of the 24 GB, so its
elaboration, coverage, proofs and mutants have no two-core figures.

The tests of the second run give the split of ``make test``. The
top-level builds took 265 s (default), 187 s (without FP4), 154 s (without
FP8 output) and 107 s (without sparsity) in one background thread beside
the unit tests, and all four were ready before the first top-level case
started. The simulations of the cases took 1,835 s of the 3,222 s that
two cores give over the stage: 1,195 s in the default top-level build (51 s
of it for the 13 accumulator chain cases) and 24 s for the six cases of the
reduced builds. Most of the rest went to the top-level builds above, the
unit testbench builds, which pytest counts as setup time (epi 128 s, epi
without FP8 output 98 s, the dot unit 98 s), and the start of the simulator
and Python for each case. The longest
cases were ``every_shape_raw`` and ``every_shape_converted`` of the epi
unit test (64 s and 65 s), ``accuracy_fp4`` of the dot unit test (55 s),
``epilogue_widths_and_offsets`` (45 s), ``validation_rules`` of the
reduced cmd build (41 s) and the FP4 accuracy run of the model (39 s).
Both workers stayed busy to the end, and the last cases to finish were
directed top-level cases of 5 s or less.

In the complete two-core run, ``make elab`` ran two Yosys jobs. The four
builds took 91 s to 116 s each and the three opc runs 170 s to 181 s each,
and the opc runs start only once every build has finished, because their
parameter sets are read from the builds. The proofs were led by the LOAD
progress proof (88 s), the barrier proof (68 s) and the main LOAD
completion proof (68 s). The mutation baseline took 94 s and the 27 killed
rows 4 s to 29 s each.

Build and schedule choices
^^^^^^^^^^^^^^^^^^^^^^^^^^

The reduced builds are compiled at ``-Og``. Each serves two cases,
its decode matrix in ``dv/top/test_port.py`` and its build test in
``dv/top/test_builds.py``. We built the build without FP4 on two cores
(``taskset -c 6,7``, two compile jobs) from an empty compiler cache, four
times at each of ``-O0``, ``-Og`` and ``-O1`` and once at ``-O2``, and ran
the two cases on one to three of these builds per level. Other work shared
the two cores at times, so one level's compile time varied by up to 76 s,
and the table gives the range.
The compile CPU time is that of the two rounds in which the three levels
took turns.

.. list-table::
   :header-rows: 1
   :widths: 16 24 20 24 16

   * - Level
     - Compile, wall time
     - Compile, CPU time
     - Decode matrix
     - Build test
   * - ``-O0``
     - 69 s to 94 s
     - 140 s, 142 s
     - 345 s, 361 s
     - 43 s
   * - ``-Og``
     - 67 s to 143 s
     - 116 s, 124 s
     - 22 s to 26 s
     - 4.5 s, 4.7 s
   * - ``-O1``
     - 81 s to 149 s
     - 142 s, 148 s
     - 14 s to 18 s
     - 4.0 s, 5.0 s
   * - ``-O2``
     - 171 s
     -
     - 16 s
     - 4.4 s

``-O1`` runs the two cases about 8 s faster than ``-Og`` but takes about
25 s more compiler time. A two-core run keeps both cores busy, so its
length follows the CPU time.

The six cases of the three reduced builds, each build compiled cold by
the case that first needs it, took 654 s of wall time at ``-O0`` and
243 s at ``-Og`` on two cores with two workers (``pytest -n 2`` on
``dv/top/test_port.py::test_port_reduced_build`` and
``dv/top/test_builds.py`` under ``taskset -c 6,7``). Run again at
``-Og`` with the cache kept, all 282 compiles of the three builds were
served from it.

A reduced build runs only the 36 MMA and STORE_ACC cases of its decode
matrix (Command port and APB). We ran the six cases from cold builds with
the whole matrix and with the 36 cases, on two cores with two workers
(``pytest -n 2`` under ``taskset -c 6,7``), with GNU time around pytest. No
compiler cache was installed, so every object was compiled. Other jobs kept
the machine at a load average of 11 to 15, so the wall times vary more than
the CPU times.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Reduced builds run
     - Wall time
     - CPU time
     - Decode matrices
     - Build tests
   * - All 131 cases
     - 391 s
     - 651 s
     - 32 s, 33 s, 66 s
     - 6 s, 10 s, 10 s
   * - The 36 MMA and STORE_ACC cases
     - 316 s
     - 581 s
     - 9 s, 12 s, 13 s
     - 5 s, 5 s, 7 s

The decode and build test times are those of the simulations alone. The
36 cases save about 70 s of CPU time, about half a minute of a two-core
run. Most of what is left is the three compiles, each a Verilator build of
the whole block.

``make test`` hands the cases to the workers one at a time
(``--maxschedchunk 1``). pytest-xdist 3.8 otherwise hands a worker a run of
consecutive cases, a quarter of those left on each worker at the start and
again whenever a worker is down to its last case. The schedule puts the
longest cases first, so one worker would take all of them, and the other
could finish early while they run. We fed the case order of ``make test``
and random case times to the scheduler of pytest-xdist 3.8 with two
workers. Without the option, the 17 top-level cases from
``epilogue_widths_and_offsets`` to ``mma_rate_load_other_banks`` went to
one worker in each of eight trials, and with it 9 to 13 of them did. How
much this shortens a two-core run has not been measured.

We also timed the top-level cases that the schedule did not rank, on the
default build with two workers on two cores of the loaded machine. The
dependent-chain sweeps took 44 s to 65 s (``chain_sweep_fp16``,
``chain_sweep_e4m3``, ``chain_sweep_int8`` and
``sparse_chain_sweep_fp16``), the chained rate cases 21 s to 43 s, the
FP4 rate cases beside a LOAD 24 s each and the fixed soak seeds 22 s and
27 s, against 32 s for the default decode matrix, 26 s for
``mma_rate_load_same_banks``, 10 s for ``step_rate_fp16`` and 6 s for
``chained_k16_idle_cycles``. The schedule ranks these cases among the
others by these times. The directed cases of ``test_top.py``, which we did
not time, are not ranked and come last.

Most of the time goes into the tests. Their simulator builds take a
small part of it, and the top-level cases are bound by the Python
testbench and model rather than by the simulator. These choices keep CI
short without dropping or weakening a check:

* opc's slot and candidate unpack functions carry Verilator's
  ``no_inline_task`` metacomment, so the simulator keeps each as one C++
  function instead of a copy at each of its 640 call sites. Alone, opc
  then verilates in about 5 s and 180 MB instead of 144 s and 2.2 GB,
  into 9.5 MB of C++ instead of 316 MB. The default top-level build of
  ``make test`` took 310 s of CPU in all on two cores at a peak of
  620 MB, and the lint of one build went from about 260 s to about
  130 s of CPU. Slang and Yosys ignore the metacomment.
* The dot unit is a hierarchical block (``dv/common/ywm_hier.vlt``). A
  build that holds the dot array verilates and compiles each parameter
  set of the unit once, and its 64 instances share that model. Verilator
  5.052 verilates such a block but still inlines it into the top model
  unless a parameters file is named, so the build names an empty one.
  Random initial values follow the seed inside the block as elsewhere,
  but a register that no reset sets draws a different value than in a
  flat build, because the draw depends on the instance path.
* ``make test`` hands out the longest cases first (the accuracy runs,
  then the epilogue and GEMM cases), one at a time, so that none of them
  starts late and holds up the end of the run and no worker takes several
  of them at once.
* A reduced build runs the cases that can show its left-out feature:
  the MMA and STORE_ACC cases of the decode matrix and its build test.
* Every job count follows the cores that the run may use (``nproc`` in
  make, ``os.sched_getaffinity`` in Python), so a run under ``taskset``
  or on a two-core machine scales down. That covers the pytest workers
  (``TEST_JOBS``), the compile jobs of one build (at most four), lint (at
  most four builds at once), ``ELAB_JOBS`` (see Elaboration check) and
  ``MUTANT_JOBS`` (see Mutation testing). The shipped top-level builds run
  in one background thread per two cores, at most one per build, with the
  default build first.
* The code that runs once (Verilator's ``__Slow`` files with the
  constructors, initial blocks and settle) is compiled at ``-O0`` in every
  build. The rest of a reduced build is compiled at ``-Og``, which
  compiles in about the time of ``-O0`` and runs the decode matrix about
  14 times as fast (table above).
* Every C++ compile goes through ccache where it is installed (the CI
  script installs it). ccache keys each object on the generated file,
  its headers and the compiler options, so a file that a mutant changes
  is always compiled again, and a kill shows that the mutated model ran.
* Each row of the mutation table names the test cases that catch its
  fault, chosen among the failing ones by the smallest testbench build
  and then the shortest run, so that no row runs a whole test file.
  The equivalent rows are proved by miters in SymbiYosys.
* ``make elab`` reads opc and the dot units as black boxes (see
  Elaboration check).

On one core (``taskset -c 0``) of the shared machine, at a load average of
about 12 to 16, six cases of ``dv/top/test_traffic.py`` took 376 s of wall
time in all: 68 s and 58 s for the two FP16 rate cases, 49 s, 53 s and
46 s for the three seeds of ``store_acc_beside_traffic`` and 101 s for
``mixed_stream_w_ready_stretches_seed_241``.

Known issues
------------

A test that fails is kept in the suite with its reason in the
``KNOWN_ISSUES`` table of its pytest file, so it does not fail CI, and is
listed here. The known issues of the README hold the whole list, with the
missed targets and the sign-off runs not yet made.

* ``sparse_fp4_one_pass_chain`` in the seq unit test. A one-pass sparse
  FP4 MMA at N = 8 needs nine operand-port accesses for its eight steps, so
  a long chain of them loses one array cycle per MMA. The test measures 4
  over the last 7 MMAs of a chain of 8, because the operands fetched before
  the first step cover the first MMAs.
* ``two_denials_at_a_unit`` in the seq unit test. When the B read just
  before a four-read A unit at N = 8 and then that unit's scale read are
  each denied once, five cycles apart, the scale chunk returns a cycle after
  the load of its pass is due, and the MMA takes 65 cycles for its 64
  steps. The rule of one denial in any 5 cycles (Tile memory arbitration)
  allows the pair. A LOAD that streams into the banks of B can produce it in
  a long sparse FP4 MMA at N = 8 as well as in the two-pass chains below.
  No test streams a LOAD beside a long MMA.
* A chain of two-pass sparse FP4 MMAs at N = 8 beside a LOAD streaming
  into the banks of B loses 0.71 array cycles per MMA
  (``mma_rate_fp4_load_same_banks``). The heads of the LOAD wait behind the
  B reads and the all-bank A, metadata and A scale reads, age and deny
  reads, and the chain leaves the port no idle cycle in which to make up a
  denied read. The denials are not seen at the ports. The operand bound
  allows this, so the case passes. It is listed because the MMA issue rate
  of Interface holds only while every read is granted at once. With the
  LOAD kept off the banks of B the chain loses no cycle
  (``mma_rate_fp4_load_other_banks``).

Not covered yet
---------------

* The denials of the tmem operand port are not seen at the ports. The rate
  cases of Concurrent traffic show only that the array lost no cycle, so a
  denial that the operand buffers hide passes unseen. The A and metadata
  reads of an MMA take every bank, so the lanes of a LOAD always meet
  them, and no case meets the condition of Tile memory arbitration (an
  MMA whose operand banks meet no lane) exactly. The other-banks cases keep
  the LOAD off the banks of B only.
* Whether the MMA engine's C read and the epilogue's read met on one
  accumulator tile in the same cycle is not seen at the ports either.
  ``store_acc_beside_traffic_seed_*`` overlaps the two in time but cannot
  show a same-cycle meeting.
* The row merge of both DMA engines compares a row's start with the end of
  its run in 41 bits, so a run that ends at 2\ :sup:`40` is never joined
  by a row at address 0. With every in-bounds element below
  2\ :sup:`40`, an in-bounds row can follow such a run in walk order only
  where box rows overlap in memory (a zero stride), and the AXI checker
  fails a command that reads or writes a byte twice. Only the burst
  rule's own pure-Python test has a run of more than one row across
  2\ :sup:`40`. No top-level test runs that compare with an end of
  2\ :sup:`40`.
* Only the top level runs from more than one random initial state. Each
  unit test runs from the one seed of its test file, and the unit
  testbenches do not hold their module in reset from time zero (Test
  files), so from another seed an assertion could be evaluated there
  before the first reset.

* The reduced top-level builds are built without coverage counters, so
  the lines and branches that only they contain (opc's branch without
  FP4) have no figures. Each top-level test writes its cover points only
  when it reaches the scoreboard's final comparison, so
  ``registers_after_reset``, which ends without it, adds none.
* One unit output reaches logic in the next unit without a register on
  either side (Architecture, Unit boundaries): seq's accumulator read
  request. The layouts of ``make pnr`` do not time this path whole, and no
  test can show it, because the simulation has no wire delay. ``make
  synth`` times it in the assembled block, without wires (README, Measured
  results).
* The overflow count of the error log saturating at 0xFFFF (Interface,
  Registers) is not tested, because it needs 65,536 lost records.
* Whether a block was forwarded into C is not seen at the ports, so the
  recurrence cover points count the distance that the stream gives. The
  seq unit test never holds issue for a block inside the hazard window of
  1 to 7 cycles, because that needs a block to recur sooner than the 8
  steps that Architecture allows. Every MMA issues a multiple of 8 steps
  with the row block inner, so a block recurs a multiple of 8 steps later
  plus the idle cycles between, and no stream of the seq unit test can
  give less than 8. The hold may therefore be unreachable, which the
  designers should confirm before it is waived. The distances of 8 to 11
  cycles, which span the forwarding window and the first read from acc,
  are tested.
* An accumulator write is not seen at the ports, so the top-level
  ``halt_clear_steps_in_array`` cases show a write after the halt only
  where it breaks the single cut. A late write that keeps the cut, or one
  that lands before a later command reads its block, is caught only by
  ``abort_with_steps_in_array`` and ``abort_write_register_full`` in the
  seq unit test, whose bench releases the abort in the cycle after the
  last done.
* The port does not say which command a burst belongs to, so the box
  checker gives it to the oldest command whose untouched bytes hold it,
  completed commands first. Where the boxes of two commands in flight
  partly overlap and the younger one's bursts come first, this can count a
  burst against the wrong command and fail a legal stream. The load and
  store engines walk their commands in queue order, which avoids the case.
* The top-level chained-MMA figure is an average over 32 MMAs, because
  the array is not visible at the ports. The seq unit test checks every
  gap.
* Faults of two queues recorded in one cycle, and a fault meeting ERR_POP
  on a full log, are not tested at the top level, because the cycle of a
  fault cannot be steered from the ports.
* A TENSOR younger than a faulting command may or may not have written
  its entry (Interface, What stands after a fault). Only
  ``younger_tensor_after_read_error`` exercises this. The other error-path
  tests write their table entries ahead of any faulting command.
* INT8 wraparound and the FP4 block-masking case of Design review (R9) are
  run in the dot unit test and the model tests. The top-level format tests
  use ordinary random values.
* softfloatpy has no FP8 formats. The model's E4M3 and E5M2 conversions are
  checked by rounding each value through a softfloat FP32 addition at the
  FP8 quantum of its binade, and against ml-dtypes.
* ``make synth`` times the block after synthesis only. Wires, placement
  and the buffering of resets and of the operand fan-out to the 64 dot
  units are not in its figures, and the dot units enter as a timing model
  of one unit.
* The 2 x 2 dot array has no finished layout (README, Known issues).
* The synthesized whole block has not been simulated (Netlist
  simulation). Every unit netlist of the present RTL passes from unknown
  state alone. Of the top-level case with one unit as its netlist, only
  the tdma run has been repeated on the present netlists, and it passes.
  The other units passed it on netlists of earlier RTL, seq with the
  wrapper copies and the rest with the generated wrappers. The dot unit
  netlist passes ten cases of the dot unit test, in Verilator with our
  flip-flop model, and its accuracy cases have not been run on it.

Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and were given only the requirements and the plan. They worked concrete
cases through it (operations meeting on the same state, full queues,
errors and resets in mid-operation) and recomputed its budgets. The
findings of that review (Plan review below) were fixed in the plan before
RTL was written. Every finding names the test or run that covers it.

Top-level tests are cocotb tests in ``dv/top/tb_*.py``, each run by the
``test_*.py`` file beside it. The GEMM utilization test is ``gemm_fp16_256``
in ``dv/top/tb_gemm.py``, run by ``make test`` and alone by ``make test-gemm``. Unit tests are
``dv/unit/<unit>/test_<unit>.py``. Every top test runs the AXI protocol and
box checker of the top-level environment on every AR, AW and W beat.

Every test named below is run by ``make test``, except where a row names
another make target or says that a check was run by hand. ``make synth``,
``make -C syn synth-unit``, ``make netlist-xcheck`` and the layouts of
``make pnr`` are not part of CI.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Double-buffered GEMM. The second LOAD into a buffer waits for the
       barrier saying the buffer is free, but the walker starts it while the
       first LOAD's bursts are still out, and seq prefetches the next MMA's
       operands before its barrier flips, because waits were checked only at
       the retire head.
     - Data corruption
     - Waits and the watchdog act at a dispatch pointer (oldest command not
       started). Operand prefetch and the first read burst count as
       starting.
     - ``double_buffer_long_latency`` (A double-buffered behind 160 to 200
       cycles of memory latency. Reading a buffer early or overwriting it
       under its MMA changes the result, which is compared with the model.)
   * - R2
     - SLVERR on a B response while 16 write bursts are out and one is in
       mid-data. Stopping all store traffic leaves W beats owed on an
       accepted AW, so the subordinate never answers.
     - Protocol violation, hang
     - Bursts already on AW finish their W beats with WSTRB zero, no new
       AW is issued, and data written before the error stands.
     - ``store_slverr_with_write_tags_full`` with the AXI protocol checker,
       and ``store_error_tags_full`` in the tdma unit test
   * - R3
     - 33 MMAs waiting on a barrier, then the LOAD that arrives on it. The
       33rd MMA stalls the shared port and the LOAD never enters.
     - Hang until the watchdog
     - The port drives a free-entry count per queue, and the producer sends
       only to a queue with room.
     - ``full_mma_queue_load_gets_in`` (the LOAD still enters),
       ``blocked_queue_ends_by_watchdog`` (the blocked case ends through
       the watchdog) and ``full_mma_queue_then_load`` (a 33rd MMA held at
       the registered port, and the LOAD accepted two cycles after the
       watchdog retires the head)
   * - R4
     - An arrival whose bytes overshoot was found by bar after the command
       had retired, giving a second retirement and leaving younger writes
       unsuppressed. An arrival count below zero was not checked.
     - Duplicate retirement, hang
     - Arrivals are applied in fixed queue order, and the command retires
       only after bar's answer, which comes from a register in the cycle
       after the arrival is applied. A count or byte total below zero is an
       error.
     - The proof of barrier phase and counts in ``dv/formal/bar``
       (k-induction, smtbmc with bitwuzla), run by ``make formal``.
       ``barrier_overshoot_and_extra_arrival`` (overshooting bytes and an
       extra arrival).
   * - R5
     - Reset of the block alone with bursts outstanding. The subordinate
       takes new W beats as the old burst's and old read IDs reach a new
       LOAD.
     - Data corruption
     - ``rst_ni`` is also ARESETn of the AXI partner, the tests reset the
       memory model with the block, and Interface says so.
     - ``reset_in_mid_traffic`` (reads and writes outstanding, then a
       command and an APB access at the first accepting edge)
   * - R6
     - INT8 at 2,048 MACs per cycle needs two signed 8 × 8 products per
       11 × 11 multiplier slot, 128 partial-product bits against 121.
     - Missed peak rate
     - Each slot is two 8 × 8 partial-product arrays, which together form
       the 11 × 11 product.
     - ``directed_other_formats`` (32 products of −128 × −128 and INT8
       wraparound both ways) in the dot unit test, and ``step_rate_int8``
       (one array step per cycle at the top)
   * - R7
     - STORE_ACC with 16-bit output. A 64-byte beat is one row across four
       8 × 8 blocks, so block reads give 8 useful values per cycle and an
       FP8 GEMM falls to about 75%.
     - Missed target
     - acc bank map skewed by row so that a block and a 32-word row
       segment are each one conflict-free read. The epilogue reads row
       segments.
     - The acc bank map is checked by ``random_traffic`` in the acc unit
       test, which reads a block and a row segment in one cycle.
       ``store_acc_bandwidth`` in the tdma unit test
       reports STORE_ACC cycles per tile (64 × 256 raw in 1,206 cycles).
       ``beat_rate`` in the epilogue unit test (a 16-bit beat per cycle) and
       ``gemm_fp8_256`` at the top (83.0% with FP16 output, ``make test``).
   * - R8
     - Dot stage 2 with a 33-input exponent maximum tree and the shift
       subtractions takes about 5 to 6 ns against 3.125 ns.
     - Cannot meet timing
     - The product-exponent tree runs beside the multipliers, and stage 2
       keeps only the compare with C and the subtractions. FP4 block sums
       have their own place before alignment.
     - ``make synth`` times the whole block after synthesis and
       ``make -C syn synth-unit`` one dot unit alone, whose worst path is
       in stage 2 (README, Measured results). Neither run is part of CI.
       The dot unit has been laid out (``make pnr-dot``, README, Layout).
   * - R9
     - FP4 with C = 2\ :sup:`20`, one product of 2\ :sup:`−4` in one block and
       32 products of 2\ :sup:`−29` in another. Exact block sums give
       0x49800001, per-product alignment gives 0x49800000. Sparse FP4 steps
       also span four scale blocks, not two.
     - Numerics contradict the requirements
     - emax is taken over the products and C, each FP4 product is masked
       below 2\ :sup:`emax−48` before the exact block sum, and there is one
       block path per scale block (four when sparse).
     - ``fp4_block_masking`` (the directed case with these values) and
       ``random_other_formats`` in the dot unit test, ``sparse_fp4_block_masking``
       (the same case spread over four blocks), and ``format_fp4`` and
       ``sparse_fp4`` at the top.
   * - R10
     - Plain-layout GEMM with short K-chunks makes 320 small bursts and
       about 1,600 cycles before the first MMA. FP8 reaches about 78%.
     - Missed target
     - B is loaded once and stays in tmem, A is double-buffered, the first
       output tile is issued as N = 64 MMAs over the full K, and the last
       tile is split into column halves.
     - ``gemm_fp16_256`` on plain row-major operands, 87.8% of peak MAC
       slots for FP16 and ``gemm_fp8_256`` 83.0% for FP8 (``make test``).
   * - R11
     - STORE_ACC wrote the absolute maximum to a bare address outside any
       descriptor's box.
     - Requirement violation
     - The absolute maximum goes to a store-table entry and coordinates, a
       one-element box that is bounds-checked like any other.
     - The box checker on every AR, AW and W beat in every top test, with
       ``epilogue_amax_positions`` placing the absolute maximum at the
       edges of its tensor.
   * - L1
     - The plan's operand demand of 352 bytes per cycle held only for
       sparse FP16. Sparse FP4 with scales needs 484.
     - Lesser
     - Figure corrected. It is still under the 1,024 bytes per cycle of
       tmem.
     - ``sparse_operand_rate`` in the seq unit test measures the operand
       port over a 16-pass MMA at N = 8: 484 bytes per cycle for sparse
       FP4 with scales and 448 for sparse FP16 (``make test``).
   * - L2
     - "The first cycle after reset release accepts a command" contradicts
       the internal reset synchronizer.
     - Lesser
     - Interface states acceptance at the fourth rising edge of ``clk_i``
       that samples ``rst_ni`` high (two edges of the synchronizer and one
       of the ready registers).
     - ``reset_in_mid_traffic`` (command and APB access at the first
       accepting edge), and ``reset_first_access`` in the cmd unit test
       (one pytest case, ``test_cmd``, runs every cmd unit case)

Second review
-------------

A second review worked cases through the plan and the requirements, with
nothing run. Each case that held is settled in Interface, or in Numerics for
S3, and has a directed test.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Two STOREs overlapping in global memory, the earlier one's burst
       still outstanding. The subordinate may apply the later data first.
     - Data corruption
     - An AW is held while it overlaps an outstanding write burst, until
       that burst's B response, so the later data stands.
     - ``two_stores_to_one_address``
   * - S2
     - A load error with older LOADs still in flight. Dropping every beat
       loses data of LOADs that then retire as completed, and holding
       RREADY for dropped beats can fill the beat buffer.
     - Data corruption, hang
     - Beats of older LOADs keep normal backpressure and are written.
       Beats of the faulting and younger LOADs are accepted and dropped
       without using the buffer.
     - ``slverr_on_younger_load``, and ``load_error_older_intact`` in the
       tdma unit test
   * - S3
     - The exponent of a product was not defined closely enough to fix
       emax, so the model and the array could truncate at different
       weights.
     - Numerics mismatch
     - A product's exponent is the sum of its operands' exponents after
       normalization, ignoring the carry of the significand product.
     - ``directed_corners``, ``accuracy_fp16`` and ``accuracy_bf16`` in
       the dot unit test, and the model's numerics tests
       (``dv/model/tests``)
   * - S4
     - The 16-byte rules applied to STORE_ACC would reject output tiles at
       element offsets that are not 16-byte aligned.
     - Requirement violation
     - The 16-byte rules apply to LOAD and STORE only. STORE_ACC boxes
       (tile and absolute maximum) are element-aligned, with WSTRB selecting
       the bytes.
     - ``store_acc_n8_unaligned_start``
   * - S5
     - A BARRIER_INIT overtaking earlier commands of its queue, so that
       their arrivals or the next command's wait see the wrong phase.
     - Data corruption
     - BARRIER_INIT starts only after every earlier command of its queue has
       retired, and clears the phase and sets the counts before the
       dispatch pointer moves on.
     - ``barrier_init_behind_inflight_load``
   * - S6
     - Out-of-bounds parts of a STORE_ACC box entering the absolute
       maximum.
     - Wrong result
     - Only elements inside the store tensor's bounds enter the maximum,
       which is NaN if any in-bounds value is NaN.
     - ``epilogue_edge_tiles`` at the top and ``amax_edges`` in the
       epilogue unit test

Findings during the format and epilogue work
--------------------------------------------

The cases below were found while the model and the tests of the operand
formats, the epilogue and the error paths were written from the
specification. They were settled in Interface or Numerics. No separate
review by outside reviewers was held for them.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - DMA and epilogue lanes of different ports that keep meeting on one
       bank deny the operand port without limit.
     - Hang of the MMA queue
     - A denied operand request goes ahead of every lane in the next cycle,
       and lanes are served longest wait first. Interface states a bound
       for every port, and each port has an assertion of it.
     - ``operand_starvation`` and ``stall_bounds_reached`` in the tile
       memory unit test
   * - F2
     - A TENSOR younger than a faulting LOAD is dispatched before the AXI
       error is found. Its table entry was left unspecified, and younger
       started LOADs may use either entry.
     - Unspecified result
     - The entry holds its old or its new value, which one is free, and
       younger started commands may issue bursts within either box.
     - ``younger_tensor_after_read_error``
   * - F3
     - A LOAD box of 4 GiB or more brings a byte count modulo 2\ :sup:`32`
       to its barrier.
     - Wrong barrier state
     - A LOAD or STORE whose box holds 2\ :sup:`32` bytes or more faults
       with ``ERR_BOX``.
     - ``copy_box_of_4_gib``
   * - F4
     - An FP4 MMA without scale descriptors had no defined outcome.
     - Unspecified result
     - A scale stride of 0 is ``ERR_FORMAT``, checked with the format
       rules. Scale rows have their own range and conflict-free rules.
     - ``fp4_scale_stride_zero``, ``fp4_scale_past_tile_memory``,
       ``fp4_scale_conflict_free_rule``
   * - F5
     - Scale and bias vectors that run past the end of tmem wrapped around
       the chunk address.
     - Wrong result
     - Such a STORE_ACC faults with ``ERR_TMEM_RANGE``.
     - ``store_acc_vectors_past_tile_memory``
   * - F6
     - The absolute maximum in raw mode, and of INT32 words, was not
       defined.
     - Unspecified result
     - Numerics takes it over the word with scale and bias disabled, an
       INT32 word converted to FP32 first. ReLU, scale and bias have no
       effect in raw mode.
     - ``amax_edges`` in the epilogue unit test (raw FP32 and INT32
       words) and ``epilogue_formats_int32_acc``
   * - F7
     - An absolute-maximum element inside the tile's own box is written
       twice by one STORE_ACC.
     - Unspecified result
     - Allowed. The word is written after the tile and stands.
     - ``epilogue_amax_inside_tile_box``
   * - F8
     - Interface promised that a STORE_ACC merges contiguous box rows into
       longer bursts, as LOAD and STORE do, while the epilogue delivers the
       region one row at a time.
     - Lesser
     - Interface states that a STORE_ACC writes every box row in bursts
       of its own. The FP16 and FP8 GEMM targets are met with it.
     - ``store_acc_one_burst_per_row``, ``gemm_fp8_256``
   * - F9
     - The cycle in which a command becomes the head of its queue was not
       given, so a test could place a watchdog expiry only within a window
       of several cycles.
     - Lesser
     - Interface gives the head cycle after acceptance and after the
       retirement of a NOP ahead, and the retire cycle of an expiry.
     - ``watchdog_<queue>_queue`` and ``watchdog_behind_nop_<queue>_queue``
       for each queue
   * - F10
     - After a barrier error in the MMA queue, the regions of younger MMAs
       that had started were left unspecified, so no test could read them.
     - Unspecified result
     - Interface states that the younger MMAs' steps, taken in issue
       order, are written up to one common step and not after it, and
       that younger regions are unchanged after the other kinds of fault.
     - ``younger_mmas_after_decode_error``, ``younger_mmas_after_watchdog``,
       ``younger_mmas_after_barrier_error``,
       ``younger_mmas_after_nop_barrier_error``, and the model tests of the
       cut

Review of the registered operand port
-------------------------------------

The tile memory's operand port was changed to take a ready from a register
instead of a grant formed from the requests. Reviewers who had no part in
the change were given the requirements and the changed plan, and worked
cases through it with nothing run. They confirmed the stall bounds of 8, 8,
9 and 27 cycles and the operand bound of 2 under the reading of lane age
given in O2. O1 was fixed after the review, and the fix was reviewed again
with the registered unit handshakes (P1 to P5 below).

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - A sparse FP4 MMA at N = 8 while a LOAD streams into tile memory. A
       DMA write lane on bank 4 ages during the A reads, and ready drops
       although the next B read (column 1, banks 1, 5, ..., 29) does not
       touch bank 4. The old rule granted both. About one operand cycle is
       lost per pass, against a slack of half a cycle per pass.
     - Lesser (rate)
     - tmem presents a register of the banks reserved for aged lanes, and
       an operand request is granted when it names none of them. The
       per-bank rule of the earlier design holds again, with a register on
       each side of the crossing.
     - ``b_read_beside_aged_lane`` in the tmem unit test, which fails on
       the one-bit rule, and ``mma_rate_fp4_load_other_banks`` and
       ``mma_rate_fp4_load_same_banks`` at the top level, which measure
       the rate of a two-pass sparse FP4 chain with a LOAD streaming
   * - O2
     - "Waited 4 cycles" could be read as 4 earlier refusals, as the 4th
       cycle, or as the cycle after. Only the first gives the stated bounds.
       Under the last, a DMA write behind a read and an epilogue lane on
       one bank is granted in its 9th cycle.
     - Unspecified result
     - Interface defines the age as the number of earlier cycles in which
       the lane was presented and not granted, and gives the worst-case
       sequence of each bound.
     - ``stall_bounds_reached`` and ``shared_stall_to_bound`` in the tmem
       unit test (each bound reached exactly)
   * - O3
     - Architecture said ready drops for one cycle, while Interface allowed
       a low ready after an idle cycle as well, so an operand request
       arriving after an idle low cycle was granted one cycle later than
       Architecture implied.
     - Lesser
     - Both now state the reserved banks of O1, set a cycle ahead and
       cleared for one cycle after a denial.
     - ``stall_bounds_reached`` and ``reset_mid_traffic`` in the tmem unit
       test
   * - O4
     - The plan does not say in which cycle the registered A request of a
       sparse pass is presented. Presented a cycle after its buffer frees,
       every sparse pass at N = 8 would lose an array cycle.
     - Lesser (rate)
     - seq starts the A unit in the cycle its buffer is loaded into the
       operand register, a cycle that is foreseen from registers, and
       presents the first read two cycles later. Architecture (MMA step)
       states the cycle.
     - ``b_denied_before_a_unit`` in the seq unit test, which checks the
       presentation cycle of every A unit from the third pass on,
       ``sparse_full_rate`` and the operand-port figures of ``make test``
   * - O5
     - A DMA write lane whose context is killed is withdrawn before it is
       granted, against the rule that a requester holds an ungranted
       request, and may drop ready once with no lane aged.
     - Lesser
     - Superseded by the lane buffers of tmem (P5 and T3 below).
     - ``load_abort_held_writes`` in the tdma unit test
   * - O6
     - The sparse FP8 operand budget of Architecture (384 bytes per cycle)
       assumes one metadata chunk every second pass, while the design reads
       it in every pass (448 bytes per cycle measured for sparse FP16).
     - Lesser (documentation)
     - Architecture (Budgets) now counts the metadata read in every pass
       and gives the reads per pass, which are the tighter limit at N = 8.
     - The operand-port figures of ``make test``

Review of the registered unit handshakes
----------------------------------------

Three crossings between units were given registers on the sending side:
tmem's lane readys (with two-entry lane buffers and a write-done pulse per
lane), acc's read readies (with a one-entry buffer for an epilogue read that
meets an MMA read of its tile) and tdma's ready to the epilogue (with a
two-beat buffer). A reviewer who had no part in them was given the
requirements and the changed plan, and worked cases through it with nothing
run. The same review went through the fix of O1 again. It confirmed the
operand bound of 2, the head bounds of 27, 8, 8 and 9 cycles, the ready
bound of 26, the rule of one denial in any 5 cycles, a LOAD's arrival after
its last write, the order of MMA and STORE_ACC reads on one acc tile and the
two-beat buffer under AXI W back-pressure. It found nothing in the epilogue
beat buffer. The fix of O4 and P2, which changes when seq starts an A
unit, came after both reviews and was reviewed on its own afterwards (Review
of the A unit start below).

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - An operand request presented in the last cycle of reset and held is
       denied in that cycle and the next, because every bank is reserved in
       both, and granted in its third cycle, against the operand bound of 2.
       Presented a cycle earlier too, it is denied three times in a row.
       Only a unit-level test can present it, because seq is reset with
       tmem.
     - Lesser
     - Interface states that seq presents no operand request while reset is
       asserted, and that the operand bound counts from the first cycle a
       request is presented.
     - ``reset_mid_traffic`` in the tmem unit test
   * - P2
     - An A unit that is due in the cycle its buffer frees cannot start
       while a B read denied in the cycle before is presented again, so a
       four-read A unit at N = 8 loses an array cycle. The fix of O4 as
       worded cannot hold in that case.
     - Lesser (rate)
     - Settled with the start of O4, which gives an A unit of three or
       four reads at N = 8 a cycle to spare. The denied B read is granted
       in the next cycle and the unit still completes in time. With the
       start a cycle after the buffer frees, a single denied read cost a
       cycle for 28 of the 54 reads of a sparse FP4 MMA of 8 passes and for
       18 of 54 in sparse FP16. Interface now promises full rate for a
       single denied read at N = 8 in MMAs of eight or more passes (F-R1
       and F-R2 below). The operand-port rules of Interface are unchanged.
     - ``b_denied_before_a_unit`` (97 cycles for 96 steps under the start
       a cycle after the buffer frees) and ``single_denial_sweep`` in the
       seq unit test
   * - P3
     - Interface said a head waits only where it meets the operand port or
       an older head, while a head of equal age that comes later in the
       fixed order also waits.
     - Lesser (documentation)
     - Interface names heads of equal age ahead in the order.
     - ``stall_bounds_reached`` in the tmem unit test
   * - P4
     - Architecture said a sparse B read goes ahead beside a streaming
       LOAD. The A chunk column, metadata and scale reads name every bank,
       so an aged head on any bank delays them. A chain of two-pass sparse
       FP4 MMAs at N = 8, which leaves the port no idle cycle (Architecture,
       MMA step), loses array cycles whenever the LOAD's heads age.
     - Lesser (rate, documentation)
     - Architecture and Interface now say which reads an aged head delays.
       Interface promises one step per cycle only while every read is
       granted at once, so the loss breaks no rule. The loss once measured
       with the LOAD apart from B came from that case placing half of B in
       the LOAD's banks (F-R7 below).
     - ``mma_rate_fp4_load_other_banks`` (16.00 cycles per 16-step MMA)
       and ``mma_rate_fp4_load_same_banks`` (16.71) at the top level,
       checked against the operand bound of 20
   * - P5
     - O5 as first reviewed: a write lane withdrawn by a kill after it has
       aged leaves its bank reserved for a cycle in which no head names it.
     - Lesser
     - Superseded by the lane buffers, whose heads are accepted requests
       and never leave unmade (T3).
     - ``load_abort_held_writes`` in the tdma unit test
   * - T1
     - Interface did not say when an aborted LOAD reports done against
       the writes tmem has accepted for it. Under one reading, a write of
       a cancelled LOAD waits in a lane, the halt ends, a LOAD of the same
       range completes, and the stale write lands after it.
     - Medium
     - Every write that tmem accepts is made and reported in
       ``dma_wr_done``, and every LOAD, faulted or cancelled included,
       reports done only after each of its accepted writes has landed.
       The halt ends only when every started LOAD is done, so a LOAD
       sent after HALT_CLEAR always writes later. The RTL already did
       this. Interface now states it.
     - ``load_abort_held_writes`` and ``load_done_after_landing`` in the
       tdma unit test, and the ``done_after_landing`` assertion
   * - T2
     - The rule that a requester holds a denied operand request, and the
       start of the operand bound, were lost from Interface when the lane
       handshake was rewritten.
     - Lesser (documentation)
     - Restored (see P1).
     - ``stall_bounds_reached`` in the tmem unit test
   * - T3
     - tdma dropped a presented DMA write of a killed LOAD before tmem
       accepted it, against the lane handshake, which tmem's own assertion
       ``dma_wr_lane_hold`` checks.
     - Lesser
     - tdma holds a presented write until it is accepted, even after an
       abort, and starts no new write of the aborted LOAD. The handshake
       has no exception.
     - ``load_abort_held_writes`` in the tdma unit test
   * - A1
     - acc's read readies were the inverse of a flop that resets to 0, so
       they were high during reset and a request presented then was
       accepted.
     - Lesser
     - Both readies are low while reset is asserted and in the first cycle
       after it.
     - ``reset_holds_requests`` in the acc unit test

Review of the registered command and APB readies
------------------------------------------------

``cmd_ready_o`` and ``pready_o`` were moved to registers. A command that
meets a full queue is parked in a one-entry port register, and the APB
address and direction are registered ahead of the completing cycle. A
reviewer who had no part in the change worked cases through the changed
documents, without the RTL and with nothing run. We checked every finding
against the RTL and the tests. The RTL already behaved as the fixes below
state, so they change the documents, the ``make elab`` check and the tests.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A write to WDOG_LIMIT0 whose setup phase falls in the first cycle
       after ``rst_ni`` rises, while the internal reset still holds, and
       whose access phase waits for PREADY. Interface said the address is
       taken in the setup phase, which the block does not see, so the
       write worked only under a rule that Interface did not state.
     - Lesser (documentation)
     - Registers states that the address and direction are loaded at every
       edge where ``psel_i`` is high and no transfer completes, and Block
       ports in Architecture says the same.
     - ``setup_phase_before_ready`` in the cmd unit test (the write and a
       read)
   * - C2
     - The cycle after the held command's queue retires. The free-count
       rule gave 1 and the hold rule 0, and after the held command enters
       the count was said to drop while it stays at 0.
     - Lesser (documentation)
     - The free count is 32 minus the occupancy, and 0 while a command for
       that queue is held.
     - ``command_held_at_port`` in the cmd unit test
   * - C3
     - POINTERS occupancy with a command held at the port was not defined.
     - Unspecified result
     - A held command is not counted, so the occupancy reads 31 and FREE
       reads 0 in the cycle after the retirement that makes room for it.
     - ``held_command_watchdog`` reads the occupancy as 32 while a command
       is held. No test reads POINTERS in the one cycle with 31.
   * - C4
     - "Accepted" meant both the handshake and the entry into the queue,
       which differ for a held command, so its timing, watchdog,
       cancellation and log sequence number could be counted from either
       edge.
     - Lesser (documentation)
     - "Accepted" is kept for the handshake. Timing, Watchdog, Faults,
       POINTERS and the Sequence field of the error log say "enters".
     - ``held_command_watchdog`` (the log sequence number of the held
       command, and its watchdog counted from entry)
   * - C5
     - The release of a held command could not be checked at the ports. No
       edge was given for ``irq_o`` after a retirement, and Watchdog found
       *t* from the free count falling, which a held command does not
       show.
     - Lesser (documentation)
     - Interrupt states that an event sets its bit at the edge that ends
       the retire cycle and ``irq_o`` rises after that edge. Watchdog takes
       *t* of a held command from the edge after which ``cmd_ready_o``
       rises again.
     - ``held_command_watchdog`` (``irq_o`` rises after edge *t* + 5 +
       WDOG_LIMIT) and ``command_held_at_port`` in the cmd unit test
   * - C6
     - Unit boundaries in Architecture said the block's own ports are not
       listed, while Block ports lists them, and Block ports called its
       table proved by ``make elab``, which checked ``ywm_cmd`` at 4
       entries per queue and 4 barriers only.
     - Lesser (documentation)
     - Unit boundaries points to Block ports. The ``make elab`` run of
       ``ywm_cmd`` now reads it at full size (about 6 s and 190 MB) and
       also fails on a memory or unresolved instance, and Block ports says
       that it checks cmd's outputs.
     - ``make elab`` (the ``ports_ywm_cmd`` run)
   * - C7
     - The reset edges were given in Reset, Command port and Registers. A
       producer was said never to see ``cmd_ready_o`` low after reset,
       which is wrong before ready rises, and Verification said no ready is
       high before the fourth edge, while ready is high in the cycle before
       it.
     - Lesser (documentation)
     - The edge numbers are given in Reset only. The producer rule holds
       once ready has risen after reset, and Verification says that no
       ready is sampled high at an edge before the fourth.
     - ``reset_first_access`` in the cmd unit test, ``reset_in_mid_traffic``
       and the port monitors of the top-level environment
   * - C8
     - PSLVERR outside the completing cycle of a transfer, and PSLVERR and
       PRDATA after reset before the first transfer, were not given.
     - Unspecified result
     - Both are 0 in every cycle but the completing cycle of a transfer,
       which includes the cycles after reset before the first one.
     - ``setup_phase_before_ready`` (every cycle of a transfer set up in
       reset and of back-to-back transfers with errors) and
       ``reset_first_access``
   * - C9
     - A BAR_SELECT write followed at once by a BAR_STATUS read, with an
       arrival on the new barrier near the read. Which cycle's barrier
       state the read returns was not given.
     - Unspecified result
     - Shared resources states that the read returns the state of its
       access cycle, with every INIT and arrival applied up to and
       including its setup cycle.
     - ``barrier_status_after_select`` in the cmd unit test (the arrival in
       the cycle before, in and after the read's setup cycle)

Review of the A unit start
--------------------------

The start of an A unit in the cycle its buffer is loaded (O4 and P2) was
reviewed after it was built. A reviewer who had no part in it was given the
requirements and the changed documents (Architecture on the MMA step and
tile memory, Interface on MMA issue, tile memory arbitration, timing and
younger MMAs, and O1 to O6 and P1 to P5 above), but not the RTL, and worked
cases through them with nothing run. The review confirmed that one denial
of the B read presented in the load cycle *L* or in *L* + 1, or of one of
the unit's own reads, costs no array cycle, that a denial in *L* − 1 or
earlier delays only B, that the kept A scale chunk is safe, and that a held
step or a flush in *L* cancels the start with no read landing in a buffer
still in use. It also took a queue abort in *L* to cancel the start. In the
RTL the step and the start go ahead in that cycle, and the flush that
follows from *L* + 1 drops the unit's reads before they are presented.

Each finding was then checked against the RTL and in the seq unit test.
F-R3 to F-R6 describe hardware that would corrupt data or hang if it were
built as the documents read, and in each case the RTL does what is safe.
None of the findings needed an RTL change.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F-R1
     - Interface promised full rate under one denied read to every MMA at
       N = 8 of eight or more passes. Worked by the documents, which did
       not give the B rules, an 8-pass sparse FP4 MMA chained behind
       two-pass ones has no slack for its pass 1, and its B read denied in
       the cycle before the chain's last step costs a cycle.
     - Lesser (rate)
     - None needed in the RTL. B runs up to two blocks ahead, so the B
       reads of that pass are made in the four cycles up to the cycle
       after the chain's last step, ahead of its A unit, and no single
       denial costs a cycle. Architecture now gives the B rules, and
       Interface limits the promise to a single denied read in an MMA
       started with the engine idle or chained behind two-pass sparse FP4
       MMAs.
     - ``single_denial_after_two_pass_chain`` in the seq unit test, which
       denies each of the 124 reads of four two-pass MMAs and the 8-pass
       MMA behind them once (0 cycles lost in every run)
   * - F-R2
     - Two denials that the rule of one denial in any 5 cycles allows, the
       B read presented in *L* + 1 and the scale read of the four-read A
       unit then presented in *L* + 6, bring the scale chunk back in
       *L* + 9, a cycle after the load is due.
     - Lesser (rate, documentation)
     - Confirmed in the RTL and not fixed. A second cycle to spare would
       need the unit to start before it is known that the load happens, and
       a step held in the load cycle would then let returning data land in
       the buffer still in use, unless a third A buffer were added.
       Interface now promises full rate for a single denied read only and
       says that two can cost a cycle. Listed as a known issue.
     - ``two_denials_at_a_unit`` in the seq unit test (65 cycles for 64
       steps, a known failure)
   * - F-R3
     - Architecture said the scale chunk goes into the operand register in
       the cycle it returns. Built so, the chunk of the next group,
       returning in *L* + 7 while the last pass of the current group still
       issues, would give that pass's last step the wrong scales.
     - Documentation (corruption if built as written)
     - The RTL writes the returning chunk into the kept scale register,
       and a load in that cycle takes its pass's bytes from the returning
       data. Architecture now says so.
     - The A and B scale bytes of every FP4 step, checked by the seq unit
       test in ``sparse_full_rate``, ``fp4_scale_descriptors`` and
       ``single_denial_after_two_pass_chain``
   * - F-R4
     - Architecture did not say how many copies of the B scale chunk are
       kept. At N = 8 in sparse FP4 the B unit of pass 4 can start once the
       block of pass 2 is loaded, so with one copy the chunk of the next
       group could replace the one that passes 2 and 3 still use.
     - Documentation (corruption if one copy is built)
     - The RTL keeps three copies, one beside each next block and one in
       the operand register, which is replaced only when a block that
       carried a scale chunk is loaded. Architecture now says so.
     - The B scale bytes of every step in ``sparse_full_rate`` (sparse FP4
       at N = 8 with 12 passes) and ``sparse_chained`` in the seq unit
       test
   * - F-R5
     - "Its B block is there" could be read as the first B block of the
       next pass. The foresight would then give A the port in every cycle
       while that block is missing, B would never fetch it, and the engine
       would hang.
     - Documentation (hang under one reading)
     - The RTL asks for the B block of the step at the issue position,
       which is in the B operand register whenever that step can fire.
       Architecture now names that block and says that the foresight never
       waits for a block of the next pass.
     - The cycle watchdog of the seq unit test in every case, among them
       ``random_backpressure`` and ``sparse_random_backpressure``, whose
       refused grants hold back B blocks
   * - F-R6
     - The start cases did not cover the first pass of an MMA loaded with
       the array idle, so a sparse FP16 MMA started alone would start its
       pass-1 unit a cycle late and lose a cycle to one denial. The first
       read was said to be presented two cycles after the load also where
       a read ahead is denied or the unit starts into a free buffer, and
       only acc's ready was named as the enable.
     - Documentation
     - The RTL foresees the load also with no slice in the operand
       register, so the pass-1 unit starts in the cycle pass 0 is loaded.
       Architecture now gives that case, the presentation in *L* + 3 when
       the read presented in *L* is denied and for a unit that starts into
       a free buffer, and the whole issue decision as the enable.
     - ``single_denial_sweep`` in the seq unit test, which checks that the
       pass-1 unit is presented two cycles after pass 0 is loaded, and in
       which none of 54 denials costs a sparse FP16 MMA a cycle
   * - F-R7
     - The cause given for the loss of ``mma_rate_fp4_load_other_banks``
       (0.54 cycles per MMA, 0.42 before the A unit start changed) did not
       follow from the rules. With the LOAD off the banks of B, a head
       waits only behind the all-bank reads, which run at most four in a
       row, so it ages in a cycle that carries a B read on other banks, and
       both are granted.
     - Documentation
     - The case did not keep B off the LOAD's banks. B sat in lines 7 and
       8, and SWZ_16 moved its rows 4 to 7 into banks 8-15, 24-31, 40-47
       and 56-63, which the LOAD writes. A probe of the operand port and
       the lane ages in that run found 15 denials (3 B chunk-column reads
       and 12 A scale reads), each behind a head that had waited on one of
       those rows. The case now places B in lines 0 and 1 and checks that
       no B chunk shares a bank with the LOAD. The same probe then finds no
       denial, and the case keeps 16 cycles per MMA.
     - ``mma_rate_fp4_load_other_banks`` at the top level (16.00 cycles
       per 16-step MMA). The probe was run by hand and is not part of
       ``make test``

Review of the dot unit port registers
-------------------------------------

Every input of a dot unit was given a register at its pin, behind only the
2:4 select of B, because in the 2 × 2 array layout the wires from the
array's ports to its units took more than the 150 ps budgeted outside a
unit port (Architecture, Unit boundaries). ``StepLatency`` went from 7 to 8,
while ``OpcLatency`` = 1 and ``CLatency`` = 2 stayed. The change was reviewed
from the requirements, Architecture, Interface and the ``ywm_num_pkg``
constants, without the RTL or the testbenches and with nothing run. Cycles
below are those of the step table in Architecture, with the step issued in
cycle −1.

These cases were worked through and hold as documented, provided that seq
takes its windows from the constants:

* Chained K = 16 MMAs at N = 8 into one region. A block recurs 8 cycles
  later. The producing step writes acc in cycle 8, a cycle after the next
  step's C read, so the result is forwarded one cycle after it leaves the
  array and no step is held. After one idle cycle the block recurs 9 cycles
  later, its C read meets the write in cycle 8 and returns the old word,
  and the result is forwarded two cycles after it leaves. Issue would be held
  only for a block recurring 6 cycles later or sooner. Multi-pass K and
  chains of differing N give the same distances, because a block never
  recurs sooner than 8 cycles, so the target of at most one idle cycle
  between chained K = 16 MMAs is unaffected.
* C reaches the array in cycle 2, a cycle after the operands, and its pin
  register gives it to dot stage 2 in cycle 3, where the compare with C's
  exponent and the FP4 block masking need it.
* The 2:4 error flags and the tag enter the step pipeline of the array in
  cycle 1 and leave with the result in cycle 8 (``DotStages`` = 7). When a
  duplicate index is seen, up to 9 later steps have issued, one more than
  before, and seq's flush must drop them all. Results still return in
  issue order, so the partial update of Interface (What stands after a
  fault) holds.
* Reset clears the step pipeline of the array, so the pin registers, which
  have no reset, never reach acc. The accumulator's write port takes one
  block per cycle, and a read in the cycle of a write returns the old word,
  which forwarding covers. A STORE_ACC ordered behind an MMA by a barrier
  reads only after the MMA's arrival, which follows its last write.
* Flops. By the Dot array ports table a unit registers its A row (896
  bits), the selected B (896), both scales (33 each), the mode (2), C (32)
  and ``c_zero`` (1). That is 1,893 flops a unit and 121,152 for the 64
  units, about 690 um² a unit at 0.3645 um² for ``DFFHQx4_ASAP7_75t_R``, or
  9% of the laid-out unit. Registering ahead of the select would take
  4,901 a unit (313,664 in all), because B arrives as four candidates beside
  320 select bits. Registering each row and column once at the array edge
  would take about 41,000 flops, but the wire from that register to the
  farthest unit would still end in stage 1 or stage 2 logic. Behind the
  select is therefore the cheapest place that removes the failing paths.

Each row gives the fix, and the last column says what covers it or that it is still open.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-P1
     - The result path. A result leaves its unit's register in cycle 8,
       crosses the array to its edge, passes seq's write gating and reaches
       the acc banks in the same cycle. ``make synth`` gave this path
       265.0 ps of setup slack with no wire at all, the worst of the
       block. Its array wires run from every unit to the array edge, the
       distances of the input wires (235 um to 400 um at 2 × 2, and about
       0.8 mm to the nearest edge for the inner units at 8 × 8 with a unit
       die of about 157 um a side). Input wires of that length took at
       least 554.8 ps (the 150 ps budget and the 404.8 ps miss), which on
       this path would leave it about 290 ps short. An output wire drives
       one load where an input drives two or four, but at 8 × 8 it is
       about twice as long. No run times the path with wires, because
       ``make pnr-array`` budgets 150 ps outside ``d_o``, and seq and acc
       are not laid out.
     - Timing (untimed, fails by the change's own wire figures)
     - seq registers the accumulator write, so the write is made in cycle 9
       from a register whose input is the array's result wires and the
       valid gating. Forwarding takes results of steps issued 8, 9 or 10
       cycles earlier, the write register first, and the forwarding of a
       result in the cycle it leaves the array is removed. Issue holds a
       block recurring 7 cycles later or sooner, which no block does. The
       done waits a cycle beside the write register, so cmd sees it in the
       cycle after the last write. A 2:4 index error or an abort stops the
       loading of the register, and the result already in it is written in
       that cycle, which the regions of Interface (What stands after a
       fault, Younger MMAs) require after a 2:4 index error and allow after
       an abort. Chained K = 16, N = 8 MMAs keep 8 cycles per MMA. A Yosys
       synthesis of seq alone in generic gates, run by hand with its
       unchanged fetch and operand buffer as black boxes, counts 15,740
       flops before the change and 17,840 after it, 2,100 more: 2,048 data
       bits, the 9-bit block position and the valid of the write register
       and 42 bits of the second done register whose value is not
       constant. Unit
       boundaries lists the write as registered.
     - ``forward_window_recur_8_to_11``, ``chained_alternating_tiles``,
       ``write_register_overlap``, ``abort_write_register_full`` and
       ``store_read_at_done`` in the seq unit test, whose bench checks
       every done against the MMA's last write, with the other seq cases.
       At the top level the chain cases of ``test_chain.py``
       (``chain_<format>`` at 8.00 cycles per MMA with no idle array cycle,
       ``chain_alternate_tiles``, ``chain_overlap_columns``,
       ``chain_beside_store_acc``, ``store_acc_behind_mma``),
       ``chained_k16_n8_fp16``, ``chained_k16_idle_cycles``, the sparse
       duplicate-index cases and the ``halt_clear_steps_in_array`` cases
       (``make test``). ``make synth`` times the paths into and out of the
       write register in the assembled block, and ``make netlist-xcheck``
       checks the write valid of the seq netlist in reset.
   * - D-P2
     - The cycle of the C read, on which the forwarding window depends.
       The step table puts the acc read of C in cycle 0, while Unit
       boundaries makes its valid the issue decision of cycle −1 and says
       a registered valid would read a cycle later. With
       ``AccReadLatency`` = 2 and C driven from a seq register in cycle 2,
       only cycle −1 fits. Take two chained K = 16, N = 8 MMAs on one
       region with one idle cycle between them, so each block recurs 9
       cycles later. The first step writes in cycle 8. Read in cycle −1,
       the second step's C read falls in that cycle 8, returns the old
       word and must be forwarded, which it did not need with
       ``StepLatency`` = 7. Read in cycle 0, it falls in cycle 9 and needs
       nothing. A case or cover point written from the table misses the
       one forwarding distance that the change adds.
     - Documentation
     - The step table moves the C read to cycle −1, and MMA step states
       the window. A step whose block was written by a step issued 8 or 9
       cycles earlier takes that result, held one or two cycles after it
       left the array. Issue is held only for a block recurring 6 cycles
       later or sooner, which no block does. The write register of D-P1
       later moved the window to 8 to 10 cycles and the hold to 7 cycles or
       sooner.
     - ``forward_window_recur_8_and_9`` and ``forward_window_denied_read``
       in the seq unit test (``make test``), with blocks recurring 8 and 9
       cycles later. No stream gives a block recurring 7 cycles later
       (Verification, Not covered yet).
   * - D-P3
     - An MMA aborted with steps in the array, and HALT_CLEAR at the
       earliest cycle. A barrier error of an older MMA halts the queue in
       cycle *h*, and a younger MMA has issued a step in every cycle up to
       *h*. Interface lets the halt end once every started command has
       reported done, but unlike the LOAD rule of Tile memory arbitration
       it does not say that an MMA's done waits for its steps in the
       array. If seq reports done in *h* + 1 and HALT_CLEAR is accessed in
       *h* + 1, the halt ends in *h* + 2 and the abort drops, while the
       steps issued in *h* − 6 to *h* reach the write port in *h* + 3 to
       *h* + 9, nine cycles after issue. Unless seq's flush covers all
       nine cycles, they write after the halt and after the steps before
       them were dropped, which breaks the single cut of Younger MMAs. A
       flush or done delay sized for the old eight cycles leaves exactly
       the step issued in *h*.
     - Documentation (corruption under one reading)
     - Interface states, as it does for LOADs, that an aborted MMA reports
       done only after every step it issued has left the array, which is
       ``StepLatency`` + 1 = 9 cycles after its last issue. Architecture
       gives seq's flush the same length. With the write register of D-P1
       the bound is ``StepLatency`` + 2, and the flush drops every result
       that leaves the array while it holds, so nothing waits in the
       register when the done is reported.
     - ``halt_clear_steps_in_array``,
       ``halt_clear_steps_in_array_lead_8`` and
       ``halt_clear_steps_in_array_lead_16`` at the top level, and
       ``abort_with_steps_in_array`` and ``abort_write_register_full`` in
       the seq unit test (``make test``)
   * - D-P4
     - ``make pnr-array`` after the change, in a work folder that holds the
       earlier dot unit layout. The array takes the unit's abstract as an
       order-only prerequisite, so it runs with the LEF and Liberty of the
       unit without port registers, and ``make -C syn pnr-abstract``
       rewrites that abstract from the earlier routed unit. The run then
       times the new array against the old unit, and nothing in the flow
       or its report names the unit RTL that the abstract came from.
     - Lesser (wrong measurement)
     - ``make pnr-dot`` keeps a SHA-256 digest of the unit sources, taken
       as its run starts, beside the abstract once the layout has passed
       its report, and ``make pnr-array`` stops
       at once when it is missing or differs from the current sources.
     - The check was run by hand on a work folder with a stale and with a
       matching digest. The present dot unit layout keeps its digest beside
       its abstract (README, Layout).
   * - D-P5
     - Documents left at values from before the change. The netlist check
       of the dot unit is given a unit latency of six cycles (README,
       Netlist simulation and Measured results, and Verification, Netlist
       simulation), where the inputs now reach ``d_o`` in seven. The dot
       unit netlist is called a netlist of the current RTL (README, Known
       issues, and Verification, Not covered yet). The synthesis and layout
       figures of the unit (Architecture, Operand unpack and 2:4 select,
       and README, Layout and Measured results), its coverage (Verification,
       Line and branch coverage) and the 100 cycles from the gate to the
       interrupt of ``mma_rate_fp4_beat_same_banks``, which include the step
       latency, were all measured before it. The known issue of the 2 × 2
       array still gives the fix as a register stage in the array.
     - Lesser (documentation)
     - The unit latency reads seven cycles. Each figure measured before the
       port registers says so until it is measured again, and the 2 × 2
       known issue says that the unit and then the array must be laid out
       again.
     - The unit latency reads seven cycles. ``make synth``,
       ``make netlist-xcheck`` and the rate cases of ``make test`` were run
       again on the changed RTL and their figures replaced. ``make pnr-dot``
       has laid out the changed unit, and ``make pnr-array`` has no
       finished layout (README, Known issues).

Review of the registered accumulator write
------------------------------------------

A reviewer who had not read the change checked the documents on the step,
forwarding and done rules against the seq RTL after D-P1. The cases were
worked cycle by cycle and run as directed seq cases whose expected values
come from the Interface rules (chains at N = 8 to 256 with refused reads,
partial column overlap, alternating tiles, an abort, a 2:4 fault or a reset
from three cycles before to four cycles after the last result leaves the
array). No case gave a wrong value, a hazard or a hang, and the chain kept
no idle array cycle. The findings were all in the documents.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-R1
     - Verification (Not covered yet) still said that the write crosses seq
       without a register, that a result is forwarded in the cycle it
       leaves the array, and that 7 cycles is the near edge of the window.
     - Documentation
     - Rewritten for the write register and the window of 8 to 10 cycles.
     - ``forward_window_recur_8_to_11`` in the seq unit test
   * - D-R2
     - The netlist notes said that seq's write valid is checked from the
       first cycle after reset, where it now has a reset of its own.
     - Documentation
     - The notes say that the write valid is checked from the last cycle
       of reset.
     - ``make netlist-xcheck`` on the seq netlist with the write register
   * - D-R3
     - The seq cases that D-P1 cites were missing from Verification's
       forwarding table.
     - Documentation
     - The cases are listed.
     - The seq unit test (``make test``)
   * - D-R4
     - D-P2 and D-P3 still gave the forwarding window, the hold and the
       abort bound of the RTL before the write register.
     - Documentation
     - Both rows note the values after D-P1.
     - As D-P2 and D-P3
   * - D-R5
     - Architecture said that no logic follows the array's output wires in
       seq. That holds for the result data only. The array's valid, error
       and tag registers drive seq's fault, pop, done and flush logic in
       the cycle they arrive.
     - Documentation (paths untimed)
     - Architecture names these paths, which ``make synth`` times in the
       assembled block.
     - ``make synth``
   * - D-R6
     - Interface (Faults) said an aborted MMA's writes are suppressed from
       the abort cycle. The result already in the write register is still
       written in that cycle.
     - Documentation
     - Interface (Younger MMAs) and Architecture give the cycle rule.
     - ``abort_write_register_full`` in the seq unit test
   * - D-R7
     - Interface bounded an aborted MMA's done by ``StepLatency``, an RTL
       constant it never defines, counted from a "last issue" that has no
       cycle at the ports.
     - Documentation
     - The bound is given in cycles from the last step's C read.
     - ``abort_with_steps_in_array`` in the seq unit test
   * - D-R8
     - The seq cell count of the README was given as current, although it
       is of the RTL before the write register.
     - Documentation
     - The README gives the count of ``make synth`` on the RTL with the
       write register.
     - ``make synth``

Review of row merging in the tile DMA
-------------------------------------

A reviewer who had not worked on the change read the requirements,
Architecture and Interface after the tile DMA began to merge rows that are
contiguous in memory whatever their tmem rows, to read each run in 64-byte
beats from its first byte, to carry the end of a write burst in 41 bits and
to cancel a store taken in the cycle of a write error. The cases were
worked by hand from the documents. None showed wrong data against the RTL,
but M1 to M3 and M7 could be read in a way that would, so each became a
directed tdma case whose expected values come from the unit model and the
Interface rule.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Interface (Bursts) described the beats of a row, not of a run. A run
       of [0x10, 0x30) read as one 64-byte beat would address 0x30 to 0x3F,
       outside the box, and neither the unaligned AxADDR nor the 2 KiB cut
       was stated.
     - Documentation
     - Interface states the run rules, the 64-byte beat only where every
       byte AXI assigns to it is in the run, and the cut at 2 KiB.
     - ``load_run_edges`` and ``store_run_edges`` in the tdma unit test,
       with the AXI model refusing any addressed byte outside the box
   * - M2
     - A box whose in-bounds rows are contiguous in memory but separated in
       walk order by rows outside the tensor. Placed one tmem stride per
       row of the run, the second row's data would land in the tmem row of
       the out-of-bounds row.
     - Documentation (data corruption if built so)
     - A row with no in-bounds byte ends the run, in Interface and
       Architecture.
     - ``load_run_edges`` and ``store_run_edges``
   * - M3
     - Packed 48-byte rows under a 64-byte box clipped on the left. If the
       column of a run counted from the box row start while the row wrap
       used the in-bounds length, chunks would land one column off.
     - Documentation (data corruption if built so)
     - Architecture (Load) counts the column from the first in-bounds
       chunk and gives the skip at a row end.
     - ``load_run_edges`` and ``store_run_edges``, clipped on either side
   * - M4
     - 16-byte rows contiguous in memory at tmem stride 64 with no swizzle
       put all four lanes of a beat in one bank (stride 65 with SWZ_2 gives
       banks 0, 0, 2, 2). One beat then needs several grants of a bank, so
       the one beat per cycle of Architecture and the DMA head bound of
       Interface are not met by such a LOAD or STORE alone.
     - Lesser (rate)
     - None yet. The stall bounds hold for rows of 64 bytes or more and for
       descriptors under the conflict-free rule. Listed as a known issue.
     - ``bank_rows_16b_tmem_stride_64``, ``bank_rows_16b_tmem_stride_65_swz2``,
       ``bank_rows_32b_tmem_stride_64`` and
       ``bank_rows_32b_tmem_stride_65_swz2`` at the top level check data and
       bursts and measure the time of each command, but do not check it
   * - M5
     - The cutter's step of four chunks or up to the end of a row per cycle
       could be read as never passing a row end, which gives 64 cycles per
       16-beat burst of 16-byte rows, not the 17 that Architecture states.
       At 17 cycles per KiB a run of 16-byte rows issues about 60 bytes per
       cycle.
     - Documentation
     - Architecture gives the 17 cycles for 16-byte rows, and for every row
       length at most one cycle of stepping per beat of the burst before.
     - ``load_burst_shapes`` checks the shapes, not the gaps
   * - M6
     - Budgets still said that 256-byte and 64-byte rows cost a burst each,
       which holds now only for rows apart in memory. A 256-byte row that
       starts 16 bytes into a line takes two bursts.
     - Documentation
     - Budgets is corrected.
     - ``gemm_fp16_256`` (aligned operands). The bursts of rows that
       start off a 64-byte line are checked by ``bursts_row_976b_from_0x50``
       and ``bursts_sweep_seed_*`` at the top level, and no case measures
       their load rate.
   * - M7
     - A write error while a younger STORE's AW is presented with AWREADY
       low. Nothing said that the AW stays valid until AWREADY, or that a
       store taken in the error cycle is cancelled.
     - Documentation
     - Interface (AXI errors) states both.
     - ``store_error_aw_held`` and ``store_in_fault_cycle`` in the tdma
       unit test, ``write_error_allocation_store`` and
       ``write_error_allocation_store_acc`` at the top level

Interface
=========

yellowwood-mma is the matrix unit of a compute tile. A vector core hands it
256-bit commands, software watches and configures it through an APB4 target,
and it moves tiles between global memory and its 256 KiB tile memory (tmem)
through a 512-bit AXI4 manager. Results are accumulated in 128 KiB of
accumulator memory (acc) and leave through the same AXI port. This note
specifies what is seen at those ports and registers. The arithmetic of a
fused step and of the epilogue is specified in Numerics.

The block has one clock (``clk_i``) and one reset domain. Every input is
sampled and every output changes on the rising edge of ``clk_i``. Every
output is formed from registers alone, so none depends combinationally on
an input of its own cycle. The asynchronous clear of ``rst_ni`` is the only
path from an input to an output.


Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 320 MHz target
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low, shared with the AXI partner as ARESETn
   * - ``cmd_valid_i``
     - in
     - 1
     - Command valid
   * - ``cmd_ready_o``
     - out
     - 1
     - Command ready, from a register (see Command port)
   * - ``cmd_data_i``
     - in
     - 256
     - Command (header in bits 31:0)
   * - ``cmd_free_load_o``
     - out
     - 6
     - Free entries of the load queue (0 to 32)
   * - ``cmd_free_mma_o``
     - out
     - 6
     - Free entries of the MMA queue (0 to 32)
   * - ``cmd_free_store_o``
     - out
     - 6
     - Free entries of the store queue (0 to 32)
   * - ``psel_i``
     - in
     - 1
     - APB select
   * - ``penable_i``
     - in
     - 1
     - APB enable
   * - ``pwrite_i``
     - in
     - 1
     - APB write
   * - ``paddr_i``
     - in
     - 12
     - APB byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - APB write strobes, ignored (every write is a full word)
   * - ``pprot_i``
     - in
     - 3
     - APB protection, ignored
   * - ``pready_o``
     - out
     - 1
     - APB ready, from a register (see Reset and Registers)
   * - ``prdata_o``
     - out
     - 32
     - APB read data
   * - ``pslverr_o``
     - out
     - 1
     - APB error, asserted for an unmapped address
   * - ``m_axi_awid_o``
     - out
     - 5
     - Write tag (0 to 15)
   * - ``m_axi_awaddr_o``
     - out
     - 40
     - Write address
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one (0 to 15)
   * - ``m_axi_awsize_o``
     - out
     - 3
     - 6 (64-byte beats) or 4 (16-byte beats)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always INCR (``2'b01``)
   * - ``m_axi_awlock_o``
     - out
     - 1
     - Always 0
   * - ``m_axi_awcache_o``
     - out
     - 4
     - Always ``4'b0011`` (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot_o``
     - out
     - 3
     - Always 0
   * - ``m_axi_awqos_o``
     - out
     - 4
     - Always 0
   * - ``m_axi_awvalid_o``
     - out
     - 1
     - Write address valid
   * - ``m_axi_awready_i``
     - in
     - 1
     - Write address ready
   * - ``m_axi_wdata_o``
     - out
     - 512
     - Write data
   * - ``m_axi_wstrb_o``
     - out
     - 64
     - Write strobes
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_wvalid_o``
     - out
     - 1
     - Write data valid
   * - ``m_axi_wready_i``
     - in
     - 1
     - Write data ready
   * - ``m_axi_bid_i``
     - in
     - 5
     - Response tag
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Write response
   * - ``m_axi_bvalid_i``
     - in
     - 1
     - Write response valid
   * - ``m_axi_bready_o``
     - out
     - 1
     - Write response ready
   * - ``m_axi_arid_o``
     - out
     - 5
     - Read tag (0 to 31)
   * - ``m_axi_araddr_o``
     - out
     - 40
     - Read address
   * - ``m_axi_arlen_o``
     - out
     - 8
     - Beats minus one (0 to 15)
   * - ``m_axi_arsize_o``
     - out
     - 3
     - 6 (64-byte beats) or 4 (16-byte beats)
   * - ``m_axi_arburst_o``
     - out
     - 2
     - Always INCR (``2'b01``)
   * - ``m_axi_arlock_o``
     - out
     - 1
     - Always 0
   * - ``m_axi_arcache_o``
     - out
     - 4
     - Always ``4'b0011`` (normal, non-cacheable, bufferable)
   * - ``m_axi_arprot_o``
     - out
     - 3
     - Always 0
   * - ``m_axi_arqos_o``
     - out
     - 4
     - Always 0
   * - ``m_axi_arvalid_o``
     - out
     - 1
     - Read address valid
   * - ``m_axi_arready_i``
     - in
     - 1
     - Read address ready
   * - ``m_axi_rid_i``
     - in
     - 5
     - Read data tag
   * - ``m_axi_rdata_i``
     - in
     - 512
     - Read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - Read response
   * - ``m_axi_rlast_i``
     - in
     - 1
     - Last beat of a burst
   * - ``m_axi_rvalid_i``
     - in
     - 1
     - Read data valid
   * - ``m_axi_rready_o``
     - out
     - 1
     - Read data ready
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, active high

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Parameter
     - Default
     - Meaning
   * - ``Rows``
     - 8
     - Dot array rows. The top supports 8 only.
   * - ``Cols``
     - 8
     - Dot array columns. The top supports 8 only.
   * - ``EnSparse``
     - 1
     - 2:4 sparsity on A
   * - ``EnFp4``
     - 1
     - FP4 operands with E8M0 block scales
   * - ``EnFp8Out``
     - 1
     - E4M3 and E5M2 epilogue output

We ship four builds: the default, and one with each of ``EnSparse``,
``EnFp4`` and ``EnFp8Out`` set to 0. A command that needs a feature left out
of the build is a decode error (``ERR_FEATURE``). The BUILD register reports
the parameters.

Reset
-----

``rst_ni`` is asserted asynchronously. While it is low, ``cmd_ready_o``,
``pready_o``, ``pslverr_o``, ``irq_o`` and every AXI valid
(``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_arvalid_o``) are low,
``prdata_o`` is 0, and the free-entry counts read 32, whatever the other
inputs. The release is synchronized inside the block by a two-flop
synchronizer, and the internal reset holds the same outputs until it ends.
An APB access phase does not complete while ``pready_o`` is low, and one
withdrawn before ``pready_o`` rises changes nothing.
``cmd_ready_o`` and ``pready_o`` come from registers that are still low in
the first cycle after the internal reset ends. The first command and the
first APB access are therefore accepted at the fourth rising edge of
``clk_i`` that samples ``rst_ni`` high. Nothing is accepted and no AXI valid
is asserted before that edge.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rising edge sampling ``rst_ni`` high
     - State
   * - 1st
     - Still in reset
   * - 2nd
     - Internal reset released after this edge
   * - 3rd
     - ``cmd_ready_o`` and ``pready_o`` rise after this edge
   * - 4th
     - First command and first APB access phase can complete

Reset returns every queue, pointer, counter, barrier, tensor table entry,
register and the error log to its reset value, and drops a command held at
the command port. Tensor table entries reset to all zero. Tile memory and
accumulator memory are not cleared, and a write that is in flight when
reset is asserted may or may not land.

Because the block has a single reset domain, resetting it alone means
asserting ``rst_ni``, and that is also ARESETn of the AXI interconnect and
subordinate. The subordinate must therefore drop every outstanding burst at
the same time. Resetting the engine without its AXI partner is not
supported, because beats of bursts issued before the reset would otherwise
be matched to new bursts with the same ID.


Command port
------------

A command is accepted on a rising edge where ``cmd_valid_i`` and
``cmd_ready_o`` are both high. Once the producer raises ``cmd_valid_i`` it
holds it, with ``cmd_data_i`` stable, until the command is accepted.
``cmd_ready_o`` comes from a register and does not depend on
``cmd_valid_i`` or ``cmd_data_i`` in the same cycle. It rises after reset at
the edge given under Reset, and from then on it is low only while a command
is held at the port. The port takes one command per cycle.

An accepted command enters the queue that it names (see Queues) at the
accepting edge, unless that queue is full. The rest of this note times a
command in its queue from the edge at which it enters, and the same edge
decides whether a halted queue cancels it and which sequence number the
error log gives it.

Each queue holds 32 commands. Its occupancy is the number of commands that
have entered it and not yet retired. ``cmd_free_*_o`` reads 32 minus the
occupancy, except that it reads 0 while a command for that queue is held at
the port. Outside a hold it therefore drops by one after the edge at which
a command enters and rises by one after each retirement. The producer sends
a command only to a queue whose free count is non-zero in the cycle it
offers it. A producer that keeps to this rule finds ``cmd_ready_o`` high
once it has risen after reset, and a full queue never blocks a command
meant for another queue.

Because ready cannot depend on the command, a command for a queue whose
free count is 0 is still accepted while ``cmd_ready_o`` is high. It is then
held at the port, with these effects:

* ``cmd_ready_o`` is low from the cycle after the accepting edge, so the
  port takes nothing more, whichever queue the next command names.
* The free count of its queue reads 0 while it is held. This includes the
  cycle after the retirement that makes room for it, in which the occupancy
  is 31.
* It enters its queue at the end of the first cycle in which the queue has
  a free entry, which is the cycle after a retirement of that queue.
  ``cmd_ready_o`` rises after the edge at which it enters.
* From that edge on, the free count is 32 minus the occupancy again.

A stream that ignores the free counts can therefore stall the port (a full
MMA queue of waiting MMAs in front of the LOAD they wait for), and that
stall then ends only through the watchdog.

Queues
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - ``qsel``
     - Queue
     - Commands
   * - 0
     - load
     - LOAD, TENSOR (load table), NOP, BARRIER_INIT
   * - 1
     - MMA
     - MMA, NOP, BARRIER_INIT
   * - 2
     - store
     - STORE, STORE_ACC, TENSOR (store table), NOP, BARRIER_INIT
   * - 3
     - reserved
     - Routed to the load queue and faulted there

LOAD, MMA, STORE and STORE_ACC go to their queue whatever ``qsel`` holds.
NOP, TENSOR and BARRIER_INIT go to the queue named by ``qsel``. A command
with ``qsel`` = 3, or with a reserved opcode, enters the queue named by
``qsel`` (the load queue for 3) and faults there. A TENSOR sent to the MMA
queue faults with ``ERR_QUEUE``.

Each queue runs strictly in order. The queues share nothing but the command
port and are ordered against each other only by barriers, so a LOAD queued
behind a waiting MMA still completes. The oldest command of a queue that
has not started is its head. Its wait is checked there, and the cycle in
which a command becomes the head is given under Watchdog.


Command encoding
----------------

A command is 256 bits. Bits 31:0 hold the header, and bits 255:32 the
payload, laid out per opcode. In the tables below every position is a
command bit. Word *w* of the command (as software writes it, eight 32-bit
words) holds bits 32\ *w* + 31 to 32\ *w*. Reserved bits are ignored by the
engine and should be written as zero. Signed fields are two's complement.

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 16 50

   * - Code
     - Opcode
     - Queue
     - Job
   * - 0
     - NOP
     - ``qsel``
     - Wait, arrive and interrupt only
   * - 1
     - LOAD
     - load
     - Global tensor box to tmem
   * - 2
     - TENSOR
     - ``qsel``
     - Write a tensor table entry
   * - 3
     - MMA
     - MMA
     - D = A·B + C into an acc region
   * - 4
     - STORE
     - store
     - tmem box to a global tensor box
   * - 5
     - STORE_ACC
     - store
     - acc region through the epilogue to a global tensor box
   * - 6
     - BARRIER_INIT
     - ``qsel``
     - Set a barrier's arrival count and expected bytes
   * - 7 to 15
     - reserved
     - ``qsel``
     - Faults with ``ERR_OPCODE``

Header
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``opcode``
     - Opcode
   * - 5:4
     - ``qsel``
     - Queue of NOP, TENSOR and BARRIER_INIT
   * - 6
     - ``irq``
     - Set IRQ_STATUS retire bit of the queue when the command retires
   * - 7
     - ``wait_en``
     - Wait on a barrier before starting
   * - 12:8
     - ``wait_bar``
     - Barrier waited on
   * - 13
     - ``wait_parity``
     - Parity of the phase waited for
   * - 14
     - ``arrive_en``
     - Arrive on a barrier at retirement
   * - 19:15
     - ``arrive_bar``
     - Barrier arrived on
   * - 31:20
     - reserved
     -

Every command, of any opcode, may carry a wait, an arrival and the
interrupt flag. Their meaning is given under Barriers and Interrupt.

TENSOR payload
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - 34:32
     - ``index``
     - Table entry written (0 to 7)
   * - 36:35
     - ``esize``
     - Element size code
   * - 39:37
     - reserved
     -
   * - 75:40
     - ``base``
     - Global base address in 16-byte units
   * - 95:76
     - ``extent[0]``
     - Extent of dimension 0 in elements
   * - 115:96
     - ``extent[1]``
     - Extent of dimension 1
   * - 135:116
     - ``extent[2]``
     - Extent of dimension 2
   * - 155:136
     - ``extent[3]``
     - Extent of dimension 3
   * - 187:156
     - ``stride[1]``
     - Stride of dimension 1 in 16-byte units
   * - 219:188
     - ``stride[2]``
     - Stride of dimension 2 in 16-byte units
   * - 251:220
     - ``stride[3]``
     - Stride of dimension 3 in 16-byte units
   * - 255:252
     - reserved
     -

LOAD and STORE payload
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 34:32
     - ``tensor``
     - Table entry of the queue's own table
   * - 55:35
     - ``box_start[0]``
     - Box start, dimension 0, signed
   * - 76:56
     - ``box_start[1]``
     - Box start, dimension 1, signed
   * - 97:77
     - ``box_start[2]``
     - Box start, dimension 2, signed
   * - 118:98
     - ``box_start[3]``
     - Box start, dimension 3, signed
   * - 130:119
     - ``box_size[0]``
     - Box size, dimension 0, elements
   * - 142:131
     - ``box_size[1]``
     - Box size, dimension 1
   * - 154:143
     - ``box_size[2]``
     - Box size, dimension 2
   * - 166:155
     - ``box_size[3]``
     - Box size, dimension 3
   * - 180:167
     - ``tmem.base``
     - tmem chunk address of box row 0
   * - 194:181
     - ``tmem.stride``
     - Chunks between box rows in tmem
   * - 197:195
     - ``tmem.swizzle``
     - Swizzle mode
   * - 255:198
     - reserved
     -

MMA payload
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 34:32
     - ``a_fmt``
     - Format of A
   * - 37:35
     - ``b_fmt``
     - Format of B
   * - 53:38
     - ``k``
     - K in elements
   * - 58:54
     - ``n_blocks_m1``
     - N/8 − 1, so N = 8·(``n_blocks_m1`` + 1)
   * - 63:59
     - ``col_block``
     - First acc column / 8
   * - 64
     - ``tile``
     - Accumulator tile (0 or 1)
   * - 65
     - ``c_zero``
     - C is zero instead of the acc region
   * - 66
     - ``sparse``
     - A is 2:4 sparse
   * - 80:67
     - ``a.base``
     - A descriptor, chunk address of row 0
   * - 94:81
     - ``a.stride``
     - A descriptor, chunks between rows
   * - 97:95
     - ``a.swizzle``
     - A descriptor, swizzle mode
   * - 111:98
     - ``b.base``
     - B descriptor, chunk address of row 0
   * - 125:112
     - ``b.stride``
     - B descriptor, chunks between rows
   * - 128:126
     - ``b.swizzle``
     - B descriptor, swizzle mode
   * - 142:129
     - ``meta.base``
     - Sparsity metadata descriptor
   * - 156:143
     - ``meta.stride``
     -
   * - 159:157
     - ``meta.swizzle``
     -
   * - 173:160
     - ``scale_a.base``
     - E8M0 scales of A rows
   * - 187:174
     - ``scale_a.stride``
     -
   * - 190:188
     - ``scale_a.swizzle``
     -
   * - 204:191
     - ``scale_b.base``
     - E8M0 scales of B rows
   * - 218:205
     - ``scale_b.stride``
     -
   * - 221:219
     - ``scale_b.swizzle``
     -
   * - 255:222
     - reserved
     -

STORE_ACC payload
~~~~~~~~~~~~~~~~~

Note that ``col_block`` and ``n_blocks_m1`` are in the opposite order to the
MMA payload.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 34:32
     - ``tensor``
     - Store table entry of the output tensor
   * - 55:35
     - ``box_start[0]``
     - Output column 0 coordinate in dimension 0, signed
   * - 76:56
     - ``box_start[1]``
     - Output row 0 coordinate in dimension 1, signed
   * - 97:77
     - ``box_start[2]``
     - Coordinate in dimension 2, signed
   * - 118:98
     - ``box_start[3]``
     - Coordinate in dimension 3, signed
   * - 119
     - ``tile``
     - Accumulator tile read
   * - 124:120
     - ``col_block``
     - First acc column / 8
   * - 129:125
     - ``n_blocks_m1``
     - N/8 − 1
   * - 132:130
     - ``out_fmt``
     - Output format
   * - 133
     - ``relu``
     - Apply ReLU
   * - 134
     - ``scale_en``
     - Multiply by the per-column scale
   * - 135
     - ``bias_en``
     - Add the per-column bias
   * - 149:136
     - ``scale_base``
     - tmem chunk address of the scale vector
   * - 163:150
     - ``bias_base``
     - tmem chunk address of the bias vector
   * - 164
     - ``amax_en``
     - Write the absolute maximum
   * - 167:165
     - ``amax_tensor``
     - Store table entry of the absolute maximum
   * - 188:168
     - ``amax_start[0]``
     - Absolute maximum coordinate, dimension 0, signed
   * - 209:189
     - ``amax_start[1]``
     - Dimension 1, signed
   * - 230:210
     - ``amax_start[2]``
     - Dimension 2, signed
   * - 251:231
     - ``amax_start[3]``
     - Dimension 3, signed
   * - 252
     - ``acc_int``
     - The region holds INT32 words (from INT8 MMAs)
   * - 255:253
     - reserved
     -

BARRIER_INIT payload
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - 36:32
     - ``bar``
     - Barrier index
   * - 52:37
     - ``arrivals``
     - Arrivals per phase (1 to 65535)
   * - 84:53
     - ``bytes``
     - Expected bytes per phase
   * - 255:85
     - reserved
     -

NOP has no payload. Bits 255:32 are reserved.

Field codes
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 22 22 24

   * - Code
     - ``esize``
     - ``a_fmt``, ``b_fmt``
     - ``out_fmt``
     - ``swizzle``
   * - 0
     - 1 byte
     - FP16
     - raw
     - none
   * - 1
     - 2 bytes
     - BF16
     - FP32
     - SWZ_2
   * - 2
     - 4 bytes
     - TF32 (FP32 in tmem)
     - FP16
     - SWZ_4
   * - 3
     - reserved
     - E4M3
     - BF16
     - SWZ_8
   * - 4
     -
     - E5M2
     - E4M3
     - SWZ_16
   * - 5
     -
     - INT8
     - E5M2
     - SWZ_32
   * - 6
     -
     - FP4 (E2M1)
     - reserved
     - SWZ_64
   * - 7
     -
     - reserved
     - reserved
     - reserved (as none)

A reserved swizzle code maps like mode none.


Tensors and boxes
-----------------

Tensor descriptors
~~~~~~~~~~~~~~~~~~

The load queue and the store queue each have a table of eight tensor
descriptors, written by TENSOR commands of that queue. A TENSOR writes its
entry when it reaches dispatch and completes at once. Because the tables are
written in queue order, a LOAD or STORE always sees the entry as the last
earlier TENSOR of its queue left it, and no later TENSOR can change it under
a running command. Entries reset to all zero (element size 1, every extent
0).

For a tensor with element size *e* bytes, the element at coordinates
(c0, c1, c2, c3) is at byte address

    base·16 + c0·e + 16·(c1·stride[1] + c2·stride[2] + c3·stride[3])

taken modulo 2\ :sup:`40`. Dimension 0 is contiguous. The element is in
bounds when 0 ≤ c\ :sub:`d` < extent[d] for every dimension *d*. Software
must keep every in-bounds element below 2\ :sup:`40`.

Boxes
~~~~~

A LOAD or STORE names a table entry and a box. The box covers coordinates
box_start[d] + i\ :sub:`d` for 0 ≤ i\ :sub:`d` < box_size[d]. Box starts
are signed, so a box may hang over any side of the tensor. A box row is the
run of box_size[0] elements at fixed (i1, i2, i3), and box rows are numbered

    i = i1 + box_size[1]·(i2 + box_size[2]·i3)

A LOAD fills out-of-bounds elements with zero bytes. A STORE writes no
out-of-bounds element. The following rules keep LOAD and STORE traffic on
16-byte chunks. They do not apply to STORE_ACC.

* extent[0]·e, box_size[0]·e and box_start[0]·e are multiples of 16 bytes.
* The tensor base and strides are in 16-byte units by encoding.

Placement in tile memory
~~~~~~~~~~~~~~~~~~~~~~~~

tmem is addressed by 16-byte chunk (chunk address *c* = byte address / 16,
0 to 16383). A box row holds row_chunks = box_size[0]·e/16 chunks. Box row
*i* starts at chunk tmem.base + i·tmem.stride, and its bytes follow in
chunk order, so the element with index i0 in the row is at byte offset
i0·e. Bytes within a chunk, and elements within bytes, are little endian.
A STORE reads its box rows from the same places. Chunks between box rows
are not touched. The last chunk must be inside tmem:

    tmem.base + (rows − 1)·tmem.stride + row_chunks ≤ 16384

where rows = box_size[1]·box_size[2]·box_size[3]. If tmem.stride is smaller
than row_chunks, the rows overlap and an overlapped chunk ends with the data
of either row.

Swizzle
~~~~~~~

tmem has 64 single-port banks of 256 rows of 16 bytes. Chunk *c* is held in
bank ``swizzle_bank(c, mode)`` at bank row c[13:6]. A 1 KiB line (c[13:6])
spans all 64 banks. The mode XORs the low bits of the chunk index within the
line with the low bits of the line index:

    bank = c[5:0] XOR (c[11:6] AND mask)

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Mode
     - ``mask``
     - Line index bits used
   * - none
     - ``6'b000000``
     - none
   * - SWZ_2
     - ``6'b000001``
     - c[6]
   * - SWZ_4
     - ``6'b000011``
     - c[7:6]
   * - SWZ_8
     - ``6'b000111``
     - c[8:6]
   * - SWZ_16
     - ``6'b001111``
     - c[9:6]
   * - SWZ_32
     - ``6'b011111``
     - c[10:6]
   * - SWZ_64
     - ``6'b111111``
     - c[11:6]

The mode only permutes banks within a line, so it changes where data sits
but never which chunk address it has. A tile must be read with the mode it
was written with. Within one line, chunks written with different modes can
land on the same bank slot, so one 1 KiB line should be used with one mode
only.


Matrix multiply
---------------

An MMA computes D = A·B + C on the 64 × N region of acc tile ``tile`` whose
first column is col_block·8, with N = 8·(n_blocks_m1 + 1). For output row
*r* (0 to 63) and column *j* (0 to N − 1)

    D[r][j] = C[r][j] + Σ\ :sub:`k` A[r][k]·B[j][k]

C is the region's current content, or +0 (0x00000000 in every word) when
``c_zero`` is set. The sum is
formed as a chain of fused steps over consecutive K-slices in increasing
order of k. The first step adds C, and each later step adds the previous
step's FP32 (or INT32) result. The K-slice is 16 elements for FP16 and BF16,
8 for TF32, 32 for E4M3, E5M2 and INT8 and 64 for FP4, and twice that with
sparsity. The arithmetic of a step is specified in Numerics. The result
overwrites the region. Columns of the tile outside the region are not
touched.

Operand layout
~~~~~~~~~~~~~~

A and B are K-major in tmem. Row *r* of A (0 to 63) starts at chunk
a.base + r·a.stride and holds the K elements of output row *r*. Row *j* of
B (0 to N − 1) starts at chunk b.base + j·b.stride and holds the K elements
of output column *j*. Elements are contiguous from element 0, little
endian, with TF32 held as FP32 words and two FP4 elements per byte (the
even element in bits 3:0). A row holds row_chunks = K·w/128 chunks for
element width *w* bits (32 for TF32), half that for a sparse A. Each
descriptor must satisfy

    base + (rows − 1)·stride + row_chunks ≤ 16384

with 64 rows for A and N rows for B. A dense step takes 32 bytes of each
row, so the step covering elements *s*·K-slice to (*s* + 1)·K-slice − 1
reads bytes 32\ *s* to 32\ *s* + 31 of it.

A sparse A (``sparse`` set) keeps two values out of every group of four K
positions. Group *g* of a row covers K positions 4\ *g* to 4\ *g* + 3 and
holds stored elements 2\ *g* and 2\ *g* + 1, so a row holds K/2 stored
values laid out as a dense row of K/2 elements. Its row_chunks is K·w/256,
and the A descriptor rules apply with that value.

An FP4 MMA takes the E8M0 block scales of its operands from the
``scale_a`` and ``scale_b`` descriptors.

* Row *r* of the A scales (0 to 63) starts at chunk
  scale_a.base + r·scale_a.stride, and row *j* of the B scales (0 to N − 1)
  at scale_b.base + j·scale_b.stride.
* A scale row holds K/32 bytes, contiguous from byte 0 of its first chunk.
  Byte *i* scales elements 32\ *i* to 32\ *i* + 31 of the A or B row with
  the same index, counted in K positions for a sparse A. The remaining
  bytes of its last chunk are ignored.
* A scale row occupies row_chunks = ⌈K/512⌉ chunks, and each scale
  descriptor must satisfy the range rule above with 64 rows for A and N rows
  for B (``ERR_TMEM_RANGE``).
* An FP4 MMA whose scale_a.stride or scale_b.stride is 0 has no scales and
  faults with ``ERR_FORMAT``.

The value of a scale byte and the NaN code 0xFF are given in Numerics.
Other formats ignore the scale descriptors.

A sparse MMA takes the positions of its stored A elements from the
``meta`` descriptor.

* Row *r* of the metadata (0 to 63) starts at chunk
  meta.base + r·meta.stride and holds K/4 groups of 4 bits, contiguous from
  bit 0 of its first chunk and little endian. Group *g* is bits 4\ *g* + 3
  to 4\ *g* of the row, so byte *g*/2 holds the even group in bits 3:0 and
  the odd one in bits 7:4.
* Bits 1:0 of group *g* give the position (0 to 3) within the group of
  stored element 2\ *g*, and bits 3:2 that of stored element 2\ *g* + 1.
  The two positions may come in either order. Equal positions are a
  duplicate index, which faults the MMA with ``ERR_SPARSE_IDX`` (see Error
  log).
* A metadata row occupies row_chunks = ⌈K/128⌉ chunks, and the descriptor
  must satisfy the range rule above with 64 rows (``ERR_TMEM_RANGE``).
* The ``meta`` descriptor is ignored when ``sparse`` is 0.

The sparse K-slice is twice the dense one, and an MMA takes K/K-slice
passes. Step *s* reads bytes 32\ *s* to 32\ *s* + 31 of each A row as in
the dense case, bytes 64\ *s* to 64\ *s* + 63 of each B row and bits
*s*·K-slice to (*s* + 1)·K-slice − 1 of each metadata row. A sparse FP16
step thus covers 32 K positions in 8 groups. A sparse FP4 step uses scale
bytes 4\ *s* to 4\ *s* + 3 of each A and B scale row, where a dense one
uses bytes 2\ *s* and 2\ *s* + 1.

Conflict-free operand reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The array reads one chunk from each of the 64 rows of A in a single tmem
access, so the 64 chunks must sit in 64 different banks. An A or B
descriptor is accepted when row_chunks ≤ S for its stride *S* (in chunks)
and one of these holds:

* S = 2\ :sup:`j` with 1 ≤ j ≤ 6, base a multiple of S, and the mode of S
  chunks (SWZ_2 for S = 2 up to SWZ_64 for S = 64).
* S is a multiple of 64 with S/64 odd, and the mode is SWZ_64.

Every other descriptor is rejected with
``ERR_ALIGN``, even where it happens to be conflict-free (S = 8 with
SWZ_16, for example). Rows are always a multiple of 32 bytes, so S = 1
never holds a row.

A scale or metadata descriptor is accepted under the same rule with the
row_chunks of its own rows. When row_chunks = 1 it is also accepted with
S = 1 and mode none (code 0), because 64 consecutive chunks sit in 64
different banks. Every other scale or metadata descriptor, a reserved
swizzle code included, is rejected with ``ERR_ALIGN``.

As an example, take an FP16 A with K = 64. Each row is 128 bytes, which is
8 chunks, so the stride is 8 chunks and the mode SWZ_8. The LOAD that
writes A uses the same tmem descriptor (base 0, stride 8, mode SWZ_8)
with box_size[0] = 64 elements and 64 box rows. Rows 0 to 7 fill line 0,
and chunk *k* of row *r* lands in bank 8·(r mod 8) + (k XOR (r/8 mod 8)).
For chunk column 0, rows 0 to 7 use banks 0, 8, …, 56, rows 8 to 15 use
banks 1, 9, …, 57, and so on, so the 64 rows use 64 different banks for
every *k*. With mode none, rows *r* and *r* + 8 would share a bank, so the
64 rows would use only 8 banks and each read would take 8 accesses.

Accumulator
~~~~~~~~~~~

acc holds two tiles of 64 × 256 32-bit words. MMAs write FP32 words, or
INT32 words for INT8, with INT32 wrapping. Accumulator memory is not cleared
by reset, so the first MMA into a region normally sets ``c_zero``.

acc does not record which kind of word a cell holds. A C read returns the
stored 32 bits, which an INT8 MMA takes as INT32 and every other format as
FP32, so a region switched between INT8 and the float formats should be
started with ``c_zero``.

MMA issue
~~~~~~~~~

The MMA engine fetches an MMA's operands only after the MMA has been handed
to it, so never before the MMA's wait is met. It holds up to three MMAs
that are not fully issued (see Timing) and fetches the next MMA's first
operands while the current one issues. With ``c_zero`` set, the C term of
the first step is +0 whatever the region holds. For INT8 this is integer 0,
which is the same word.

An MMA issues N·K/K-slice steps, each computing one 8 x 8 block of the
region over one K-slice. They issue pass by pass over the K-slices, and
within a pass by column block, with the eight row blocks inner. While every
operand read is granted at once and no C read waits for the epilogue, the
steps of an MMA issue in consecutive cycles in every format, dense or
sparse, and at every N, FP4 with its scales included, and an MMA handed
over in time starts in the cycle after the last step of the one before.
Chained MMAs with K = 16 and N = 8 on one tile thus issue at 8 cycles per
MMA, with no idle array cycle between them, and so do chained FP4 MMAs with
K = 64 and N = 8.

The one exception is a sparse FP4 MMA of a single pass (K = 128) at N = 8.
Its eight steps need nine operand reads (two A chunk columns, the metadata,
the A scales, four B chunk columns and the B scales), and the operand port
takes one read per cycle, so in a long chain of such MMAs each one takes
nine cycles. The operands fetched before the first step cover the first
MMAs of a chain, so a short chain loses fewer cycles. Sparse FP4 MMAs of two
or more passes share each scale chunk between up to four passes and run
without a bubble.

An MMA at N = 8 of eight or more passes, started with the MMA engine idle or
chained behind two-pass sparse FP4 MMAs at N = 8, also issues its steps in
consecutive cycles when a single one of its operand reads is denied once,
sparse FP4 included. Such a chain of two-pass MMAs loses no array cycle to a
single denial either. Two denials can cost an array cycle even where Tile
memory arbitration allows them. When the B read presented just before an A
unit of four reads and then that unit's scale read are each denied, five
cycles apart, the MMA loses one array cycle. Repeated denials beside a LOAD
that streams into the banks of B also cost a chain of two-pass sparse FP4
MMAs array cycles (Verification, Known issues).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case (sequencer unit test, ``dv/unit/seq``)
     - Idle array cycles measured by ``make test``
   * - ``full_rate_formats``: every format and E4M3 with E5M2, N = 8 with
       12 passes, N = 24 with 4, N = 256 with 2, and 8 one-pass MMAs at
       N = 8
     - 0 in every case
   * - ``fp4_scale_descriptors``: FP4 at N = 8 and 256, scales with S = 1
       and by the rule of A and B
     - 0 in every case
   * - ``chained_k16_n8``: 24 FP16 and BF16 MMAs, K = 16, N = 8, one block
       column
     - 0, 8 cycles per MMA
   * - ``chained_fp4_k64_n8``: 16 FP4 MMAs, K = 64, N = 8, one block column
     - 0, 8 cycles per MMA
   * - ``chained_alternating_tiles``: 32 FP16 and BF16 MMAs, K = 16, N = 8,
       one block column of both tiles, alternating and then in random order
     - 0
   * - ``write_register_overlap``: 9 FP16 and BF16 MMAs, K = 16, N = 8 to
       24, each starting on the last column block of the one before
     - 0
   * - ``sparse_full_rate``: every format and E4M3 with E5M2, sparse, N = 8
       with 12 passes, N = 24 with 4, N = 256 with 2, and 8 one-pass MMAs at
       N = 8 (two-pass for FP4)
     - 0 in every case
   * - ``sparse_chained``: 10 sparse MMAs at N = 8 per chain, one block
       column, both tiles, one pass for FP16, TF32, E4M3 and INT8 and two
       for FP4
     - 0, 8 cycles per pass
   * - ``sparse_fp4_one_pass_chain``: 8 sparse FP4 MMAs, K = 128, N = 8
     - 4 over the last 7 MMAs (known issue)
   * - ``b_denied_before_a_unit``: sparse FP4, N = 8, 12 passes, the B read
       presented just before each four-read A unit after the first denied
       once, one run per unit
     - 0 in both runs, 96 cycles for 96 steps
   * - ``single_denial_sweep``: sparse FP4 and sparse FP16, N = 8, 8 passes,
       one run for every read from eight cycles before the first step to the
       last step, that read denied once
     - 0 in every run (54 runs of each)
   * - ``single_denial_after_two_pass_chain``: four two-pass sparse FP4 MMAs
       at N = 8 and an 8-pass one chained behind them, one run for every
       read of the chain, that read denied once
     - 0 in every run (124 runs)
   * - ``two_denials_at_a_unit``: sparse FP4, N = 8, 8 passes, the B read
       presented just before the four-read A unit of pass 4 and then that
       unit's scale read denied once each
     - 1, 65 cycles for 64 steps (known issue)

The operand port delivers up to 1,024 bytes per cycle. The sequencer unit
test ``sparse_operand_rate`` counts the chunks granted to one sparse MMA of
16 passes at N = 8, times 16 bytes, over the cycles from its first step to
its last.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Operand-port bytes per cycle measured by ``make test``
   * - Sparse FP4 with scales, N = 8
     - 484 (3,872 chunks in 128 cycles)
   * - Sparse FP16, N = 8
     - 448 (3,584 chunks in 128 cycles)


Store from the accumulator
--------------------------

A STORE_ACC reads the 64 × N region of acc tile ``tile`` starting at column
col_block·8 and writes it through the epilogue to the tensor in store table
entry ``tensor``. The command fixes the box at ``box_start``. Dimension 0
has N elements (region columns), dimension 1 has 64 (region rows), and
dimensions 2 and 3 have size 1. Region element (r, j)
goes to coordinates (box_start[0] + j, box_start[1] + r, box_start[2],
box_start[3]). Out-of-bounds elements are not written.

STORE_ACC has no 16-byte rules. The box may start at any element and the
tensor extent may be any number of elements. Write strobes select exactly
the in-bounds bytes, and bursts may therefore carry partial beats.

The table entry's element size must match the output format. It is 4 bytes
for raw and FP32, 2 for FP16 and BF16, and 1 for E4M3 and E5M2.

Raw mode (``out_fmt`` 0) writes each acc word unchanged, FP32 and INT32
alike, and ``relu``, ``scale_en`` and ``bias_en`` have no effect. The
arithmetic modes apply a per-column FP32 scale and bias, then ReLU, then
conversion to the output format. With ``acc_int`` set the region's words are
INT32 and are first converted to FP32. The arithmetic is specified in
Numerics.

The scale vector holds N FP32 words, word *j* for region column *j*,
starting at byte 0 of chunk ``scale_base``, contiguous and unswizzled, so
word *j* is in chunk ``scale_base`` + *j*/4 at byte offset 4·(*j* mod 4).
The bias vector is laid out the same way from ``bias_base``. A vector is read
only when its enable bit is set in an arithmetic mode. Its N/4 chunks are
read once, after the STORE_ACC has started, so a LOAD that writes them must
be ordered before the STORE_ACC through a barrier. An enabled vector must
end inside tmem (see Validation), and the two vectors may overlap.

The epilogue produces 32 output values per cycle, so a 16-bit output fills
one 64-byte beat per cycle. FP32 and raw output are limited to one beat of
16 values per cycle by the write port, and FP8 output fills a beat every
second cycle. Without stalls, a 64 × 256 tile with FP16 output, scale and
bias takes at most 592 cycles from the request to its 512th beat, including
the vector reads and the pipeline fill. The epilogue unit test checks this
limit (``beat_rate`` in ``dv/unit/epi``, run by ``make test``), and the
README gives the measured count (Measured results).

Absolute maximum
~~~~~~~~~~~~~~~~

With ``amax_en`` set, the STORE_ACC also writes the largest magnitude of
the tile as one FP32 word after the tile. The word goes to the element at
``amax_start`` of store table entry ``amax_tensor``, which must have element
size 4. It is a one-element box and is written only if that element is in
bounds. Only values of the region whose output element is inside the store
tensor's bounds enter the maximum, so rows and columns of the region past
the tensor's edge do not count. The result is NaN (0x7FC00000) if any such
value is NaN and +0 if no element is in bounds. Numerics gives the value
that enters the maximum in each mode, raw mode included.

The amax element may lie inside the tile's own box or overlap another
write in flight. Its write is ordered after the tile's writes like any
overlapping write (see Store ordering), so the amax word is what stands in
those four bytes.


Barriers
--------

There are 32 barriers. Each holds a phase bit, an initialized bit, the
arrivals left, the bytes left and the two reload values. After reset every
barrier is uninitialized with all fields zero.

BARRIER_INIT
~~~~~~~~~~~~

A BARRIER_INIT starts only after every earlier command of its own queue has
retired. It completes when it starts, and in the next cycle it is applied to
the barrier: phase = 0, initialized = 1, and both the remaining counts and
the reload values set to its ``arrivals`` and ``bytes``. No wait on that
barrier is met in the cycle the INIT is applied, so the next command of the
queue sees the new state. An INIT with
``arrivals`` = 0 is a decode error (``ERR_BAR_INIT``). An INIT of a barrier
that is in use restarts it and loses the arrivals already counted.

Arrivals
~~~~~~~~

A command with ``arrive_en`` set arrives on ``arrive_bar`` after all its
writes have landed, at the time given under Execution and retirement. It
brings a byte count, which is the whole box in bytes for a LOAD
(box_size[0]·box_size[1]·box_size[2]·box_size[3]·e, zero fill included)
and 0 for every other command. The arrival is checked in this order, and
the first rule that applies decides.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Barrier state
     - Result
   * - Not initialized
     - ``ERR_BAR_UNINIT``
   * - Arrivals left is 0
     - ``ERR_BAR_COUNT``
   * - Bytes brought exceed bytes left
     - ``ERR_BAR_BYTES``
   * - Otherwise
     - Arrivals left decreases by one and bytes left by the bytes brought.
       If both are then zero, the phase bit flips and both counts reload.

A failing arrival is not applied, and the arriving command retires as
faulted. Note that a phase whose arrival count runs out while bytes are
still expected cannot complete, and the next arrival on it fails with
``ERR_BAR_COUNT``.

Byte counts are 32 bits wide, in the completion of a LOAD as well as in the
barrier. A box of 2\ :sup:`32` bytes or more is rejected at validation with
``ERR_BOX``, so the count that a LOAD brings is always exact.

Arrivals from the three queues can be applied in one cycle. They are
applied in the order load, MMA, store, each against the state left by the
one before, and each gets its own result. A BARRIER_INIT applied in the
same cycle comes before the arrivals. At most one BARRIER_INIT is applied
per cycle. When several queues have an INIT ready in the same cycle, the load queue's is
applied first, then the MMA queue's, then the store queue's, each in a cycle
of its own. The cycle in which an INIT becomes ready depends on timing, so
software must order two INITs of one barrier from different queues through
another barrier.

Waits
~~~~~

A command with ``wait_en`` set does not start until barrier ``wait_bar`` is
initialized and its phase bit differs from ``wait_parity``. The phase bit
is 0 after BARRIER_INIT and completing phase 0 flips it to 1, so a wait with
parity 0 is met once the first phase has completed, and a wait with parity
1 right after an INIT is met at once. A wait on a barrier that is never
initialized is never met, and the watchdog ends it.

The condition is the level of the phase bit while the command waits, not a
count of completions. If the barrier completes twice before the command
reaches it, the phase bit is back at ``wait_parity`` and the command waits
for the next completion or for its watchdog. Software must therefore not
let a barrier complete twice ahead of a wait on it.


Execution and retirement
------------------------

Each queue has three pointers into its 32 entries: the write pointer (next
entry filled), the dispatch pointer (oldest command not yet started) and
the retire pointer (oldest command not yet retired). The dispatch and
retire pointers and the occupancy are visible in the POINTERS registers.

At the dispatch pointer a command goes through three steps.

#. It is validated against the rules below, and the tensor table is read
   at this point. A command that fails faults at once, without waiting for
   its barrier.
#. If ``wait_en`` is set, it waits for its barrier, and the watchdog counts
   while it waits. A BARRIER_INIT also waits until every older command of
   its queue has retired. It starts no earlier than the cycle after that
   retirement.
#. It starts. LOAD, MMA, STORE and STORE_ACC are handed to their engine,
   while TENSOR, NOP and BARRIER_INIT take effect and complete at once.

Starting includes every prefetch. The MMA engine fetches no operand of an
MMA, and the load engine issues no read burst of a LOAD, before that
command's wait is met. Within a queue, execution of started commands
overlaps. The load engine walks the next LOAD while earlier bursts are out,
and the MMA engine fetches the next MMA's operands while the current one
issues.

Commands retire strictly in queue order, each exactly once, as completed,
faulted or cancelled. RETIRED counts every retirement. A command counts as
done from the cycle after its engine reports it done (or after it completes
at dispatch).

* A command without an arrival, or a cancelled or faulted one, retires in
  the first cycle in which it is done and every older command of its queue
  has retired.
* A command with an arrival sends its arrival in the first cycle in which it is done
  and every older command of its queue has retired or retires in that
  cycle. The arrival is applied to the barrier in the next cycle, and the
  command retires in the cycle after that, as faulted if the arrival failed
  (see Arrivals).

A command that faults at retirement cancels every younger command of its
queue, so the command behind a failed arrival never arrives.

Timing
~~~~~~

Cycles are counted by rising edges of ``clk_i``. Cycle *n* is the cycle
that ends with edge *n*. The figures below are limits of the implementation
that software and tests can rely on.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Timing
   * - Command entering its queue at edge *t* handed to its engine
     - Cycle *t* + 5 at the earliest
   * - Barrier wait becoming met
     - Seen at the dispatch pointer one cycle later
   * - Dispatch
     - At most one command per queue per cycle
   * - Retirement
     - At most one command per queue per cycle
   * - Arrivals of one queue
     - At least two cycles apart. Two apart while each next command is done
       by the time the one before it retires
   * - BARRIER_INIT starting in cycle *t*
     - Applied in cycle *t* + 1. At most one applied per cycle over all
       queues (see Arrivals)

Each engine holds a bounded number of started commands. A command that
would exceed it stays at the dispatch pointer until the engine has room.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Engine
     - Started commands held
   * - Load
     - Up to 4 LOADs not yet reported done
   * - Store
     - Up to 4 STOREs and STORE_ACCs not yet reported done
   * - MMA
     - Up to 3 MMAs not yet fully issued to the array: the one issuing, one
       whose first operands are fetched and one waiting to fetch

Watchdog
~~~~~~~~

The head of a queue is the command at its dispatch pointer. A command
becomes the head in the later of two cycles:

* cycle *t* + 5, where *t* is the edge at which it entered its queue;
* the cycle after the command ahead of it started.

A NOP, TENSOR or BARRIER_INIT without an arrival, all of whose older
commands have retired, retires in the cycle after it starts. The command
behind it therefore becomes the head in that retire cycle, unless it
entered less than five cycles before.

Each queue counts the cycles in which its head waits on its barrier, and
the count starts afresh with every new head. A head whose wait stays unmet
faults with ``ERR_WATCHDOG`` when the count reaches WDOG_LIMIT, and retires
as faulted in cycle *h* + WDOG_LIMIT, where *h* is the cycle in which it
became the head. It retires later only if an older command of the queue
has not retired by then (see Execution and retirement). The head faults in
cycle *h* + WDOG_LIMIT − 1 unless its wait is seen met in that cycle, so an
arrival applied in cycle *h* + WDOG_LIMIT − 2 or earlier releases it. Only
barrier waits are counted.

At the ports, *t* is the edge after which ``cmd_free_*_o`` falls for the
command. A held command leaves the free count at 0, and for it *t* is the
edge after which ``cmd_ready_o`` rises again. A retirement shows as the free
count rising, or at ``irq_o`` (see Interrupt). This gives the following for
a head whose wait is never met.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Retire cycle of the head
   * - Entered at edge *t* into a queue with no command left to start
     - *t* + 5 + WDOG_LIMIT
   * - Behind a NOP without an arrival that retires in cycle *r*, with
       *r* ≥ *t* + 5
     - *r* + WDOG_LIMIT


Validation
----------

Commands are validated at dispatch. A command that breaks a rule faults
with the code in the table and retires as faulted in its turn, without
doing anything. An MMA or STORE_ACC that breaks more than one rule is
logged with the code of the first of them in table order. For the other
commands, which of several broken rules is logged is free.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Command
     - Rule broken
     - Code
   * - any
     - Reserved opcode
     - ``ERR_OPCODE``
   * - NOP, TENSOR, BARRIER_INIT
     - ``qsel`` = 3
     - ``ERR_QUEUE``
   * - TENSOR
     - ``qsel`` names the MMA queue
     - ``ERR_QUEUE``
   * - LOAD, STORE
     - Table entry has element size code 3
     - ``ERR_FORMAT``
   * - LOAD, STORE
     - extent[0]·e, box_size[0]·e or box_start[0]·e not a multiple of 16
     - ``ERR_ALIGN``
   * - LOAD, STORE
     - Any box_size is 0, or box_size[0]·box_size[1]·box_size[2]·box_size[3]·e
       ≥ 2\ :sup:`32`
     - ``ERR_BOX``
   * - LOAD, STORE
     - Box rows reach past the end of tmem
     - ``ERR_TMEM_RANGE``
   * - MMA
     - Reserved format, or formats that differ other than E4M3 with E5M2
     - ``ERR_FORMAT``
   * - MMA
     - FP4 with ``scale_a.stride`` or ``scale_b.stride`` = 0
     - ``ERR_FORMAT``
   * - MMA
     - K = 0, or K not a multiple of the K-slice of the format (see Matrix
       multiply), doubled when sparse
     - ``ERR_SHAPE``
   * - MMA
     - col_block·8 + N > 256
     - ``ERR_SHAPE``
   * - MMA
     - ``sparse`` in a build without sparsity, or FP4 in a build without FP4
     - ``ERR_FEATURE``
   * - MMA
     - A or B rows, with FP4 the scale rows, or with ``sparse`` the
       metadata rows, reach past the end of tmem
     - ``ERR_TMEM_RANGE``
   * - MMA
     - A or B descriptor, with FP4 a scale descriptor, or with ``sparse``
       the metadata descriptor, outside the conflict-free rule
     - ``ERR_ALIGN``
   * - STORE_ACC
     - Reserved output format
     - ``ERR_FORMAT``
   * - STORE_ACC
     - Table entry element size differs from the output element size
     - ``ERR_FORMAT``
   * - STORE_ACC
     - col_block·8 + N > 256
     - ``ERR_SHAPE``
   * - STORE_ACC
     - E4M3 or E5M2 output in a build without FP8 output
     - ``ERR_FEATURE``
   * - STORE_ACC
     - ``amax_en`` set and the amax entry's element size is not 4
     - ``ERR_FORMAT``
   * - STORE_ACC
     - Output format other than raw, with ``scale_en`` set and
       scale_base + N/4 > 16384, or ``bias_en`` set and bias_base + N/4 > 16384
     - ``ERR_TMEM_RANGE``
   * - BARRIER_INIT
     - ``arrivals`` = 0
     - ``ERR_BAR_INIT``


Error codes
-----------

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Raised by
   * - 0
     - ``ERR_NONE``
     - No error
   * - 1
     - ``ERR_OPCODE``
     - Reserved opcode
   * - 2
     - ``ERR_QUEUE``
     - Reserved or wrong queue
   * - 3
     - ``ERR_ALIGN``
     - 16-byte rule or conflict-free rule
   * - 4
     - ``ERR_TMEM_RANGE``
     - Descriptor past the end of tmem
   * - 5
     - ``ERR_FORMAT``
     - Element size, operand or output format
   * - 6
     - ``ERR_SHAPE``
     - K or column range
   * - 7
     - ``ERR_FEATURE``
     - Feature left out of the build
   * - 8
     - ``ERR_BOX``
     - Zero box size, or a box of 4 GiB or more
   * - 9
     - ``ERR_BAR_INIT``
     - BARRIER_INIT with zero arrivals
   * - 10
     - ``ERR_AXI_SLVERR``
     - SLVERR on an R beat or B response
   * - 11
     - ``ERR_AXI_DECERR``
     - DECERR on an R beat or B response
   * - 12
     - ``ERR_SPARSE_IDX``
     - Equal 2:4 indices in a group (with sparsity)
   * - 13
     - ``ERR_BAR_UNINIT``
     - Arrival on an uninitialized barrier
   * - 14
     - ``ERR_BAR_COUNT``
     - Arrival with no arrivals left
   * - 15
     - ``ERR_BAR_BYTES``
     - Arrival bringing more bytes than are left
   * - 16
     - ``ERR_WATCHDOG``
     - Head waited WDOG_LIMIT cycles on its barrier
   * - 17
     - ``ERR_CANCELLED``
     - Internal completion code of an aborted command, never logged


AXI traffic
-----------

Bursts
~~~~~~

Every burst is INCR with 64-byte beats (size 6) or 16-byte beats (size 4),
at most 16 beats, and never crosses a 4 KiB boundary. The bytes a burst
addresses are those AXI assigns to it, which run from AxADDR to the end of
the (len + 1)·2\ :sup:`size`-byte range that starts at AxADDR rounded down
to the beat size. The other address channel fields are constant.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Field (AR and AW)
     - Value
     - Meaning
   * - AxBURST
     - ``2'b01``
     - INCR
   * - AxSIZE
     - 6 or 4
     - 64-byte or 16-byte beats
   * - AxLEN
     - 0 to 15
     - 1 to 16 beats
   * - AxCACHE
     - ``4'b0011``
     - Normal, non-cacheable, bufferable
   * - AxPROT
     - ``3'b000``
     - Unprivileged, secure, data
   * - AxLOCK
     - 0
     - Normal access
   * - AxQOS
     - 0
     - No QoS
   * - ARID
     - 0 to 31
     - Read tag
   * - AWID
     - 0 to 15
     - Write tag

* A LOAD reads only in-bounds bytes of its box, each exactly once, in the
  runs given below. The out-of-bounds part of a box is zero filled in tmem
  without any read.
* A STORE writes the in-bounds bytes of its box, each exactly once, with
  WSTRB set for exactly those bytes. It cuts its bursts from runs as a
  LOAD does, so it addresses no byte outside them.
* A STORE_ACC writes with WSTRB set for exactly the in-bounds bytes of its
  box (and of its absolute-maximum element). Its bursts use 64-byte beats
  and start at the first in-bounds byte they write, so AWADDR need not be
  aligned and WSTRB selects the bytes of each beat. A STORE_ACC burst may
  address bytes outside the box only with their strobes low, at the end of
  its last beat. It writes every box row in bursts of its own, because the
  epilogue delivers the region row by row, so a narrow region takes one
  burst per row.
* The absolute-maximum word of a STORE_ACC is written after every burst of
  the tile has been issued, by a burst of its own. This burst is one
  64-byte beat at the address of the element, with WSTRB set on its 4
  bytes. It is issued only if the element is in bounds. An element inside
  the tile's own box is thus written twice, and the word stands. The
  STORE_ACC completes, and arrives on its barrier, after the B responses of
  the tile and of this burst.

A LOAD or STORE cuts its bursts from runs of in-bounds bytes. The rules do
not depend on where the rows are placed in tmem.

* The in-bounds part of a box row joins the run of the row before it in
  walk order when it starts at the byte after that row's last in-bounds
  byte and the run stays within 2 KiB. Otherwise it starts a new run. A
  box row with no in-bounds byte ends the run, and a row whose in-bounds
  part is longer than 2 KiB is a run of its own. A run that reaches
  2\ :sup:`40` ends there, so a row at address 0 never joins it.
* A run is read from its first byte in 64-byte beats up to its last
  64-byte boundary, and in 16-byte beats past it. AxADDR is always 16-byte
  aligned but need not be 64-byte aligned, and a 64-byte beat is used only
  where every byte that AXI assigns to it belongs to the run. A run that
  reaches no 64-byte boundary after its first byte is sent in 16-byte beats
  alone.
* The bursts of a run follow in address order, and each one takes as many
  beats as the run, the 16-beat limit and the 4 KiB boundary allow. The
  16-byte beats past the last 64-byte boundary form one burst.

Tags
~~~~

A read burst takes one of 32 read tags, sent as ARID (0 to 31). A write
burst takes one of 16 write tags, sent as AWID (0 to 15, bit 4 always 0). A
tag is not reused until its burst has finished (RLAST beat or B response),
so the IDs of outstanding bursts are distinct and up to 32 reads and 16
writes can be outstanding. R beats of different bursts may interleave and
responses may return in any order. W beats follow AW order, and the first W
beat of a burst is sent only after its AW has been accepted.
``m_axi_rready_o`` drops only when the engine's R-beat buffer is full.

Store ordering
~~~~~~~~~~~~~~

An AW is held while its byte range overlaps that of any outstanding write
burst, until that burst's B response has arrived. The range compared is
the bytes the burst writes, [AWADDR, AWADDR + *b*) for a burst that writes
*b* in-bounds bytes, not the whole range AXI assigns to the burst. AWs are
issued in order, so the bursts behind a held AW wait too. Where two stores
overlap in global memory, the later one's data stands.

AXI errors
~~~~~~~~~~

SLVERR or DECERR on an R beat faults the LOAD that owns the burst, and on a
B response the STORE or STORE_ACC. The code is ``ERR_AXI_SLVERR`` or
``ERR_AXI_DECERR`` after the first error response seen for the command. The
log detail is the address AXI gives the failing beat for an R error
(ARADDR for the first beat, and ARADDR rounded down to the beat size plus
the beat size times the beat index for a later one) and the AWADDR of the
burst for a B error.

After a read error the load engine issues no new AR for the load queue.
R is registered before its response is decoded, so an AR that the engine
had already prepared can still be presented, with ARVALID rising at most two
cycles after the edge at which the R beat with the error is taken. No AR
rises later. Its beats are dropped like those of younger LOADs.
Beats of the faulting LOAD and of younger LOADs are accepted and dropped,
without using the beat buffer and without writing tmem. Beats of older
LOADs keep the normal RREADY backpressure and are written, so older LOADs
complete in full. If an older LOAD then gets an error of its own, it
becomes the faulting command, and the younger one retires as cancelled.
``m_axi_rready_o`` stays high for dropped beats until every outstanding
burst of the faulting and younger LOADs has drained.

After a write error the store engine issues no new AW. An AW that is
already presented when the error response arrives stays valid and unchanged
until AWREADY, because AXI requires a presented address to stay stable.
Every burst whose AW was accepted or presented by then still sends all its
W beats, because AXI gives no way to drop them. A W beat that is already
presented (valid high) when the error response arrives keeps its strobes,
because a presented beat must stay stable too, and every later W beat
carries WSTRB zero. Bytes written before that, by the faulting STORE or by
younger ones, stand. A STORE or STORE_ACC that the engine takes in the
cycle of the error response is cancelled like a younger command.
``m_axi_bready_o`` stays high until every outstanding B response has
returned. As with loads, an older store that then gets an error response of
its own becomes the faulting command.

When the queue is aborted, every started command of the engine except the
faulting one reports done as cancelled, including a younger command that
got an error response of its own. Only the faulting command is logged, with
its AXI code.

The two engines are independent. A load error does not stop the store
engine, and a store error does not stop the load engine.


Faults
------

A fault is a decode error, an AXI error, a 2:4 index error, a barrier error
or a watchdog expiry. It stops only its own queue:

#. From the cycle the fault is seen (at the dispatch pointer for a decode
   error or a watchdog expiry, in the engine's completion for an AXI or
   2:4 index error), the queue dispatches nothing new.
#. The faulting command retires as faulted when every older command of its
   queue has retired. It sends no arrival.
#. The queue halts in that retire cycle, and only then are younger
   commands dealt with. Those not yet started retire as cancelled. Started
   ones are aborted from that cycle, their writes are suppressed, and they
   retire as cancelled once their engine reports them done. Cancelled
   commands send no arrival.
#. The error log records the faulting command, and the error bit of
   IRQ_STATUS is set.
#. While the queue is halted, commands that enter it retire as cancelled
   without effect. A cancelled TENSOR writes no table entry and
   a cancelled BARRIER_INIT initializes nothing.
#. The other queues carry on. A wait of theirs that depended on the halted
   queue ends through their own watchdog.

Software ends the halt by writing HALT_CLEAR bit *q*. The halt ends once
that write has been made and every started command of the queue has
reported done. A write to the bit of a queue that is not halted has no
effect. A write that completes in the halt cycle has no effect. The halt
ends at the end of the first cycle, no earlier than the HALT_CLEAR access,
in which every started command of the queue has reported done. A command
that enters in that cycle is cancelled, and commands that enter from the
next cycle on run normally. To know which commands ran,
software stops sending to the queue, waits until it is empty, writes
HALT_CLEAR and waits for the halted bit of QSTATUS to clear before sending
again.

What stands after a fault
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Queue
     - Complete and correct
     - Left partly written
   * - load
     - Every older LOAD. tmem outside the faulting and younger LOADs' ranges.
     - tmem ranges of the faulting LOAD and of younger started LOADs. Each
       chunk holds its old value or the loaded one.
   * - MMA
     - Every older MMA. acc outside the faulting and younger MMAs' regions.
     - The faulting MMA's region after a 2:4 index error, and the regions
       of younger MMAs after a barrier error, as stated below.
   * - store
     - Every older STORE and STORE_ACC. Memory outside the faulting and
       younger commands' boxes.
     - Boxes of the faulting command and of younger started ones. Each byte
       holds its old value or the stored one.

Tensor table entries follow the same rule. A TENSOR younger than the
faulting command writes its entry when it is dispatched, and it may have
been dispatched before the fault was found (an AXI error arrives long after
the faulting command started). Such an entry holds either its old or its new
value, and which one is free. A younger LOAD or STORE that had started may
therefore have issued bursts within the box of either entry. Software
rewrites the table entries it needs after HALT_CLEAR.

After a 2:4 index error the faulting MMA's region is exactly specified. The
steps of an MMA issue pass by pass, and within a pass by column block with
the row block inner (see MMA issue). Every step issued before the first
step that holds a duplicate index writes its result, while that step, the
later steps of the MMA and every younger MMA write nothing. With *p* the
first pass that holds a duplicate in any row, and *b* the lowest row block
that holds one in pass *p*, the region then reads as follows:

* blocks of the first column block with a row block below *b* hold the
  result after passes 0 to *p*;
* every other block holds the result after passes 0 to *p* − 1, which for
  *p* = 0 is its content before the MMA, also with ``c_zero`` set.

A decode error or watchdog fault writes nothing, because the command never
started. A barrier error is found at retirement, after all the command's
own writes have landed, so those writes stand, while younger started
commands of that queue are aborted as above.

Younger MMAs
~~~~~~~~~~~~

What the region of an MMA younger than the faulting command holds depends
on the kind of fault.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Fault of an older command in the MMA queue
     - Regions of younger MMAs
   * - Decode error, watchdog expiry
     - Unchanged. The fault is found at the dispatch pointer, so no younger
       command has started.
   * - 2:4 index error
     - Unchanged. A younger MMA writes nothing, even when its operands were
       already fetched.
   * - Barrier error
     - A prefix of the younger MMAs' steps is written, as described below.

A barrier error is found when the faulting command retires, and younger
MMAs may have started and issued steps by then. Take the steps of
all younger MMAs in one sequence, in queue order and within each MMA in
the order of MMA issue (pass, then column block, then row block). There is
one step in this sequence up to which every step has written its result,
and after which no step writes anything. Each written step holds its
normal result, with C as the steps before it left the block. Where the
sequence is cut depends on timing. The abort reaches the MMA engine in the
cycle after the halt, and the engine drops every result that leaves the dot
array from then on. The result that left the array in the halt cycle is
still written, in the cycle after the halt, because it already waits to be
written. The cut can come before the first step, so
that nothing is written, or after the last, so that every younger MMA
completed its region. An MMA that enters after the halt is cancelled without
effect, which is the same outcome with the cut ahead of its first step.

Each block of a younger region thus holds its content before the MMA or
its result after passes 0 to *j* for some *j*, and all blocks of all
younger regions agree with a single cut. Software that needs these regions
rewrites them after HALT_CLEAR.

An aborted MMA reports done only once no step that it issued is left in the
dot array or waits to be written. Its last step's result is written at
most 10 cycles after that step read its C, and the done comes no earlier
than 12 cycles after it. The cut is therefore final before the halt can
end.


Interrupt
---------

``irq_o`` is high while any bit of IRQ_STATUS is set together with the same
bit of IRQ_ENABLE. The bits of IRQ_STATUS are set as follows.

* Bit 0 is set when a fault is recorded, also when the log is full.
* Bit 1 + *q* is set when a command of queue *q* with ``irq`` set retires
  as completed or faulted. A cancelled command does not set it.
* Bit 4 + *q* is set when the occupancy of queue *q* falls to zero.

Each event comes with a retirement, and it sets its bit at the edge that
ends the retire cycle. ``irq_o`` rises after that edge if the bit is
enabled. This is the edge after which ``cmd_free_*_o`` counts the
retirement, or, for a queue with a command held at the port, the edge
before the one at which the held command enters.

Writing 1 to a bit of IRQ_STATUS clears it. An event in the same cycle as
the clear wins, so no event is lost. A write to IRQ_ENABLE or IRQ_STATUS
shows at ``irq_o`` from the cycle after the access.


Registers
---------

``pready_o`` comes from a register. It rises after reset at the edge given
under Reset and stays high, so every access phase from then on completes in
its first cycle, and one that began earlier waits until then.

``prdata_o`` and ``pslverr_o`` are formed from the register contents and
from a registered address and direction, not from the APB inputs of the
access cycle. The address and direction are registered at every rising edge
where ``psel_i`` is high and no transfer completes. A transfer therefore
completes with the address and direction of the cycle before, whether that
cycle was its setup phase or an access phase that waited. This holds also
for a transfer whose setup phase falls while the internal reset still holds
the block (see Reset).

``pslverr_o`` is low and ``prdata_o`` is 0 in every cycle except the
completing cycle of a transfer. After reset they keep these values until
the first transfer completes, and ``prdata_o`` is also 0 when a write
completes. A read or write of an address not in the map completes with
``pslverr_o`` high, returns 0 and changes nothing. An address with bits 1:0
not zero is not in the map. A write to a read-only register is ignored
without error, and a write-only register reads 0.
``pstrb_i`` and ``pprot_i`` are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 16 46

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x5957_4D41
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - Interface version
   * - 0x008
     - BUILD
     - RO
     - 0x0000_8807
     - Build parameters (default build)
   * - 0x010
     - QSTATUS
     - RO
     - 0x0002_0202
     - Queue state, 8 bits per queue
   * - 0x014
     - FREE
     - RO
     - 0x0020_2020
     - Free entries per queue
   * - 0x020 + 4\ *q*
     - RETIRED\ *q*
     - RO
     - 0
     - Retirements of queue *q* (wraps at 2\ :sup:`32`)
   * - 0x030 + 4\ *q*
     - POINTERS\ *q*
     - RO
     - 0
     - Dispatch and retire pointers, occupancy
   * - 0x040 + 4\ *q*
     - WDOG_LIMIT\ *q*
     - RW
     - 0x0010_0000
     - Watchdog limit in cycles (a write of 0 is ignored)
   * - 0x050
     - HALT_CLEAR
     - WO
     -
     - Bit *q* ends the halt of queue *q*
   * - 0x054
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables, bits 6:0
   * - 0x058
     - IRQ_STATUS
     - RW1C
     - 0
     - Interrupt status, bits 6:0
   * - 0x060
     - ERR_STATUS
     - RO
     - 0
     - Error log fill and overflow count
   * - 0x064
     - ERR_DATA0
     - RO
     - 0
     - Oldest entry: queue, opcode, code
   * - 0x068
     - ERR_DATA1
     - RO
     - 0
     - Oldest entry: sequence number
   * - 0x06C
     - ERR_DATA2
     - RO
     - 0
     - Oldest entry: detail bits 31:0
   * - 0x070
     - ERR_DATA3
     - RO
     - 0
     - Oldest entry: detail bits 39:32 in bits 7:0
   * - 0x074
     - ERR_POP
     - WO
     -
     - Any write removes the oldest entry
   * - 0x080
     - BAR_SELECT
     - RW
     - 0
     - Barrier shown by 0x084 to 0x094, bits 4:0
   * - 0x084
     - BAR_STATUS
     - RO
     - 0
     - Selected barrier state
   * - 0x088
     - BAR_BYTES
     - RO
     - 0
     - Selected barrier bytes left
   * - 0x08C
     - BAR_PHASES
     - RO
     - 0
     - Phase bit of every barrier, bit *b* for barrier *b*
   * - 0x090
     - BAR_RELOAD
     - RO
     - 0
     - Selected barrier arrivals reload, bits 15:0
   * - 0x094
     - BAR_RELOAD_BYTES
     - RO
     - 0
     - Selected barrier bytes reload

*q* is 0 for the load queue, 1 for the MMA queue and 2 for the store queue.
The offsets 0x02C, 0x03C and 0x04C are not mapped. Unlisted bits read 0.

.. list-table:: Register fields
   :header-rows: 1
   :widths: 22 14 64

   * - Register
     - Bits
     - Field
   * - BUILD
     - 15:12
     - ``Cols``
   * - BUILD
     - 11:8
     - ``Rows``
   * - BUILD
     - 2
     - ``EnFp8Out``
   * - BUILD
     - 1
     - ``EnFp4``
   * - BUILD
     - 0
     - ``EnSparse``
   * - QSTATUS
     - 8\ *q*
     - Queue *q* halted
   * - QSTATUS
     - 8\ *q* + 1
     - Queue *q* empty
   * - QSTATUS
     - 8\ *q* + 2
     - Dispatch head of queue *q* waiting on its barrier
   * - FREE
     - 5:0, 13:8, 21:16
     - Free entries of the load, MMA and store queues (same as ``cmd_free_*_o``)
   * - POINTERS\ *q*
     - 4:0
     - Dispatch pointer
   * - POINTERS\ *q*
     - 12:8
     - Retire pointer
   * - POINTERS\ *q*
     - 21:16
     - Occupancy (0 to 32), commands that have entered the queue and not
       retired. A command held at the command port is not counted.
   * - IRQ_ENABLE, IRQ_STATUS
     - 0
     - Error recorded
   * - IRQ_ENABLE, IRQ_STATUS
     - 1 + *q*
     - Retirement with ``irq`` set in queue *q*
   * - IRQ_ENABLE, IRQ_STATUS
     - 4 + *q*
     - Queue *q* became empty
   * - ERR_STATUS
     - 4:0
     - Entries in the log (0 to 16)
   * - ERR_STATUS
     - 31:16
     - Faults lost because the log was full (saturates at 0xFFFF)
   * - ERR_DATA0
     - 1:0
     - Queue
   * - ERR_DATA0
     - 7:4
     - Opcode field of the command
   * - ERR_DATA0
     - 12:8
     - Error code
   * - BAR_STATUS
     - 31:16
     - Arrivals left
   * - BAR_STATUS
     - 1
     - Initialized
   * - BAR_STATUS
     - 0
     - Phase

Error log
~~~~~~~~~

The error log is a FIFO of 16 records, one per fault. Cancelled commands
are not recorded. ERR_DATA0 to ERR_DATA3 show the oldest record, or 0 when
the log is empty, and reading them does not remove it. A write to ERR_POP
removes it, and has no effect on an empty log. Faults of several queues in
one cycle are recorded in queue order (load, MMA, store). A fault that
finds the log full is counted in the overflow field of ERR_STATUS and its
record is lost. Room is counted before the same cycle's ERR_POP, so a fault
that meets a pop on a full log is lost too.

.. list-table:: Error record
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Content
   * - Queue
     - Queue the command entered (a command with ``qsel`` = 3 is in the load queue)
   * - Sequence
     - Commands that entered that queue since reset before this one (the first is 0), 32 bits
   * - Opcode
     - The command's opcode field as received
   * - Code
     - Error code
   * - Detail
     - 40 bits. The failing address for AXI errors (see AXI errors),
       ``arrive_bar`` for ``ERR_BAR_UNINIT``, ``ERR_BAR_COUNT`` and
       ``ERR_BAR_BYTES``, ``wait_bar`` for ``ERR_WATCHDOG``, one duplicate
       index for ``ERR_SPARSE_IDX`` (below), and 0 for every other code,
       which includes every decode error and ``ERR_BAR_INIT``.

       For ``ERR_SPARSE_IDX``, bits 21:16 hold the A row (0 to 63) and bits
       15:0 the group *g* (K positions 4\ *g* to 4\ *g* + 3), and the other
       bits are 0. With *p* the first pass of the MMA that has a duplicate
       in any row, the row is the lowest row with a duplicate in pass *p*,
       and the group is the lowest duplicate group of that row, which lies
       in pass *p*.


Shared resources and ordering
-----------------------------

Where two requests can meet on one address or resource, the outcome is as
follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A LOAD writes tmem that an MMA or STORE reads
     - Order is free. Only a barrier orders them, and the arrival of a LOAD
       follows its last tmem write. Each chunk is read wholly before or
       wholly after the LOAD writes it.
   * - An MMA writes an acc region that a STORE_ACC reads
     - Order is free. Only a barrier orders them. The MMA engine reports an
       MMA done in the cycle after its last acc write, so its arrival and
       every read of a STORE_ACC that waits for it follow all its writes.
   * - Two MMAs on one acc block
     - In queue order. The later one reads the earlier one's result, which
       is forwarded if it has not landed yet.
   * - An MMA and a STORE_ACC reading one acc tile
     - Both are served. They take turns on the tile (see Accumulator read
       arbitration), which costs time only.
   * - Two LOADs whose tmem ranges overlap
     - The later one waits until the earlier one has completed, so the
       later data stands. A range runs from tmem.base to the box's last
       chunk.
   * - Two stores (STORE or STORE_ACC) overlapping in global memory
     - The later AW is held until every overlapping burst has its B
       response, so the later data stands.
   * - A LOAD reading global memory that a STORE writes
     - Order is free. Only a barrier orders them, and the arrival of a
       store follows its last B response.
   * - Write to WDOG_LIMIT while a head is waiting
     - Takes effect at the next count. A head that has already waited
       longer than the new limit faults at once. Such a head retires as
       faulted in the second cycle after the access cycle, once every older
       command of its queue has retired.
   * - Write to IRQ_ENABLE
     - Takes effect at once.
   * - Write to HALT_CLEAR
     - Takes effect when the queue has drained (see Faults).
   * - Arrivals of two or three queues on one barrier in one cycle
     - Applied in queue order, load, MMA, store.
   * - BARRIER_INIT and arrivals on one barrier in one cycle
     - The INIT is applied first.
   * - BARRIER_INITs of two or three queues ready in one cycle
     - One is applied per cycle, in queue order, load, MMA, store.
   * - APB read of a register that changes in the access cycle
     - Returns the value before that cycle's update.
   * - Read of BAR_STATUS, BAR_BYTES, BAR_PHASES, BAR_RELOAD or
       BAR_RELOAD_BYTES right after a write to BAR_SELECT
     - The write is in effect for the read. The read returns the barrier
       state of its access cycle, with every INIT and arrival applied up
       to and including its setup cycle, and none applied in the access
       cycle.
   * - Fault and ERR_POP in one cycle
     - Both take effect, except that on a full log the fault is lost and
       counted as overflow.
   * - Faults of several queues in one cycle
     - Recorded in queue order, load, MMA, store.

Accumulator read arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

acc has two read ports with valid/ready handshakes, one for the MMA engine
(an 8 × 8 block per read) and one for the epilogue (a 32-word row segment
per read). A requester holds its request until it is accepted. Both readies
come from registers, so they are equal and never depend on the requests of
their own cycle. The rule is:

* In a cycle with the readies high, every valid request is accepted. When
  both ports present a read of the same tile, the MMA read is made in that
  cycle and the epilogue read is held in a one-entry buffer.
* In the cycle after such a meeting, the held read is made and both
  readies are low.
* Both readies are low while reset is asserted and in the first cycle after
  it, so a request presented then is accepted at the earliest in the second
  cycle after reset. The buffer is empty after reset.

In every other cycle both readies are high. Reads of different tiles never
meet. While both ports present reads of one tile in every cycle, each port
is accepted in every second cycle.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Read accepted in cycle *t*
     - Data returns in cycle
   * - MMA block read
     - *t* + 2
   * - Epilogue segment read, no MMA read of its tile accepted in *t*
     - *t* + 2
   * - Epilogue segment read accepted beside an MMA read of its tile
     - *t* + 3

A read returns the words as they stand before the MMA write of the cycle in
which the read is made. A held epilogue read is made one cycle after its
acceptance, so it returns the write of its acceptance cycle. This changes
no outcome of the table above, because an MMA's writes and a STORE_ACC's
reads of one region are unordered. MMA reads are never held, so the order
between two MMAs on one block is kept as that table states.

Tile memory arbitration
~~~~~~~~~~~~~~~~~~~~~~~

tmem serves four ports: operand reads for the MMA engine (up to 64 chunks,
one per bank, granted all together or not at all), DMA writes and DMA reads
(up to 4 lanes of one chunk each) and epilogue reads (up to 4 lanes). Each
bank grants one access per cycle. Arbitration changes timing only, never
data.

Lanes
^^^^^

Every lane of the three 4-lane ports has a ready (``dma_wr_rdy``,
``dma_rd_rdy``, ``epi_rd_rdy``, one bit per lane) that tmem drives from a
register, so it never depends on the request of the same cycle. A lane
request is accepted in a cycle in which its enable and its ready are both
set. The requester holds a request that is not accepted, with its bank, row
and data unchanged, until it is accepted.

Each lane keeps up to two accepted requests in order. Its ready is set in a
cycle when it kept fewer than two at the end of the cycle before. No lane is
ready while reset is asserted or in the first cycle after it. The oldest
kept request is the lane's head, and a request accepted into a lane that
keeps none is the head in the cycle of its acceptance. Heads contend for
the banks as described below, and a head that is granted leaves the lane.

* A write is made in the cycle its head is granted. tmem then sets that
  lane's bit of ``dma_wr_done`` for one cycle, in the next cycle.
* A read returns its data with the lane's response valid 2 cycles after its
  head is granted. The responses of a lane come back in the order in which
  the lane accepted the requests. The requester takes them by their valid.

Without conflicts the handshake adds no latency. A lane that keeps no
request is ready, so a request is accepted in the cycle it is first
presented, and it is then the head and reaches its bank in the same
cycle. Read data therefore follows acceptance by 2 cycles, and a lane can
accept a request in every cycle. A request that meets a conflict waits as
the head within the bounds below, a request accepted behind another one
waits first for that one to leave, and a request presented to a full lane
waits for its ready within the ready bound below.

The arrival of a LOAD follows the ``dma_wr_done`` of its last write, so a
barrier wait never releases an MMA before the data of the LOAD can be read.

Aborted LOADs follow the same handshake. The rules are:

* A LOAD that is aborted (faulted or cancelled) presents no new DMA write
  request from the second cycle after the abort. A request it has already
  presented is held until tmem accepts it, like every lane request, so the
  lane handshake has no exception.
* Every write that tmem has accepted is made and reported in
  ``dma_wr_done``, also for an aborted LOAD.
* Every LOAD, an aborted one included, reports done only after the
  ``dma_wr_done`` of each of its accepted writes. Its byte count covers its
  own writes only.

The halt of the load queue ends only after every started LOAD has reported
done (see Faults). A write of an aborted LOAD has therefore landed before
any LOAD that enters after HALT_CLEAR writes tmem, and on a shared chunk the
later LOAD's data stands.

Operand port and arbitration
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The operand port has no ready signal. tmem drives instead a mask of
reserved banks (``op_reserved``, 64 bits, one per bank) from a register, so
it is known at the start of the cycle and does not depend on the request.
An operand request is granted in every cycle in which it is valid and names
no reserved bank, and it then takes all its banks ahead of every lane head.
The requester decides the grant from its own request and the mask. seq
holds a denied operand request unchanged until it is granted, and presents
none while reset is asserted. The operand bound counts from the first cycle
a request is presented to the cycle it is granted, both included.

The age of a head in a cycle is the number of earlier cycles in which it
was the head and was not granted, so it is 0 in the first cycle it is the
head. A head with age 4 or more is aged. Bank b is reserved in cycle t when
both of these hold:

* some head that names bank b is aged in cycle t;
* the operand port was not denied in cycle t-1.

Every bank is reserved while reset is asserted and in the first cycle after
it. Operand read data returns 2 cycles after the grant.

The heads share the banks that the operand port leaves free. Heads are
ordered by age, the oldest first. Heads of equal age go in the fixed order
DMA write lanes 0 to 3, DMA read lanes 0 to 3, epilogue read lanes 0 to 3.
A head that arrives later therefore never overtakes a waiting one. A head
waits only where it meets the operand port or a head on its bank that is
older, or of equal age and ahead of it in that order, so an MMA whose
operand banks meet no head, while no two heads name one bank, issues one
step per cycle. An aged head delays only the operand requests that name its
bank, so a B read of 8 banks is granted while aged heads wait on other
banks. The A, metadata and scale reads name every bank, so an aged head on
any bank delays them.

Stall bounds
^^^^^^^^^^^^

The head bounds below count from the first cycle a request is the head of
its lane to the cycle it is granted, both included. The ready bound counts
the consecutive cycles in which a lane's ready is low, after the first
cycle out of reset, so a request is accepted at most 27 cycles after it is
first presented, both cycles included. The operand bound, the general head
bound and the ready bound hold for any traffic. The tighter head bounds
hold while the stated condition is met in every cycle of the wait. Each
bound is checked by a concurrent assertion of ``ywm_tmem`` in every test.
The tile memory unit test (``dv/unit/tmem``, run by ``make test``) reaches
every bound exactly with the worst-case sequence given in the table, in
which every request is accepted in the cycle it is first presented unless
the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 10 28 44

   * - Requester
     - Bound (cycles)
     - Condition
     - Worst-case sequence
   * - Operand request
     - 2
     - None
     - A head on one of its banks is aged in the first cycle, and the port
       was not denied in the cycle before. The mask is cleared by the denial,
       so the request is granted in the second cycle.
   * - Any lane head
     - 27
     - None
     - All 12 lanes are accepted on one bank in cycle 0, and an operand
       request on that bank is presented in every cycle. The operand port
       takes the bank in cycles 0 to 3. From cycle 4 the heads are aged, so
       denials and grants alternate and a head is granted in every even
       cycle. Epilogue lane 3 comes last, in cycle 26.
   * - DMA write head
     - 8
     - The heads of each 4-lane port name distinct banks
     - A DMA read and an epilogue lane are accepted on the bank in cycle 0,
       the DMA write lane in cycle 1, with operand requests as above. The
       operand port takes the bank in cycles 0 to 3, 5 and 7, the DMA read
       head is granted in cycle 4, the epilogue head in cycle 6 and the DMA
       write head in cycle 8.
   * - DMA read head
     - 8
     - The heads of each 4-lane port name distinct banks
     - As for the DMA write head, with the DMA write and DMA read lanes
       exchanged.
   * - Epilogue read head
     - 9
     - The heads of each 4-lane port name distinct banks
     - One lane of each port is accepted on the bank in cycle 0, with
       operand requests as above. The heads are granted in cycles 4, 6 and
       8, the epilogue head last.
   * - Lane ready low
     - 26
     - None
     - In cycle 0 every lane is accepted on a bank of its own, and an
       operand request takes those banks. In cycle 1 every lane is accepted
       again, all on one bank, while the first requests are granted. In
       cycle 2 epilogue lane 3 is accepted a third time, and from cycle 2 the
       sequence of the any-lane bound follows on the shared bank. Epilogue
       lane 3 then keeps two requests from cycle 3 until its head is
       granted in cycle 28, so its ready is low in cycles 3 to 28.

While no two heads, of one port or of different ports, name one bank, the
operand port is also denied at most once in any 5 consecutive cycles.

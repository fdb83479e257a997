Lagos-EGR interface specification
=================================

Lagos-EGR gathers rows of embedding tables from memory and pools them into
one FP32 vector per bag, or applies gradients to rows in place. Firmware
places job descriptors in submission rings in memory, rings a doorbell, and
reads completion records from completion rings. This document gives every
rule that can be seen at the engine's ports and registers. The verification
environment is written from it alone, so a number or rule appears here once.

Ports
-----

The engine has one clock and one synchronous active-low reset.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 22 12 10 56

   * - Port group
     - Protocol
     - Direction
     - Widths
   * - ``clk``
     - clock
     - in
     - one clock domain, 2.5 ns target
   * - ``rst_n``
     - reset
     - in
     - synchronous, active low
   * - ``s_axil_*``
     - AXI4-Lite slave
     - in
     - 16-bit address, 32-bit data, 4-bit WSTRB, AWPROT and ARPROT
   * - ``m_axi_rd0_*``, ``m_axi_rd1_*``
     - AXI4 read master
     - out
     - 64-bit address, 512-bit data, 6-bit ID, AR and R channels only
   * - ``m_axi_wr_*``
     - AXI4 write master
     - out
     - 64-bit address, 512-bit data, 64-bit WSTRB, 4-bit ID, AW, W and B only
   * - ``m_axis_*``
     - AXI4-Stream master
     - out
     - 512-bit TDATA, 64-bit TKEEP, TLAST, 72-bit TUSER
   * - ``irq``
     - level
     - out
     - high while any enabled interrupt status bit is set

Read ports
~~~~~~~~~~

Both read ports carry rows, descriptors, offsets, indices, weights, gradients
and optimizer state. Every burst is INCR with 64-byte beats (ARSIZE 6), at
most 64 beats long, and never crosses a 4 KB boundary. ARADDR is 64-byte
aligned. ARCACHE is 4'b0011 and ARPROT is 3'b000. A port uses IDs 0 to 63 and
may have many bursts of one ID outstanding, so the memory must return the
bursts of one ID in order and may interleave or reorder bursts of different
IDs. RREADY may drop for short periods. An RRESP of SLVERR or DECERR on any
beat marks the whole burst as failed.

A port has at most 256 beats of row reads and at most 128 beats of other
reads outstanding at a time (a read is outstanding from its AR to its RLAST).
These limits bound how long any read waits in the memory behind the others,
which the abort bound relies on (see Abort).

Every burst goes to the port given by the XOR of its address bits 63 to 12,
so the two halves of a row that crosses a 4 KB boundary may use different
ports.

Write port
~~~~~~~~~~

Every burst is INCR with 64-byte beats (AWSIZE 6), at most 16 beats long, and
never crosses a 4 KB boundary. AWADDR is 64-byte aligned and WSTRB marks the
bytes written. AWCACHE is 4'b0011 and AWPROT is 3'b000. The write ID names the
traffic class, and the engine expects B responses in order per ID.

Error and completion records are one-beat bursts. A result or an UPDATE row
longer than 16 beats, or one that crosses a 4 KB boundary, is written as
several bursts in address order. The engine sends a burst's AW only once all
of its beats are ready, so WVALID stays high from the first W beat of a burst
to its last. A result or row write fails when any of its bursts gets SLVERR or
DECERR, and the response reported for it is the first such BRESP.

.. list-table:: Write IDs
   :header-rows: 1

   * - AWID
     - Traffic
   * - 0
     - bag results
   * - 1
     - error records
   * - 2
     - completion records
   * - 3
     - UPDATE row and state writes

A BRESP of SLVERR or DECERR is handled as given under Errors.

Stream port
~~~~~~~~~~~

A job with the stream flag sends each bag's result as one packet. TDATA holds
the result in the job's output format packed from byte 0 (element ``i`` of an
FP32 result at bytes ``4i`` to ``4i+3``). TKEEP is all ones on every beat but
the last, where it marks the valid bytes. TLAST marks the last beat.

.. list-table:: TUSER layout
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - queue
   * - 7:4
     - zero
   * - 39:8
     - job tag
   * - 71:40
     - bag number

The bags of one job leave in bag order. Packets of different jobs may
interleave at packet boundaries in any order. A bag that ends in error sends no
packet. TVALID may stay high for any time while TREADY is low, and the
engine's finished bags wait for the sink.

A packet is read out of its lane in full into a stream buffer of 64 beats
before it leaves, and the bag has ended once its last beat is in the buffer.
The job's completion record can therefore be written while some of its
packets still wait in the buffer for the sink.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. Unlisted offsets are
unmapped. Reset values are zero unless given. Bits outside a register's fields
read as zero and are not stored.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 12 20 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4C475231
   * - 0x0004
     - CAPS
     - RO
     - [0] cache built, [1] update unit built, [15:8] 16 queues,
       [23:16] 64 tables, [31:24] 8 bag lanes
   * - 0x0008
     - STATUS
     - RO
     - [0] INIT_DONE, [1] IDLE (no job admitted in any queue)
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - [15:0] completion record written, per queue; [16] a queue entered
       ERROR; [17] a table command finished; [18] a table slot retired;
       [19] an abort finished
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS
   * - 0x0020
     - RETIRED_LO
     - W1C
     - bit ``t``: the old slot of table ``t`` (0 to 31) retired
   * - 0x0024
     - RETIRED_HI
     - W1C
     - tables 32 to 63
   * - 0x0100
     - TBL_BASE_LO
     - RW
     - staged table base, bits 31:0
   * - 0x0104
     - TBL_BASE_HI
     - RW
     - staged table base, bits 63:32
   * - 0x0108
     - TBL_ROWS_LO
     - RW
     - staged row count, bits 31:0
   * - 0x010C
     - TBL_ROWS_HI
     - RW
     - [0] staged row count, bit 32
   * - 0x0110
     - TBL_DIM
     - RW
     - [10:0] staged dimension
   * - 0x0114
     - TBL_FMT
     - RW
     - [2:0] staged format, [8] cache enable
   * - 0x0118
     - TBL_STRIDE
     - RW
     - staged row stride in bytes
   * - 0x011C
     - TBL_GEN
     - RW
     - [15:0] generation number
   * - 0x0120
     - INV_FIRST
     - RW
     - first row of an invalidation
   * - 0x0124
     - INV_COUNT_LO
     - RW
     - row count of an invalidation, bits 31:0
   * - 0x0128
     - INV_COUNT_HI
     - RW
     - [0] row count of an invalidation, bit 32
   * - 0x0130
     - TBL_CMD
     - WO
     - [5:0] table, [9:8] command (1 DEFINE, 2 ACTIVATE, 3 INVALIDATE);
       reads as zero
   * - 0x0134
     - TBL_CMD_STAT
     - RO
     - [0] PENDING, [7:4] result of the last finished command, [13:8] its
       table
   * - 0x0140
     - TBL_SEL
     - RW
     - [5:0] table shown by the next three registers
   * - 0x0144
     - TBL_INFO
     - RO
     - [0] live slot, [1] slot 0 defined, [2] slot 1 defined, [3] retiring
   * - 0x0148
     - TBL_REFCNT
     - RO
     - [5:0] jobs referencing slot 0, [21:16] jobs referencing slot 1
   * - 0x014C
     - TBL_GENS
     - RO
     - [15:0] generation of slot 0, [31:16] generation of slot 1

Each queue ``q`` (0 to 15) has a block of registers at ``0x1000 + 0x40 * q``.

.. list-table:: Queue registers (offset within the block)
   :header-rows: 1
   :widths: 10 14 8 68

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - SQ_BASE_LO
     - RW
     - submission ring base, bits 31:7 (bits 6:0 read as zero)
   * - 0x04
     - SQ_BASE_HI
     - RW
     - submission ring base, bits 63:32
   * - 0x08
     - SQ_SIZE
     - RW
     - [3:0] log2 of the number of 128-byte entries
   * - 0x0C
     - SQ_TAIL
     - RW
     - [15:0] producer index written by the host (the doorbell)
   * - 0x10
     - SQ_HEAD
     - RO
     - [15:0] index of the next descriptor the engine will consume
   * - 0x14
     - CQ_BASE_LO
     - RW
     - completion ring base, bits 31:5 (bits 4:0 read as zero)
   * - 0x18
     - CQ_BASE_HI
     - RW
     - completion ring base, bits 63:32
   * - 0x1C
     - CQ_SIZE
     - RW
     - [3:0] log2 of the number of 32-byte entries
   * - 0x20
     - CQ_TAIL
     - RO
     - [15:0] producer index of the engine
   * - 0x24
     - CQ_HEAD
     - RW
     - [15:0] consumer index written by the host
   * - 0x28
     - Q_CMD
     - WO
     - [2:0] command (1 RESUME, 2 PAUSE, 3 DRAIN, 4 ABORT); reads as zero
   * - 0x2C
     - Q_STATUS
     - RO
     - [2:0] state, [4] quiet (no bag of the queue in flight), [5] job slot 0
       busy, [6] job slot 1 busy, [15:8] error cause (1 descriptor read
       failed, 2 completion record write failed), reset value 0x10
   * - 0x30
     - Q_WEIGHT
     - RW
     - [3:0] weight 1 to 15, reset value 1

Ring indices are free-running 16-bit counters. Entry ``i`` of a ring of
``2^n`` entries is at ``base + (i mod 2^n) * size``. The submission ring holds
``SQ_TAIL - SQ_HEAD`` (mod 2^16) descriptors, which must not exceed its size.
The completion ring is full when ``CQ_TAIL - CQ_HEAD`` equals its size. A write
of SQ_SIZE clears SQ_HEAD and SQ_TAIL, and a write of CQ_SIZE clears CQ_TAIL
and CQ_HEAD.

Access rules
~~~~~~~~~~~~

The AXI4-Lite write address and write data channels are independent, and
either may arrive first. Every channel may be back-pressured. The response is
OKAY except in these cases, which answer SLVERR and change nothing:

* an unmapped address, or an address with bits 1:0 not zero (a read returns
  zero);
* a write with WSTRB other than 4'hF;
* a write to a read-only register;
* a write of TBL_CMD, whatever its command, while a table command is
  pending;
* a write of a queue's ring registers (SQ_BASE, SQ_SIZE, CQ_BASE, CQ_SIZE)
  while the queue is not IDLE, ERROR or ABORTED, or while one of its job
  slots is busy;
* a Q_CMD whose command is not 1 to 4, or is not allowed in the queue's state
  (see Queue states);
* a write to Q_WEIGHT whose bits 3:0 are zero.

When no table command is pending, a write of TBL_CMD with command 0 answers
OKAY and starts nothing.

A read of a write-only register returns zero with OKAY. AWPROT and ARPROT are
ignored. The irq output is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.
A write of IRQ_STATUS or IRQ_ENABLE takes effect in the cycle in which its
write response is offered, and irq follows one cycle later.

Tables
------

Each of the 64 tables has two descriptor slots. One is live, and the other
is pending. A job captures the live slot when it is admitted and uses it to
the end. A reference count per slot counts the admitted jobs that captured it.

.. list-table:: Table descriptor
   :header-rows: 1
   :widths: 16 16 68

   * - Field
     - Width
     - Rule
   * - base
     - 64
     - aligned to 4 bytes (FP32, INT8, INT4), 2 (BF16, FP16) or 1 (FP8)
   * - rows
     - 33
     - 1 to 2^32
   * - dim
     - 11
     - 4 to 1,024 in steps of 4
   * - format
     - 3
     - 0 FP32, 1 BF16, 2 FP16, 3 FP8 E4M3, 4 INT8 row-wise, 5 INT4 row-wise
   * - stride
     - 32
     - at least the row's size, aligned like base
   * - cache enable
     - 1
     - rows of the table may be held in the row cache
   * - generation
     - 16
     - any value, reported in completion records

Row ``r`` starts at ``base + r * stride``. Rows are little endian.

.. list-table:: Row layouts
   :header-rows: 1

   * - Format
     - Bytes
     - Layout
   * - FP32
     - 4 x dim
     - element ``i`` at bytes ``4i`` to ``4i+3``
   * - BF16, FP16
     - 2 x dim
     - element ``i`` at bytes ``2i``, ``2i+1``
   * - FP8 E4M3
     - dim
     - element ``i`` at byte ``i``
   * - INT8 row-wise
     - 8 + dim
     - FP32 scale at bytes 0 to 3, FP32 bias at bytes 4 to 7, unsigned
       ``q_i`` at byte ``8+i``
   * - INT4 row-wise
     - 8 + dim / 2
     - scale and bias as INT8, unsigned ``q_{2k}`` in bits 3:0 and
       ``q_{2k+1}`` in bits 7:4 of byte ``8+k``

When cache enable is set, rows of the table may be held in the row cache and
served from it instead of being read again. The cache never changes a result.
It shows only on the read ports, where a cached row is normally not read. A
row is never cached when its table has cache enable clear, when it spans more
than eight 64-byte beats, when its read failed, or when it is read for an
UPDATE or waits on one.

The cache copies one 64-byte beat per cycle, which is less than a stream of
hot rows needs. A lookup that finds its row cached while two earlier hits
still wait for their copies is therefore read from memory like a miss, and
the line stays as it is. A hit waits for its copy from its lookup until the
last beat of its row has been read out of the cache. For example, INT8 rows
of dimension 256 take five beats, so copies alone give at most 0.2 rows per
cycle, and hits beyond that rate go to the read ports.

The engine does not see host writes to memory, and a lookup of any table can
share a fetch of the same row that another lookup made and that is still in
flight or not yet delivered to every bag. A host that changes rows runs
INVALIDATE over them before it relies on later lookups seeing the change, or,
for a table with cache enable clear, waits until no running job has looked
those rows up.

Table commands
~~~~~~~~~~~~~~

A command is written to TBL_CMD and runs with TBL_CMD_STAT.PENDING set. When
it finishes, PENDING clears, the result is shown, and IRQ_STATUS bit 17 is
set.

.. list-table:: Table commands
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Action
   * - DEFINE
     - Checks the staged fields against the rules above (result INVALID when
       one fails). The target is the table's pending slot. When its reference
       count is not zero the command is refused with BUSY and nothing changes.
       INVALID takes precedence over BUSY. Otherwise the staged fields and
       generation are written to the slot, the slot is marked defined, and
       every fetch in flight or cache line of that slot is made invisible to
       later lookups. The result is OK. The live slot is never touched.
   * - ACTIVATE
     - The pending slot must be defined and its generation must equal
       TBL_GEN, or the result is NOT_DEFINED. The slot becomes live between
       two admissions, so a job admitted before the change uses the old slot
       to its end and a job admitted after uses the new one. The old slot, if
       it was defined, retires when its reference count reaches zero, which
       may be at once: its RETIRED bit and IRQ_STATUS bit 18 are set. The
       result is OK.
   * - INVALIDATE
     - Rows INV_FIRST to INV_FIRST + count - 1 of both slots of the table
       are dropped from the row cache, and fetches in flight of the table are
       no longer shared with later lookups. Lookups made after the command
       finishes read memory. A count of zero sweeps nothing but still
       finishes a few cycles after the write, so software waits for PENDING
       to clear as it does for every other command. The result is OK.

After reset no slot is defined and slot 0 is live, so a table needs a DEFINE
(which writes slot 1) and an ACTIVATE before its first job. Each later DEFINE
writes the slot that is not live.

A slot stays defined after it retires. An ACTIVATE whose TBL_GEN matches the
retired slot's generation therefore makes it live again, and the slot it
leaves retires by the usual rule. When an activation retires the old slot at
once, RETIRED and IRQ_STATUS bit 18 are set before PENDING clears. A DEFINE of
a slot that has reached a count of zero but whose retirement has not yet been
reported reports the retirement first.

Rings and jobs
--------------

Job descriptor
~~~~~~~~~~~~~~

.. list-table:: Job descriptor (128 bytes, little endian)
   :header-rows: 1
   :widths: 10 10 80

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - op: 0 GATHER, 1 UPDATE
   * - 1
     - 1
     - table, 0 to 63
   * - 2
     - 1
     - flags: [0] FENCE, [1] 64-bit indices (else 32-bit), [2] RELAXED
       order (else STRICT), [3] BF16 output (else FP32), [4] stream output
       (else memory)
   * - 3
     - 1
     - modes: [1:0] pool (0 SUM, 1 MEAN, 2 WSUM, 3 MAX), [3:2] oob (0
       ERROR, 1 SKIP, 2 CLAMP), [4] optimizer (0 SGD, 1 ROWWISE_ADAGRAD)
   * - 4
     - 4
     - job tag, returned in records and TUSER
   * - 8
     - 8
     - pad index (signed)
   * - 16
     - 4
     - number of bags (GATHER)
   * - 20
     - 4
     - number of indices in the job
   * - 24
     - 8
     - index array base
   * - 32
     - 8
     - offsets array base (GATHER)
   * - 40
     - 8
     - weights base (WSUM) or gradients base (UPDATE)
   * - 48
     - 8
     - result base (GATHER to memory)
   * - 56
     - 4
     - result stride in bytes, a multiple of 4
   * - 64
     - 8
     - error record base
   * - 72
     - 8
     - optimizer state base (UPDATE)
   * - 80
     - 4
     - learning rate, FP32 (UPDATE)
   * - 84
     - 4
     - epsilon, FP32 (UPDATE)

Bytes 60 to 63 and 88 to 127 are reserved and ignored.

Indices and offsets are signed 32-bit or 64-bit integers as the flag says.
Bag ``b`` covers indices ``offsets[b]`` to ``offsets[b+1] - 1``, so the
offsets array has ``bags + 1`` entries. Weights are FP32, one per index, at
``weights + 4 * i``.

Admission
~~~~~~~~~

Each queue has two job slots. The engine reads the descriptor at SQ_HEAD of a
running queue and admits it when one of the queue's job slots is free, a
completion ring entry can be reserved (records reserved and not yet written,
plus ``CQ_TAIL - CQ_HEAD``, is less than the ring size), and, for a FENCE
descriptor, every earlier job of the queue has completed. SQ_HEAD then moves
by one. A job is admitted only after STATUS.INIT_DONE is set.

A descriptor is checked at admission. A failed check gives a REJECTED
completion record with the cause below, and the job frames no bag. When
several checks fail, the cause is the first of FIELD, ALIGN, NO_UPDATE, TABLE
and FORMAT that applies.

.. list-table:: Reject causes
   :header-rows: 1

   * - Cause
     - Check
   * - 1 TABLE
     - the table's live slot is not defined
   * - 2 FIELD
     - op above 1, table above 63, or oob equal to 3
   * - 3 ALIGN
     - index or offsets base not aligned to the index size, weights,
       result or state base not aligned to 4, result stride not a multiple of
       4, or error base not aligned to 16, whether or not the job uses the
       field
   * - 4 FORMAT
     - UPDATE on an FP8, INT8 or INT4 table
   * - 5 NO_UPDATE
     - UPDATE in an engine whose CAPS bit 1 is clear

Bags of all admitted GATHER jobs are shared out among queues in weighted
round robin. A queue's weight is the number of bags it may start per round
while it has bags waiting. The bags of one queue start in job order and, in a
job, in bag order.

Completion record
~~~~~~~~~~~~~~~~~

A job completes when every bag has ended and every write of the job has its
B response. Its completion record is then written at
``CQ_BASE + (CQ_TAIL mod 2^CQ_SIZE) * 32``, CQ_TAIL moves by one after the
record's B response, and IRQ_STATUS bit ``q`` is set. Records of one queue are
written in the order the jobs complete, which can differ from submission
order.

.. list-table:: Completion record (32 bytes)
   :header-rows: 1
   :widths: 10 10 80

   * - Byte
     - Size
     - Field
   * - 0
     - 4
     - job tag
   * - 4
     - 1
     - status: 0 OK, 1 ERRORS (some bags got error records), 2 REJECTED,
       3 ABORTED
   * - 5
     - 1
     - reject cause (REJECTED), else zero
   * - 6
     - 1
     - queue
   * - 7
     - 1
     - table, the descriptor's table byte as written
   * - 8
     - 2
     - generation number of the slot the job used (zero when REJECTED)
   * - 10
     - 1
     - slot the job used (zero when REJECTED)
   * - 12
     - 4
     - bags that ended with a result or an error record (GATHER), or
       indices that ended (UPDATE). This is the job's bag or index count
       unless the job was aborted, and zero when REJECTED.
   * - 16
     - 4
     - bags or indices that got an error record, ABORTED records included,
       and zero when REJECTED

Bytes 11 and 20 to 31 are zero.

Error record
~~~~~~~~~~~~

Every bag that is framed ends in exactly one result or one error record. An
error record is written at ``err_base + 16 * bag`` (for UPDATE, ``bag`` is the
index's position in the job).

.. list-table:: Error record (16 bytes)
   :header-rows: 1
   :widths: 10 10 80

   * - Byte
     - Size
     - Field
   * - 0
     - 4
     - job tag
   * - 4
     - 4
     - bag
   * - 8
     - 1
     - cause (below)
   * - 9
     - 1
     - AXI response of the failed transfer (2 SLVERR, 3 DECERR), else zero
   * - 10
     - 1
     - queue
   * - 11
     - 1
     - zero
   * - 12
     - 4
     - position (below)

.. list-table:: Error causes
   :header-rows: 1
   :widths: 16 50 34

   * - Cause
     - Case
     - Position
   * - 1 OOB
     - an out-of-bounds index with oob ERROR
     - the index's place in the bag, counting every index from 0
   * - 2 MALFORMED
     - the bag's offsets go backwards, are negative, pass the job's index
       count, or give more than 65,535 indices
     - zero
   * - 3 ROW_READ
     - a row read of the bag failed
     - the row's place among the bag's counted rows, from 0
   * - 4 INDEX_READ
     - an offset, index or weight read of the bag failed
     - zero
   * - 5 WRITE
     - a result write of the bag failed
     - zero
   * - 6 ABORTED
     - the queue was aborted while the bag was framed and unfinished
     - zero

Gather
------

Bags and indices
~~~~~~~~~~~~~~~~

The indices of a bag are taken in order. The rules apply in this order:

1. An index equal to the pad (the index sign-extended to 64 bits against the
   64-bit pad field) is skipped.
2. An index below zero or at or above the table's row count is out of bounds.
   With oob ERROR the bag ends with an OOB error record. With SKIP it is
   skipped. With CLAMP it becomes 0 or rows - 1.
3. Every other index is a counted row, and ``n`` is the number of counted rows
   of the bag.

A bag with ``n = 0`` (empty, all pad or all skipped) has the result +0.0 in
every element, in every pool mode.

Pooling
~~~~~~~

All arithmetic is IEEE 754 binary32 with round to nearest even (RNE).
Subnormal inputs and results are kept. Every NaN that the engine produces or
passes on is the quiet NaN 0x7FC00000 (0x7FC0 in BF16). Row elements are
first converted to FP32 (see Conversion) and ``x_k`` is element ``i`` of the
bag's ``k``-th counted row in the order below.

.. list-table:: Pool modes, per element
   :header-rows: 1
   :widths: 12 88

   * - Mode
     - Result
   * - SUM
     - ``a = x_0``, then ``a = RNE(a + x_k)`` for k = 1 to n-1
   * - MEAN
     - ``a`` as for SUM, then ``RNE(a * RNE(1 / n))``
   * - WSUM
     - ``a = RNE(w_0 * x_0)``, then ``a = RNE(a + RNE(w_k * x_k))``, where
       ``w_k`` is the FP32 weight of the row's index
   * - MAX
     - ``a = x_0``, then ``a = max(a, x_k)``, where max returns NaN when
       either input is NaN and orders +0 above -0

In STRICT order ``k`` is the index order in the bag, so results are
bit-reproducible. In RELAXED order ``k`` is the order in which rows arrive,
which is free. A RELAXED SUM lies within ``(n-1) * 2^-24 * sum |x_k|`` of the
exact sum, and its MAX equals the STRICT MAX.

The result is written as FP32 or converted to BF16 with RNE (overflow gives
infinity). To memory, element ``i`` of bag ``b`` is at
``out_base + b * out_stride + i * e``, where ``e`` is 4 or 2. The order of
result writes is free.

Conversion
~~~~~~~~~~

.. list-table:: Conversion to FP32
   :header-rows: 1

   * - Format
     - Value
   * - FP32
     - the element
   * - BF16, FP16
     - the exact FP32 value
   * - FP8 E4M3
     - the exact FP32 value (bias 7, no infinities, S.1111.111 is NaN,
       largest finite 448)
   * - INT8, INT4 row-wise
     - ``RNE(RNE(q * scale) + bias)``, with ``q`` converted exactly

NaN inputs in any format become 0x7FC00000.

Update
------

An UPDATE job applies one gradient row to one table row for each
of its indices. It applies to FP32, BF16 and FP16 tables.
Index ``k`` of the job (``k`` from 0 to the index count - 1) names row ``r``,
its gradient is the FP32 row at ``gradients + 4 * dim * k``, and the row's
optimizer state is one FP32 word at ``state + 4 * r``. Pad indices are skipped
and the oob rules apply as for a gather, with an error record for each index
that is not applied. Weights ``w_j`` are converted to FP32 exactly.

.. list-table:: Optimizers, per row
   :header-rows: 1
   :widths: 18 82

   * - Optimizer
     - Computation
   * - SGD
     - ``w_j = RNE(w_j - RNE(lr * g_j))``. The state is neither read nor
       written.
   * - ROWWISE_ADAGRAD
     - Gradient element ``j`` (``j`` from 0 to dim - 1) goes into the partial
       sum ``q(l, k)`` with ``l = j mod 16`` and ``k = floor(j / 16) mod 4``.
       ``q(l, k)`` is the sum, in increasing ``j``, of ``RNE(g_j * g_j)`` over
       the elements of that partial sum, starting from the first product
       (``q(l, k) = +0`` when there is none). The four partial sums of lane
       ``l`` are folded as ``p_l = (q(l,0)+q(l,1)) + (q(l,2)+q(l,3))``, and
       the lanes are added as
       ``s = (((p0+p1)+(p2+p3))+((p4+p5)+(p6+p7)))+(((p8+p9)+(p10+p11))+((p12+p13)+(p14+p15)))``,
       with every add rounded. ``state = RNE(state + RNE(s * RNE(1/dim)))``,
       ``m = RNE(lr / RNE(RNE(sqrt(state)) + eps))``, and
       ``w_j = RNE(w_j - RNE(m * g_j))``.

For example, a row of dimension 128 gives lane 3 the partial sums
``q(3,0) = RNE(g3*g3) + RNE(g67*g67)``, ``q(3,1)`` from ``g19`` and ``g83``,
``q(3,2)`` from ``g35`` and ``g99`` and ``q(3,3)`` from ``g51`` and ``g115``.
A row of dimension 4 has ``q(l,0) = RNE(g_l*g_l)`` for ``l`` below 4, and
every other partial sum is +0.

BF16 and FP16 results are rounded back to the row's format with RNE
(overflow gives infinity, and a NaN is written as 0x7FC0 in BF16 and 0x7E00
in FP16). The row and the state are written with AWID 3. A row named twice in
one job is applied twice in index order through memory. Two UPDATE jobs that
name the same row are applied in either order, unless the second was
submitted after the first's completion record was written.

An index whose row, gradient or state read fails, or whose queue is aborted
before its row write has started, is not applied and gets an error record.
Gathers of that row then see it as it was. An index whose row write has
started finishes both writes, even when its queue is aborted.

.. list-table:: UPDATE error records
   :header-rows: 1
   :widths: 46 18 36

   * - Case
     - Cause
     - Response and position
   * - Out-of-bounds index with oob ERROR
     - OOB
     - zero, zero
   * - The read burst that carried the index failed
     - INDEX_READ
     - the burst's failed RRESP, zero
   * - A read burst of the gradient row failed
     - INDEX_READ
     - the first failed RRESP, zero
   * - The row read or the state read failed
     - ROW_READ
     - the first failed RRESP, zero
   * - The row or the state write got SLVERR or DECERR
     - WRITE
     - the first failed BRESP, zero
   * - The queue was aborted before the row write started
     - ABORTED
     - zero, zero

An index gets at most one error record. When more than one of its reads or
writes fails, the record gives the cause and response of the first failure the
engine sees, which may be any of them. Pad and skipped indices never get a
record. Indices start in index order, so after an abort the indices that
ended are the job's first ones. An index that the engine had not yet started
gets no record and is not counted as ended.

An index that gets a WRITE record was written, so the row and the state
hold whatever the memory kept of the writes. The other error cases leave the
row and the state unchanged. In the completion record of an UPDATE job, bytes
12 to 15 count the indices that have ended (applied, skipped or given an error
record), and bytes 16 to 19 count its error records (see Completion record).
The status is OK when there is no error record, ERRORS otherwise, and ABORTED
after an abort. The order of the row, state and error record writes of
different indices is free, except that a row named twice is written in index
order.

Ordering
--------

.. list-table:: Where requests meet
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Outcome
   * - Several bags or queues look up one row while it is fetched
     - The row is read once and delivered to every bag, unless its tracker
       bucket was full when it was first looked up, in which case later
       lookups may read it again. A row that waits for an UPDATE write is
       read once for each queue that waits for it. Results are the same
       either way.
   * - A gather and an UPDATE of the same row
     - A gather never sees a torn row. Each lookup sees the row as it was
       before or after any one update write, which of the two is free. A
       gather job admitted after the UPDATE job's completion record was
       written sees every update of that job.
   * - A row repeated within an UPDATE
     - Applied in index order, the second read seeing the first write.
   * - INVALIDATE or DEFINE against lookups and cache fills
     - Lookups made after the command finished read memory. During the
       command a lookup of the table may get the old or the new contents.
   * - ACTIVATE against admission and jobs in flight
     - Jobs admitted before the change use the old slot to their end, and
       jobs admitted after use the new one. A job's index reads before and
       after the change all use its captured slot.
   * - Abort against a fetch shared with another queue
     - The fetch completes and the other queues' bags get the row. The
       aborted queue's framed bags get ABORTED error records.
   * - Abort against SLVERR on a shared row
     - Bags of other queues that need the row get ROW_READ error records,
       and the aborted queue's bags get ABORTED records.
   * - FENCE
     - A FENCE job is admitted only after every earlier job of its queue
       has its completion record written. Other queues are not held.
   * - Stream packets
     - Bag order within a job; packets of different jobs interleave at
       packet boundaries in any order.
   * - Result, error and completion writes
     - A job's completion record is written only after all of the job's
       result and error record writes have their B responses.

Errors
------

.. list-table:: Errors
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - SLVERR or DECERR on a row read
     - Every bag waiting for the row ends with one ROW_READ record, even if
       it holds the row twice. In STRICT order the bag's first failure in
       index order is reported. In RELAXED order any of the bag's failed
       rows may be reported. Other bags are unaffected.
   * - Error on an index, weight or offset read
     - The bags that needed the data end with INDEX_READ records. A bag
       whose offset read failed issues no row. Otherwise the bag's rows
       before the first index whose index or weight beat failed are looked
       up, and the bag then ends. The record carries the first error
       response seen.
   * - Error on a descriptor read
     - The queue enters ERROR with cause 1, IRQ_STATUS bit 16 is set, and
       SQ_HEAD stays at the descriptor. Jobs already admitted complete.
   * - Error on a completion record write
     - The queue enters ERROR with cause 2 and IRQ_STATUS bit 16 is set.
       CQ_TAIL still moves past the record, but the queue's completion bit
       is not set for it.
   * - Error on a result write
     - The bag gets a WRITE error record instead of its result.
   * - Error on an error record write
     - The job completes with status ERRORS (ABORTED after an abort) as if
       the record had been written. The queue's state does not change, and
       the failure sets no interrupt bit.
   * - Out-of-bounds index
     - As the oob mode says.
   * - Malformed bag or descriptor
     - A MALFORMED error record, or a REJECTED completion record.

Queue states
------------

.. list-table:: Queue states
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - 0 IDLE
     - After reset. Nothing is admitted or framed.
   * - 1 RUNNING
     - Descriptors are admitted and bags are framed.
   * - 2 PAUSED
     - No admission and no new bag is started in a lane. Bags already
       started finish, after which Q_STATUS.quiet is set. Bags that were
       staged but not started are given back, so a paused queue holds no
       staging room, and are staged again after RESUME or DRAIN in job order
       and bag order. Their offsets and first index blocks may then be read
       a second time.
   * - 3 DRAINING
     - No admission. Admitted jobs run to completion, then the queue is
       IDLE.
   * - 4 ERROR
     - No admission. Admitted jobs run to completion, and their bags are
       still started.
   * - 5 ABORTING
     - No admission and no framing. The queue's admitted jobs are being
       stopped (see Abort).
   * - 6 ABORTED
     - Every resource of the queue has been freed. Nothing is admitted or
       framed until RESUME.

.. list-table:: Queue commands
   :header-rows: 1
   :widths: 14 30 56

   * - Command
     - Allowed in
     - Result
   * - RESUME
     - IDLE, PAUSED, DRAINING, ERROR, ABORTED
     - RUNNING, and the error cause clears
   * - PAUSE
     - RUNNING
     - PAUSED
   * - DRAIN
     - RUNNING, PAUSED
     - DRAINING, then IDLE when both job slots are free
   * - ABORT
     - RUNNING, PAUSED, DRAINING, ERROR
     - ABORTING, then ABORTED

Abort
~~~~~

An ABORT command stops the queue's admission and framing in the cycle it is
taken, and the queue shows ABORTING. Bags of the queue then end as follows.

.. list-table:: Bags at an abort
   :header-rows: 1
   :widths: 50 50

   * - Bag
     - Outcome
   * - Framed and not finished
     - ABORTED error record, or the record of an error that the bag met
       before the abort
   * - Finished, result not started to leave
     - ABORTED error record and no result
   * - Finished, result write or stream packet started
     - The result is written, or the packet is sent whole
   * - Not framed
     - No record

A result has started to leave once the engine has begun to read it out for
its write or its packet. A started stream packet is moved whole into the
engine's stream buffer (see Stream port), so it never holds the abort while
the sink is stalled.

Each admitted job of the queue that has not ended when the abort is taken
gets a completion record with status ABORTED once the abort is done, and a
job that had already ended keeps its own status. The bags field of an
ABORTED record counts the bags that ended with a result or an error record,
ABORTED records included, and its errored field counts the error records, so
bags minus errored is the number of results the job delivered. Bags that were
never framed are in neither count. An UPDATE job
counts its indices as given under Update. The job's slot reference is
dropped when the record has its write response, as for any job.

Fetches that the queue shares with other queues complete for them, and their
bags get the row, or ROW_READ records when the read fails. The queue's late
read data is discarded: rows, descriptors, offsets, indices, weights and
gradients alike.

The abort is done when the queue holds no tracker entry of its own, no read
of any kind in flight, no staged bag, no lane, no update slot and no write
without its response, and its ABORTED completion records have been written,
so both job slots are free and CQ_TAIL has caught up with SQ_HEAD. An entry
that another queue shares is not the queue's own, and the queue's waiters in
it are dropped when it lands. A bag lane that waits only for its waiters in
other queues' entries to be dropped, and an update slot that has given its
index its record and waits only for a row of the aborted job to pass, hold
nothing of the queue and do not count, although neither is used again before
that wait ends. The state then becomes ABORTED and IRQ_STATUS
bit 19 is set. This takes at most 1,000 cycles from the write response of the
Q_CMD write, with the other queues at full traffic and with the stream sink
stalled. Aborts of several queues, up to all 16 written back to back, run
together, and each queue meets the bound counted from its own Q_CMD write.

Descriptors not yet admitted stay in the ring. RESUME from ABORTED continues
from SQ_HEAD, and the jobs admitted then run like any other. A reset during an
abort ends it like any other traffic, and the queue is IDLE after the reset.

Firmware calls
--------------

Each call is a sequence of register and memory operations. ``W(a, v)`` writes
register ``a`` and ``R(a)`` reads it.

.. list-table:: Firmware calls
   :header-rows: 1
   :widths: 26 74

   * - Call
     - Sequence
   * - ``lg_table_define(t, gen, base, rows, dim, fmt, stride, cache)``
     - W(TBL_BASE_LO/HI, base), W(TBL_ROWS_LO/HI, rows), W(TBL_DIM, dim),
       W(TBL_FMT, fmt | cache << 8), W(TBL_STRIDE, stride), W(TBL_GEN, gen),
       W(TBL_CMD, 1 << 8 | t), then R(TBL_CMD_STAT) until PENDING is clear.
       The result is OK, BUSY or INVALID.
   * - ``lg_table_activate(t, gen)``
     - W(TBL_GEN, gen), W(TBL_CMD, 2 << 8 | t), R(TBL_CMD_STAT) until
       PENDING is clear. The result is OK or NOT_DEFINED.
   * - ``lg_invalidate(t, first, count)``
     - W(INV_FIRST, first), W(INV_COUNT_LO/HI, count), W(TBL_CMD,
       3 << 8 | t), R(TBL_CMD_STAT) until PENDING is clear.
   * - ``lg_submit(q, ...)``
     - Write the 128-byte descriptor at ``SQ_BASE + (tail mod size) * 128``
       with its arrays in memory, then W(SQ_TAIL, tail + 1). The call waits
       for a free ring entry first (R(SQ_HEAD)).
   * - ``lg_queue_pause(q)``, ``lg_queue_resume(q)``
     - W(Q_CMD, 2) or W(Q_CMD, 1). Pause is complete when Q_STATUS.quiet is
       set.
   * - ``lg_queue_abort(q)``
     - W(Q_CMD, 4), then R(Q_STATUS) until the state is ABORTED.
   * - ``lg_set_weight(q, w)``
     - W(Q_WEIGHT, w) with ``w`` from 1 to 15.

In IDLE, ERROR and ABORTED a queue holds no prefetched descriptor, so the
ring may be rewritten there, and RESUME reads the descriptor at SQ_HEAD
again.

A completion is consumed by reading the record at
``CQ_BASE + (CQ_HEAD mod size) * 32`` while ``CQ_HEAD != CQ_TAIL`` and then
writing CQ_HEAD + 1. A queue is started once with its ring registers and
W(Q_CMD, 1).

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low every
VALID and READY output of every port is low, so no port accepts or offers a
transfer, and ``irq`` is low. Reset returns every register to its reset
value, every queue to IDLE with zero ring indices, and every table to no slot
defined, and it abandons every transfer in flight, so the memory, the host and
the stream sink must be reset with the engine. Memory contents are not
touched.

In the first cycle after ``rst_n`` rises the AXI4-Lite port accepts accesses
and answers them by the register map. The engine rebuilds its free lists
after reset and then sets STATUS.INIT_DONE, within 600 cycles. Doorbells
written before INIT_DONE are kept, and their jobs are admitted after it.

Performance
-----------

The engine runs at 400 MHz on ASAP7. With the memory at a fixed 200-cycle read
latency the targets are: BF16 rows of dimension 128, uniform random indices
over one million rows, 32 indices per bag, STRICT, cache off, at least 85 % of
the two read ports' beat capacity; INT8 row-wise rows of dimension 256 at
least 90 % of the 64-lane reduction capacity; a table activation under that
load stalls no queue for more than 64 cycles; an abort frees its queue's
resources within 1,000 cycles.

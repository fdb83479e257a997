Verification plan
=================

The engine is verified at three levels. Unit testbenches cover the units
whose internal rules are hard to reach from the ports. The top-level
testbench runs whole jobs against behavioral models of memory, host and
stream sink, and a Python reference model written from the interface
specification gives every expected result. Bound SystemVerilog checkers
watch every handshake and the stated invariants in all of these runs.

Every test is self-checking. Expected values come from the specification,
from the reference model or from an independent implementation (softfloatpy
and ml_dtypes for the arithmetic), never from the design. A test that fails
stays in the suite and is listed in ``dv/known_failures.txt`` (unit level) or
``dv/tests/known_failures.txt`` (top level) with its reason. A top-level line
also names the one check that it excuses (Top-level tests).

Unit tests
----------

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - What is checked
   * - FP32 units, lg_convert
     - Adder, multiplier, max, the narrow-format converters, BF16 rounding,
       the iterative reciprocal, divide and square root against softfloatpy
       and ml_dtypes: directed corners (subnormals, ties, overflow,
       infinities, NaNs, signed zeros) and about 100,000 random vectors per
       unit in ``make test``, about a million in ``make test-long``. Every
       bf16, fp16 and e4m3 code. FP32 to FP16 rounding at the normal,
       subnormal and overflow edges. lg_convert on all six formats with random
       back-pressure, reset in mid-traffic.
   * - lg_regs, lg_reconf
     - Every register's reset value and access type, every SLVERR case,
       queue command legality in every state, every table command and
       result, activation between two admissions in adjacent cycles,
       retirement, aborts and the hazard table, AXI4-Lite with random
       back-pressure on all five channels, an access in the first cycle
       after reset, reset in mid-traffic.
   * - lg_queue
     - WRR shares against the weights, ring wrap, FENCE, every reject cause,
       pause, resume and drain, a full completion ring, descriptor read and
       completion write errors, 48 REJECTED records on four queues while the
       write responses are held back (more than lg_queue keeps waiting for a
       response), generation capture while the live slot flips, reset in
       mid-traffic. Aborts of three queues in consecutive cycles and a fourth
       while they run, each done on its own, and an UPDATE job held on offer
       through its queue's abort until lg_update takes it (``lg_ujob_chk``
       bound as at the top level).
   * - lg_index
     - Empty, all-pad and pad-tailed bags, 65,535- and 65,536-index bags,
       I32 and I64, negative indices, CLAMP at both ends, OOB ERROR in
       mid-bag with later bags on the same lane, read errors, staging depth,
       the window limit, lookup rate, an abort while one lane streams a
       4,000-index bag with fast index reads. Aborts of two queues in one
       cycle, a third in the next and a fourth while the first ones still
       have staged reads out. Lanes aborted with waiters held in their bank,
       which are framed again at once in the other bank and not a third time
       while the held bank still has waiters. ``lk_bank`` and ``frm_bank``
       against the testbench's own bank of each lane.
   * - lg_track
     - Random lookups with heavy merging, full buckets, back-to-back lookups
       in one bucket, landing in the same and adjacent cycles as a merge, 512
       small rows in flight, hazards, orphans, and each counterexample of
       the tracker models. Exactly-once delivery and pool return. The
       ``orphan_merge_*`` tests put a lookup of a running queue in T2 in the
       cycle that an abort makes an entry of the same row an orphan (at its
       allocation, by a mark, while it waits for a write, beside an
       invalidation), and fail if a waiter of a running queue is given a row
       that was never read or if the alignment was never hit.
   * - lg_cache
     - Hits and misses over a skewed row distribution, two misses to one set
       in flight, all four ways fill-pending, rows of one to eight beats at
       every landing offset and a nine-beat row, 40 hits of one row followed
       by four misses in its set (R2-4), range invalidations and a
       define-style invalidation with lookups and fills in flight, fills that
       land around the start of a sweep, update invalidations, SLVERR on a
       fill, orphaned hit copies, pass-through rate, hits with the copy
       output stalled (one record read out and a backlog's worth queued, the
       rest fetched without a fill), 600 lookups of cached eight-beat rows at
       one per cycle with the copy rate measured (at least 1.8 beats per
       cycle), and rows looked up again while their fill is pending. Fill
       beats that find their bank write queue full are counted. At the end
       of every test no two valid ways of a set may hold the same row.
       Copied beats are checked against a versioned row memory.
   * - lg_fetch
     - Address and split corners, ID and node reuse under reordering and
       back-pressure, the 512-beat cap, stream reads mixed with rows, pool
       return. In ``orphan``, entries become orphans in groups while their
       bursts are queued behind a slow AR channel. Every entry must end with
       its landed and dropped beats adding up to its total, the beats still
       expected being exactly the dropped ones, and the row beats read must
       equal the beats landed. In ``stream_reserve`` one port is filled
       with 5,000-cycle row bursts up to its row budget (64 bursts of eight
       beats, then 224 of one beat), and each of 32 stream reads on that
       port must have its AR taken within 16 cycles of its request.
   * - lg_assemble
     - STRICT and RELAXED delivery against a model of the row bytes, errors
       ending bags, lanes passed over, sustained landing and delivery rates.
       Update waiters of FP32, BF16 and FP16 rows of several spans, merged
       with lane waiters or alone, delivered between lane rows, and failed
       rows that give one ROW_READ end (test ``update``). Lanes that end
       early are framed again on their other bank while rows of the bank
       they left still wait about 1,200 cycles, and those waiters are
       dropped with their ``dd`` (test ``banks``). Queues aborted together,
       in consecutive cycles and while others drain must clear
       ``assemble_q_busy`` within 400 cycles (test ``aborts``). Lookups
       merged into landed entries reach the walk one to four cycles after
       their slot opens in every random test. In ``early_end``,
       ``early_end_relaxed`` and ``early_end_abort`` half the bags are
       ended by lg_index with an out-of-range or index-read error while
       their rows are open, ready or in delivery, with walks before, in and
       after the cycle the early end is picked, an abort of the queue in
       that cycle (``early_end_abort``), and the lane framed again at once
       while its old bank still has waiters. A STRICT end must report the
       first failure in index order after every earlier row, and each test
       fails if a corner it counts is never reached. The tests never
       reached a failed walk of a lane in the cycle its early end is picked,
       nor an abort in the cycle before that pick, and the testbench frames
       a lane as soon as its bank bit is idle, without waiting for lg_reduce
       to take the record.
   * - lg_update_data
     - SGD and row-wise Adagrad on FP32, BF16 and FP16 rows of dimension 4,
       36, 128 and 1,024 against the reference model's arithmetic, unaligned
       gradients and rows (65-beat rows), gradient beats out of order, NaN,
       infinity, subnormal and signed-zero values, eight slots interleaved,
       cv_end and gather transfers on the convert path, write back-pressure,
       cancels during the gradient and mid-row with chunks still arriving,
       and slots started again after a cancel. A bound checker holds the
       port rules (one step per start, row done only after the step, the
       strobe on row bytes only).
   * - lg_update
     - The whole unit, with the testbench playing lg_queue, lg_fetch,
       lg_track, lg_assemble with lg_convert, lg_cache, lg_reconf and
       lg_output at their ports (``dv/unit/update_ctl``). Batches of UPDATE
       jobs on FP32 and BF16 tables come from the reference model, which
       gives the final rows and state words, the error records and the
       processed and errored counts of each job. The batches cover eight
       lookups in flight on distinct rows, one row at positions 6, 7, 8 and
       13 of an Adagrad job with other slots busy, I64 indices, pads, skipped
       indices, rows that cross 4 KB, watermarks held up to 400 cycles,
       OOB records, gradient, state and row read errors, write errors, and
       aborts with lookups in flight and with a row write started. At the
       ports the testbench checks lookup order per row, that no write
       starts before its take and watermark, that both write responses and
       the invalidation come before the release, that a cancelled slot
       writes nothing, that an aborted index is applied whole or not at
       all, and that ``update_q_busy`` stays set while any read, lookup,
       hazard, write or record of the queue is outstanding. Stream reads
       return out of order and interleaved, and every handshake sees random
       back-pressure. This testbench does not reset the unit in mid-traffic,
       use FP16 tables or fail index reads.
   * - lg_reduce
     - Interleaved lanes, back-to-back rows, FP32 half groups at full rate,
       MAX over NaN and signed zeros, empty bags in every mode, MEAN of one
       and of 65,535 rows. Two queues aborted in one cycle and a third in
       the next, with their chunks still in the pipeline, then a fourth
       after their lanes took new bags (scenario ``abort_together``).
   * - lg_output
     - Unaligned strides with WSTRB, 4 KB splits, BF16 and FP32, stream
       back-pressure and bag order, write errors, completion records. A bag
       framed in the first cycle after a reset whose lane is done at once
       must still wait for its own address from the address pipeline. Two
       stream queues aborted in one cycle and a third in the next, all with
       finished bags held by a stalled sink, must give ABORTED records and
       be free within 300 cycles (scenario ``abort_together``).

Each rule of the abort bound (architecture, The abort bound) has a unit
test that failed on the RTL before the rule, except where noted:

* lg_output: ``sub_bursts`` (sub-bursts of at most 16 beats, a failing
  middle sub-burst merged into its burst's response, records between
  sub-bursts) and ``abort_hold`` (the queue free within 120 cycles of its
  abort, 85 measured), with ``lg_output_write_chk`` bound in the unit and
  top-level testbenches.
* lg_fetch: ``cap`` (256 row beats and 128 stream beats per port, counted at
  the AR channel), ``abort_first`` (abort reads taken within 2 cycles at the
  running queues' share, ahead of every other read) and ``orphan_stages``
  (orphans in the address stages and split register dropped within 7
  cycles behind 4 KB rows waiting for room).
* lg_cache: ``orphan_queue`` (orphans in the miss and bypass FIFOs dropped
  within 24 cycles while lg_fetch is stalled, and their lines left invalid).
  It needs ports that the earlier RTL lacks, so it was shown to fail with
  M52 instead.
* lg_assemble: ``abort_young`` (a young aborted lane behind seven lanes of
  4 KB rows and update rows, cleared within 22 cycles against 437 to 678
  before).
* lg_index: ``abort_lookup_stall`` and ``abort_bank_wait`` (a queue free
  within 15 cycles while the tracker takes no lookup or the return bank is
  held).
* lg_queue: ``abort_records_first``, ``abort_reject_first`` and
  ``abort_descriptor_read`` (at most 2 other records ahead of an aborting
  queue's records against 30 before, and no descriptor read taken after a
  queue stops).
* lg_update: the update_ctl test checks that a slot reused after an abort
  never takes the old row, and the update test that ``uslot_ready`` is set
  only once a slot's chunks are taken at once.

Reference model
---------------

``dv/ref/lg_ref.py`` gives every expected result at the top level, and its
own pytest (``python3 -m pytest -q dv/ref``) checks it against hand-worked
values and against numpy and softfloatpy. The order of the Adagrad sum of
squares is checked there in two ways. A crafted dimension-128 gradient sums
to 2^24 + 2 in the specified order (four interleaved partial sums per lane,
folded in pairs) and to 2^24 with one running sum per lane. Random gradients
of dimension 4 to 1,024 are also summed in numpy in the specified order and
compared bit for bit. When only one lane holds nonzero elements, the other
lanes add zeros, so any other order of that lane's sums shows in the result.

Top-level tests
---------------

The top-level list is ``dv/tests/tests.txt``. Each test is a case written by
``dv/tests/lg_case.py`` on a fixed seed: tables, memory contents (rows are a
function of their address, so a million-row table needs no storage), jobs,
firmware calls and injected faults. The reference model computes the expected
memory writes, stream packets and records, the SystemVerilog testbench runs
the case, and ``dv/tests/check.py`` compares. STRICT results must match bit
for bit. RELAXED results must lie within ``(n-1) * 2^-24 * sum |x|`` of the
exact sum.

A line of ``dv/tests/known_failures.txt`` holds the test, the failure message
of the one check that it excuses as ``check.py`` prints it, and the reason,
separated by ``" | "``. A ``*`` in the message stands for one number (a
cycle, a tag or a figure), and the rest must match exactly. For example::

    measure_int8_cached | cached_minus_uncached_percent = * misses the target >= 0.0 | ...

``run_tests.py`` reports such a test as KNOWN, which does not fail the run,
only when the simulation ran its script to the end and exited cleanly (no
watchdog, ``%Error``, testbench error or time-out) and every failure that
``check.py`` counted matches the message. Any other outcome is FAIL, so a
miss of the 90 % target of ``measure_int8_cached`` still fails. A testbench
error cannot be waived. A listed test that passes is reported as PASS with a
note that its line can go. Where the excused check cannot be reached at all,
it runs as a test of its own on the same seed and stimulus, and the rest of
the case must pass without it (the ``_order`` cases below).

The quick set runs in CI on the default build. The reduced builds (no cache,
no update, minimal) run the reduced set, which holds the tests whose outcome
or path depends on LG_HAS_CACHE or LG_HAS_UPDATE, and a smoke set that runs
in every build: register access, start-up, one gather, every row format,
merging, reset in mid-traffic, ``abort_shared_row_slverr`` and one random
mix. The other quick tests exercise only units that are the same in every
build, so we run them once. The full set adds longer random mixes,
``iface_ring_index_wrap``, fair runs of 14 abort cases (see "Fair runs")
and the measurements.

The builds column of ``dv/tests/tests.txt`` keeps each reduced build to what
differs for it. A test that needs an option runs only where the option is
built, because its case and the reference model expect the option at work.
A test whose path changes without an option runs in the default build and in
the one reduced build that leaves that option out. The minimal build has no
path that the other two lack, so it runs the smoke set and the CAPS and table
tests, and ``lane_reuse_abort`` on a seed of its own, so that lanes framed
again after aborts are also tried where neither option is built.

.. list-table:: Top-level tests per build
   :header-rows: 1
   :widths: 30 14 14 14 14

   * - Tests
     - default
     - no cache
     - no update
     - minimal
   * - Smoke set, ``caps_and_update_rejects``, table define and activate
     - yes
     - yes
     - yes
     - yes
   * - Every UPDATE test, ``abort_hazard_chain``
     - yes
     - yes
     - no
     - no
   * - ``cache_gather_after_update``
     - yes
     - no
     - no
     - no
   * - Other cache cases
     - yes
     - no
     - yes
     - no
   * - Other abort cases
     - yes
     - yes
     - no
     - no
   * - Pause cases and the other quick tests
     - yes
     - no
     - no
     - no
   * - ``lane_reuse_abort``
     - yes
     - no
     - no
     - yes

The abort cases run in the no-cache build because every lookup of the
default build passes through lg_cache, even for a table with cache enable
clear, and without the cache the tracker's requests go straight to lg_fetch.
An orphan's queued fetch therefore waits in a different place at the abort.
A gather abort without the update unit differs only in that the unit's busy
bits are absent, and ``abort_shared_row_slverr`` in the smoke set shows that
the abort still finishes there (``cache_abort_hit_copies`` does the same in
the no-update build). Pausing involves lg_queue and lg_index alone, so the
pause cases run in the default build only.

Every testbench, unit and top level, is built with Verilator's
``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` on the test's own seed, so every register without
a reset starts from a random value and a test that depends on an initial
value fails on some seed. Verilator keeps 2-state variables (``bit``, ``int``)
at zero, as the language defines, so only 4-state state is randomized.

The unit testbenches are built with ``-Wall`` and without ``-Wno-fatal``, so
a Verilator warning in the testbench or in the RTL stops the build. Each
unit keeps its waivers beside its testbench (``tb_waivers.vlt``, or
``lint_waivers.vlt`` for lg_regs, lg_queue and lg_index), each with its
reason. No unit waiver names an RTL file, so the RTL is waived only by the
engine's own files in ``syn/``.

Features and tests
~~~~~~~~~~~~~~~~~~

Before a release we go through the interface specification and the
requirements rule by rule and name, for every rule that can be seen at the
ports, the top-level cases that exercise it and check the outcome. The table
below is that list. A case is named only where we read it and found that it
both drives the rule and checks what the rule says, either in its own
expectations or through ``dv/tests/check.py`` and the bound port checkers
(``lg_axi_rd_chk``, ``lg_axi_wr_chk``, ``lg_axil_chk``, ``lg_axis_chk``),
which run in every top-level test. The ``spec_`` cases in
``dv/tests/cases/spec.py`` were written for the rules that had no such case.
Their expected values come from the reference model or from the text of the
specification.

.. list-table:: Ports
   :header-rows: 1
   :widths: 36 64

   * - Rule
     - Cases
   * - Read bursts: INCR, ARSIZE 6, at most 64 beats, 64-byte aligned, no
       4 KB crossing, ARCACHE and ARPROT, port chosen by the XOR of address
       bits 63 to 12, at most 256 bursts outstanding per port
     - Every test (``lg_axi_rd_chk``), with rows across 4 KB on both ports
       in ``row_straddles_beat_and_page``, ``update_same_row_twice_gather_in_flight``
       and ``spec_partial_row_error``
   * - Bursts of different IDs reordered and interleaved, RREADY free
     - Every test (the memory model reorders across IDs by default),
       ``relaxed_order``, ``relaxed_error_bound``
   * - An error on any beat fails the whole burst
     - ``row_read_errors`` (whole rows), ``spec_partial_row_error`` (the last
       beat of a four-beat row, and the last beat of a row's second burst on
       the other port)
   * - Write bursts: INCR, AWSIZE 6, at most 64 beats, aligned, no 4 KB
       crossing, AWCACHE and AWPROT, WLAST
     - Every test (``lg_axi_wr_chk``)
   * - Write IDs: 2 for completion records, 3 for UPDATE rows and state, 1
       for UPDATE error records
     - Every test (``check.py`` fails a beat into a completion ring with
       any other AWID than 2 and checks the IDs of UPDATE writes),
       ``iface_write_ids``
   * - Write IDs: 0 for bag results, 1 for GATHER error records
     - Every test (``check.py`` checks the AWID of every byte of a GATHER
       result and error record), ``iface_write_ids`` (results, OOB,
       ROW_READ and WRITE records and stream packets in one run)
   * - Stream packets: TDATA packing, TKEEP, TLAST, TUSER fields, bag order
       within a job, no packet for a bag in error, a stalled sink
     - ``output_formats``, ``empty_and_pad_tails``, ``stalled_stream_sink``,
       ``oob_modes_every_pool``, ``malformed_bags``, ``spec_fence_and_small_rings``
       (tags with bit 31 set)
   * - Every output low in reset, the register port taking an access in the
       first cycle after reset
     - Every test (the four port checkers), ``init_within_600_cycles``,
       ``abort_reset_mid_abort``, ``iface_axil_prot_first_write`` (a write,
       three times with a read, in the first cycle after each of five
       resets)

.. list-table:: Registers
   :header-rows: 1
   :widths: 36 64

   * - Rule
     - Cases
   * - ID and CAPS
     - ``register_access``, ``caps_and_update_rejects`` (every build)
   * - STATUS.INIT_DONE within 600 cycles, doorbells before it kept
     - ``init_within_600_cycles``, ``doorbell_before_init``
   * - STATUS.IDLE clear while a job is admitted and set after
     - ``spec_interrupts_and_counts``, and the end of every test
   * - IRQ_STATUS bits: completion per queue, ERROR, table command, retire,
       abort. IRQ_ENABLE masks the irq output
     - ``register_access`` (bits 0 and 17), ``descriptor_read_error`` and
       ``completion_write_error`` (bit 16), every abort (bit 19, in
       ``check.py``), ``spec_interrupts_and_counts`` (bits 5 and 18, a set
       bit that is not enabled, the first activation that retires nothing)
   * - RETIRED_LO and RETIRED_HI, W1C
     - ``define_busy_then_retire``, ``activate_under_load``,
       ``abort_during_activation`` (LO), ``spec_interrupts_and_counts`` (HI)
   * - TBL_SEL, TBL_INFO, TBL_REFCNT and TBL_GENS
     - ``register_access`` (after an activation), the abort cases (counts
       back to zero), ``spec_interrupts_and_counts`` (two jobs on a slot, the
       retiring flag, both generations)
   * - Every read-write field reads back, SQ_BASE_LO and CQ_BASE_LO low bits
       read as zero
     - ``register_access`` (some), ``spec_register_fields`` (all)
   * - Reset value of every register, also after traffic, with Q_STATUS
       bit 4 masked
     - ``spec_register_fields``
   * - SLVERR cases: unmapped or misaligned address, partial WSTRB, a
       read-only register, Q_WEIGHT of zero
     - ``register_access``, ``spec_register_fields`` (every read-only
       register)
   * - Ring registers locked unless the queue is IDLE, ERROR or ABORTED with
       both job slots free
     - ``register_access`` (RUNNING), ``spec_queue_commands`` (PAUSED,
       ERROR with a slot busy, and accepted in IDLE, ERROR and ABORTED)
   * - A write of TBL_CMD while a command is pending answers SLVERR
     - ``iface_tbl_cmd_while_pending`` (judged by IRQ_STATUS bit 17, see
       Interface rule cases)
   * - TBL_CMD with command 0, write-only registers read as zero
     - ``register_access``
   * - AWPROT and ARPROT ignored
     - ``iface_axil_prot_first_write`` (all eight values of each)
   * - A size write clears both indices of its ring, ring wrap
     - ``drain_paused_then_new_ring``, ``completion_ring_full``,
       ``spec_register_fields``, ``spec_fence_and_small_rings`` (rings of one
       entry)
   * - Free-running 16-bit ring indices past 65,535
     - ``iface_ring_index_wrap`` (full set only)

.. list-table:: Tables
   :header-rows: 1
   :widths: 36 64

   * - Rule
     - Cases
   * - Descriptor rules: dimension, row count up to 2^32, format, stride,
       base and stride alignment per format
     - ``table_define_checks``, ``spec_table_rules`` (alignment by format,
       2^32 + 1 rows, FP8 rows at odd addresses, dimension 1,024)
   * - Row layouts of the six formats
     - ``row_formats``, ``formats_every_pool``, ``spec_table_rules``
   * - DEFINE: INVALID, BUSY, the live slot untouched, cached lines dropped
     - ``table_define_checks``, ``define_busy_then_retire``,
       ``activate_between_index_reads``, ``cache_define_cached_slot``
   * - ACTIVATE: NOT_DEFINED, jobs keep the slot they captured, retirement
       when the count reaches zero or at once, a retired slot made live again
     - ``table_define_checks``, ``activate_between_index_reads``,
       ``activate_under_load``, ``define_busy_then_retire``,
       ``abort_during_activation``, ``spec_interrupts_and_counts``
   * - A DEFINE that finds an unreported retirement reports it first
     - ``iface_define_reports_retirement``, as far as its tries reach. No
       sequence of port accesses can be sure to land between a count
       reaching zero and the report of its retirement
   * - INVALIDATE of a range, past the last row, of a table with no slot,
       with a count of zero, in a build without the cache
     - ``cache_invalidate_in_flight``, ``invalidate_edge_ranges``,
       ``cache_each_outcome``, ``cache_fill_lands_in_sweep``,
       ``spec_interrupts_and_counts``, ``spec_invalidate_both_slots`` (lines
       of the slot that is not live, seen again after it is made live),
       ``iface_tbl_cmd_while_pending`` (a count of zero still pending after
       the write response)
   * - The cache never changes a result
     - Every cache case
   * - Rows never cached: cache enable clear, more than eight beats, a
       failed read
     - ``spec_rows_never_cached`` (each row is read again on a second pass)

.. list-table:: Jobs
   :header-rows: 1
   :widths: 36 64

   * - Rule
     - Cases
   * - Descriptor flags and modes, job tag, pad, result stride
     - ``index_widths``, ``relaxed_order``, ``output_formats``,
       ``pad_and_oob``, ``fence_waits_for_completion``, every pool case
   * - Reserved descriptor bytes ignored
     - ``spec_ring_rewrite``
   * - Jobs with no bags or no indices, and offsets that do not start at
       zero
     - ``spec_empty_and_offset_jobs``
   * - Admission: two job slots, a free completion entry, INIT_DONE
     - ``completion_ring_full``, ``doorbell_before_init``,
       ``spec_interrupts_and_counts``
   * - FENCE waits for its own queue and holds no other
     - ``fence_waits_for_completion``, ``spec_fence_and_small_rings``
   * - Reject causes and their precedence
     - ``rejected_jobs``, ``caps_and_update_rejects``, ``spec_reject_rules``
       (result base, 64-bit index and offsets bases, state base, FP8 and
       INT4 UPDATE, FIELD over ALIGN, ALIGN over TABLE, NO_UPDATE over
       TABLE)
   * - Weighted round robin
     - ``wrr_sixteen_queues``, ``wrr_weights_order``
   * - Completion record fields, written after the job's B responses
     - Every test (``check.py``)
   * - Error record fields and the six causes
     - ``pad_and_oob``, ``malformed_bags``, ``row_read_errors``,
       ``index_read_errors``, ``result_write_error``, the abort cases
   * - Error positions counted over every index (OOB) or over counted rows
       (ROW_READ)
     - ``oob_error_mid_bag``, ``row_read_errors``, ``spec_bounds_positions``
       (pad and skipped indices ahead of the failure)

.. list-table:: Gather and update
   :header-rows: 1
   :widths: 36 64

   * - Rule
     - Cases
   * - Pad, OOB ERROR, SKIP and CLAMP, sign extension against the pad
     - ``pad_and_oob``, ``index_widths``, ``oob_modes_every_pool``,
       ``spec_bounds_positions`` (a pad that is positive in 64 bits)
   * - SUM, MEAN, WSUM, MAX, empty bags, NaN, signed zeros, subnormals,
       BF16 output rounding
     - ``pool_modes``, ``formats_every_pool``, ``max_nan_and_zeros``,
       ``empty_and_pad_tails``, ``spec_arithmetic_corners`` (WSUM weights of
       NaN, infinity, signed zero and subnormal, sums that stay subnormal)
   * - Conversion of the six formats to FP32, NaN inputs made quiet
     - ``row_formats``, ``formats_every_pool``, ``max_nan_and_zeros``,
       ``spec_arithmetic_corners`` (row-wise scales and biases that
       overflow, underflow or are NaN)
   * - RELAXED within its bound, RELAXED MAX equal to STRICT
     - ``relaxed_order``, ``relaxed_error_bound``, ``merge_across_queues``
   * - A bag of 65,535 indices computes, one of 65,536 is MALFORMED
     - ``spec_bag_limit`` (full set), ``malformed_bags``
   * - SGD and row-wise Adagrad on FP32, BF16 and FP16, rounding back to the
       row format
     - ``update_sgd_repeated_rows``, ``update_adagrad_formats``,
       ``spec_update_specials`` (NaN, infinity, FP16 overflow, subnormals,
       Adagrad at dimensions 4 and 200)
   * - UPDATE pad and OOB rules, error records, repeated rows
     - ``update_oob_modes``, ``update_read_and_write_errors``,
       ``update_repeated_row_order``

.. list-table:: Queues, ordering and limits
   :header-rows: 1
   :widths: 36 64

   * - Rule
     - Cases
   * - Queue commands in each state
     - ``register_access``, ``spec_queue_commands`` (every command in each
       of the seven states, with slow row reads holding the queue in
       DRAINING and ABORTING), ``abort_draining_and_error``
   * - PAUSE, RESUME, DRAIN, staged bags given back
     - ``pause_resume_drain``, ``pause_two_deep_backlogs``,
       ``drain_paused_then_new_ring``
   * - The ring may be rewritten in IDLE, ERROR and ABORTED, and RESUME
       reads the descriptor at SQ_HEAD again
     - ``descriptor_read_error`` (ERROR), ``spec_ring_rewrite`` (IDLE and
       ABORTED)
   * - Abort outcomes, shared fetches, the 1,000-cycle bound, aborts of up
       to 16 queues, reset during an abort, RESUME from SQ_HEAD
     - The abort cases
   * - Where requests meet (merging, gather against UPDATE, INVALIDATE and
       DEFINE against lookups, ACTIVATE against admission)
     - ``merge_across_queues``, the UPDATE cases, the cache cases,
       ``activate_between_index_reads``
   * - Errors: descriptor read, completion write, result write, index and
       row reads
     - ``descriptor_read_error``, ``completion_write_error``,
       ``result_write_error``, ``index_read_errors``, ``row_read_errors``
   * - Reset in mid-traffic, queues IDLE and tables undefined after it
     - ``reset_mid_traffic``, ``abort_reset_mid_abort``,
       ``spec_register_fields``
   * - Performance targets
     - The ``measure_`` cases of the full set

Every ``spec_`` case of the quick set passed on the default build when run
with ``dv/tests/run_tests.py quick --only``, and the cases of the reduced set
passed on the no-cache, no-update and minimal builds as far as the builds
column allows. ``spec_bag_limit`` passed in the full set on the default
build. It is kept out of the quick set, because the one lane that frames its
bag reads all 65,535 indices. A first version in which every index was a counted row did not
finish within the 3,000 seconds that ``run_tests.py --timeout`` gave it on a
loaded machine, so fifteen of every sixteen indices are now the pad.

UPDATE tests
~~~~~~~~~~~~

Every UPDATE test runs in the default and no-cache builds. The no-update and
minimal builds reject UPDATE with NO_UPDATE, which ``caps_and_update_rejects``
checks in every build. The other UPDATE cases and the reference model expect
the update to be applied, so they do not run in those builds.

The checker works out from the model what each index of a job does (skipped,
applied, or given an error record) and then compares, bit for bit, every error
record with its write ID, the completion record's status and counts, the final
value of every row and state word that was updated, and the value carried by
each row and state write in the order the writes were made. A byte that a
write strobe left out, a row written once too often or a state word written by
SGD fails the test. Bytes outside the rows, state words, error records and
results that the jobs may write must stay untouched.

Where the specification leaves the order open, the checker tries every legal
order and accepts a match. Two jobs that update one row may interleave per
row, unless the second was submitted after the first's completion record was
written. An index of an aborted job is applied, has an ABORTED record, or was
not started and is then left out of the count of ended indices. An index
whose 4 KB page of indices, gradients or state words holds a failing beat may
get that failure's record, because the burst that carries it may hold the
beat, so the error tests fail whole pages. A gather beside an update may see
each row before or after any one update write, so in these tests a bag holds
at most one updated row, and its result is compared with the image after
each write of that row.

.. list-table:: UPDATE tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``update_sgd_repeated_rows``
     - SGD on FP32 rows, one row named three times and another twice, applied
       in index order.
   * - ``update_adagrad_formats``
     - Row-wise Adagrad on FP32, BF16 and FP16 tables, with the state word and
       the rounding back to the row format.
   * - ``update_repeated_row_order``
     - Adagrad with one row at positions 6, 7, 8 and 13 while the other slots
       are busy and reads return out of order, so the released hazard must go
       to the oldest index (DR-13).
   * - ``update_while_gather_in_flight``
     - A row updated twice while 40 single-row bags of it are gathered from
       another queue.
   * - ``update_same_row_twice_gather_in_flight``
     - The required corner case: a gather of a row is in flight, an Adagrad
       job updates it twice in a row, and a second gather looks it up while
       the update holds it. The row crosses a beat and a 4 KB boundary on an
       odd page, so its bursts use both ports, and the table is cacheable.
       A fourth queue gathers 4 KB rows of another table at the same time, so
       landing chunks run short while the update looks its row up. Gathers
       submitted after the job's completion must see both updates (DR-2,
       DR-3).
   * - ``update_straddle_slow_second_burst``
     - The same row shape with a 1,500-cycle latency on the second burst. The
       update is submitted once the gather's second burst is out, so an early
       row write would give the gather a torn row (R2-1).
   * - ``update_two_queues_same_rows``
     - Adagrad jobs of two queues on the same BF16 rows and state words, in
       any order per row, then a third job that must come after both.
   * - ``update_abort_with_gather_waiting``
     - The update's row reads take 500 to 600 cycles. A gather of the row from
       another queue is submitted once the update's row read is out, and the
       update's queue is aborted. Every index is applied or has an ABORTED
       record, the job's record is ABORTED, the gather sees the row before or
       after, and the queue runs another job after RESUME (R2-2).
   * - ``update_read_and_write_errors``
     - SLVERR and DECERR on the index beat, the gradient row, the row read,
       the state read, the row write and the state write, one index each, with
       the right cause and response and the row and state left as the
       specification says. Gathers of the rows whose update failed after
       its row read must not hang on the update's hazard and see the rows
       unchanged (R2-2). An SGD job shows that a failing state word does not
       matter without Adagrad.
   * - ``update_oob_modes``
     - Out-of-bounds and negative indices with oob ERROR, SKIP and CLAMP, the
       pad, and 64-bit indices whose pad compare needs sign extension.
   * - ``update_four_slots_busy``
     - 24 distinct rows at a fixed 200-cycle latency. The testbench counts the
       index positions of the job that have a gradient or row read
       outstanding at one time, and at least four must be seen.
   * - ``update_gather_random_mix``
     - Random GATHER and UPDATE jobs from four queues on FP32, BF16 and FP16
       tables that share rows, in every pool mode, order and output format.

Cache, abort and pause
~~~~~~~~~~~~~~~~~~~~~~

The cache cases run in the builds with the cache (default and no update).
The cache never changes a result, so every expected value comes from the
reference model, and ``cache_skewed_hits`` also runs the same bags on a
twin table with the cache off and compares the bytes. A case that rewrites
memory during the run gives each later job the image it must see. With the
``rd_early`` knob the memory model takes a burst's data at AR, so a fill that
started before a rewrite carries the old row.

.. list-table:: Cache cases
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and check
   * - ``cache_skewed_hits``
     - 80 % of the indices from 64 hot rows of 4,096, on a cache-off table,
       then twice on a cache-on table over the same rows. Results equal the
       model and the cache-off run. Reports the hit figure below.
   * - ``cache_set_conflict_burst``
     - The cache is filled with 512 rows of eight beats, then each bag reads
       one hot row 24 times, eight warm rows and eight cold rows, at a few
       cycles of latency (second review R2-4). The set hash is not known at
       the ports, so 512 distinct cold rows are used: by pigeonhole some set
       of the 128 takes at least four misses while hit copies are queued.
   * - ``cache_invalidate_in_flight``
     - Rows 128 to 383 are cached in part and read by a running job when the
       host rewrites them and invalidates the range. The running job may see
       either version per bag; jobs submitted after the done status must see
       the new rows.
   * - ``cache_define_cached_slot``
     - The rows of slot 1 are cached, generation 2 goes live in slot 0, the
       host rewrites slot 1's rows and generation 3 is defined into slot 1
       over the same base while a slot 0 job runs, then activated and read.
   * - ``cache_gather_after_update``
     - Rows are cached, an UPDATE of some of them completes, and gathers
       must see the updated rows (default build).
   * - ``cache_fill_slverr``
     - The fills of two rows get SLVERR and DECERR, the bags that need them
       get ROW_READ records, and after the error is cleared the rows read
       correctly.
   * - ``cache_abort_hit_copies``
     - A queue is aborted while hit copies and cold fetches are in flight for
       it, and another queue allocates entries right after (DR-6).
   * - ``cache_row_spans``
     - FP32 rows of dimension 124 at byte 48 (nine beats within 512 bytes),
       rows of exactly eight beats and BF16 rows across 4 KB (DR-7).
   * - ``hot_rows_oob_and_abort``
     - Queues 0 and 1 share six hot rows of 64, so most lookups merge into
       entries that have already landed. With oob ERROR, a fifth of the bags
       end early on an out-of-bounds index while their later lookups still
       merge. This runs once on a cache-off table, and once on a cached twin
       while queue 1 is aborted in mid-job, after which both queues run again.
       Results and records come from the model, and the pool checker must
       find every tracker entry and chunk free at the end (R3-2, R3-4).

Every abort is timed at the ports from the start of the Q_CMD write to the
register read that shows ABORTED. The specification counts from the write
response, a few cycles later, and the poll reads without random delays, so
the figure errs high by the write and at most one read. A test fails on any
abort over 1,000 cycles. When ABORTED is read, the testbench also requires
Q_STATUS.quiet and IRQ_STATUS bit 19. For an ABORTED job, the bags with output must
be exactly the first ones, as many as the record counts, and the job must lie
below SQ_HEAD at the abort. Jobs above it must complete normally after
RESUME. The three invariants are then checked as in every test (see
Invariants below), and most abort cases end by polling TBL_REFCNT to zero.

.. list-table:: Abort and pause cases
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and check
   * - ``abort_shared_row_slverr``
     - A row shared by bags of three queues fails while one queue aborts.
   * - ``abort_row_error_three_queues``
     - The same corner case with the failing read answered only after the
       abort, so the other queues' bags get ROW_READ records and the aborted
       queue's bags ABORTED records and nothing else.
   * - ``abort_stalled_stream``
     - Abort of a stream queue with the sink stalled (DR-18).
   * - ``abort_staged_unframed``
     - Another queue holds every lane, so the aborted queue has index blocks
       staged and in flight but no bag framed (R2-3).
   * - ``abort_strict_landed_unlanded``
     - STRICT bags with landed and unlanded rows, half of them shared, then
       RESUME with new work (R2-5).
   * - ``abort_hazard_chain``
     - Eight updates of one row chain their hazards while single-row gathers
       of it from two queues wait, and one gather queue is aborted (R2-6,
       default build).
   * - ``abort_during_activation``
     - ACTIVATE while a queue is ABORTING. The old slot must still retire.
   * - ``abort_paused_queue``
     - Abort of a PAUSED queue with a deep backlog, then RESUME.
   * - ``abort_reset_mid_abort``
     - Reset while ABORTING, with a register read in the first cycle after
       reset. Every queue reads IDLE with SQ_HEAD zero.
   * - ``abort_resume_from_head``
     - Six jobs in the ring at the abort. RESUME runs those above SQ_HEAD.
   * - ``abort_two_queues_together``
     - Two queues aborted by back-to-back Q_CMD writes while two others carry
       the BF16 load of the throughput case at a fixed 200-cycle latency.
       Each abort is timed on its own (the host polls both in turn), and
       both queues run new work after RESUME.
   * - ``abort_all_queues``
     - All 16 queues are loaded at a fixed 200-cycle latency. Queues 0 to 11
       gather BF16 rows from 2,048 shared rows, queues 12 and 13 share 256
       rows of a table with the cache on, and queue 14 gathers rows that an
       UPDATE of queue 15 writes. All 16 are aborted by back-to-back Q_CMD
       writes and polled in turn, so each abort is timed from its own write.
       Every queue then runs new work after RESUME.
   * - ``abort_wait_write_shared``
     - Design review R3-5. Four queues of 64-index BF16 bags keep both read
       ports full. Queues 3 and 5 keep looking up row 7 of an FP32 table
       while an UPDATE writes it three times in a row, and queue 3 is aborted
       while its lanes wait on the row's hazard. A job of queue 5 submitted
       at the abort must see row 7 with at least one of the writes applied.
   * - ``abort_update_gathers_waiting``
     - Design review R3-3. Under the same load an UPDATE of 24 FP32 rows,
       about one in seven crossing 4 KB, is aborted while gathers of two
       other queues wait for its rows. Every bag holds one of the rows and
       must see it wholly old or wholly new.
   * - ``abort_lane_reuse``, ``abort_lane_reuse_fast_memory``
     - Queue 7 sums six bags of four FP32 rows of 1024.0 and queue 0, ringing
       30 cycles later, six bags of ordinary rows of another table, so queue
       0's later bags wait for queue 7's lanes. Queue 7 is aborted 140 to 210
       cycles after queue 0's doorbell at a fixed 30-cycle latency (60 to 120
       at 10 cycles), one round per cycle of delay, so some abort lands while
       an end marker of queue 7 is on its way to lg_reduce. Queue 0's results
       must match bit for bit, and queue 7's bags may end only with their
       result or an ABORTED record. Both run in the default and minimal
       builds.
   * - ``abort_behind_page_results``
     - Design review T-5. Three rounds at a fixed 200-cycle read latency,
       with the write port always ready and B 2 to 40 cycles after a
       burst's last beat. In each, queue 12 gathers two jobs of eight
       single-row MAX bags from an FP32 table of dimension 1,024 (4 KB
       results, two bursts where one crosses 4 KB), queue 2 updates the same
       16 rows with row-wise Adagrad, and queue 7 gathers three jobs of 12
       to 16 bags of 8 to 32 BF16 rows in mixed pools, orders and outputs.
       Queue 7 is aborted 1,490 cycles after the round's submissions, and
       each abort is checked against 1,000 cycles. Each round updates rows
       of its own, so a gather must match its row before the round or after
       one of its updates.
   * - ``abort_beside_update_writes``
     - Design review T-6. Two rounds with the memory of ``abort_behind_page_results``. In each,
       two or three queues hold three UPDATE jobs each, all SGD or all
       row-wise Adagrad, of 8 to 16 rows of their own FP32 table of
       dimension 1,024 at a 4 KB stride, so the write port carries 4 KB
       rows. Once those writes are under way, queue 7 is given two GATHER
       jobs of 8 to 12 bags of 64 to 200 BF16 rows in mixed pools, orders
       and outputs, which fill all eight lanes, and is aborted 600 to 2,000
       cycles after its doorbells. This is done five times per round, each
       abort is checked against 1,000 cycles, and results, records and row
       updates are checked as in any other case.
   * - ``abort_behind_row_reads``
     - Design review T-7. Four rounds with the same memory. In each, three
       queues gather two jobs each of 4 to 8 bags of 4 to 8 FP32 rows of
       dimension 1,024 (4 KB reads, and 4 KB or 2 KB results, some of them
       crossing 4 KB), two queues run two row-wise Adagrad jobs of 8 to 16
       rows on their own tables, whose rows cross 4 KB, and queue 7 gathers
       three jobs of 12 to 16 bags of 8 to 32 BF16 rows. Queue 7 is aborted
       550 to 620 cycles after the last doorbell, when its index reads wait
       behind the other reads, and each abort is checked against 1,000
       cycles.
   * - ``lane_reuse_abort``
     - 40 rounds at a fixed 30-cycle latency. Queues 6 and 7 gather from
       FP32 tables whose every element is 1024.0 (dimensions 16 and 128),
       and one or both are aborted 0 to 80 cycles after the read of a row
       that only one of their bags uses, so the abort meets that bag's end
       in the pipeline. Queues 0 to 3 have short bags staged on FP32, BF16,
       INT8 and FP16 tables in every pool, order and output, so each freed
       lane is framed again at once. Their results, and those of the
       victims after RESUME, must match the model, so a stale partial sum
       or row of 1024.0 shows. It also runs in the minimal build.
   * - ``lane_reuse_early_end``
     - RELAXED oob ERROR bags of queues 0 to 3 on a table of 65536.0 end on
       an out-of-range index in their first index beat or past it, or on an
       index beat that answers SLVERR or DECERR, with their later index
       beats 0 to 60 cycles late so the end falls among their row
       deliveries, and some rows 100 to 600 cycles late. Queues 4 to 7 run
       short bags on the ordinary tables beside them.
   * - ``lane_reuse_mix``
     - Both of the above in each of 14 rounds, with the ordinary tables'
       reads at 8 to 60 cycles.
   * - ``pause_two_deep_backlogs``
     - Two queues run a BF16 load alone, then beside two PAUSED queues with
       deep backlogs. The second run may take at most 10 % longer, from
       submission to the last completion record write.
   * - ``measure_abort_time``
     - Long set, at the throughput case's fixed 200-cycle latency. The 16
       queues are first loaded and aborted together as in
       ``abort_all_queues``. Then queues 0 to 2 carry the BF16 load of the
       throughput case while queue 3 is aborted six times, and the stimulus
       of ``abort_wait_write_shared`` and ``abort_update_gathers_waiting``
       follows under the same load. Reports the worst abort time of each
       phase and overall (see Measurements).

The job of queue 5 in ``abort_wait_write_shared`` is submitted after the
update's first lookup of row 7 has taken its hazard, which the update's read
of row 40 shows at the ports. Every lookup after the take waits for a write
(Reconfiguration, ordering and abort in the architecture), so the test
rejects the original row. This is stricter than the before-or-after rule of
the interface specification (Ordering), which alone would accept it.

Every cache, abort and pause case passes in the default build. In CI the
reduced builds run the cases whose path differs for them (the builds column
of ``dv/tests/tests.txt``). Outside CI, each abort and pause case was also
run once on its own seed in the other builds, with ``dv/tests/run_tests.py
--build BUILD --only NAMES`` and the builds column widened in a copy.

.. list-table:: Cache, abort and pause cases in the reduced builds
   :header-rows: 1
   :widths: 16 56 28

   * - Build
     - Cases run
     - Result
   * - no update
     - Every cache case but ``cache_gather_after_update`` (in CI), every abort
       case but ``abort_hazard_chain``, both pause cases
     - all passed
   * - no cache
     - Every UPDATE test and every abort case but ``cache_abort_hit_copies``
       (in CI), both pause cases
     - all passed
   * - minimal
     - Every abort and pause case but ``abort_hazard_chain`` and
       ``cache_abort_hit_copies``
     - all passed

``measure_abort_time`` has been run in the default build only.
``abort_all_queues``, ``abort_wait_write_shared`` and
``abort_update_gathers_waiting`` have been run in the default and no-cache
builds, and not yet in the others.

Job contexts and row geometry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit keeps its own context of the jobs it serves, written in the
admission cycle, and lg_fetch takes row base and stride by table generation.
The cases below check the orderings that this relies on. They are in the
quick set, and the ones whose path passes through lg_cache also run in the
no-cache build.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Stimulus and check
   * - ``readmit_after_shared_abort`` (and ``_cached``)
     - Queue 3's gather of row r of table 5 waits behind an UPDATE of r
       (4,000-cycle read latency on r's line) while queue 5 shares the
       entry. Queue 3 is aborted, both its slots take jobs of table 7
       (another base and stride), and then the hazard is released. The case
       fails unless both table 7 records come before the first read of r,
       and no read may touch table 7's rows up to r. Queue 5's bags must
       reduce table 5's row as updated, with the cache off and on.
   * - ``readmit_after_oob_error_relaxed`` (and ``_cached``)
     - The same, with queue 3's RELAXED bag ended by an out-of-range index
       instead of an abort. Its end leaves at once, so the re-admission
       comes before the fetch.
   * - ``readmit_behind_full_port_relaxed`` (and ``_cached``)
     - The same with r's request held behind 80 eight-beat rows of a
       5,000-cycle latency on its port.
   * - ``readmit_after_oob_error``, ``readmit_behind_full_port`` (and
       ``_cached``)
     - The two above with a STRICT bag and without the window check. A
       STRICT bag reports its first failure in index order, so its record
       waits for the outcome of row r and the re-admission cannot come
       before the fetch. Results, records, the foreign-read count and the
       invariants must still pass.
   * - ``readmit_after_oob_error_order``, ``readmit_behind_full_port_order``
       (and ``_cached``)
     - The same runs on the same seeds with the window check alone added.
       They fail it and are listed in ``dv/tests/known_failures.txt``.
   * - ``early_end_oob_wait_write_relaxed``
     - A RELAXED bag of queue 3 looks up row r, held behind queue 9's UPDATE
       of r at a 4,000-cycle latency, and then meets an out-of-range index
       under oob ERROR. The job must complete while r still holds its old
       bytes and before the next fetch of r, and later bags of queues 3 and
       5 must read the updated row.
   * - ``early_end_oob_wait_write``
     - The same in STRICT order, with a second bag whose first row's reads
       answer SLVERR ahead of its out-of-range index. That bag must report
       ROW_READ at position 0, so its end waits for the row.
   * - ``early_end_index_read_error``
     - As the RELAXED case, with the bag ended by an SLVERR index beat, and
       a STRICT twin checked on its INDEX_READ record.
   * - ``early_end_many_bags_one_lane``
     - 28 RELAXED bags of one job, each waiting on one of 8 held rows ahead
       of an out-of-range index. Lanes are framed again while their old bank
       still holds linked waiters, every bag gets exactly one record, and
       the next jobs match the model.
   * - ``early_end_partial_sums``
     - SUM, MEAN, WSUM and MAX in both orders, with some rows landed and a
       slow one out when the out-of-range index is read. The bags that
       follow in the same lanes must match the model, so no partial sum is
       left behind.
   * - ``abort_reuse_slot_index_reads``, ``abort_reuse_slot_gradient_reads``
     - Both slots of queue 1 have index, offset or gradient reads of 560 to
       640 cycles out when the queue is aborted. At ABORTED no read of the
       old jobs may be open. After RESUME new jobs are admitted at once into
       both slots and their results or updated rows are compared with the
       model.
   * - ``drain_cycle_after_admission``, ``abort_cycle_after_admission``
     - The delay from a job's descriptor read to its admission is measured
       on a quiet engine, and DRAIN or ABORT is then written at every offset
       from 12 cycles before to 4 after it. The case fails unless one offset
       left the job out and the next two let it in. A drained queue must
       not be IDLE before the admitted job's record, and an aborted one must
       end the job ABORTED with no slot busy.
   * - ``slot_reuse_across_activation``
     - Seven jobs of table 0 run back to back in one slot while a long job
       of table 1 holds the other, with a new generation defined and
       activated between each two. Every DEFINE must answer OK, results and
       generations match the model, and both reference counts end at zero.

On the RTL before the change, ``drain_cycle_after_admission`` failed: a
DRAIN taken in the three cycles before the slot was set left the queue IDLE
with the job running. The same case failed on the first job-context RTL,
and passed once a draining queue waited for an admission under way. The
abort and slot-reuse cases passed on both. The four out-of-range cases
reached their window only once a RELAXED bag's end left at once. On a copy
of the RTL before the change with that early end added for every bag, all
four failed with table 7's bytes fetched for table 5's row r, and the
full-port pair reduced or served the wrong row, which shows that they catch
the fault of row R4-1 of the design review. ``lg_job_ctx_chk`` is bound to
every context in every top-level and unit run, and asserts that a write
lands only on a free slot and a read names a valid one. The unit tests add
``slot_reuse`` (lg_index), ``reuse`` (lg_output), ``geometry`` (lg_fetch),
``inv_pipe`` and ``cache_ctx`` (lg_track), and ``drain_after_admission``,
``abort_after_admission`` and ``slot_reuse_generations`` (lg_queue).

Interface rule cases
~~~~~~~~~~~~~~~~~~~~

The ``iface_`` cases cover rules of the interface specification that no
other top-level case checked. They were written from the specification and
the port list of lg_top alone. The stimulus is in
``dv/tests/cases/interface.py``, and the checks are in the scoreboard
(``check.py``) or in the host model (``tb_host.sv``).

.. list-table:: Interface rule cases
   :header-rows: 1
   :widths: 26 37 37

   * - Case (seed)
     - Stimulus
     - Check and result
   * - ``iface_write_ids`` (130)
     - GATHER jobs to memory and to the stream port with results, OOB,
       ROW_READ and WRITE error records, and an UPDATE job with error
       records
     - Every byte of a GATHER result is written with AWID 0 and every byte
       of an error record with AWID 1, and every beat into a completion
       ring carries AWID 2. The scoreboard applies these checks in every
       case. Passed with 119 checks.
   * - ``iface_tbl_cmd_while_pending`` (131)
     - Seven pairs of TBL_CMD writes back to back. The first command is an
       INVALIDATE of all rows of a cached table, a DEFINE of a cached
       table, an ACTIVATE under load or an INVALIDATE of zero rows, and the
       second an ACTIVATE or DEFINE of another table.
     - IRQ_STATUS bit 17 is cleared before the pair and read after the
       second write's response. If it is still clear, the first command had
       not finished and the second write must answer SLVERR and leave
       TBL_INFO and TBL_CMD_STAT as they were. A write answered OKAY must
       have run. At least one pair must meet a pending command. Five of the
       seven pairs did, and all five got SLVERR.
   * - ``iface_axil_prot_first_write`` (132)
     - AWPROT and ARPROT random on every register access (host knob
       ``axil_prot``), over register fields, refused accesses and a whole
       gather. Five resets, each followed by a write in the first cycle
       after ``rst_n`` rises, three of them with a read in the same cycle.
     - Answers as with zero PROT. AWREADY, WREADY and ARREADY are high at
       the first edge after reset, and the write is answered by the
       register map and reads back. All eight values of each PROT field
       were used.
   * - ``iface_define_reports_retirement`` (133)
     - Six rounds of jobs on the live slot of table 9, an ACTIVATE of the
       other slot, and a DEFINE written again and again into the slot that
       the jobs still hold, a few cycles apart, until it is taken
     - Every try before the last answers BUSY. The DEFINE that is taken
       answers OK, with RETIRED bit 9 and IRQ_STATUS bit 18 already set
       when PENDING clears, and the new generation serves the next round.
       995 tries answered BUSY.
   * - ``iface_ring_index_wrap`` (134, full set only)
     - 65,568 jobs on one queue (SQ of 256 entries, CQ of 16), most of them
       without bags. Jobs with bags and OOB error records run from index
       0xFFE0 to 0x001F. The host stops reading records at CQ_HEAD 0xFFF8.
     - Every record and output as in any case. CQ_TAIL and SQ_HEAD stop at
       0x0008 (ring full across the wrap, no admission without a free
       completion entry) and both end at 0x0020. Passed in 936,584 cycles
       and 3,450 s of wall-clock time on a loaded machine.

The host model drives AWPROT and ARPROT through ports of its own, which
``tb_top`` wires to lg_top. In the other cases both stay zero.

The specification does not say how long a table command stays pending, so
each TBL_CMD pair is judged by what the IRQ_STATUS read after it shows, and
an OKAY is accepted whenever the first command may already have finished.
Note that a TBL_CMD written right after the write response of an INVALIDATE
of zero rows was refused, because PENDING stays set for a few cycles (the
interface specification, Table commands). A TBL_CMD write of command 0
while a command is pending is not tried. The DEFINE case cannot place a try
exactly in the cycles between the reference count reaching zero and the
retirement being reported. It makes many tries in each round instead and
reports how many were refused (``define_busy_answers``).

Only the PROT check was shown to fail on a planted RTL fault, a copy of the
RTL in which writes with AWPROT 3'b111 never reach lg_regs. The TBL_CMD,
first-cycle, DEFINE and ring checks were shown to fail on copies of real
dumps with one answer changed. ``python3 -m pytest dv/ref dv/tests/test_check.py``
passed 67 tests with the new checks. The ring case simulates about 937,000
cycles, so it runs in the full set only.

Fair runs
~~~~~~~~~

The progress bounds of lg_track, lg_fetch_port and lg_reduce hold only when
the memory answers in fair order and the sinks do not stall for long. A run
started with ``+fair`` puts the testbench models into that mode, and
``lg_progress_bounds`` (bound into lg_top) then switches the bounds on (see
"Progress bounds at the top level"). The runner passes ``+fair`` for a line
of ``dv/tests/tests.txt`` whose fifth column is ``fair`` (the builds column
must then be given), or for every selected case with ``--fair``. A fair run
keeps its own folder (``NAME_sSEED_fair``), whose coverage data
``dv/coverage/report.py`` merges with the rest, and is reported as
``NAME:fair``, so the same case also runs unfair in the same set. Without
``+fair`` the models make the same random draws in the same order as before,
so the other cases keep their stall patterns.

.. list-table:: Testbench models in fair mode
   :header-rows: 1
   :widths: 20 40 40

   * - Model
     - Default
     - With ``+fair``
   * - ``tb_axi_rd_mem``
     - Each beat comes from a random ID among those with a burst due.
       ARREADY and R beats drop out with the case's ``ar_stall`` and
       ``r_gap`` chances.
     - The burst that has been due longest is sent first (AR order breaks a
       tie). ARREADY is low for at most ``fair_stall`` cycles in a row, and
       so is RVALID while a burst is due.
   * - ``tb_axi_wr_mem``
     - A random due response goes first. AWREADY, WREADY and BVALID drop out
       with ``aw_stall``, ``w_stall`` and ``b_gap``.
     - The oldest due response goes first. AWREADY, WREADY and BVALID (while
       a response is due) are low for at most ``fair_stall`` cycles in a row.
   * - ``tb_axis_sink``
     - TREADY drops out with ``sink_stall`` and is held low for
       ``sink_hold`` cycles now and then.
     - TREADY is low for at most ``fair_stall`` cycles in a row, and a hold
       is cut short.

``fair_stall`` is 2 unless ``+fair_stall=N`` is given. Read latencies, error
ranges and every other knob of the case stay as the case sets them. Note
that a case built around a long stall (``abort_stalled_stream`` and
``abort_stream_buffer_full`` hold TREADY low) runs a milder scenario in fair
mode, and its unfair run still covers the stall.

Twenty cases run fair on the default build, each beside its unfair run. To
keep CI time down, six of them are in the quick set (``random_mix``,
``update_gather_random_mix``, ``abort_all_queues``,
``abort_each_lane_state``, ``abort_stalled_stream`` and
``abort_two_queues_together``), and the other 14 abort cases run fair in the
full set only. All 20 passed fair on the default build
(``dv/tests/run_tests.py quick --fair``) in a run made before the set was
split.

Invariants
----------

The three invariants of the engine are checked in every top-level test, on
every build.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Where it is checked
   * - Every admitted bag yields exactly one result or error record
     - ``lg_top_inv_chk`` fails on a second result, packet or error record of
       any bag as it is written. The scoreboard requires a result or an error
       record for every bag the model expects, and for an ABORTED job exactly
       the first bags, as many as the record counts.
   * - Every job computes with the generation it captured at admission
     - The scoreboard accepts only a generation that was live while the job
       could be admitted, and compares the results with that generation's
       rows.
   * - Every ID and tracker entry returns to its pool
     - At the ports, every read burst is answered and every write gets its
       response (``lg_top_inv_chk`` and the host), and STATUS.IDLE is read at
       the end. Inside the engine, ``lg_pool_chk`` reads the pool state by
       name (below). The lg_track and lg_fetch unit tests check pool return
       at their own ports.

``lg_pool_chk`` is bound to ``lg_top`` and reads the pools listed in the
architecture (Pool state seen by checkers). At the end of every top-level
test, after the host has seen every read answered, every write responded,
STATUS.IDLE and 64 quiet cycles on the stream port, it compares each pool
with its idle value. A pool that differs, or holds an X, fails the test with
its name and value, for example
``u_fetch.u_port0.node_free_reg has 1 of 256 nodes taken``.

.. list-table:: Pools at the end of a test
   :header-rows: 1
   :widths: 45 55

   * - Pool
     - Idle value required
   * - ``u_track.e_live``
     - zero
   * - ``u_track.free_chunks``
     - 512
   * - ``node_free_reg`` of ``u_fetch.u_port0`` and ``u_port1``
     - all 256 bits set
   * - ``id_count_reg`` of ``u_fetch.u_port0`` and ``u_port1``
     - zero on each of the 64 IDs
   * - ``u_index.ifree_reg``, ``u_index.wfree_reg``
     - exactly 16 bits set (the lanes own the other 16 blocks, and which
       ones changes as they swap blocks)
   * - ``u_index.u_stage.valid_reg``
     - zero
   * - the eight ``*_q_busy`` vectors, ``queue_q_busy`` included
     - zero
   * - ``haz_valid``
     - zero (no write hazard held)
   * - ``q_job_busy``
     - zero (all 32 job slots free)
   * - ``lane_bank_idle``
     - all 16 bits set (no waiter outstanding in either bank of any lane)
   * - ``g_cache.u_cache.pending_reg``
     - zero (no cache way waiting for its fill)
   * - ``active_reg`` and ``vq_count_reg`` of ``g_cache.u_cache.u_fill``
     - zero (no entry filling a line, no validate record queued)
   * - ``g_update.u_update.u_ctl.u_slots.busy_reg``
     - zero (all eight update slots free)
   * - ``taken_reg`` and ``released_reg`` of the same slots
     - no slot with a write hazard taken and not released
   * - ``g_update.u_update.u_ctl.u_jobs.active_reg``
     - zero (all four update job contexts free)
   * - ``u_index.lane_busy``
     - zero (no bag lane of lg_index holding a bag)
   * - ``count``, ``walk_pending`` and ``wake_pending`` of
       ``u_track.u_entries``
     - zero (no waiter left on any of the 512 entries, no walk or wake to do)
   * - ``u_track.u_walk.active_reg``, ``u_track.u_ring.run_done_reg``
     - zero (no waiter walk running, no landing chunk released out of ring
       order and still held)
   * - ``lane_busy`` of ``u_assemble.u_window.g_lane[0..7]``
     - zero (no window slot of any lane ready, ended, in delivery or counted)
   * - ``pending_reg``, ``stage_valid_reg`` and ``ld_valid_reg`` of
       ``u_assemble.u_land``
     - zero (no entry with beats still to land or a landing to report)
   * - ``u_assemble.u_deliver.ctx_valid_reg``
     - zero (no row delivery in progress)
   * - ``lane_active_reg``, ``lane_closing_reg``, ``lane_done_reg``,
       ``recip_need_reg``, ``recip_active_reg`` and ``stage_valid_reg`` of
       ``u_reduce``
     - zero (all eight accumulator lanes free, no MEAN reciprocal owed and
       the pipeline empty)
   * - ``u_reduce.u_readout.state_reg``
     - idle (0)
   * - ``inflight_reg`` of every job slot in ``u_queue.u_jobs``
     - zero, because ``queue_quiet`` reads the count of both slots of a
       queue whether or not they hold a job
   * - ``update_wait_reg`` and ``update_run_reg`` of ``u_queue.u_jobs``
     - zero (no UPDATE job waiting or running)
   * - ``abort_pending_reg`` and ``unstage_pending_reg`` of ``u_queue``
     - zero (no abort or unstage still to be sent)
   * - ``reserved_reg`` and ``outstanding_reg`` of ``u_queue.u_cmpl``
     - zero (no completion record reserved or waiting for its write
       response)
   * - ``u_regs.tbl_refcnt``
     - zero for both generation slots of all 64 tables (no job holds a
       generation)
   * - ``u_reconf.retiring_reg``
     - zero (no old generation left waiting to retire)

The names bound to the checker's ports are present in all four builds
(``update_q_busy`` is tied to zero without lg_update). The rows from
``g_cache.u_cache.pending_reg`` down are not in the architecture's list, so
the checker reads them by their RTL names, which resolve upward into
``lg_top``. Those of lg_track, lg_assemble, lg_reduce, lg_queue, lg_regs and
lg_reconf are present in every build. The cache and update
registers exist only in the builds that have those units, so we read them in
generate branches selected by ``LG_HAS_CACHE`` and ``LG_HAS_UPDATE``, and a
build without the unit reports nothing for it. The check runs only at the
end, because a pool is legitimately in use at every other time. A test
stopped by the watchdog ends without it and has failed anyway.

Note that the slot check sees a hazard taken and not released only while the
slot is not allocated again, because a new allocation clears both flags. A
leaked hazard entry still shows in ``haz_valid``.

The checks of the cache fills, the update slots and job contexts and the
index bag lanes have not yet been shown to fail on a planted leak in a copy
of the RTL. So far they have only been seen to pass, in the top-level tests
of ``make test-long`` listed under Long set.

The reads of lg_track, lg_assemble, lg_reduce, lg_queue, lg_regs and
lg_reconf were tried with an uncommitted copy of the checker that ORs a one
into each of them when the simulation is given a plusarg, and records every
one seen away from its idle value after reset. With the plusarg,
``gather_fp32_basic`` failed with all of them in its message, from
``u_track.u_entries.count has waiters left: entry 0: 1`` to
``u_reconf.retiring_reg = 0000000000000001``. Without it, the tests below
passed and saw these reads in use:

.. list-table:: New pool reads seen in use, default build
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reads seen away from idle
   * - ``gather_fp32_basic``
     - waiter counts, walks, the ring, window lanes, landing, delivery, the
       reduction lanes, pipeline and readout, job counts, record slots and
       writes, reference counts
   * - ``pool_modes``
     - the same, and the MEAN reciprocals
   * - ``update_sgd_repeated_rows``
     - UPDATE job waiting and running, with the tracker, landing and record
       reads
   * - ``abort_all_queues``
     - aborts pending, with every read of ``gather_fp32_basic`` and the
       UPDATE job reads
   * - ``activate_between_index_reads``
     - a retiring generation, with every read of ``gather_fp32_basic``

The pending wakes of ``u_track.u_entries`` and the pending unstages of
``u_queue`` were not seen in use in these five tests.
Leaks of these pools have not been planted in a copy of the RTL.

``haz_valid`` and ``q_job_busy`` were shown to take part with an uncommitted copy of the
checker. With bit 2 of ``haz_valid`` forced high, ``gather_fp32_basic``,
``update_sgd_repeated_rows`` and ``abort_all_queues`` failed with
``haz_valid = 04, 1 write hazards held``. The same copy recorded every bit
seen set after reset. In ``abort_all_queues`` that was all eight hazard
entries and every job slot in use (30 of 32, since queues 14 and 15 hold one
job each), and in ``gather_fp32_basic`` job slot 0 and no hazard. A second
copy, with bit 3 of ``queue_q_busy`` forced high and bit 5 of
``lane_bank_idle`` forced low, failed ``gather_fp32_basic`` and
``abort_all_queues`` naming both. In ``abort_all_queues`` it saw every lane
bank busy at some time and queue 15 on ``queue_q_busy`` (its UPDATE job on
offer).

Checkers
--------

.. list-table:: Bound checkers
   :header-rows: 1
   :widths: 26 74

   * - Checker
     - Properties
   * - AXI4 read, AXI4 write, AXI4-Lite, AXI4-Stream
     - Payload stable while stalled, nothing valid in reset, burst rules
       (INCR, 64-byte beats, at most 64 beats, no 4 KB crossing), WLAST and
       RLAST counts.
   * - FIFO
     - No push when full, no pop when empty, order kept.
   * - Top-level invariants
     - No bag ends twice, and every read burst is answered and every write
       burst responded by the end.
   * - Pool state
     - Every pool inside the engine at its idle value at the end of the test
       (``lg_pool_chk``, see Invariants).
   * - Lane bags
     - Every chunk and end marker that lg_reduce counts left lg_assemble for
       the bag that is framed on its lane when lg_reduce takes it, and
       lg_convert passes items on in the order it took them
       (``lg_lane_bag_chk``).
   * - Unit checkers
     - Handshake and pool rules inside lg_fetch, lg_assemble, lg_reduce,
       lg_output and lg_cache (victim never pending or under copy, no line
       valid and pending, no queue overflow, no copy queued past the backlog,
       a found row that is not copied fetched without a fill).
   * - Progress bounds
     - The tracker's walk and abort bounds, lg_fetch_port's node-return and
       orphan bounds and lg_reduce's abort bound, in fair runs only (see
       Progress bounds at the top level).
   * - Cover points
     - The cover properties of ``make coverage`` (see Coverage), in the
       coverage builds only.

Long set
--------

``make test-long`` runs the entries of ``dv/suite.txt`` marked ``long``:
``fp_units_long``, which checks about a million random vectors per FP32 unit
and 200,000 chunks through lg_convert, and ``top_full``, which runs the full
set of ``dv/tests/tests.txt`` on the default build. The full set is the quick
set with two more random mixes, ``iface_ring_index_wrap``, fair runs of the
14 abort cases that run fair only there, and the measurements below. A test
whose only failure is the check listed for it in
``dv/tests/known_failures.txt`` is reported as known without failing the
run. For ``make test-long``,
``dv/run_suite.py`` stops an entry after four hours and
``dv/tests/run_tests.py`` stops a single simulation of the full set after
6,000 seconds (900 seconds in the quick and reduced sets), and either limit
counts as a failure.

The last run of the long set was ``make test-long JOBS=4`` on the
release before this one, on four cores shared with layout runs, proofs and a gate-level
simulation (load average 11 to 19 on eight cores). It ran to the end in 55
minutes 36 seconds and passed both entries (``fp_units_long`` in 1,007
seconds and ``top_full`` in 3,053 seconds, builds included). The
measurements of the full set start first, because they set the end of the
run. That run was made before the ``iface_`` cases and the fair runs were
added, and ``make test-long`` has not been run with them.

``fp_units_long`` checked these vectors with no error.

.. list-table:: FP32 long vectors
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Vectors checked
     - Errors
   * - ``lg_fp_add``
     - 1,000,909
     - 0
   * - ``lg_fp_mul``
     - 1,000,910
     - 0
   * - ``lg_fp_max``
     - 1,000,912
     - 0
   * - ``lg_fp_fp32_to_bf16``
     - 1,250,072
     - 0
   * - ``lg_fp_div``
     - 1,000,913
     - 0
   * - ``lg_fp_sqrt``
     - 1,000,287
     - 0
   * - ``lg_convert``
     - 199,995 chunks
     - 0

``top_full`` passed 111 of its 112 runs, and ``measure_int8_cached`` failed
as listed, with no hang and no data mismatch. The longest test without a
measurement took 282 seconds (``pause_two_deep_backlogs``) and the longest
measurement 1,525 seconds (``measure_int8_cached``). Every run used the pool
checker with all of its reads (see Invariants).

.. list-table:: Measurements of the last long run, default build
   :header-rows: 1
   :widths: 32 26 14 16 12

   * - Test
     - Figure
     - Value
     - Target
     - Result
   * - ``measure_bf16_throughput``
     - ``row_beat_percent``
     - 87.5 %
     - at least 85 %
     - passed
   * - ``measure_activation_stall``
     - ``activation_stall``
     - 0 cycles
     - at most 64 cycles
     - passed
   * - ``measure_abort_time``
     - ``abort_cycles_max``
     - 422 cycles
     - at most 1,000 cycles
     - passed
   * - ``measure_int8_reduction``
     - ``reduction_percent``
     - 96.12 %
     - at least 90 %
     - passed
   * - ``measure_int8_cached``
     - ``cached_reduction_percent``
     - 94.7 %
     - at least 90 %
     - met
   * - ``measure_int8_cached``
     - ``cached_minus_uncached_percent``
     - -0.6
     - at least 0
     - failed (known)

The ``measure_activation_stall`` and ``measure_abort_time`` rows come from
separate runs of those cases alone on the RTL of this release
(``dv/tests/run_tests.py full --only`` with the case's name), not from the
long run.

The other measurements of the run (``measure_int8_uncached``,
``measure_bf16_cached`` and ``measure_update_throughput``) passed with the
figures in the README (Measured results). ``measure_int8_cached`` failed
as listed in ``dv/tests/known_failures.txt``, with the same figures as in
its earlier runs (94.70 % cached, 95.30 % with the cache off). Run on the
RTL of this release beside three other measurements it gives 95.14 % and
95.25 %.

Measurements
------------

``make test-long`` runs the BF16 dimension-128 throughput case (one million
rows, uniform random, 32 indices per bag, STRICT, cache off, fixed 200-cycle
latency) and reports row beats over the two ports' capacity, the queue stall
added by a table activation under that load, and the worst abort time under
it (``measure_abort_time``).

``measure_activation_stall`` keeps that load on four queues while generation
2 of table 0 goes live. Each queue draws its indices from its own quarter of
the million rows, so the address of a row read tells its queue and its
generation. Jobs have four bags. Ten per queue are submitted at the start,
two or three of them are still waiting in each ring at the ACTIVATE, and four
more per queue are submitted after it, so every queue admits jobs on both
sides of it.

The load runs three times in the one test, each from a reset and with
register accesses free of random delays, so the script timing is the same in
each run. The first run is a control without the ACTIVATE (the host writes
TBL_GEN and a TBL_CMD of command 0 in its place). In the second, generation 1
is defined on generation 2's rows, 4 GB above its own, again without the
ACTIVATE. The third run activates generation 2. A queue's row reads (ARs) are
counted in cycles from the start of their run, over both generations' rows.
The second run must read in exactly the control's cycles, which shows that
the new rows' addresses alone change no timing, and the third must do so up
to the ACTIVATE. A queue's stall (``activation_delay_q0`` to ``_q3``) is the
largest delay of one of its reads in the 4,000 cycles from the ACTIVATE
against the same read of the control. ``activation_stall`` is the largest of
the four and is held to 64 cycles. A stall that holds a queue's reads back
therefore counts in full, including one in the gap in which the queue moves
from generation 1's rows to generation 2's. The longest gap of each queue in
that window is reported for both runs (``gap_control_q0`` and
``gap_activation_q0``, and so on) without a target, because a queue's own
reads pause for 600 to 950 cycles at a job boundary while the other queues
use the ports.

In the third run SQ_HEAD of each queue is read just before the ACTIVATE and
again once it has finished. A job below the first head must name generation
1 in its completion record, and a job at or above the second must name
generation 2. A job between the two may name either, but a queue never names
generation 1 again after one of its jobs named 2. Generation 2 rows must not
be read before the ACTIVATE, and a queue's generation 1 rows must not be read
after its last completion record that names generation 1. Results are
compared with the model of the generation each record names, and the two
generations hold different data.

``measure_abort_time`` gives the worst abort of each of its phases and the
worst of all of them:

.. list-table:: Abort figures
   :header-rows: 1
   :widths: 34 66

   * - Figure
     - Aborts it covers
   * - ``abort_all_cycles``
     - the 16 queues aborted together
   * - ``abort_alone_cycles``
     - queue 3 aborted six times beside the load
   * - ``abort_wait_write_cycles``
     - the gather queue waiting on row 7 behind the UPDATE writes
   * - ``abort_update_cycles``
     - the UPDATE aborted with gathers waiting for its rows
   * - ``abort_cycles_max``
     - every abort of the test, against the 1,000-cycle target

The INT8 case (``measure_int8_reduction``) has the same setup with INT8
row-wise rows of dimension 256 and 128 bags per queue. The reduction capacity is 64 lanes of one
FP32 element per cycle, so the figure is the number of elements looked up
(indices times dimension) over 64 times the cycles from the first row read to
the last row beat.

The hot-row INT8 cases run one set of bags twice, on a table with the cache
on and on a twin over the same rows with the cache off. Nine of ten indices
come from 256 hot rows and the rest from the million rows, and a warm-up job
caches the hot rows before the cached run. Hits read no row, so each run is
timed from its first row read to its last completion record.
``measure_int8_cached`` measures the cached run second and holds it to 90 %,
and ``measure_int8_uncached`` measures the cache-off run second and holds
that one to 90 %. Both report the two figures and fail when the cached figure
is below the cache-off one (``cached_minus_uncached_percent`` under zero),
because the cache must never cost throughput.
``measure_bf16_cached`` is the BF16 case on a table with the cache on, where
nearly every lookup misses and fills, and it is held to the same 85 %.

``measure_update_throughput`` runs four UPDATE jobs one after the other on
queue 0, each on its own FP32 table at the fixed 200-cycle latency: SGD and
row-wise Adagrad at dimension 128 (512 indices over 1,024 rows) and at
dimension 1,024 (128 indices over 256 rows). Indices are drawn at random
with repeats, and eight of them repeat the index before. It reports rows per
1,000 cycles for each job, from the job's first row read to its completion
record. There is no target, but every row and state word written is compared
with the reference model as in the UPDATE tests, so a mismatch fails it.

.. list-table:: Update throughput, default build, seed 82 (last ``make test-long``)
   :header-rows: 1
   :widths: 40 36 24

   * - Figure
     - Job
     - Rows per 1,000 cycles
   * - ``sgd_dim128_rows_per_1000_cycles``
     - SGD, dimension 128
     - 15.13
   * - ``adagrad_dim128_rows_per_1000_cycles``
     - Row-wise Adagrad, dimension 128
     - 14.99
   * - ``sgd_dim1024_rows_per_1000_cycles``
     - SGD, dimension 1,024
     - 5.01
   * - ``adagrad_dim1024_rows_per_1000_cycles``
     - Row-wise Adagrad, dimension 1,024
     - 4.95

``relaxed_error_bound`` (quick set) sums long RELAXED bags of FP32 elements
from about 2^-27 to 2^24 in magnitude, with reads reordered across IDs, and
the checker holds each element to ``(n-1) * 2^-24 * sum |x_i|`` of the exact
sum, which the reference model computes with Python fractions.

``make test`` reports the cache figures of ``cache_skewed_hits``. A row read
is an AR burst into the table's rows between two marks, and each row there is
one aligned 256-byte burst. The hit figure is 100 x (1 - row reads / counted
lookups) for the cache-on runs (cold, then warm), and the same ratio of the
cache-off run shows what merges in the tracker alone save.

Models and proofs
-----------------

``make model`` runs the Murphi models of the tracker protocol, at most
``JOBS`` runs at a time, each on one core, outside CI. ``dv/formal/`` holds
the SymbiYosys proofs. ``make formal`` runs the small-size tasks, and
``.ci/run`` starts it beside the tests with a limit of one hour per task.
``make formal-full`` runs the full-size and unfinished tasks outside CI.

Every model run must finish within five minutes on one core, so the message
model gives queue 1 one lookup and the cycle model has three gathers. What
each cut leaves out is given in ``dv/model/README.rst``. The last run
(``JOBS=2 make model`` on cores 0 and 1 of a shared machine) gave these
results, 6 minutes 55 seconds in all.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Run
     - Expected
     - Result
   * - ``msg_update_abort``
     - pass
     - passed, 577,058 states in 133 s
   * - ``msg_error_host``
     - pass
     - passed, 343,274 states in 94 s
   * - ``msg_error_abort``
     - pass
     - passed, 493,725 states in 186 s
   * - ``pipe``
     - pass
     - passed, 224,709 states in 190 s
   * - ``pipe_history1``
     - fail
     - fails as expected (one open mergeable entry per row) in under 1 s
   * - ``pipe_no_recheck``
     - fail
     - fails as expected (a write fell inside the read) in 1 s

Formal proofs
~~~~~~~~~~~~~

``dv/formal/run.sh`` starts every task of the selected ``.sby`` files with
SymbiYosys, two at a time (``FORMAL_JOBS``), longest first. ``make formal``
selects every file but the ``*_full`` ones and ``make formal-full`` only
those. A task passes only when sby writes its PASS status. A failed or
unknown result, an error, a missing tool or a run past 840 seconds
(``FORMAL_TIMEOUT``) fails the task and the target, and no task is skipped.
The tool check covers sby, Yosys, yosys-smtbmc, yices, bitwuzla, btormc and
yosys-abc.

Yosys reads only immediate assertions, so each harness states its
properties that way, and the same properties are written as concurrent SVA
in the ``*_formal_sva.sv`` checkers of ``dv/checkers/``, which are bound
into unit testbenches and run in Verilator. lg_fifo, lg_rr_arb and
lg_fetch_port have theirs in the fetch unit test, lg_track and
lg_track_entries in the track unit test, lg_wrr_arb in the queue unit test
and lg_regs_tables in the regs unit test. The abort-progress harnesses of
lg_fetch_port, lg_index, lg_assemble, lg_reduce, lg_output and lg_update
have theirs in their units' own tests (see "Abort progress of the other
units"). With the progress checkers
added, ``make -C dv/unit/track test`` passed all 46 of its runs (23 tests
on two seeds) and ``make -C dv/unit/fetch test`` all 16 of its runs (8
tests on two seeds).

The small sizes come from module parameters whose defaults are the shipped
sizes: ``NUM_NODES``, ``NUM_IDS`` and the row budget of lg_fetch_port,
``NUM_ENTRIES`` of lg_track_entries, and ``BUCKET_W``, ``WAY_W``,
``NUM_WAITERS`` and ``CHUNK_W`` of lg_track, which passes them down to
lg_track_front, lg_track_walk, lg_track_ring and lg_track_pick. The small
tracker has 2 buckets of 2 ways (4 entries), 4 waiters and a landing ring
of 128 chunks (``CHUNK_W`` of 7, the smallest the ring's zero-extensions
allow), which halves its model (2,599 flops after ``memory_map`` instead of
5,358). Yosys gives lg_track the same cells at the default parameters before
and after the parameters were added (146,701 cells, the same count of every
cell type). For ``CHUNK_W`` we compared ``prep -flatten`` of lg_track before
and after the change, and both have 81,977 cells with the same count of
every cell type.

.. list-table:: Formal proofs (``make formal``)
   :header-rows: 1
   :widths: 16 20 34 30

   * - Module (task)
     - Size
     - Properties
     - Check and run time
   * - lg_fifo
     - depths 3, 4, 8 and 16
     - occupancy, ready and valid, order and data
     - k-induction (depth 4), 2 to 3 s each, cover (depth 24) 2 s
   * - lg_rr_arb
     - 3, 4, 8, 16 and 24 requesters
     - grants go to requesters one at a time, a held request wins within
       N - 1 grants
     - k-induction (depth 4), 2 to 16 s each, cover (depth 16) 4 s
   * - lg_wrr_arb
     - 16 queues with 4-bit weights, 4 with 2-bit weights
     - as lg_rr_arb, and a holder takes at most its weight in a row
     - k-induction (depth 4), 88 s and 4 s, cover (depth 16) 3 s
   * - lg_regs_tables
     - full size (64 tables, two slots)
     - reference counts, the live slot an admission captures and its
       descriptor, for one table chosen freely
     - k-induction (depth 3), 52 s, cover (depth 12) 8 s
   * - lg_fetch_port (``small``, ``small_cover``)
     - 4 nodes, 2 IDs, row budget of 3 nodes and 8 beats
     - no node handed out twice, every R beat goes to the oldest burst of its
       ID, the row budget, AR held until taken, one burst followed to its
       landing beats, with entries 0 to 3 aborted at a free time so that
       orphan bursts take the drop path
     - bounded (depth 9, ``abc bmc3``), 81 s, cover (depth 9) 13 s
   * - lg_fetch_port (``lg_fetch_port_abort``: ``bmc``, ``sink``,
       ``cover``)
     - 2 nodes, 2 IDs, row budget of 1 node and 4 beats, burst queue and
       stream FIFO of 2 entries
     - abort progress: 16 cycles (``bmc``) or 22 cycles (``sink``) after
       entry 0 is aborted, or after its last burst handed over since, no
       burst of entry 0 is queued or holds a read node
     - bounded (depth 24 and 30, ``abc bmc3``), 99 s and 163 s, cover
       (depth 12) 19 s
   * - lg_track_entries
     - 4 entries
     - an open entry has been allocated since reset, is live, and is neither
       failed nor an orphan
     - k-induction (depth 4), 3 s, cover (depth 8) 2 s
   * - lg_track_front (``lg_track_nomerge``)
     - full size
     - outputs and next state are the same when ``e_nomerge`` is masked by
       ``e_open``
     - one step from every state, unbounded, 9 s
   * - lg_track_small (``bmc``)
     - 4 entries, 4 waiters, 128 chunks
     - the tracker properties below, every input free
     - bounded (depth 12, ``abc bmc3``), 122 s
   * - lg_track_small (``narrow``, ``narrow_cover``)
     - 4 entries, 4 waiters, 128 chunks
     - the tracker properties below, with one queue, two keys and a fixed
       memory latency of one cycle, past the first free and the reuse of
       the freed entry
     - bounded (depth 18, ``abc bmc3``), 317 s, cover (depth 17,
       ``btormc``) 43 s
   * - lg_track_small (``fair``, ``cover``)
     - 4 entries, 4 waiters, 128 chunks
     - the progress bounds below, under the fairness assumptions below,
       with queue 0 aborted at a free time
     - bounded (depth 24, ``abc bmc3``), 171 s, cover (depth 11,
       ``btormc``) 55 s
   * - lg_index (``lg_index_abort``: ``bmc``, ``bmc_entry3``, ``cover``,
       ``cover_entry3``)
     - 4 jobs, 2 staging entries, 2 lanes, 8 blocks, bags of up to 3
       indices, ``ENTRY_W`` of 4 and of 3
     - abort progress of staging entries and bag lanes within 15 cycles
     - bounded (depth 31, ``abc bmc3``), 84 to 94 s, cover (depth 20) 11
       to 12 s
   * - lg_reduce (``lg_reduce_abort``: ``bmc``, ``mean``, ``cover``)
     - 4 jobs, one or two bag lanes, rows of one readout group
     - abort progress of bag lanes within 40 cycles (``bmc``) or 56 cycles
       (``mean``)
     - bounded (depth 56 and 72, ``abc bmc3``), 345 s and 153 s, cover
       (depth 32) 144 s
   * - lg_assemble (``lg_assemble_abort``: ``cover``)
     - 4 jobs, lanes 0 and 1, windows of 8 slots with at most 4 open
     - an abort of queue 0 meets work of both queues and is still held 8
       cycles later
     - cover (depth 32, ``smtbmc yices``), 128 s

``make formal`` has 37 tasks (``sby --dumptasks`` over every ``.sby`` file
of ``dv/formal/`` but the ``*_full`` ones), and ``make formal-full`` has 10.
``run.sh`` starts lg_fetch_port_abort, lg_index_abort and lg_assemble_abort
among the first tasks. The times are SymbiYosys's elapsed time per task.
Those of lg_fifo, the arbiters, lg_regs_tables, lg_fetch_port,
lg_track_entries and lg_track_nomerge come from one run of
``dv/formal/run.sh`` with ``FORMAL_JOBS=2`` on cores 0 to 3 of a shared
machine at a load average near 17, which passed the 24 tasks of the time in
407 s. With the three lg_reduce tasks added, ``make formal`` with
``FORMAL_JOBS=2`` passed all 27 tasks in 355 s. The other rows come from
runs of ``dv/formal/run.sh`` on their own files, given in the subsections
below, one task at a time on machines at load averages of 18 to 22.
``make formal`` passed all 37 tasks in the last measured ``.ci/run`` of this
release. Its time in that run and in the runs of earlier releases is given
in the README (Running).

The tracker harness (``lg_track_small_formal``) follows four waiters
(window slots 0 to 3 of lane 0) from two queues, with keys from two tables
and four rows, so a bucket can fill and send lookups to unhashed entries.
It keeps its own model of each waiter (busy, key, queue, the entry it was linked to
at the T3 commit) and of each entry (key and first chunk at allocation,
linked queues, waiters linked and not yet walked, and not yet delivered,
and whether its fetch is open or has landed). The lookups follow lg_index's
rule that a window slot is not looked up again before it has been walked,
and a landing names an open fetch. lg_assemble reports every walked waiter
delivered in the next cycle. Updates, hazards and the cache are held off.
The ``bmc`` task checks these properties:

* a fetch is requested once per allocation and for the entry's own key;
* a waiter is walked once, from the entry it was linked to, after that
  entry has landed, and with its own key (no waiter delivered twice);
* a waiter's entry stays live until the waiter has been walked (no waiter
  lost);
* an entry is freed only when every waiter linked to it has been walked and
  reported delivered, and only after its fetch has landed;
* a hashed gather allocation never opens a second fetch for a key while
  another entry of that key has an open, mergeable fetch that is allocated
  without waiting and within merge reach (no two entries for one key open).

The last property is stated for fetches in flight on purpose. Two landed
entries of one key can both be open, and this is by design. A lookup in T2
passes over an entry that is freeable in that cycle and allocates, while
the lookup ahead of it in T3 merges into the same entry, so the entry
becomes busy again beside the new one. Both deliver their own waiters.

``bmc`` leaves every input free but is bounded to 12 cycles, which reaches
the first walks (cycle 10) but not the first free (cycle 13). With free
inputs the two properties of the free therefore rest on their concurrent
copies in the track unit test (``a_track_free_walked``,
``a_track_free_landed`` and ``a_track_waiter_kept``), and ``narrow`` checks
them past the first free with most inputs fixed (see "The tracker's free
and reuse"). The attempts to go deeper with free inputs are listed under
"Tracker depth" below. ``fair`` goes to 24 cycles under these fairness
assumptions, which hold from reset:
the memory lands every fetch within 2 cycles of its request (``MEM_BOUND``),
lg_fetch takes every request and lg_assemble every walked waiter at once
(``SINK_BOUND`` of 1 cycle), and queue 0 sends no lookup once its abort is
raised. Under them, ``fair`` checks two progress bounds: every waiter
is walked within 20 cycles of its lookup (``WALK_BOUND``), and 20 cycles
after queue 0's abort (``ABORT_BOUND``) no waiter of queue 0 is outstanding,
no live entry holds only queue 0's waiters, and ``track_q_busy[0]`` is low.
Because the run starts from reset, the bounds are checked only for an
abort or a lookup in the first two cycles after reset, while the pipeline
first fills, so they show little beyond the first fill. The bound of 20
is not tight. A run with an abort bound of 12 failed in step 17, with
queue 0's resources still held 12 cycles after an abort in cycle 4, and a
run with an abort bound of 16 and a walk bound of 14 passed 21 steps in
241 s of solver time and was stopped there. With the
properties of ``bmc`` added to ``fair``, each step took twice as long as
the one before, and the run was stopped in step 13. The ``cover`` task shows that a
waiter merged into an entry with another pending waiter is walked (step 10)
and that queue 0's resources are still held 4 cycles after its abort
(step 8).

The ID pool of lg_fetch_port is checked at small size to a depth of 9
cycles. That no node or ID is given to two bursts at once and that no R
beat is lost or goes to the wrong burst is thus shown for every input
sequence of that length, and for longer ones it rests on the concurrent
assertions of the fetch unit test. That every ID returns to the pool is a
liveness property, and no unbounded proof covers it (see Unfinished
proofs). The abort proof of the port (see "Abort progress of lg_fetch_port")
shows that an orphan's nodes return within its bound. Its bounded
form is asserted in the fetch unit test's ``progress`` test
(``a_fetch_node_return``, under "Progress bounds in simulation"). The fetch
unit test also asserts that every node and ID is free whenever nothing is
outstanding at the port (``a_pools_return`` in ``lg_fetch_checker``), and
the top-level tests check every pool once the engine is idle
(``lg_pool_chk``).

Of the resources a queue holds, the proofs of ``make formal`` cover, at
small sizes and within their bounds, the tracker's entries, waiters and busy
flag, lg_fetch_port's queued bursts and read nodes, lg_index's staging
entries and bag lanes, and lg_reduce's bag lanes after an abort.
lg_assemble's lanes and delivery contexts are proved at one lane in ``make
formal-full``, and the harnesses of lg_output and lg_update have no verdict
yet (see "Abort progress of the other units"). At full size the 1,000-cycle
bound of the specification is measured by the top-level abort tests
instead (see "Cache, abort and pause").

M01 (the nomerge flag of lg_track_entries set in reset) is proved equivalent
by two of these tasks. ``lg_track_nomerge`` compares lg_track_front, the
only reader of the flag in lg_track, with a copy made by one substitution
that masks the flag with ``e_open``. Every register and RAM wrapper of both
copies is cut into shared inputs and outputs, so one step covers every
state. A copy masked with a constant zero instead fails, so the comparison
is not empty. ``lg_track_entries`` shows that an entry is open only after an
allocation since reset, and that allocation writes the flag. Its per-entry
invariants do not depend on the entry count, because the entries share no
state.

The tracker's free and reuse
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``narrow`` task checks the same five properties as ``bmc`` in the same
harness, but it cuts the inputs down until the solver reaches the free and
the reuse of an entry. The harness parameter ``NARROW`` ties these inputs to
constants, so that Yosys removes the logic behind them, and adds one
assumption for the memory.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Value in ``narrow`` and ``narrow_cover``
   * - lookups
     - free in every cycle, job 0 (queue 0), table 0 of generation slot 0,
       row 0 or 1 (two keys, which hash to the two buckets), one beat
   * - window slot
     - the lowest slot not yet walked, so the four waiters are used in
       order
   * - ``rq_ready``, ``wk_ready``
     - always high
   * - landing
     - every fetch lands without error exactly one cycle after its request
       is taken (``MEM_BOUND`` of 1)
   * - invalidation, abort, updates, hazards
     - none

The depth is 18 cycles from reset (steps 0 to 17). The cover task
(``narrow_cover``, depth 17) shows the path that we wanted the proof to
reach. Lookups start in cycle 2, rows 0 and 1 allocate entries 0 and 2 in
cycles 6 and 7, and the fetches land in cycles 8 and 9. Entry 0 is walked in
cycle 11 and freed in cycle 14, and a lookup of row 0 taken in cycle 12
allocates entry 0 again in cycle 16. The proof therefore covers the first
free, the allocation of the reused entry and the cycle after it, in which
a new entry's fetch is requested. It does not reach the reused entry's
landing, walk or second free, which would need about 23 cycles. From step
14 on, each step took nearly twice as long as the one before (steps 14 to
17 took 21, 30, 56 and 92 s of ``abc`` time), so 18 cycles is as deep as
the task goes in about five minutes on one core.

What ``narrow`` leaves out is what its inputs fix: a second queue, a
lookup of more than one beat or of more keys, a fetch error, any other
memory latency, stalls of lg_fetch and lg_assemble, invalidation and
abort. Those are checked by ``bmc`` (every input free, 12 cycles), by
``fair`` (abort, 24 cycles) and in simulation by the concurrent copies in
the track unit test. ``narrow`` adds no new property, so it needs no new
concurrent copy.

A planted fault in a copy of the RTL shows what the extra depth buys. In
the copy, the free picker of lg_track takes ``e_freeable`` without masking
the entry that T3 merges into, so a waiter can be linked to an entry in the
cycle that frees it. On that copy ``narrow`` fails in step 14, at the
assertions that a freed entry has no waiter left unwalked or undelivered
(102 s), while ``bmc`` passes its 12 cycles (60 s). In simulation the same
copy fails 15 of the 46 runs of the track unit test. The concurrent copy of
that assertion (``a_track_free_walked``) fires first in 13 of them, and
``ap_free_idle`` of ``lg_track_chk`` in the other two (``hazard`` seed 1
and ``invalidate`` seed 2). The copy was built in the build folder at
``-O0`` and with ``-Wno-fatal``, because the fault leaves ``merge_bit``
unused and Verilator warns about it. The fault is not in the mutant table.

Both tracker cover tasks run on ``btormc`` (the ``btor`` engine of
SymbiYosys). The ``cover`` task reaches its two cover points in the same
steps as before (8 and 10), and ``narrow_cover`` reaches the merged walk in
step 10 and the reuse in step 16. On one core the ``cover`` task took 142
and 170 s in two runs with ``smtbmc yices``, and 26 and 55 s in two runs
with ``btormc``. ``narrow_cover`` took 215 s with ``smtbmc yices`` and 43
to 53 s with ``btormc``. ``btormc`` was not faster for the ``narrow`` proof
itself (its first five steps took 50 s), so the bounded tasks stay on
``abc bmc3``.

The tracker times in the table are from one run of ``dv/formal/run.sh
lg_track_small`` with ``FORMAL_JOBS=1`` on cores 0 to 4 of a shared
machine at a load average of 19 to 21, which passed all five tasks in
708 s. An earlier run of the same tasks at a load average near 24 took 64,
80, 26, 260 and 53 s (``bmc``, ``fair``, ``cover``, ``narrow``,
``narrow_cover``), so the figures vary with the load by up to a factor of
two.

Abort progress of the other units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Five units besides lg_track have an abort-progress harness of their own.
Each harness drives its unit alone with two queues (jobs 0 and 1 of queue 0 and jobs 2 and 3 of queue 1,
or tracker entries 0 and 1 for the fetch port), aborts queue 0 (entry 0)
once at a free time, and asserts that a bounded number of cycles later
nothing of it is held, under fairness assumptions on the unit's
neighbours. Each has a concurrent copy with the
specification's bound of 1,000 cycles in its unit test. lg_cache holds no
per-queue resource.

.. list-table:: Abort-progress proofs
   :header-rows: 1
   :widths: 16 30 18 36

   * - Unit
     - Tasks
     - Target
     - Result
   * - lg_fetch_port
     - ``lg_fetch_port_abort`` (``bmc``, ``sink``, ``cover``)
     - ``make formal``
     - passed, bounds of 16 and 22 cycles at depths 24 and 30
   * - lg_index
     - ``lg_index_abort`` (``bmc``, ``bmc_entry3``, ``cover``,
       ``cover_entry3``)
     - ``make formal``
     - passed, bound of 15 cycles at depth 31
   * - lg_assemble
     - ``lg_assemble_abort`` (``cover``), ``lg_assemble_abort_full``
       (``bmc``)
     - ``make formal``, ``make formal-full``
     - cover passed, ``bmc`` passed when run alone (bound of 24 cycles at
       depth 29)
   * - lg_reduce
     - ``lg_reduce_abort`` (``bmc``, ``mean``, ``cover``)
     - ``make formal``
     - passed, bounds of 40 and 56 cycles at depths 56 and 72
   * - lg_output
     - ``lg_output_abort_full`` (``bmc``, ``bmc_small``, ``cover``)
     - ``make formal-full``
     - cover passed, ``bmc`` (bound of 48 cycles) undecided, ``bmc_small``
       refuted (its bound of 32 cycles does not hold)
   * - lg_update
     - ``lg_update_abort_full`` (``bmc``, ``cover``)
     - ``make formal-full``
     - passed, bound of 28 cycles at depth 50

Abort progress of lg_fetch_port
"""""""""""""""""""""""""""""""

An abort reaches lg_fetch_port as ``entry_orphan``. A row burst of an
orphan entry that is still in the burst queue is dropped when it reaches
the head of the queue, and one that already holds a read node keeps it
until its last beat is taken, because the memory will answer it anyway.
The queue's resources in the port are therefore its queued bursts and its
nodes, and with the nodes their places in the per-ID lists.

The harness (``lg_fetch_port_abort_formal``) drives the port alone at 2
nodes and 2 IDs with a row budget of 1 node and 4 beats, so one node is
kept for stream reads. The burst queue and the stream FIFO have 2
entries each (``BURST_DEPTH`` and ``SFIFO_DEPTH``, module parameters
whose defaults are the shipped 4). Row bursts have 1 or 2 beats and
belong to entry 0 or entry 1, where entry 1 stands for every entry that
is not aborted. Stream reads from the three clients have 1 beat.
Addresses, landing fields, tags and read data are held constant,
because no control decision of the port reads them. Entry 0 is aborted
once, at a free time, and lg_fetch may still hand over bursts of entry 0
after the abort, as it does for an orphan in its address stages. The
inputs follow these rules:

* reset is asserted in the first cycle only;
* the memory answers only bursts whose AR it has taken, in order per ID,
  with exactly ARLEN + 1 beats;
* the memory leaves an AR waiting for at most ``MEM_STALL`` cycles in a
  row, and while a burst is outstanding it leaves the R channel idle with
  RREADY high in at most ``MEM_STALL`` cycles between two beats;
* an ID that was passed over for a beat of the other ID is served next;
* the landing port (``land_hold``), the stream sink and the drop port
  stall for at most ``SINK_STALL`` cycles in a row;
* at most two stream reads start after the abort, because stream reads
  go ahead of row bursts and could otherwise hold a queued burst back
  for ever.

Under these rules, ``ABORT_BOUND`` cycles after the abort, or after the
last burst of entry 0 that lg_fetch handed over since, no burst of entry
0 is in the burst queue and no read node that was loaded with one is
still taken. The nodes are read from ``node_free_reg`` of the port
itself, so a node that never returns to the pool fails the proof.

.. list-table:: Abort-progress proof of lg_fetch_port (``make formal``)
   :header-rows: 1
   :widths: 14 36 14 36

   * - Task
     - Fairness
     - Bound
     - Check and run time
   * - ``bmc``
     - memory stalls of one cycle (``MEM_STALL`` of 1), sinks never
       stall
     - 16 cycles
     - bounded (depth 24, ``abc bmc3``), so every abort from cycle 1 to
       7, 99 s
   * - ``sink``
     - sink stalls of one cycle (``SINK_STALL`` of 1), memory never
       stalls
     - 22 cycles
     - bounded (depth 30, ``abc bmc3``), aborts in cycles 1 to 7, 163 s
   * - ``cover``
     - neither side stalls
     - none
     - cover (depth 12, ``smtbmc yices``), 19 s

The times are from ``FORMAL_JOBS=1 dv/formal/run.sh lg_fetch_port_abort``
on cores 0 to 4 of a shared machine at a load average near 18 (281 s in
all). The ``cover`` task shows that aborts in cycles 1 to 7 meet the port
busy. In step 5 an abort finds one burst of entry 0 queued, another in
flight and bursts outstanding on both IDs, and in step 3 a burst of entry 0
is dropped while another one still takes beats. Its inputs stall nowhere,
so both bounded tasks allow its traces.

Each bound is the tightest that passes at its size. With a bound of 15
the ``bmc`` task fails in step 20. There, an abort in cycle 4 finds a
burst of entry 0 queued behind a burst of entry 1, which waits for the
one-node row budget while a two-beat row burst and two stream reads
finish with one-cycle memory stalls, and the orphan is dropped 16 cycles
after the abort. With a bound of 21 the ``sink`` task fails in step 27.
With neither side stalling, a bound of 11 passes (depth 19) and one of
10 fails in step 15. With one-cycle stalls on both sides, a bound of 25
fails in step 28, and a bound of 30 passed 33 steps and was stopped when
step 34 had run for over a minute, so that form does not fit the CI
budget. An ``abc pdr`` run of that form was stopped after 2 minutes in
frame 32, and one of the ``bmc`` form after 9 minutes in frame 18, so
each bound is proved only to the depth in the table.

The proof leaves out what the small size cannot show: bursts longer
than 2 beats, a deeper burst queue, more IDs and the full row budget,
memory and sink stalls together, stalls longer than one cycle, a second
abort, and reset after the first cycle. It also stops at the node, so the
two cycles in which a freed node's last beat still passes read stage one
and the landing register, and the row budget's release in read stage one,
are not part of the bound. Its concurrent copy is ``a_fetch_orphan_bound``
in ``lg_fetch_port_progress_sva`` (see "Progress bounds in simulation").

The planted fault of ``a_fetch_orphan_bound`` also fails the proof. With
the row budget comparing the nodes in flight with ``>`` instead of ``<`` in
a copy of lg_fetch_port, no row burst is issued, a burst of entry 1 blocks
the head of the queue and the orphan behind it stays queued. The ``bmc``
task then fails in step 19 (21 s) and the ``sink`` task in step 25 (28 s).
Yosys gives lg_fetch_port the same cells at the default parameters before
and after ``BURST_DEPTH``, ``BURST_ADDR_W``, ``SFIFO_DEPTH`` and
``SFIFO_ADDR_W`` were added (3,833 cells after ``prep -flatten``, the same
count of every cell type). The abort task of ``lg_fetch_port_full.sby`` was
removed with this proof, and the ``lg_fetch_port`` tasks, whose harness
still aborts entries 0 to 3 as before, passed in the same run (``small``
83 s, ``small_cover`` 11 s).

Abort progress of lg_index
""""""""""""""""""""""""""

lg_index holds a queue's work in two places. A staging entry holds a
granted bag and one index and one weight block from the grant on, and a bag
lane holds the bag from its framing until the lane is released. In the
abort cycle the stage marks the queue's entries dead and the queue's lanes
stop. A dead entry leaves once none of its offset, index or weight reads is
out, and gives its two blocks back to the pool. A stopped lane is released
once its items have left the issue pipeline, its reads have landed,
lg_output has freed it (``lane_free``) and the bank it returns to is idle.
``index_q_busy`` shows the queue while either is held.

The harness (``lg_index_abort_formal``) drives lg_index with 4 jobs
(``NUM_JOBS`` and ``JOB_W``), 2 staging entries (``NUM_ENTRIES``), 2 lanes
(``NUM_LANES`` and ``LANE_W``) and 8 blocks (``NUM_BLOCKS``). These are
module parameters of lg_index whose defaults are the shipped 32 jobs, 16
entries, 8 lanes and 32 blocks, and lg_index passes them to its stage,
frame, issue and block units. The stream-read tag is built from named
fields, so ``ENTRY_W`` and ``BLK_W`` work below their shipped 4 and 5, and
the ``_entry3`` tasks run the same harness at an ``ENTRY_W`` of 3. Jobs are
admitted at free times through the context write, each with its own
fields, which then stay fixed: the offset array base (so that a bag's two
offsets can straddle a beat), the index and weight array bases (so that a
bag can cross a 256-byte block), the index width, the pool mode and the
bounds mode. Offsets are 0 to 3, so a bag has up to 3 indices and can be
empty or malformed. The index and weight RAMs are cut points, so every
index and weight the issue pipeline reads is free, and every response beat
can carry SLVERR. Once ``index_q_busy[0]`` is low after the abort, queue
0's slots may retire and take new jobs, and every context read is asserted
to name a slot that holds a job. The inputs follow these rules:

* lg_queue grants no bag of queue 0 after the cycle of its abort (a grant
  in that cycle is allowed, and the stage marks it dead);
* the stream reader holds up to two reads, takes a request within 2
  cycles while it has room, and answers in order with each beat within 2
  cycles (``MEMORY_BOUND``);
* the tracker takes a lookup within 2 cycles (``SINK_BOUND``);
* lg_output frees a lane within 2 cycles of its bag ending or stopping
  (``FREE_BOUND``);
* the bank a lane returns to shows idle at least once in every 2 cycles
  after the lane's framing (``BANK_BOUND``), and the lane's current bank
  shows busy.

Under these rules every staging entry and every lane that holds a bag of
queue 0 at the abort, and every entry granted to queue 0 in the abort
cycle, is free 15 cycles after the abort (``ABORT_BOUND``), and
``index_q_busy[0]`` is low from then on. The concurrent checker
``lg_index_abort_sva`` states the per-entry and per-lane form with the
1,000-cycle bound, and it is bound into every run of the index unit test.
With it, ``make -C dv/unit/index test`` passed all 35 of its runs (27 tests
on seed 1 and the random test on 8 seeds).

.. list-table:: Abort-progress proof of lg_index (``make formal``)
   :header-rows: 1
   :widths: 14 30 16 40

   * - Task
     - Size
     - Bound
     - Check and run time
   * - ``bmc``, ``bmc_entry3``
     - 4 jobs, 2 entries, 2 lanes, 8 blocks, ``ENTRY_W`` of 4 and of 3
     - 15 cycles
     - bounded (depth 31, ``abc bmc3``), so every abort time from cycle
       1 to 14, 94 s and 84 s
   * - ``cover``, ``cover_entry3``
     - the same
     - none
     - cover (depth 20, ``smtbmc yices``), 12 s and 11 s

The bound is counted from the harness rules, not taken from a run. A read
that a lane asks for in the abort cycle can wait in the request register
behind the two reads that the stream reader holds, and each of the three is
at most 2 beats, because a bag of up to 3 indices of 8 bytes, or of 3
weights of 4 bytes, touches two beats at most. The six beats come in order,
the first in the cycle after the abort and the rest one every 2 cycles (11
cycles). The response register and the block's full flag add 2, the bank
the lane returns to can show idle a cycle late, and the lane's busy flag
drops a cycle after that, for 15 in all. The depth is the last abort time
checked plus the bound plus 2. The first run after the job-context change
kept the earlier bound of 12 cycles at depth 28 and failed both ``bmc``
tasks in step 27, where a lane of queue 0 waited for two staged 2-beat
index reads and its own 1-beat weight read and was freed 13 cycles after
the abort. The earlier harness, with one fixed set of fields per queue and
32-bit indices, never reached that case. In copies of the harness, bounds
of 14 and 13 cycles also passed, so the count is not shown to be tight.
The times are from one run of ``bash dv/formal/run.sh lg_index_abort`` on
a shared machine. The ``cover`` task reaches an abort that finds a lane of
queue 0 with a block read out, an abort that finds a staging entry and a
busy lane together, queue 0 still held 4 cycles after its abort, and a
retired slot of queue 0 taking a new job while a lane is busy.

The size leaves out, to keep the solver time within a few minutes:

* bags of more than 3 indices, so a lane reads at most two beats of a
  block and never refills a block after its first;
* more than two lanes and two staging entries, and a third queue;
* pause and give-back (``q_frame_en`` is high and ``unstage_valid`` low),
  ``lane_stop`` from lg_assemble, window retirements (``win_retire``,
  which only matter once a lane has 64 slots open) and stream-read
  responses to other clients;
* the block pool count (free blocks against free entries), which the
  unit test's own checker states as ``a_pool_count``, because with it
  the solver time to step 21 grew about seven times.

Larger sizes did not fit the budget. With 8 lanes, 32 blocks, bags of up to
15 indices and the pool count asserted (in a harness that still set
``ENTRY_W`` to 3), ``abc bmc3`` reached step 20 after 167 s of solver time.
With 2 lanes and the pool count asserted, step 21 took 62 s, and without it
9 s.

A planted fault in a copy of lg_index_lane, which leaves the kill's
``stopped_reg`` write at zero so that a stopped lane is never released,
fails the ``bmc`` task in step 26 (82 s) and the concurrent check in four
of the five abort tests of the index unit test (``a_index_abort_lane_freed``
in ``abort``, ``abort_busy``, ``abort_together`` and ``abort_bank``, 1,000
cycles after the abort). ``abort_streaming`` fails first on its own check
that ``index_q_busy`` is clear once every bag has ended. Yosys gives
lg_index the same cells at the default parameters before and after the
parameters were added (9,625 cells after ``prep -flatten``, the same count
of every cell type).

Abort progress of lg_assemble
"""""""""""""""""""""""""""""

In lg_assemble a queue holds two kinds of resource, the bag lanes of the
reorder window and the row contexts of the delivery pipeline. An abort
sets the drop flag of every lane of the queue. A dropped lane sends its
ready, failed and end slots through delivery as drop items, which release
their entry on ``dd`` and never reach ``dl_*``, and a row that already
holds a context leaves in the normal way. Slots still waiting for their
walk do not count, because the walk is dropped when it comes.
``assemble_q_busy`` shows the queue until its lanes have nothing left to
drop or deliver.

The harness (``lg_assemble_abort_formal``) drives lg_assemble with 4 jobs
and windows of 8 slots (``NUM_JOBS``, ``JOB_W``, ``WIN_SLOTS`` and
``WIN_W``, module parameters whose defaults are the shipped 32 jobs and 64
slots). Each job is STRICT or RELAXED and has FP32 rows of 32 or 64
elements or BF16 rows of 64 or 128, so a row has one or two chunks. Lane
waiters carry free error flags, and row data is left out. The inputs follow
these rules:

* a lane is framed into its other bank only when ``lane_bank_idle`` shows
  that bank idle, and only once its bag has ended and the end item has
  left on ``dl_*``, or at once if the abort dropped the lane;
* queue 0 frames nothing in or after the cycle of its abort, and opens no
  slot after it;
* slots open in order, into empty slots, at most 4 per lane at a time;
* a lane waiter is walked at most once, after its slot opened, and nothing
  makes a walk come, so the proof needs no memory fairness;
* lg_convert takes a chunk within 2 cycles (``SINK_BOUND``);
* an accumulator key shows ``acc_busy`` only within 3 cycles of the last
  chunk delivered to it (``ACC_BOUND``).

Under these rules, ``ABORT_BOUND`` cycles after the abort no lane of queue
0 is busy and no delivery context holds an item of queue 0. The concurrent
checker ``lg_assemble_abort_sva`` states the same property for every queue
with the 1,000-cycle bound, and the assemble unit test binds it. With it
the unchanged design passed all 26 runs of the assemble unit test.

.. list-table:: Abort-progress proof of lg_assemble
   :header-rows: 1
   :widths: 14 30 16 40

   * - Task
     - Size
     - Bound
     - Check and run time
   * - ``lg_assemble_abort_full`` ``bmc`` (``make formal-full``)
     - lane 0, 4 open slots
     - 24 cycles
     - bounded (depth 29, ``abc bmc3``), so every abort time from cycle
       1 to 4, 166 s on the context harness (383 s on the harness of the
       shared record bus)
   * - ``lg_assemble_abort`` ``cover`` (``make formal``)
     - lanes 0 and 1, 4 open slots
     - none
     - cover (depth 32, ``smtbmc yices``), 21 s on the context harness
       (128 s before)

The times are from ``bash dv/formal/run.sh lg_assemble_abort
lg_assemble_abort_full`` (one task at a time, cores 0 to 4 of a shared
machine at a load average near 22), which passed both tasks in 511 s. About
100 s of each task is Yosys building the model, and the ``bmc`` solver
spends most of its time in steps 27 and 28. The cover (an abort of queue 0
that meets work of both queues and is still held 8 cycles later) is reached
in step 11. The bound of 24 cycles was not searched for a smaller value.
The bounded check is in ``make formal-full`` because it took about 6
minutes on the harness of the shared record bus. On the context harness it
passed in 166 s, and it has not been moved into ``make formal``.

The depth is short. At depth 29 the abort falls in cycles 1 to 4, when a
bag of queue 0 framed in cycle 1 can only have a few slots open, walked or
in delivery. Two lanes did not fit in the time. With lanes 0 and 1 and a
32-cycle bound at depth 48, step 33 (the first one at which the bound
applies) ran for more than 4 minutes without an answer, and with 8 open
slots and a 40-cycle bound at depth 64, step 41 ran for more than 6
minutes.

The landing buffer is deleted from the model in the ``.sby`` script,
because only row data and landed events leave it and no property reads
them. Its entries are lg_track's entries, which other queues may share, so
it holds nothing of a queue. The harness writes each job's format and
dimension into lg_assemble's own context at admission, as lg_queue does,
and the model no longer maps a shift of those fields out of the whole
record bus, which took most of the model-building time before. The proof also leaves out the update context of delivery and
walked update waiters (lg_update's own abort covers update jobs), the drop
FIFO that gives ``dd`` for walks of dropped lanes, lanes 2 to 7, windows
with more than 4 open slots, and aborts after cycle 4. In simulation the
concurrent check runs in every test of the assemble unit test at full size,
where the ``abort``, ``aborts`` and ``banks`` tests abort queues while all
eight lanes hold bags.

A planted fault in a copy of the design sets the drop candidate of a lane
(``valid_c = search_found`` in the drop branch of ``lg_assemble_window``)
to 0, so a dropped lane never sends its slots to delivery. The ``bmc`` task
fails on the copy in step 26 with the progress assertion (150 s). In the
assemble unit test the concurrent checker fails on the same copy in the
``aborts`` test (seed 1), with queue 1 still held 1,000 cycles after its
abort, after the testbench's own 400-cycle check has reported queues 0, 1
and 3. In the ``abort`` test (seed 1) the copy hangs in lanes stopped by row
errors, which no abort has reached, so only the testbench's time-out
reports it. Yosys gives lg_assemble the same cells at the default parameters
before and after the parameters were added (40,209 cells).

The harness lets a freed lane be framed at once, which lg_index never
does, so a frame there can meet an item of the old bag still in delivery.
At the top level lg_index releases a lane only when ``lane_bank_idle`` of
the bank it returns to is set. lg_assemble_window sets it only when that
bank's walk count is zero and the lane is quiet (no slot READY, ERROR, END
or BUSY, where a slot is BUSY from its selection until its ``done_valid``,
drop items included, and no item of the lane in the output register). No
slot of a quiet lane can turn READY again, because the walks of a dropped
lane go to the drop FIFO without touching a slot. We therefore believe a
frame cannot meet a delivery of its lane, from reading lg_assemble_window
and lg_index_lane. No proof or assertion states it. A cover for a frame
during delivery in the harness did not finish 10 steps in 3 minutes and
was taken out of the cover task.

Abort progress of lg_reduce
"""""""""""""""""""""""""""

In lg_reduce a queue's resource is the bag lane. ``reduce_q_busy`` is set
while a lane holds a bag of the queue, and a lane is free once lg_output has
read it out or discarded it. An abort drops
the queue's open lanes (they close with cause ABORTED once their chunks have
left the pipeline), and lanes that had already closed, or are being read
out, finish in the normal way.

The harness (``lg_reduce_abort_formal``) drives lg_reduce with 4 jobs
(``NUM_JOBS`` and ``JOB_W``, module parameters whose defaults are the shipped
32 jobs and 5 bits). Bags go to lanes 0 and 1, or to lane 0 alone, with rows of 64
elements (one readout group) and every pool mode. Chunks carry free lane
groups, halves, first-row flags and end markers with a row count and an
error cause, and their data is left out of the model. Queue 0 is aborted
once, at a free time. The inputs follow these rules:

* a lane is framed only once lg_output has freed it, and queue 0 frames no
  bag in or after the cycle of its abort;
* chunks and the end marker come only for a bag that is framed and not yet
  ended (chunks of a dropped lane may still come, as they do from
  lg_assemble's pipeline);
* a readout is requested only for a finished lane, and the discard flag is
  free;
* lg_output requests a finished lane within 2 idle cycles of the readout
  unit (``SINK_BOUND``), passes over a finished lane at most once, and takes
  each readout group within 2 cycles.

Under these rules, ``ABORT_BOUND`` cycles after the abort no lane holds a bag
of queue 0 and ``reduce_q_busy[0]`` is low, and every lane that held a bag
of queue 0 at the abort has been freed. The second form is the one the
concurrent checker ``lg_reduce_abort_sva`` states, with the specification's
bound of 1,000 cycles, in the reduce unit test.

.. list-table:: Abort-progress proof of lg_reduce (``make formal``)
   :header-rows: 1
   :widths: 14 30 16 40

   * - Task
     - Size
     - Bound
     - Check and run time
   * - ``bmc``
     - lanes 0 and 1, row counts 0 and 1 (no reciprocal)
     - 40 cycles
     - bounded (depth 56, ``abc bmc3``), so every abort time from cycle 1
       to 16, 345 s
   * - ``mean``
     - lane 0 alone, row counts 0 to 3 (MEAN bags wait for the reciprocal)
     - 56 cycles
     - bounded (depth 72, ``abc bmc3``), abort times 1 to 16, 153 s
   * - ``cover``
     - lanes 0 and 1, row counts 0 to 3
     - none
     - cover (depth 32, ``smtbmc yices``), 144 s

The depths reach an abort that meets work in flight. A bag is framed in the
first cycle after reset, its end marker can be taken two cycles later, and a
MEAN bag's reciprocal takes 29 cycles, so an abort between cycles 1 and 16
finds lanes open, closing, waiting for the reciprocal, finished or being read
out. The bounds come from counterexamples. The ``bmc`` size failed a 28-cycle
bound in step 33 and the ``mean`` size a 40-cycle bound in step 44, where
the lane's MEAN bag waits for its reciprocal after the abort. Bounds between
those and the ones above were not tried. The ``cover`` task reaches an abort
that finds lanes of both queues busy (step 7) and a lane of queue 0 still
held 24 cycles after the abort (step 27).

The times are from ``bash dv/formal/run.sh lg_reduce_abort`` (two tasks at a
time, cores 0 to 3 of a shared machine at a load average near 8), and about
half of each is Yosys building the model. The ``bmc`` solver took 168 s of
its time in a separate run.

The size leaves three things out, each to keep the depth within a few
minutes of solver time. Two lanes with MEAN bags of more than one row are
not run together, because the second lane's reciprocal and readout add
about 45 cycles to the chain, and a run at a 96-cycle bound took 373 s for
its 100th step alone. Rows of 128 elements (two readout groups) failed a
56-cycle bound at step 61, where two MEAN readouts of two groups each follow
the abort, and were not run at a larger bound. Lanes 2 to 7 are never
framed. In simulation the concurrent check runs in every scenario of the
reduce unit test, and the ``abort``, ``abort_mean`` and ``abort_together``
scenarios abort queues while all eight lanes hold bags, many of them MEAN
bags of two or three readout groups (rows of 100 to 132 elements).

A planted fault in a copy of lg_reduce, which leaves the abort's
``lane_closing_reg`` write at zero so that a dropped lane never closes,
fails the ``bmc`` task's assertions in step 43 and the concurrent check in
all three abort scenarios of the reduce unit test (``a_reduce_abort_freed``,
lanes 7, 0 and 0, 1,000 cycles after the abort). Yosys gives lg_reduce the
same cells at the default parameters before and after ``NUM_JOBS`` and
``JOB_W`` were added (19,871 cells after ``proc`` and ``opt -fast``, the same
count of every cell type).

Abort progress of lg_output
"""""""""""""""""""""""""""

lg_output holds a queue on ``output_q_busy`` while a lane holds a bag of
the queue, while the result engine works on one of its bags, and while one
of its results, error records or completion records waits for its write
response (the per-queue count in lg_output_resp). This is the bit that
``lg_pool_chk`` reads for the unit. At an abort lg_output marks the queue's
busy lanes, and a marked lane whose bag finished without an error leaves as
an ABORTED record instead of a result. A result that has already started is
written in the normal way, so the abort also waits for its write response.

The harness (``lg_output_abort_formal``) drives lg_output with 4 jobs
(``NUM_JOBS`` and ``JOB_W`` of lg_output, lg_output_resp and lg_output_rec,
module parameters whose defaults are the shipped 32 jobs and 5 bits). Each
job is admitted at a free time by one context write, as lg_queue makes it,
and its slot is never written again, so its fields stay fixed. A job has a
free output mode (memory or stream), a free output format (FP32 or BF16), a
row of 4 to 64 elements (one readout group) and an output base with free
bits 2 to 11, so results start at any word offset and can cross a 4 KB
boundary. The stride is zero. Bags go to lanes 0 and 1, each lane finishes
with or without an error cause, and completion records, one-beat update
writes and UPDATE error records arrive at free times. Result data is left
out of the model. The inputs follow these rules:

* a lane is framed only once lg_output has freed it, each job's bags are
  framed in bag order, and queue 0 frames no bag in or after the cycle of
  its abort;
* lg_reduce raises ``lane_done`` only for a framed lane and sends one
  readout group for each readout that is not a discard;
* lg_queue offers no new completion record of queue 0 in or after the
  cycle of the abort;
* every offer (completion record, update write, UPDATE error record, write
  response, readout group) is held until it is taken;
* the memory takes the last W beat of a burst only after its AW, and
  returns a write response only for a burst whose last beat it has taken,
  in any order across write IDs.

The fairness assumptions hold from reset. The memory takes every AW and W
beat and returns a response within 2 cycles (``MEM_BOUND``), the stream
sink takes a beat within 2 cycles (``SINK_BOUND``), lg_reduce sends each
readout group within 2 cycles, and every lane of queue 0 that is still open
at the abort is done within 4 cycles of it (``DONE_BOUND``). The last one
stands in for the lg_reduce proof, so the engine's abort time is the sum of
the two units' bounds. The ``bmc`` task asserts that 48 cycles after the
abort (``ABORT_BOUND``) ``output_q_busy[0]`` is low, and that every lane
that held a bag of queue 0 at the abort has been freed within 48 cycles. At
depth 64 this covers every abort time from cycle 1 to 16. The harness also
asserts that every context read is at an admitted job.

.. list-table:: Abort-progress check of lg_output (``make formal-full``)
   :header-rows: 1
   :widths: 14 30 16 40

   * - Task
     - Size
     - Bound
     - Result and run time
   * - ``bmc``
     - lanes 0 and 1, 4 jobs, one readout group
     - 48 cycles
     - not decided. ``abc bmc3`` passed steps 0 to 41 and was stopped in
       step 42 at a 2,400-second limit, before step 50, the first step at
       which the bound is checked
   * - ``bmc_small``
     - as ``bmc``, memory and sink always ready, lanes of queue 0 done 2
       cycles after the abort
     - 32 cycles
     - not decided. ``abc bmc3`` passed steps 0 to 33 in 103 s and stayed
       in step 34, the first bound step, until the 2,400-second limit. On
       the earlier lg_output the bound did not hold (see below)
   * - ``cover``
     - as ``bmc``
     - none
     - passes (depth 24, ``smtbmc yices``), 296 s

The ``cover`` task shows that the depth reaches an abort that meets the
unit's work in flight, with its points reached in steps 4, 8 and 19.
``make formal-full`` fails on both ``bmc`` tasks.

The ``bmc_small`` row and the last row of the table below come from runs
on this lg_output. The ``bmc`` and ``cover`` rows and the other rows below
come from runs on the earlier lg_output, whose lane pick was plain round
robin and whose write port took records in turn with result and update
bursts, and were not repeated.

We tried other engines and tighter bounds on the ``bmc_small`` form
(``MEM_BOUND`` and ``SINK_BOUND`` of 1, ``DONE_BOUND`` of 2), each from a
copy of the ``.sby`` file in a build folder, one or two runs at a time on
a machine at a load average of 10 to 19. The times are wall-clock times of
the whole run, model build included, as are those below for lg_update.

.. list-table:: Further runs of the ``bmc_small`` form
   :header-rows: 1
   :widths: 22 14 64

   * - Engine
     - Bound
     - Result
   * - ``abc pdr``
     - 32 cycles
     - no verdict. Within 2 minutes it proved 8 of its 12 assertions for
       every depth: the context reads at framing and at engine setup, and
       the trivial lane assertions of lanes 2 to 7. The context read of
       the record former, the queue bound and the lane bound of lanes 0 and
       1 were still open in frames 19 to 35 when it was stopped after 13
       minutes
   * - ``abc bmc3``, depth 26
     - 16 cycles
     - fails in step 20 (55 s)
   * - ``abc bmc3``, depth 30
     - 20 cycles
     - fails in step 24 (197 s). Steps 22 and 23 took 80 s each
   * - ``abc bmc3``, depth 36
     - 26 cycles
     - no verdict. Steps 0 to 27 passed in 8 s of solver time, and step 28,
       the first bound step, was stopped after 10 minutes
   * - ``smtbmc yices``, depth 36
     - 26 cycles
     - no verdict. Step 28 was stopped after 13 minutes
   * - ``abc bmc3``, depth 34, no abort before cycle 3
     - 24 cycles
     - fails in step 28 (an abort in cycle 3), 49 s
   * - ``abc bmc3``, depth 37, no abort before cycle 3
     - 32 cycles
     - fails in step 36 (an abort in cycle 3), 544 s
   * - ``abc bmc3``, depth 45, no abort before cycle 3
     - 40 cycles
     - no verdict. Steps 0 to 36 passed, and the run was stopped in step 37
       at a 12-minute limit, before step 44, the first bound step
   * - ``abc bmc3``, depth 37, no abort before cycle 3, this lg_output
     - 32 cycles
     - no verdict. Steps 0 to 35 passed in 6 minutes, and the run was
       stopped in step 36 at a 40-minute limit

The last four runs were made on a copy of the harness with one added
assumption, that the abort comes no earlier than cycle 3. An added
assumption only removes traces, so each trace they find is also a trace of
the unchanged harness. On the earlier lg_output the 32-cycle run therefore
decided ``bmc_small``: its bound of 32 cycles did not hold there. The
failures were long waits, not faults.

In the trace of the 32-cycle run on the earlier lg_output, queue 0 is aborted in cycle 3 while its
bag is open on lane 0. The lane is done 2 cycles later, its address is
ready in cycle 7, and the engine turns the bag into an ABORTED record in
cycle 10. The record former first finishes an UPDATE error record and takes
the ABORTED record in cycle 16. From cycle 19 the record waits 15 cycles
for the write port, which is owned for a whole burst and goes round robin.
A completion record, an update write and then a queue 1 result that
crosses a 4 KB boundary take the port first, and the result holds it for
8 cycles while its two bursts are read out and written. The record's burst
starts in cycle 34, so queue 0 is still busy in cycle 36, 33 cycles after
the abort. The 20-cycle run fails on a shorter form of the same wait. On
this lg_output the record goes before the update write and the result, and
waits only for a burst that already owns the port. The same 32-cycle run
on it found no trace in steps 0 to 35 and did not decide step 36, the one
where the earlier trace was found, so whether the 32-cycle bound now holds
is not known. The ``bmc`` task's bound of 48 cycles, with two-cycle stalls
and lanes done 4 cycles after the abort, was neither proved nor refuted.

The first bound step is the hard one in every run of the unchanged
harness. There the abort comes in cycle 1, when queue 0 cannot hold any
work, so the solver has to show that nothing of queue 1 leaves a count or a
FIFO entry of queue 0 behind over the whole trace. The runs that keep the
abort out of cycles 1 and 2 skip that step, although their steps past 30
still took 2 to 6 minutes each, and the failed runs find their traces in
seconds once a trace exists.
The cost lies in that reasoning about counters and FIFO contents. Even
before the first bound step, each step of the ``bmc`` run from step 20 on
took about half again as long as the one before. The model has 3,656 flops
and 53,873 AND gates after ``write_aiger`` (the 20-cycle run). We do not
know whether the bound of 48 cycles holds. A proof would need the counts of
lg_output_resp tied to the work in flight by helper assertions, so that
induction or ``pdr`` can close. The ``abc pdr`` run already proves two of
the three context-read assertions for every depth, so they could move to a
fast task of their own.

The size leaves out lanes 2 to 7, rows of more than one readout group, a
nonzero stride, more than one abort, an abort of queue 1, a reset during
the abort and update bursts of more than one beat. At 2 job bits the queue
field of an error record is narrower, which changes only record data, and
the model does not check data.

The concurrent checker ``lg_output_abort_sva`` asserts the lane form and a
queue form (an aborted queue leaves ``output_q_busy`` within the bound)
with the 1,000-cycle bound in the output unit test. With it, ``make -C
dv/unit/output test`` passed all 10 scenarios, two of which
(``abort_stream`` and ``abort_together``) abort queues that hold finished
bags behind a stalled sink. A planted fault in a copy of lg_output, which
leaves marked lanes out of the dispatch (``& ~lane_abort_reg`` added to
``eligible``), so that an aborted bag is never read out or discarded, stops
both abort scenarios on ``a_output_abort_lane_free`` for lane 1, 1,000
cycles after the abort, and the testbench's own 300-cycle abort check fails
in both as well. The other seven scenarios passed in that run, which was
made before the ``reuse`` scenario was added. The ``bmc`` task was not
run on the copy, because it does not decide on the design either. Yosys
gives lg_output the same cells at the default parameters before and after
``NUM_JOBS`` and ``JOB_W`` were added (2,250 cells after ``prep -flatten``,
the same count of every cell type).

Abort progress of lg_update
"""""""""""""""""""""""""""

In the update unit a queue holds four kinds of resource, all in the control
half (lg_update_ctl): the front end while it walks one of the queue's jobs,
a job context (lg_update_jobs) from intake until the job's completion is
reported, an update slot (lg_update_slots) from allocation until its end,
and the slot's write hazard from the tracker's take until the release.
These are what ``lg_pool_chk`` reads for the unit, and ``update_q_busy`` is
set while any of them belongs to the queue. On an abort the front end stops
issuing index reads, waits for the ones in flight and closes the job. A slot
that has not started its write is cancelled, waits for its gradient and
state reads and its row delivery to come back, releases its hazard and ends
with an ABORTED error record. A slot that has started its write finishes it
as usual. The context completes once the front end has closed the job and
every record has been written.

The harness (``lg_update_abort_formal``) drives lg_update_ctl with 4 jobs
(``NUM_JOBS`` and ``JOB_W``, module parameters whose defaults are the
shipped 32 jobs and 5 bits). All eight slots and four contexts are kept.
Each job has 0 to 3 indices of FP32 rows of dimension 16 (one beat) in a
table of 3 rows, so an index of 3 is out of range and takes the job's oob
rule (a free field). The optimizer of each job is free, so Adagrad slots
also read and write their state word. Index values are 0 to 3 in every
lane, so slots of one row meet. The data half (lg_update_data) is cut. Its
step and done reports are free inputs for any busy slot, and its write
handshake and row beats are free under the fairness rule below.
``abort_active[0]`` stays set from the cycle after the abort on. The inputs
follow these rules:

* no job of queue 0 is offered after the cycle of its abort;
* the stream-read memory takes a request whenever it holds fewer than 4,
  within 2 cycles, and answers the oldest one in order, each beat within 4
  cycles (``MEM_BOUND``), with a free response code;
* the tracker takes the write hazard of each lookup in order within 4
  cycles, and then delivers the row (or ends it with a read error) in the
  same order within 4 cycles;
* every ready signal (``ul_ready``, ``cv_ready_update``, ``sd_write_ready``,
  ``uw_ready``, ``uinv_ready``, ``ue_ready``), the data half's row beats and
  all of ``haz_write_ok`` are high at least once in any 2 cycles
  (``SINK_BOUND``);
* write bursts and error records are answered in order within 4 cycles.

Under these rules, 28 cycles (``ABORT_BOUND``) after the abort no slot or
job context belongs to queue 0, no slot of queue 0 holds a write hazard, and
``update_q_busy[0]`` is low. The ``bmc`` task checks every abort time up to
its depth less 30 cycles.

.. list-table:: Abort-progress proof of lg_update (``make formal-full``)
   :header-rows: 1
   :widths: 14 30 16 40

   * - Task
     - Size
     - Bound
     - Check and run time
   * - ``bmc``
     - as above
     - 28 cycles
     - bounded (depth 50, ``abc bmc3``), so every abort time from cycle 1
       to 20, passes in 608 s
   * - ``cover``
     - as above
     - none
     - cover (depth 44, ``smtbmc yices``), passes in 711 s

The times are from ``sby -f lg_update_abort_full.sby bmc`` and ``sby -f
lg_update_abort_full.sby cover`` in ``dv/formal``, each beside one other
solver run on a machine at a load average of 8 to 19. Both are under the
840-second limit of ``dv/formal/run.sh``, but not by much.

Until this change the harness's tracker model never took a hazard. It
asked for a take while the count of lookups not yet taken differed from
the count not yet delivered, and since both counts start at zero and grow
with each lookup, they never differed. No row was delivered either, so no
slot of either queue ever took its hazard, got its row or started a write.
That is why the third cover point (a hazard of queue 0 still held 4 cycles
after the abort) was not reached, and the earlier ``bmc`` pass (a bound of
40 cycles at depth 60, 321 s) showed nothing about hazards, row deliveries
or writes. The model now asks for a take whenever a lookup has not been
taken. A cover run of the old harness at depth 36 (456 s) reached the first
two points in steps 19 and 21 and the third in no step up to 35. The same
run on the fixed harness reached all three, the third in step 25 (314 s).

The ``cover`` task now has five points, all reached at depth 44:

.. list-table:: Cover points of ``lg_update_abort_full``
   :header-rows: 1
   :widths: 70 30

   * - Point
     - First step
   * - the abort meets a busy slot of queue 0
     - 19
   * - the abort meets a slot of queue 0 with its lookup out, and a
       context of queue 0
     - 21
   * - the abort meets a slot of queue 0 that has started its write
     - 24
   * - a hazard of queue 0 is still held 4 cycles after the abort
     - 25
   * - a trace of the harness is still alive 40 cycles after the abort
     - 42

In the trace of the fourth point the abort comes in cycle 20, when the
slot's lookup has just been sent. The tracker takes the lookup in cycle 21
and its hazard in cycle 24, three cycles later, so the hazard is held in
cycle 25, after the slot was cancelled. The fifth point shows that the
assumptions leave a trace open through step 42, well into the steps at
which the ``bmc`` task checks the bound, so its pass does not come from
conflicting assumptions. The cover task runs at an ``ABORT_BOUND`` of 40,
which only moves that point.

We also ran the earlier bound of 40 cycles on the fixed harness at depth
64. Steps 0 to 61 (aborts up to cycle 20) passed within 16 minutes, and step
62 was still running when the run was stopped at a 30-minute limit. A bound
of 28 cycles is a stronger claim and costs fewer steps, so we tried it next
at depth 52. Steps 0 to 49 passed within 8 minutes, and step 50 ran for 17
minutes without a verdict until the run was stopped at a 25-minute limit.
Step 50 is the first step in which an abort (in cycle 21) can meet a slot
with its lookup out and a context of queue 0. The ``bmc`` task therefore
runs at depth 50. It checks aborts that meet a busy slot (cycle 19) and a
slot whose hazard is taken after the abort (cycle 20, as in the trace of
the fourth cover point). It does not reach the abort of the second cover
point (cycle 21) or an abort that meets a write (cycle 24), which are left
to the concurrent checker below. Bounds under 28 cycles were not tried.

The proof leaves out the data half and its arithmetic, rows of more than one
beat (so a write is a single burst and no gradient read spans two
requests), the memory's reordering across requests, out-of-order hazard
takes and deliveries, and padding indices. The data half may report a step
or a done for any busy slot at any time, even before its row arrives, which
allows more than the real data half does. Jobs of queue 1 run without a
bound of their own and may hold the front end, so the proof covers an abort
that meets queue 0's work at any stage that the window reaches but not a
long job of queue 1 ahead of it. A slot is busy in cycle 19 at the
earliest, so only the last two abort times of the window meet a slot.

The concurrent checker ``lg_update_abort_sva`` follows each slot and context
that belongs to an aborted queue at the abort, and the queue's
``update_q_busy`` bit, and checks that each is free within 1,000 cycles. It
is bound to lg_update_ctl in the update_ctl unit test
(``dv/unit/update_ctl/abort_bind.sv``), whose whole-unit batches abort
queues, and it is not bound at the top level. The runs below were made with
the same checker bound in a second build of the update unit that ran those
batches. With the bind in its place, ``make -C dv/unit/update_ctl test``
passed 3 of 3 seeds, with aborts done after at most 441 cycles.

A planted fault in a copy of lg_update_jobs, which keeps an aborted context
from ever being picked as finished (``!aborted_reg[c]`` added to the
finished-context search), fails the ``bmc`` form's context and
``update_q_busy[0]`` assertions in step 32 (an abort in cycle 3, 179 s),
with a bound of 28 at depth 40 on the fixed harness. On the earlier
harness, with a bound of 40, it failed in step 43. The same fault fails the
concurrent check in all 3 seeds of the whole-unit batches
(``a_update_abort_context``, context 0, 1,000 cycles after the abort). That
fault build was compiled with ``OPT_FAST=-O0`` to save time, which changes
no behavior. With the checker bound and the design unchanged, all 6 runs
passed (3 seeds of the data-half cases and 3 seeds of the whole-unit
batches, whose aborts finished within 441 cycles). Yosys gives lg_update the
same cells at the default parameters before and after ``NUM_JOBS`` and
``JOB_W`` were added to lg_update_ctl, lg_update_index, lg_update_jobs and
lg_update_slots (18,403 cells after ``prep -flatten``, with the same count
of every cell type).


Tracker depth
^^^^^^^^^^^^^

We tried several ways to take the tracker proofs past the first free with
every input free. None fits the CI budget, so ``bmc`` keeps its 12 cycles
and ``narrow`` fixes most inputs instead. The times below are
the cumulative solver times that ``abc`` or ``yosys-smtbmc`` printed, on
cores 0 to 3 of a machine shared with other runs at a load average of 15
to 18. Each run was stopped by hand where the table says so.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Result
   * - lg_track_small ``bmc``, every input free, 512 chunks
     - step 12 at 25 s, step 13 still open 2 minutes later, stopped
   * - the same with 128 chunks
     - step 12 at 78 s, step 13 (the first free) at 239 s, stopped in
       step 14
   * - the ``bmc`` properties under the fairness of ``fair``, no abort,
       128 chunks
     - step 12 at 38 s, step 13 at 129 s, stopped in step 14
   * - the ``bmc`` properties with ``abc pdr``, 128 chunks
     - still timing out on outputs in frame 5 after 5 minutes, stopped
   * - ``fair`` with a walk bound of 14 and an abort bound of 16, 128
       chunks, to 24 cycles
     - step 19 at 82 s, step 20 at 351 s, stopped in step 21
   * - ``cover`` to 16 cycles with a cover of an entry allocated again
       after its free, 128 chunks
     - the two present covers in steps 8 and 10, the reuse cover not
       reached by step 14, stopped after 10 minutes in step 15

With every input free, the tracker's solver time grew three to four times
with each step once the first walks were in reach, so a free and a reuse of
the freed entry (14 cycles or more) stay out of reach at this size. With
the inputs of ``narrow`` (see "The tracker's free and reuse") the growth
drops to about two times per step, which takes the proof to 18 cycles and
past the reuse. A first form of that task, with a two-cycle memory latency
and with the window slot and the landing error left free, still grew by
three to four times per step (steps 13 and 14 took 10 and 35 s) and was
stopped in step 15. The two tracker harnesses (``lg_track_formal`` at full
size and ``lg_track_small_formal``) are still separate, because they follow
different models (one freely chosen key and entry over wide inputs, against
every waiter and entry over narrowed keys), and a shared harness would
change what the full-size task checks.

Progress bounds in simulation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The progress bounds have concurrent copies in two bound checkers,
``lg_track_progress_sva`` and ``lg_fetch_port_progress_sva``. A bound
holds only while the memory answers within a fixed latency and the sinks
never stall, so each checker keeps its bounds in a package, where they
start at zero and the checks are off. The ``progress`` test of each unit
testbench sets them and sets up that environment, and at the top level
``lg_progress_bounds`` sets them in fair runs (see "Progress bounds at the
top level"). Both bounds of each test are the specification's 1,000 cycles
for an abort.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Assertion
     - Property
     - Worst case seen (seeds 1 and 2)
   * - ``a_track_walk_bound``
     - every waiter is walked within 1,000 cycles of its lookup
     - 562 and 610 cycles
   * - ``a_track_abort_bound``
     - 1,000 cycles after an abort, or after the queue's last lookup taken
       since, the queue has no busy flag and no unwalked waiter
     - 209 and 260 cycles
   * - ``a_fetch_node_return``
     - every read node (and with it its place in its ID's list) is back
       in the pool within 1,000 cycles of its AR
     - 728 and 753 cycles
   * - ``a_fetch_orphan_bound``
     - 1,000 cycles after an entry becomes an orphan, or after its last
       burst handed over since, none of its bursts is queued or in flight
     - 440 and 621 cycles

The track ``progress`` test keeps lg_fetch and lg_assemble always ready
and lands every fetch 150 to 200 cycles after its request, with random
gathers on eight lanes of three queues and queue 1 aborted three times.
The fetch ``progress`` test takes every AR at once, offers a beat in every
cycle once a burst's 150 to 200 cycles of latency have passed, never holds
the landing port, marks orphans as the ``orphan`` test does, and sends
rows and stream reads at about half of the ports' beat rate. At full rate
the memory model's random choice of ID for each beat starved one ID for
6,755 cycles in a trial run, so no fixed bound holds there.

Each assertion was shown to fire on a fault planted in a copy of the RTL:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Planted fault and result
   * - ``a_track_walk_bound``
     - The walk start in lg_track_walk needs an idle walk and a last send
       at once (``||`` made ``&&``), so no walk starts. The assertion fires
       in cycle 1,006 of the track ``progress`` test, 1,000 cycles after
       the first lookup.
   * - ``a_track_abort_bound``
     - lg_track also raises ``track_q_busy`` for every queue whose abort is
       active, so an aborted queue never reads as free. The assertion fires
       1,000 cycles after the first abort of the track ``progress`` test.
   * - ``a_fetch_node_return``
     - RREADY of lg_fetch_port needs ``land_hold`` high instead of low, so
       no R beat is taken. The assertion fires in cycle 1,008 of the fetch
       ``progress`` test.
   * - ``a_fetch_orphan_bound``
     - The row budget of lg_fetch_port compares the nodes in flight with
       ``>`` instead of ``<``, so no row burst is issued and an orphan's
       bursts wait behind the first row burst for ever. The assertion fires
       in cycle 1,136 of the fetch ``progress`` test.

The faults were applied to copies of the RTL in the build folder and built
at ``-O0``. They are not in the mutant table.

``lg_fetch_port_progress_sva`` takes the node count, the node index width
and the width of the node record (``Nodes``, ``NodeW`` and ``InfoW``) from
lg_fetch_port's ``NUM_NODES``, ``NODE_W`` and ``INFO_W`` through its bind,
so it follows the port at any size. With that change the fetch unit test
passed all 16 of its runs, and the planted row-budget fault above still
fires ``a_fetch_orphan_bound`` in cycle 1,136 of the ``progress`` test
(seed 1). The unit checkers of lg_index, lg_assemble, lg_output and
lg_update (``lg_index_abort_sva``, ``lg_assemble_abort_sva``,
``lg_output_abort_sva`` and ``lg_update_abort_sva``) are described with
their proofs under "Abort progress of the other units".

Progress bounds at the top level
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The top-level testbench binds ``lg_track_progress_sva``,
``lg_fetch_port_progress_sva`` and ``lg_reduce_abort_sva`` in every build.
``lg_progress_bounds``, bound into lg_top, reads the plusargs, sets the
bounds in the checkers' packages and prints the worst case of each bound at
the end of the run. The four bounds of the track and fetch checkers are
1,000 cycles each in a fair run (see "Fair runs") and can be changed with
``+walk_bound``, ``+track_abort_bound``, ``+return_bound`` or
``+orphan_bound`` (0 turns one off). The lg_reduce bound is a parameter of
its checker (1,000 cycles), and ``lg_progress_bounds`` clears its package
switch (``lg_reduce_abort_pkg::enabled``, on by default) unless ``+fair`` is
given. All five bounds are therefore checked at the top level in fair runs
only, and since every fair line is on the default build, the reduced builds
run with them off. The reduce unit test keeps its check on in every run
(``make -C dv/unit/reduce test`` passed 18 runs with the switch in place).

.. list-table:: Worst cases in the fair runs of the 20 cases
   :header-rows: 1
   :widths: 28 36 36

   * - Assertion
     - Worst case seen
     - Case
   * - ``a_track_walk_bound``
     - 830 cycles
     - ``abort_strict_landed_unlanded`` (seed 42)
   * - ``a_track_abort_bound``
     - 552 cycles
     - ``abort_strict_landed_unlanded`` (seed 42)
   * - ``a_fetch_node_return``
     - 646 cycles
     - ``abort_staged_unframed`` (seed 41)
   * - ``a_fetch_orphan_bound``
     - 543 cycles
     - ``abort_strict_landed_unlanded`` (seed 42)
   * - ``a_reduce_abort_freed``
     - not recorded by its checker
     - no abort fired it

These figures come from the run of the 20 cases described under "Fair
runs", which was made before the lg_reduce switch was added, so the lg_reduce
check was then on in the unfair runs as well and fired in none of them.

We keep 1,000 cycles for all four track and fetch bounds. A node returns
after its read latency plus the time its burst waits behind bursts that fell
due earlier, and a walk adds the tracker lookup, the wait for AR and the
landing. With both ports full at the 200-cycle latency of the targets
(``abort_all_queues``, fixed latency), a node took up to 487 cycles and a
walk 509. The cases with random latencies of up to 600 cycles reached 646
and 830, so the bound leaves about 170 cycles over a 600-cycle latency, and
a case with latencies above about 750 cycles would need larger walk and
node-return bounds. The tracker abort and orphan bounds count from the abort
(or from the queue's last lookup, or the entry's last burst handed over), so
they stay below the walk in every case. They were reached in only 11 of the
20 fair runs. In the other nine every such resource was already free when
the abort came, so those runs check nothing for these two bounds.

In fair mode the wait of a due burst also has a hard limit in the model.
Each beat is offered after at most ``fair_stall`` idle cycles, so a due
burst waits at most three cycles for each beat of the bursts that fell due
before it, plus the cycles in which the engine holds RREADY low. With the
512-beat budget of a port's row reads that comes to about 1,530 cycles. The
runs stay far below it because gaps are rare (``r_gap`` is 10 % by
default), and it is not the bound we check.

The unfair runs of the same 20 cases reached a walk of 887 cycles
(``abort_staged_unframed``), a node return of 651
(``abort_strict_landed_unlanded``), and 410 cycles for the tracker abort and
401 for an orphan (``abort_row_error_three_queues``), printed by the same
module with the bounds off. No ID was starved past the bound in those runs,
but nothing in the unfair model limits the wait, so the bounds stay off
there.

Each of the four track and fetch bounds was shown to fire on one fault,
planted in a copy of the read model in the build folder. In the copy, port 0
never sends an R beat for ID 5, so those bursts never return. The copy was
built on its own and ran ``abort_all_queues`` (seed 82) in fair mode. The
first assertion to fail stops the simulation, so each later run turned off
the bounds that had already fired.

.. list-table:: Planted fault (port 0 never answers ID 5)
   :header-rows: 1
   :widths: 30 30 40

   * - Assertion
     - Bounds turned off
     - Result
   * - ``a_fetch_node_return``
     - none
     - fires in cycle 2,288
   * - ``a_track_walk_bound``
     - node return
     - fires in cycle 2,894
   * - ``a_track_abort_bound``
     - node return and walk
     - fires in cycle 3,802
   * - ``a_fetch_orphan_bound``
     - node return, walk and tracker abort
     - fires in cycle 3,803
   * - ``a_reduce_abort_freed``
     - all four
     - does not fire before the run was stopped after 12 minutes (past
       cycle 3,109)

lg_reduce's bound did not fire on a second planted fault either, a copy of
the stream sink that never raises TREADY. In fair runs of
``abort_stalled_stream`` and ``abort_stream_buffer_full`` on that copy the
aborts finished in 87 and 67 cycles and the assertion stayed quiet, while
the other stream bags got no record (``abort_stalled_stream`` ended on the
testbench watchdog). lg_reduce therefore frees an aborted bag's lane without
waiting for the stream port. We have no fault at the ports that holds a
reduce lane, and no fault inside lg_reduce was planted for the top level, so
``a_reduce_abort_freed`` has not been shown to fire at the top level. The
reduce unit test shows it firing on a fault planted in lg_reduce (see
"Abort progress of the other units"). The faults were applied to copies in
the build folder and are not in the mutant table.


Unfinished proofs
~~~~~~~~~~~~~~~~~

``make formal-full`` runs these ten tasks outside CI. It fails, because
``lg_fetch_port_full`` ``small_pdr`` and ``lg_output_abort_full`` ``bmc``
have never finished, and the bound of ``lg_output_abort_full``
``bmc_small`` does not hold. It was not run as a whole for this release.
The other seven tasks have passed when run alone.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Task
     - State
   * - ``lg_track_full`` ``bmc``
     - lg_track at full size (512 entries), bounded to 8 cycles, with
       allocation, merging and fetch requests but no walk. It passed in
       347 s alone at a load average near 27 and ran past 840 s twice
       beside other tasks.
   * - ``lg_fetch_port_full`` ``bmc``
     - The ID pool properties at full size (256 nodes, 64 IDs), bounded to
       8 cycles. It passed in 506 s alone and ran past 840 s beside other
       tasks, mostly while building its model.
   * - ``lg_fetch_port_full`` ``cover``
     - The covers at full size (depth 8), 516 s in an earlier run.
   * - ``lg_fetch_port_full`` ``small_pdr``
     - The ID pool at the small size, unbounded with ``abc pdr``. It was
       stopped after 11 minutes with outputs still open in frame 6. A
       later try on a copy of its harness, with addresses, tags and
       response codes held constant, the landing address cut to 2 bits and
       the entry to 3 bits, proved 8 of its outputs and still timed out on
       the others in frame 5 when it was stopped after 10 minutes, so the
       task is unchanged.
   * - ``lg_assemble_abort_full`` ``bmc``
     - Abort progress of lg_assemble at one lane, bounded to 24 cycles at
       depth 29. It passed in 166 s alone (see "Abort progress of
       lg_assemble").
   * - ``lg_output_abort_full`` ``bmc``
     - Abort progress of lg_output, bounded to 48 cycles at depth 64.
       ``abc bmc3`` was stopped in step 42 at a 2,400-second limit, before
       the first step at which the bound is checked (see "Abort progress of
       lg_output"). ``bmc_small`` stays in its first bound step, 34, and
       its 32-cycle bound does not hold (see "Abort progress of
       lg_output").
   * - ``lg_output_abort_full`` ``cover``
     - Passed in 515 s alone (depth 24).
   * - ``lg_update_abort_full`` ``bmc``
     - Abort progress of lg_update, bounded to 28 cycles at depth 50. It
       passed in 608 s beside one other task (see "Abort progress of
       lg_update").
   * - ``lg_update_abort_full`` ``cover``
     - Five cover points at depth 44, passed in 711 s beside one other
       task.

The ``lg_track_nomerge`` comparison has no concurrent copy, because it is
between two copies of the design. The progress bounds of the tracker and
the fetch port have theirs in the ``progress`` tests of the unit
testbenches, described under "Progress bounds in simulation".

The RELAXED bound check is itself tested in ``dv/tests/test_check.py``
(``test_relaxed_bound_catches_wrong_sums``, part of ``make test``). Every
element of the ``relaxed_error_bound`` jobs is placed at the largest FP32
value inside the bound and the scoreboard passes it, one element one step
past the bound fails, and sums that lost the last row of each bag fail. The
test also fails when the bound in the reference model is doubled or cut to
``(n-2) * 2^-24 * sum |x_i|``, which we checked on a copy.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate one-line test bugs. Rows M01 to
M40 were drawn by ``make mutants-draw`` (``dv/mutants/draw_mutants.py``, which
picks lines with ``shuf`` and gives each the first operator of a fixed list
that applies). Each row is applied to a copy of the repository under
``build/mutants/`` and run against the test in its ``test`` column, which is
either a unit test of ``dv/suite.txt`` or one top-level case written
``top:<build>:<case>``. A row is killed when its test fails, an assertion or
the testbench's cycle watchdog included. A copy that does not build, a run
that passes its wall-clock limit and a simulation that crashes are no kill.
A later draw only adds rows, and a row leaves the table only when it does not
build or its line is gone.

A row whose fault cannot be seen at the ports is marked equivalent and needs
a proof (see Equivalence proofs). At most two rows may be waived, each with
its reason in the status column.

``make mutants-ci`` runs the whole table, and ``.ci/run`` calls it. It runs
every simulation row against its test and the proof of every row marked
equivalent, and it lists each waived row with its reason. It then prints the
numbers of rows killed, proved equivalent, waived and not killed, and fails
unless every row ends as the table records and no more than two are waived.
``make mutants`` runs the same rows without comparing them with the table,
and ``make mutants-eqy`` runs only the proofs.

The copies run in parallel. Each starts from the unchanged build of its
testbench, and an object file is compiled again only when the C++ it comes
from changed, so a row costs one Verilator run, a few compiles and its test
up to the first failure. A top-level row reuses the objects of
``build/verify/<build>``, which the test step of CI builds at the same time
under the same lock, and runs its case with ``dv/tests/run_tests.py``. A row
starts as soon as the build it needs is done, and the proofs start at once
beside the builds, on half as many workers as there are jobs.

The runner reads a unit test's output as it comes and stops at the first
``FAIL`` line. The recipe runs under bash, because a binary that dies on a
signal inside the recipe's loop is then reported by the shell and counted as
a crash, where dash would let the loop print an ordinary ``FAIL`` line.
Because a binary linked from reused objects can crash before its first test,
the runner builds a crashed copy again from scratch and counts only that
second run. This is how M27 first showed a segmentation fault and is now
killed by ``descriptor_read_error`` of ``queue_unit``.

Changes to the table
~~~~~~~~~~~~~~~~~~~~

We went through the history of every row (``git log -p --
dv/mutants/mutants.tsv``). No row has left the table, and most rows only
followed their lines to new line numbers. The rows whose text changed are
listed below. The test column of M33, M35 and M36 also moved between
``update_unit`` and ``update_ctl_unit`` when the update testbench was split,
which changes no fault.

.. list-table:: Rows whose text changed
   :header-rows: 1
   :widths: 10 55 35

   * - Row
     - Change
     - Outcome
   * - M10
     - Drawn on the second half of a wrapped line, ``(s2_exp_reg >= {3'b000,
       EXP_MAX});``. Before any run it moved to the line the formatter joined
       it into (``wire overflow = ...``) with the same ``>=`` to ``>`` fault.
     - Run again on its current line and killed (see Runs)
   * - M17
     - Drawn as ``== abort_queue`` to ``!= abort_queue``. When aborts became
       a queue mask, the match became ``abort_mask[...]``, and the fault is
       still the inverted match (``!abort_mask[...]``). When lg_reduce took
       its job-count parameters for the abort proof, the slice bound changed
       from ```LG_JOB_W`` to ``JOB_W`` in both the line and the fault.
     - Same fault on the line that now does the job
   * - M20
     - ``own_result && w_in_ready`` to ``||`` moved from a conditional
       expression in lg_output to an assign of its own in lg_output_write.
     - Same fault on the line that now does the job
   * - M03, M19, M33
     - Moved with their lines to lg_track_front, lg_output_write and
       lg_update_slots, with the text unchanged.
     - Same fault on the line that now does the job
   * - M27
     - Spacing only.
     - Same fault
   * - M35
     - Drawn as the reset value of ``killed_reg`` in lg_update_step
       (``1'b0`` to ``1'b1``) and proved equivalent by eqy. When the Adagrad
       step was split into a root and a divide stage, the row was redrawn as
       a different fault (``root_killed_reg <= 1'b1`` to ``1'b0`` on the kill
       capture) and its proof was removed.
     - A rewrite. The redrawn M35 stays in the table, and the original fault
       is back as M41 and M42 on the two lines that now do its job, the
       reset values of ``root_killed_reg`` and ``div_killed_reg``

Rows of the abort bound
~~~~~~~~~~~~~~~~~~~~~~~

M45 to M52 are not drawn. Each removes one rule that keeps an abort from
waiting behind other queues' traffic, and each is killed by the unit test
of that rule:

* M45 lets running queues' stream reads use 128 more beats than their share
  (fetch unit, ``cap`` and ``abort_first``).
* M46 lets a request dropped in lg_fetch's A3 move on into A4 (fetch unit).
* M47 issues an update row whose slot is not ready (assemble unit,
  ``update``).
* M48 counts a lane that waits only for its return bank in
  ``index_q_busy`` (index unit, ``abort_busy`` and ``abort_bank_wait``).
* M49 withdraws a stopped lane's lookup only while ``lk_ready`` is high
  (index unit, ``abort_lookup_stall``).
* M50 gives record priority to every queue but the aborting ones (queue
  unit, ``abort_records_first``).
* M51 removes the aborted-first term of lg_assemble's delivery issue
  (assemble unit, ``abort``).
* M52 stops the orphan drops of lg_cache's miss FIFO (cache unit,
  ``orphan_queue``).

A unit mutant is built from the objects of the unchanged build that its
fault leaves the same. A binary linked that way once crashed before its
first test and once ran on without end in the queue testbench, where a
build from scratch of the same copy failed its test at once. The runner
therefore gives such a run 600 seconds, and builds a crashed or timed-out
row again from an empty folder, where only the second result counts.

Planted pool leaks
~~~~~~~~~~~~~~~~~~

M43 and M44 are not drawn. They were written to show that the end-of-test
check of ``lg_pool_chk`` can fail, each with a fault that loses a pool entry
where no other checker or result comparison looks. Both run
``gather_fp32_basic`` in the default build (one queue, three SUM bags).

* M43 never returns a freed weight block of lg_index to ``wfree_reg``. The
  case has no weights, so the lost blocks hold no data that is read, and the
  three bags are too few to use up the 16 spare blocks.
* M44 counts down a finished read stream in every queue but its own
  (``done_queue != c`` in lg_fetch), so the stream count of queue 0 never
  returns to zero and the counts of the idle queues wrap. Only the abort
  sequencer of lg_reconf reads ``fetch_q_busy``, and the case has no abort.

The runner counts such a row as killed only when the case fails with the
pool checker's message (``pool not idle at the end``). A failure from any
other check would be reported as ``killed by another check`` and would not
match the table.

Outcomes
~~~~~~~~

.. list-table:: Mutant outcomes by test
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - Rows
     - Outcome
   * - ``assemble_unit``
     - M04, M05, M08, M47, M51
     - all killed
   * - ``fetch_unit``
     - M06, M07, M13, M45, M46
     - M13 waived, the rest killed
   * - ``fp_units``
     - M09 to M12, M14
     - M12 proved equivalent, the rest killed
   * - ``output_unit``
     - M18 to M20
     - all killed
   * - ``index_unit``
     - M21, M28, M29, M48, M49
     - all killed
   * - ``regs_unit``
     - M22 to M24, M26
     - all killed
   * - ``queue_unit``
     - M25, M27, M30, M50
     - M30 proved equivalent, the rest killed
   * - ``track_unit``
     - M01 to M03
     - M01 proved equivalent, M02 and M03 killed
   * - ``reduce_unit``
     - M15 to M17
     - all killed
   * - ``update_unit``
     - M31, M32, M34, M35, M41, M42
     - M41 and M42 proved equivalent, the rest killed
   * - ``update_ctl_unit``
     - M33, M36
     - all killed
   * - ``cache_unit``
     - M37 to M40, M52
     - M40 waived, the rest killed
   * - ``top:default:gather_fp32_basic``
     - M43, M44
     - both killed by the end-of-test check of ``lg_pool_chk``

M13 and M40 are the two rows the table waives. M13 steps the read ID
rotation of lg_fetch_port down instead of up, and the specification leaves
the choice of a free read ID open. M40 is the reset value of ``turn_reg`` in
lg_cache_data. It is not equivalent at the ports of lg_cache_data, because at
the first bank clash after reset the other fill write queue is popped first
(``wq_pop``), so an eqy proof would have to cover the whole of lg_cache. No
such proof has been tried.

M01 sets ``nomerge_reg`` of every tracker entry in reset. Reset also clears
``open_reg``, and the allocation that opens an entry writes the flag in the
same cycle, so the fault cannot be seen at the ports of lg_track. It can be
seen at the ``nomerge`` port of lg_track_entries, because that port shows the
flag of a free entry as well, but the tracker reads the port only in
``way_hit`` of lg_track_front, where it is masked by the entry's open flag.

M30 sets ``aborted_reg`` of a job slot when lg_queue frees it. Every write of
a new job into the slot clears the flag, and the flag of a free slot reaches
only the ``rec_status`` port of lg_queue_jobs. lg_queue_cmpl reads that port
only for the slot it takes a record of, which has ``rec_want`` set and is
therefore valid.

M12 makes lg_convert load its stage 0 registers on every advance instead of
only on an advance that takes a chunk. The registers are read only while
``valid_pipe_reg[0]`` is set, and that bit is set only after an advance that
took a chunk, when both versions load the same values.

M41 and M42 set ``root_killed_reg`` and ``div_killed_reg`` of lg_update_step
in reset. Each flag is read only after its stage has left idle (in
``RS_HAND`` for the root flag and ``DS_DONE`` for the divide flag), and the
pick or hand-over that leaves idle loads the flag, so the reset value is
never read.

M15 makes lg_reduce ask the shared reciprocal unit for every lane it drops on
an abort. The dropped bag has no result, so no data changes, but the lane
holds the unit before it reports done and delays the other MEAN lanes and the
abort. The reduce testbench therefore counts the unit's starts by the bag of
the started lane. It expects exactly one for a MEAN bag of two or more rows
that ends without an error, at most one for a MEAN bag of one row, and none
for any other bag, an aborted one included. With M15 applied, ``abort``
fails first, and ``abort_mean`` fails as well.

M35 leaves ``root_killed_reg`` clear when a slot is cancelled while its root
is being taken, so the cancelled slot's step would still be sent.
``update_unit`` kills it, because its testbench cancels and restarts slots at
times chosen to meet the root and divide stages. The rows of lg_update run
against ``update_unit`` for the data half's arithmetic and against
``update_ctl_unit`` for the rest, because the data half's testbench does not
contain lg_update_ctl or lg_update_write.

Runs
~~~~

The rows that the table records as killed, from M02 to M40, were last run in
the release's ``.ci/run``, with the runner that tells a crash from a kill.
The rows added or changed here were run with ``python3
dv/mutants/run_mutants.py --jobs 4 --check --only M10,M41,M42,M43,M44`` on
five cores of a shared machine whose load average stood between 40 and 68.
M41 and M42 were then proved again with ``python3 dv/mutants/run_eqy.py
--only M41,M42`` after the hand-over change described under Equivalence
proofs, and those times are given. The time of a simulation row runs from the
copy to the first failure, and the unchanged builds are left out.

.. list-table:: Rows run here
   :header-rows: 1
   :widths: 8 26 48 18

   * - Row
     - Test or proof
     - Result
     - Time
   * - M10
     - ``fp_units``
     - killed by the multiply vectors of ``tb_fp_pipe``, 2,666 of 100,910
       wrong (``675f465f`` times ``d7ea20d1`` gave ``ffcc32f2`` instead of
       negative infinity)
     - 125 s
   * - M41
     - eqy proof
     - proved
     - 91 s
   * - M42
     - eqy proof
     - proved
     - 62 s
   * - M43
     - ``gather_fp32_basic``
     - killed by ``lg_pool_chk`` alone (1 of 20 checks failed):
       ``u_index.wfree_reg = 0000fff8, 13 free, not 16``
     - 323 s
   * - M44
     - ``gather_fp32_basic``
     - killed by ``lg_pool_chk`` alone (1 of 20 checks failed):
       ``fetch_q_busy = ffff``
     - 321 s

A top-level row costs about five minutes, most of it the Verilator run of the
copy, because every unchanged object of the top-level build is reused.

The whole table has not yet been run to its end in one ``make mutants-ci``
here, so the time of that target on four cores is not known. Two such runs on
cores 0 to 3 were stopped while they were still building the unchanged
testbenches. The table was then run in two parts with the same runner,
``python3 dv/mutants/run_mutants.py --jobs 4 --check --only <rows>``: first
every row but those of ``track_unit`` and ``update_ctl_unit``, and then, once
those two builds were done, M01 to M03, M33 and M36. Together they ran every
row once, and every row ended as the table records it.

.. list-table:: The table run in two parts
   :header-rows: 1
   :widths: 34 16 50

   * - Part
     - Time
     - Runner's count
   * - 39 rows (all but five)
     - 1,703 s
     - ``33 killed, 4 proved equivalent, 2 waived, 0 not killed`` and
       ``39 rows as recorded, 0 not``
   * - M01 to M03, M33, M36
     - 307 s
     - ``4 killed, 1 proved equivalent, 0 waived, 0 not killed`` and
       ``5 rows as recorded, 0 not``

Over the 44 rows that makes 37 killed, 5 proved equivalent, 2 waived and
none not killed. The longest row was M27 (1,281 s), whose copy crashed with a
bus error on reused objects and was built again from scratch, as the runner
does for a crash. ``descriptor_read_error`` then killed it. M43 and M44 failed
with the pool checker's message. Both parts ran on a machine whose load
average stood near 50, so the times are well above what four free cores
would give.

The unchanged unit builds took 412 s (``fetch_unit``), 602 s
(``cache_unit``), 294 s (``output_unit``), 375 s (``reduce_unit``), 1,141 s
(``fp_units``), 537 s (``regs_unit``), 649 s (``assemble_unit``), 850 s
(``queue_unit``), about 31 minutes (``track_unit``) and about 23 minutes
(``update_ctl_unit``) on the loaded machine, and the default top-level build
took 2,631 s in a run of its own. In CI the top-level build is the one that
the test step makes, so the mutant step pays for the unit builds, the proofs
and the rows.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row marked equivalent has exactly one proof, and ``make mutants-ci`` and
``make mutants-eqy`` both run it through ``dv/mutants/run_eqy.py``. The proof
is ``dv/mutants/eqy/<row>.eqy`` for eqy, ``dv/mutants/eqy/<row>.ys`` for a
miter proved by induction, or the ``make formal`` tasks that the row's status
names as a ``dv/formal/run.sh`` command. The runner applies the row's fault to
a copy of its file under ``build/mutants-eqy/<row>/`` and fails unless every
part of the proof passes. A proof that errors or runs past its limit (30
minutes in ``make mutants-eqy``, one hour in ``make mutants-ci``) fails as
well, and so does a named ``make formal`` task that is skipped or missing.

.. list-table:: Equivalence proofs
   :header-rows: 1
   :widths: 8 26 40 26

   * - Row
     - Module
     - Proof
     - Time
   * - M01
     - lg_track_front, lg_track_entries
     - ``make formal`` tasks ``lg_track_nomerge`` and ``lg_track_entries``
     - 13 s for ``bash dv/formal/run.sh lg_track_nomerge lg_track_entries``,
       62 s in the runner and 89 s in ``make mutants-eqy``
   * - M12
     - lg_convert
     - miter, base case and induction
     - 583 s (``run_eqy.py --only M12``)
   * - M30
     - lg_queue_jobs with lg_queue_cmpl
     - miter, base case and induction, under the ``bag_done`` rule
     - 282 s (``run_eqy.py --only M30``)
   * - M41
     - lg_update_step
     - eqy from reset, abc pdr, 31 partitions
     - 91 s
   * - M42
     - lg_update_step
     - eqy from reset, abc pdr, 31 partitions
     - 62 s

The times were taken on the loaded machine described under Runs. The M41
set-up was also run on the fault of the current M35, which drops the kill capture
of ``root_killed_reg``, and eqy failed on the ``step_valid`` partition after
88 s, so the proof is not empty.

M01 is proved by two ``make formal`` tasks (see Formal proofs).
``lg_track_nomerge`` compares lg_track_front at full size with a copy that
sees the flag masked by ``e_open``, with every register and RAM wrapper cut
into inputs and outputs shared by both copies, so one step compares outputs
and next state from every state. ``lg_track_entries`` shows by k-induction
at 4 entries, which share no state, that an open entry has been allocated
since reset, and allocation writes the flag. The row used to have a second
proof, ``M01.ys``, which built the same two parts at the full 512 entries.
Its last passing run took 44 minutes on a loaded machine, under a limit of
90 minutes, which is too long for CI, so it was removed once the ``make
formal`` tasks covered the same two facts. A run of it here was stopped after
25 minutes, still in the first part.

M12 is proved with a miter (``lg_convert_miter.sv``). The runner renames the
module of the faulty copy to ``lg_convert_gate``, ``M12.ys`` has Yosys build
the miter of both versions on the same inputs and write it as SMT-LIB, and
yosys-smtbmc with bitwuzla runs the base case and a one-step induction. Both
must pass, so the proof is unbounded. It runs at the full 64 lanes. The miter
asserts that every output is equal, that every register outside stage 0 is
equal, and that the stage 0 registers are equal while ``valid_pipe_reg[0]``
is set. Together these are inductive. Both versions start from the same
register contents, and the reset is a free input, so every reset sequence is
covered. The 24 x 12 partial products of the multipliers are replaced by one
uninterpreted function (``lg_uf_mul.v``, declared in ``lg_uf_mul.tpl``).
This is sound, because a proof that holds for every function holds for
multiplication too, and it lets the solver match the two versions' products
by congruence. eqy could not prove M12, because the abc pdr engine has to
find the stage 0 invariant through the bit-blasted multipliers.

The M30 proof is compositional. The design and the faulty lg_queue_jobs each
drive their own copy of the unchanged lg_queue_cmpl, which hands back
``rec_take`` and ``free`` exactly as in lg_queue, and every other input of
the pair is shared (``lg_queue_jobs_miter.sv``). The miter asserts that
every output of the pair is equal, that every register is equal except
``more_reg`` and ``aborted_reg``, and that those two and ``rec_status`` are
equal for every valid slot. Three facts of the design make this inductive
and are asserted with it. A free slot has no update waiting or running and
wants no record. The pointer of the record arbiter stays below 33, so the
arbiter grants only a requesting slot. The proof assumes one interface rule,
that ``bag_done`` names only a valid slot. The output checker asserts this
rule in simulation (``a_bag_done_slot``), but no proof covers it. Without the
rule a ``bag_done`` on a free slot at its last bag asks for a record in the
design and not with the fault.

M41 and M42 are proved with eqy from reset, as the first M35 was.
``lg_update_step_reset.v`` holds lg_update_step in reset in the first cycle
(the only initial value in the proof) and compares the outputs from the next
cycle. The adders, the root and the divide unit are read as black boxes, so
eqy takes their outputs as shared cut points and proves their inputs equal,
and ``lg_update_step_units.ys`` connects their resets to the outside reset.
The state registers and both kill flags are left unmatched, so they stay
inside partitions, and the abc pdr engine proves each partition unbounded.
The hand-over from the root to the divide stage (``hand``) is left unmatched
as well. As a cut point it let the divide stage take a hand-over while the
root stage was idle, and M41 then failed on ``step_valid``. The wide outputs
and the pick arbiter are grouped into a few partitions to keep the run short.

The M12 proof was run on a copy of the table whose M12 fault is ``if
(dl_valid) begin``, which loads stage 0 while the pipeline holds. The base
case passed and the induction step failed on the stage 0 invariant. For M30
the copy's fault also set ``want_reg`` of the freed slot, so a free slot
asks for a record, and the induction step failed on the assertions of equal
outputs and equal slot flags. Neither copy is part of the table.

Gate level
----------

The synthesized netlists are simulated in Icarus Verilog, outside CI, to show
that the engine comes out of reset cleanly from an unknown state and that the
netlist computes what the RTL does. ``make gate-reset`` runs the reset check
and ``make gate-test`` runs the same check and then plays the top-level case
``gate_gather_update`` in the same simulation. Both read the netlists that
``make synth`` leaves in ``build/pnr`` (``NETLIST_DIR`` names another folder)
and need ``FLOW_HOME`` for the PDK's Liberty files. ``make gate-reset``
starts with every flop, latch and RAM word at X. ``make gate-test`` starts
every flop from a random value and every RAM word at X, for the reason given
under Cell and macro models.

At the engine level both targets run ``dv/gate/tb_gate_case.v``, selected by
``+reset_check`` and ``+case``, from two Icarus builds that differ only in
the flops' initial values. Each build is kept in ``build/gate/<run>/lg_top.vvp`` and made again only when a
netlist, a testbench file or the RTL changes, because the compile of many
netlists takes far longer than the simulation. Icarus is capped at 10 GB of
address space (``GATE_MEMORY_KB`` changes it).

.. list-table:: What the gate-level targets read
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Design simulated
   * - none
     - the linked whole-engine netlist (``build/pnr/whole/lg_top.v``) and all
       twelve unit netlists
   * - ``GATE_UNIT=lg_queue``
     - that unit's netlist alone (``make gate-reset`` only)
   * - ``GATE_MIX="lg_cache lg_regs"``
     - those units' netlists inside the RTL of lg_top and the other units,
       with the RAM wrappers built on the macros (``LG_USE_MACROS``).
       lg_top can be named as well and is then read from the linked netlist
   * - ``GATE_RTL=1``
     - the RTL alone with the RAM wrappers built on the macros, which tries
       the testbenches and the macro models without a netlist
   * - ``GATE_CELLS=platform``
     - with any of the above, the PDK's own cell models in place of the
       primitives described below
   * - ``GATE_INIT=random``
     - with any of the above but ``GATE_CELLS=platform``, every flop of the
       netlists starts from a random 0 or 1 drawn from ``GATE_INIT_SEED``
       (1 unless set) instead of X. ``make gate-test`` sets it unless told
       otherwise, and ``make gate-reset`` never does
   * - ``GATE_DUMP=tb_gate_case.u_dut.u_queue``
     - with any engine run, every net of that instance (the ports and, in a
       netlist, every internal net) is written to ``gate_dump.vcd`` in the
       case folder, to compare a netlist run with the RTL run cycle by cycle

Cell and macro models
~~~~~~~~~~~~~~~~~~~~~

We build the cell models from the Liberty functions of the cells the flow
maps to (``dv/gate/cell_udps.py``). Each combinational output becomes a
user-defined primitive whose table lists the prime implicants of the
function and of its complement, so an X input makes the output X only where
the function really depends on it. A mux whose data inputs agree therefore
stays known under an unknown select, as the silicon does. A flop without set
or reset becomes an edge-sensitive primitive. Any other cell would stay an
instance of the module that Yosys writes from the same Liberty file, and the
script prints how many cells took each form.

Every flop primitive has a clock-to-output delay of 0.1 ns, and the gates
have none. Without it Icarus passes a flop's new value through the gates in
the same time step as the clock edge, before the always blocks of the RTL
units, the RAM models and the testbench have sampled that edge. Those then
see a netlist output one cycle early, while the netlist itself sees the RTL
outputs on time, so a VALID and READY handshake across the boundary can
lose or repeat a transfer. In a small Icarus example, an RTL register fed by
a zero-delay flop primitive took the flop's new value at the edge, and with
the delay it took the old one.

A netlist that starts from X does not always leave reset with every reset
register known, even though the logic is correct. Synthesis folds a
synchronous reset into the logic of the next value, and for bit 0 of a
counter with an enable it builds ``(Q | a) & !(Q & b)``, where reset sets
``a`` to 0 and ``b`` to 1. That is 0 for either value of ``Q``, but a
four-valued simulator evaluates each gate alone and gets X from an X on
``Q``, so the flop stays X for as long as the counter is idle. No cell model
can fix this, because every gate is evaluated exactly. The reset check
(``make gate-reset``) therefore starts from X, as the sign-off rule asks,
and the case (``make gate-test``) starts every flop from a random value, as
the RTL tests do with ``+verilator+rand+reset+2``. The RAM macro models
still start at X.

The PDK also ships gate-level Verilog models of its RVT cells, built from
and/or primitives. They give X wherever an X reaches a reconvergent path, so
they are more pessimistic than the silicon. ``GATE_CELLS=platform`` reads
them in place of the primitives. We use that as a cross-check of
``cell_udps.py``, because a mistake there could hide an X. Its compile takes
three to four times the memory. The flop delay and ``GATE_INIT=random``
belong to the primitives and are not applied to these models.

The netlists instantiate two macros, fakeram7_256x256 and
fakeregfile_128x64. The PDK's Verilog models of these cannot be used. Its
fakeram7_256x256 model ORs the write data into the word, and its
fakeregfile_128x64 model has the ports of a single-port RAM rather than the
separate read and write ports of its Liberty and LEF views. The behavioral
models in ``dv/gate/`` follow the Liberty pins. A write with an unknown
enable or address makes every word it may have written X, and a read with
one makes the read data X.

Reset check
~~~~~~~~~~~

``dv/gate/reset_bench.py`` writes the check from the ports of the module,
as a testbench of its own for a unit and as an include of
``tb_gate_case.v`` for lg_top, so the engine's check and case share one
build. It holds ``rst_n`` low for 8 cycles and then high for 600 cycles,
the bound within which the engine must set STATUS.INIT_DONE (interface
specification, Reset). Outputs are sampled at every falling edge. The watched outputs are
those whose names contain valid, ready, irq, addr or done.

.. list-table:: Reset rules
   :header-rows: 1
   :widths: 75 25

   * - Rule
     - Checked on
   * - Every VALID and READY output and ``irq`` is low from the first rising
       edge in reset to the end of reset
     - lg_top
   * - Every VALID, READY, irq and done output is known at the end of reset
       and stays known for 600 cycles
     - lg_top and each unit
   * - Every address output is known at the end of reset and stays known for
       600 cycles
     - lg_top and each unit
   * - No address output is X while the VALID of its channel is high
     - lg_top and each unit

The first rule is the interface specification's (Reset). The others come
from the sign-off rule of the requirements, that the netlist started from X
leaves reset with every control output known, and we count the address
outputs among the control outputs. An address that is X while its VALID is
low breaks no protocol, so the last rule is reported apart from the third.

At lg_top the AXI VALID and READY inputs are low in reset and every other
input is X. After reset the testbench's memory and stream models drive their
READY inputs high and their VALID inputs low, because they hold no request,
and the data inputs stay X. A unit checked alone has every input held at
zero, which stands for idle neighbours. A unit's inputs in the engine are its neighbours' outputs,
so the mixed runs check the same netlist with its real neighbours from RTL.
The check prints the reset cycle after which the control outputs and all
watched outputs were known, and for each output that failed, the last cycle
it was X.

X flops after reset
~~~~~~~~~~~~~~~~~~~

At the end of the 8 reset cycles, with ``rst_n`` still low, the testbench
holds the clock and lists every netlist flop that is X by its RTL register
(``dv/gate/flop_check.py``, which ``cell_udps.py`` adds to each netlist
module). A flop is named after its register bit from its instance name,
from a named flop with the same next-state net, or from its output or
next-state net. Its register has a reset when an ``if`` on ``!rst_n`` in
its always block assigns it, and a condition such as ``RESET_DATA &&
!rst_n`` counts only where the instance sets the parameter. Each X flop of
a register with a reset is set to 0 and then to 1 through a trial input of
its cell model, its next state is read each time, and it is set back to X.

.. list-table:: Classes of X flops
   :header-rows: 1
   :widths: 25 55 20

   * - Class
     - Meaning
     - Verdict
   * - no reset
     - the RTL register has no reset
     - listed
   * - folded reset
     - the next state in reset is the same known value for either value
       of the flop, so synthesis folded the reset into the next-state logic
       where four-valued simulation cannot see it
     - listed
   * - missing reset
     - the next state in reset is known but follows the flop
     - fails
   * - not classified
     - the next state is X, the register is not found in the RTL, or the
       flop was not tried
     - fails

The reset log gets the table by register, failures first, and
``x_flops.txt`` names every X flop with its cell and class. ``make
gate-reset`` first runs ``dv/gate/flop_check_selftest.py``, a six-flop
netlist with a flop of each class (a folded counter bit and an unnamed copy
of it among them), which must be classed correctly and make the check fail.
Flops that share one next-state net are tried together, so pessimism that
spans several flops of different nets comes out not classified and fails.
The RTL lookup reads the always blocks with regular expressions.

.. list-table:: X flops after reset of units and sub-units alone (``make gate-reset GATE_UNIT=<module>``)
   :header-rows: 1
   :widths: 28 24 28 20

   * - Netlist
     - Flops (tried)
     - X at the end of reset
     - Flop check
   * - lg_update
     - 60,041 (953)
     - 57,950, no reset
     - passed
   * - lg_cache
     - 18,442 (2,682)
     - 15,760, no reset
     - passed
   * - lg_queue_fetch
     - 3,787 (359)
     - 3,428, no reset
     - passed
   * - lg_queue_cmpl
     - 3,068 (671)
     - 2,390, no reset
     - passed
   * - lg_index_frame
     - 4,380
     - 4,378, no reset
     - passed
   * - lg_reduce_readout
     - 7,330
     - 7,316, no reset
     - passed
   * - lg_update_sum
     - 13,397 (69)
     - 13,328, no reset
     - passed
   * - lg_output_rec
     - 239
     - 235, no reset
     - passed
   * - lg_update_jobs
     - 474
     - 101, no reset
     - passed
   * - lg_update_step
     - 970
     - 919, no reset
     - passed

The whole-unit netlists are those of the ``make synth`` run in the README,
and the sub-unit netlists those of their layout runs. No netlist so far has
had a flop with a reset still X at the end of reset, so the folded-reset
and missing-reset classes have been exercised only by the self-test. The
output check of the same runs failed on some address and data outputs of
units alone (lg_update, lg_cache and sub-units whose inputs are held at
zero), as it did before the listing was added. lg_output_resp and
lg_track_ring cannot be benched alone, because the bench finds no clock and
reset on one and no watched output on the other. The whole engine has not
been run with the listing.

Top-level case
~~~~~~~~~~~~~~

``dv/gate/tb_gate_case.v`` is a plain Verilog testbench that Icarus can run
at the gate level. It takes the register map from ``rtl/lg_defines.vh``,
the defines that lg_regs decodes. It reads the script and memory image that
``dv/tests/gen_case.py`` writes, drives the firmware calls over AXI4-Lite,
answers reads in order after 20 cycles and write responses after 4, applies
no backpressure and writes the same dump as the SystemVerilog testbench.
``dv/tests/check.py`` then compares the dump with the reference model. The
testbench also fails the run on any X on a VALID, READY or ``irq`` output after
reset, and on a script line or memory-image line that it does not model.

``gate_gather_update`` (``dv/tests/cases/update.py``) is short, because a
netlist runs far slower than the RTL. Two queues start, table 0 (FP32, 16
rows of dimension 16) is defined and made live, and a gather of three bags
runs beside an UPDATE that hits row 3 twice and row 5 once. A second gather
(WSUM, BF16 output) then reads the updated rows. The first cycle after reset
carries a register read, as the specification allows. The whole case takes
780 cycles. In ``make gate-test`` it follows the reset check, starts with
its own reset and counts its cycles from there.

A case that stalls runs on to its cycle limit, 200,000 cycles unless
``GATE_MAX_CYCLES`` sets another, and that takes hours on a large netlist.
An X on a handshake output is reported with the value of every VALID,
READY and ``irq`` output, and ``GATE_PLUSARGS=+trace_reads`` makes the
testbench print every read address accepted on the two read ports, which
shows how far a stalled run got.

Gate-level results
~~~~~~~~~~~~~~~~~~

These runs read the netlists of the released RTL, the linked lg_top and the
twelve unit netlists of one ``make synth`` run, and every cell became a
primitive. The runs of the first table were made with zero-delay flop
primitives and every flop at X, before the two changes described under
Cell and macro models, and the runs after them explain their failures. The
whole engine ran alone on core 4 (``taskset -c 4``) with a
10 GB address-space limit. The mixed runs shared cores 0 to 3 with other
work, and the load average of the machine stayed between 5 and 20, so the
times are wall-clock figures. Memory is the peak resident size of the
Icarus compile and then of the simulation, from ``/usr/bin/time``. A
``make gate-test`` run makes the reset check first in the same simulation,
so each row gives both results. A run whose case had not ended was stopped
by hand, and its simulation figures are those up to the stop. The rows of
lg_convert and lg_track and of lg_top, lg_reduce, lg_reconf and lg_regs
come from earlier runs on the same netlists, under ``taskset -c 4`` on a
machine whose load average stayed between 40 and 50.

.. list-table:: Engine runs on the released netlists (``make gate-test``)
   :header-rows: 1
   :widths: 22 16 24 18 20

   * - Run
     - Netlists
     - Reset check
     - Case
     - Compile, simulation
   * - none (whole engine)
     - lg_top and all twelve units (2,942,198 cells)
     - pass. Every watched output known, and the VALID, READY and ``irq``
       outputs low, from reset cycle 1 (``make gate-reset``, 169 s and
       2.2 GB)
     - fail. A VALID, READY or ``irq`` output is X at case cycles 60 to 69
       (the testbench reports the first ten). The table commands and both
       submissions then come at the cycles of the RTL run, but the case had
       not ended at case cycle 10,170, where it was stopped
     - 980 s and 8.3 GB, 1,928 s and 2.2 GB
   * - ``GATE_RTL=1``
     - none
     - pass, as the whole engine
     - pass, 50 checks, 780 cycles
     - 42 s and 640 MB, 208 s and 273 MB
   * - ``GATE_MIX="lg_convert lg_track"``
     - lg_convert, lg_track (767,208 cells)
     - pass, as the RTL (``make gate-reset``, 441 s and 720 MB)
     - pass, 50 checks, 780 cycles, the dump equal line for line to the RTL
       run
     - 1,473 s and 2.4 GB, 917 s and 720 MB
   * - ``GATE_MIX="lg_top lg_reduce lg_reconf lg_regs"``
     - lg_top, lg_reduce, lg_reconf, lg_regs (709,860 cells)
     - pass, as the RTL (``make gate-reset``, 562 s and 819 MB)
     - pass, 50 checks, 780 cycles, the dump equal line for line to the RTL
       run
     - 852 s and 2.7 GB, 1,186 s and 819 MB
   * - ``GATE_MIX=lg_index``
     - lg_index (118,344 cells)
     - pass, as the RTL
     - pass, 50 checks, 780 cycles, the dump equal line for line to the RTL
       run
     - 45 s and 956 MB, 205 s and 350 MB
   * - ``GATE_MIX=lg_update``
     - lg_update (442,432 cells)
     - pass, as the RTL
     - pass, 50 checks, 780 cycles, the dump equal line for line to the RTL
       run
     - 80 s and 1.8 GB, 255 s and 563 MB
   * - ``GATE_MIX=lg_fetch``
     - lg_fetch (128,207 cells)
     - pass, as the RTL
     - pass, 50 checks, 780 cycles, the dump and the read trace equal to the
       RTL run's
     - 41 s and 967 MB, 185 s and 358 MB
   * - ``GATE_MIX=lg_assemble``
     - lg_assemble (313,861 cells)
     - pass, as the RTL
     - pass, 50 checks, 780 cycles, the dump and the read trace equal to the
       RTL run's
     - 47 s and 1.4 GB, 192 s and 452 MB
   * - ``GATE_MIX=lg_cache``
     - lg_cache (143,135 cells)
     - pass, as the RTL
     - pass, 50 checks, 780 cycles, the dump and the read trace equal to the
       RTL run's
     - 47 s and 1.0 GB, 175 s and 368 MB
   * - ``GATE_MIX=lg_output``
     - lg_output (134,086 cells)
     - pass, as the RTL
     - pass, 50 checks, 780 cycles, the dump and the read trace equal to the
       RTL run's
     - 145 s and 1.1 GB, 296 s and 381 MB
   * - ``GATE_MIX=lg_queue``
     - lg_queue (185,065 cells)
     - pass, as the RTL
     - fail. Both jobs are submitted, but no read follows, where the RTL
       run reads the two descriptors at cycles 239 and 245. The run ends at
       the cycle limit (``GATE_MAX_CYCLES=1500``)
     - 738 s and 1.2 GB, 151 s and 403 MB (with ``+trace_reads``, 901 s
       and 1.2 GB, 116 s and 403 MB)
   * - ``GATE_MIX="lg_update lg_queue lg_index"``
     - lg_update, lg_queue, lg_index (745,841 cells)
     - pass, as the RTL
     - fail. The case had not ended at case cycle 15,700, where it was
       stopped
     - 1,208 s and 2.6 GB, 1,905 s and 773 MB
   * - ``GATE_MIX="lg_assemble lg_cache lg_output lg_fetch"``
     - lg_assemble, lg_cache, lg_output, lg_fetch (719,289 cells)
     - pass, as the RTL
     - fail. Both descriptors and four index or offset lines are read, and
       then the case stalls. The run with ``+trace_reads`` ends at the
       1,500-cycle limit
     - 238 s and 2.5 GB, 471 s and 746 MB until stopped (with
       ``+trace_reads``, 175 s and 2.5 GB, 257 s and 746 MB)

Every unit's netlist has left reset cleanly in Icarus, in the whole
engine and in at least one mixed run. lg_top's own netlist is 19 cells,
the gates that hold its VALID and READY outputs low in reset. The case
passes with the netlists of lg_convert and lg_track, of lg_top, lg_reduce,
lg_reconf and lg_regs, and of lg_index, lg_update, lg_fetch, lg_output,
lg_cache or lg_assemble alone, each time with the dump of the RTL run. It stalls with
lg_queue's netlist alone, with the group of lg_assemble, lg_cache,
lg_output and lg_fetch, and in the whole engine, which also shows an X on
a handshake output at case cycle 60. The two causes found since are given
below, and neither is a fault of the design.

lg_queue's netlist never fetches a descriptor, so its stall comes before
any read. In the group of lg_assemble, lg_cache, lg_output and lg_fetch,
the read trace (``GATE_PLUSARGS=+trace_reads``) shows both descriptors
read at cycles 239 and 245, as in the RTL run. Its next four reads (index
and offset lines) come at cycles 273 to 281, one cycle earlier than in the
RTL run, and no read follows, where the RTL run goes on at cycle 306 with
22 more reads. Yet lg_assemble, lg_cache, lg_output and lg_fetch each pass
alone with the read trace of the RTL run, so the group's stall needs at
least two of these netlists together. Pairs of them have not been run.

Causes of the case failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

We found both by dumping lg_queue's nets in the RTL run and in the netlist
run (``GATE_DUMP=tb_gate_case.u_dut.u_queue``), taking every net just
before each rising clock edge and comparing the two runs edge by edge, and
then following the first X back through the netlist from driver to driver.
Edges are counted from the start of the simulation. The case's cycle count
starts just before edge 610, so case cycle 239, where the RTL run's first
descriptor read leaves on rd0, follows edge 847, where lg_queue requests it.

lg_queue stalls because bit 0 of its ring heads and completion-ring tails
stays X after reset. In the netlist run ``sq_req_valid`` turns X at edge
668, where the RTL run has 0, and the RTL run requests the first descriptor
at edge 847. The X comes from ``u_fetch.issue_state_reg``, whose next state
depends on ``need`` and so on ``tail != head`` of queue 1, and bit 0 of
``u_fetch.head_reg[1]`` (``q_sq_head[16]``) has been X since the start. Its
flop is fed by an OA21 whose inputs are the flop's own output, a net that
reset holds at 0 and a NAND of the flop's output with a net that reset
holds at 1. That is the counter form described under Cell and macro
models, 0 in reset for either value of the flop and X in simulation. At
edge 640, after both resets and before any job, 2,009 of the netlist's
36,647 flops are known. Of the registers that lg_queue resets, bit 0 of
``head_reg`` of five queues, bit 0 of ``u_cmpl.tail_reg`` of seven queues
and eight bits of ``u_jobs.inflight_reg`` are still X, while every other
X flop belongs to a register without a reset (descriptor buffers, job
records, bag counters loaded with the job). Edge 668 is case cycle 59, and
the descriptor request passes lg_fetch to a read port in one cycle, so in
the whole engine the same X would reach the read ports' VALID at case cycle
60, where the whole-engine run reported its first X. The whole engine has
not been run again to show this, because its compile needs 8.3 GB.

The group of lg_assemble, lg_cache, lg_output and lg_fetch stalls because
of the zero-delay flops. Its read trace runs one cycle early from the
first index read on, and the testbench reports no X on a handshake output.
With the flop delay, the same group, netlists and testbench pass.

The runs below were made on the same netlists, beside a CI run, with each
Icarus process held to two of cores 4 to 7. The lg_queue runs also wrote
the dump of every lg_queue net, which lengthens their simulation. "Equal to
the RTL run" means that the dump and the read trace (``+trace_reads``) are
the same line for line as those of ``GATE_RTL=1``, which passes the case
with 50 checks in 780 cycles (27 s and 641 MB, 211 s and 273 MB).

.. list-table:: Engine runs on the released netlists with the changed models (``make gate-test``)
   :header-rows: 1
   :widths: 26 14 14 26 20

   * - Netlists
     - Flop delay
     - Flops start
     - Case
     - Compile, simulation
   * - lg_assemble, lg_cache, lg_output, lg_fetch
     - none
     - X
     - fail. Index and offset reads at cycles 273 to 281, one cycle early,
       then none until the 1,500-cycle limit
     - 236 s and 2.5 GB, 239 s and 746 MB
   * - lg_assemble, lg_cache, lg_output, lg_fetch
     - 0.1 ns
     - X
     - pass, 50 checks, 780 cycles, equal to the RTL run
     - 157 s and 2.6 GB, 369 s and 787 MB
   * - lg_queue
     - none
     - X
     - fail. ``sq_req_valid`` X from edge 668 and no read until the
       1,500-cycle limit
     - 738 s and 1.2 GB, 106 s and 404 MB
   * - lg_queue
     - 0.1 ns
     - X
     - fail, as without the delay
     - 824 s and 1.2 GB, 131 s and 428 MB
   * - lg_queue
     - 0.1 ns
     - random (seed 1)
     - pass, 50 checks, 780 cycles, equal to the RTL run
     - 917 s and 1.2 GB, 288 s and 428 MB
   * - lg_index
     - 0.1 ns
     - random (seed 1)
     - pass, 50 checks, 780 cycles, equal to the RTL run
     - 46 s and 964 MB, 219 s and 359 MB
   * - lg_update, lg_queue, lg_index
     - 0.1 ns
     - random (seed 1)
     - pass, 50 checks, 780 cycles, equal to the RTL run
     - 1,021 s and 2.7 GB, 391 s and 833 MB
   * - whole engine (lg_top and all twelve units)
     - 0.1 ns
     - random (seed 1)
     - pass, 50 checks, script ended at cycle 780 as in the RTL run (dump
       not compared line for line)
     - 1,168 s and 8.5 GB, 484 s and 2.4 GB

The reset check that runs first passed in every one of these runs, with
every watched output known from reset cycle 1. The whole-engine run was
``make gate-test NETLIST_DIR=...`` on cores 4 to 7 beside a CI run on cores
0 to 3. The other single units and groups have not been run with the
changed models. Other units' netlists may hold reset
registers at X in the same way, which ``make gate-reset`` does not see
unless such a register drives a watched output.

.. list-table:: Reset check of a unit alone (``make gate-reset GATE_UNIT=<unit>``)
   :header-rows: 1
   :widths: 16 12 12 30 30

   * - Unit
     - Cells
     - Watched outputs
     - Result
     - Compile, simulation
   * - lg_reconf
     - 7,737
     - 10
     - pass, every watched output known from reset cycle 1
     - 8 s and 41 MB, 5 s and 16 MB
   * - lg_regs
     - 42,668
     - 8
     - pass, every watched output known from reset cycle 1
     - 60 s and 144 MB, 19 s and 43 MB

Runs on earlier netlists
~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made on netlists of an earlier RTL, under ``taskset -c 0-3`` on
a machine whose load average stayed between 28 and 40, so the times are
wall-clock figures of a loaded machine. Memory is the peak resident size of
the Icarus compile and then of the simulation. lg_cache and lg_assemble come
from a whole-engine ``ABC_AREA=1 make synth`` run. lg_reconf and lg_regs
were synthesized one at a time by the flow's Yosys step with the same
settings (``ABC_AREA=1``), because the whole-engine run had not reached them.

.. list-table:: Reset check of each unit alone (``make gate-reset GATE_UNIT=<unit>``)
   :header-rows: 1
   :widths: 13 10 9 20 24 24

   * - Unit
     - Cells
     - Watched outputs
     - Result
     - Known from
     - Compile, simulation
   * - lg_reconf
     - 7,737
     - 10
     - pass, and pass with the PDK models
     - reset cycle 1, all outputs
     - 4 s and 41 MB, 3 s and 16 MB (PDK models 9 s and 106 MB, 6 s
       and 37 MB)
   * - lg_regs
     - 42,668
     - 8
     - pass, and pass with the PDK models
     - reset cycle 1, all outputs
     - 165 s and 144 MB, 54 s and 43 MB (PDK models 194 s and 469 MB, 235 s
       and 168 MB)
   * - lg_assemble
     - 313,861
     - 5
     - pass
     - reset cycle 1, all outputs
     - 566 s and 886 MB, 215 s and 239 MB
   * - lg_cache
     - 237,971
     - 7
     - fail, and the same with the PDK models
     - reset cycle 1 for the control outputs. ``lc_addr`` stays X through
       the 600 cycles, never while ``lc_valid`` is high
     - 122 s and 649 MB, 50 s and 183 MB (PDK models 172 s and 2.5 GB, 351 s
       and 886 MB)

Every cell of these netlists became a primitive, so no cell module was
needed.

.. list-table:: Top-level runs with netlists inside the RTL
   :header-rows: 1
   :widths: 26 22 30 22

   * - Run
     - Netlists
     - Result
     - Compile, simulation
   * - ``make gate-reset GATE_RTL=1``, before the address resets
     - none
     - fail. VALID, READY and ``irq`` low and known from reset cycle 1.
       ``m_axi_rd0_araddr``, ``m_axi_rd1_araddr`` and ``m_axi_wr_awaddr``
       stay X (bits 63 to 6) through the 600 cycles, never while their
       VALID is high
     - 98 s and 633 MB, 77 s and 269 MB
   * - ``make gate-reset GATE_RTL=1``, with the address resets
     - none
     - pass, every watched output known from reset cycle 1
     - 37 s and 638 MB, 50 s and 272 MB
   * - ``make gate-reset GATE_MIX=lg_cache``
     - lg_cache
     - fail, exactly as the RTL
     - 332 s and 1.2 GB, 183 s and 429 MB
   * - ``make gate-reset GATE_MIX="lg_regs lg_reconf"``
     - lg_regs, lg_reconf
     - fail, exactly as the RTL
     - 277 s and 768 MB, 177 s and 299 MB
   * - ``make gate-test GATE_RTL=1``
     - none
     - pass, 50 checks, 780 cycles
     - 174 s and 634 MB, 330 s and 269 MB
   * - ``make gate-test GATE_MIX=lg_cache``
     - lg_cache
     - pass, 50 checks, 780 cycles, the dump equal line for line to the
       RTL run
     - 514 s and 1.2 GB, 635 s and 430 MB
   * - ``make gate-test GATE_MIX=lg_reconf``
     - lg_reconf
     - pass, 50 checks, 780 cycles, the dump equal line for line to the
       RTL run
     - 1,084 s and 646 MB, 946 s and 270 MB

The address outputs failed the reset rule in the RTL as well, so the
netlists were not at fault. The AR address came from ``ar_addr_reg`` in
lg_fetch_port and the AW address from the output word of lg_output_write's
AW skid buffer, and neither was reset. Both are now reset (the skid buffer
takes ``RESET_DATA``, which also keeps its output word until a word is
taken), and ``make gate-reset GATE_RTL=1`` passes. The unit and mixed runs
in this section used netlists of the RTL before this change.
lg_cache's ``lc_addr`` is an internal address between units, not a port of
the engine, and is still not reset.

Runs stopped or not made
~~~~~~~~~~~~~~~~~~~~~~~~

The whole engine's 2,942,198 cells became primitives in 105 s, a 290 MB
netlist. Two earlier compiles of it beside other work were stopped near
6 GB when the machine ran out of memory (5.9 GB after 95 s of CPU time with
143 MB left free, and 5.96 GB after 383 s with 480 MB left free). With
more memory free the compile ended at 8.3 GB, in line with the 2.3 to
2.9 KB per cell of the mixed compiles, so no leaner form of the netlist was
needed. Dropping the netlist's wire declarations in favour of implicit nets
had been tried on lg_reconf and saved nothing (37.1 MB against 38.0 MB). A
Verilator build of the netlist was not tried.

The whole-engine case runs at about 5.5 cycles a second. It was stopped at
case cycle 10,170, after the X above, because reaching the 200,000-cycle
limit would take about ten hours. Its dump was lost with the stop, so the
case was run again from the same build without the reset check to a
400-cycle limit (345 s and 2.2 GB), which gives the cycles in the table.
That build predates the report of which output is X. The group of lg_update, lg_queue and
lg_index was stopped the same way, before the single-unit runs showed that
lg_queue alone stalls.

Larger mixed runs were stopped for want of memory before the groups above
were chosen. The compile of lg_top, lg_reduce, lg_convert, lg_track,
lg_reconf and lg_regs together (1,477,068 cells) was stopped at 3.1 GB and
again at 3.7 GB, each time with less than 600 MB left free on the machine.
Its first compile had failed on lg_top's own netlist, whose unit instances
pass parameters that the unit RTL keeps as localparams, so a mixed run now
reads lg_top from the linked netlist. Two compiles of the lg_reduce group
were stopped the same way, at 1.1 GB and 1.7 GB. The PDK's own cell models
(``GATE_CELLS=platform``) were not run on this release's netlists, and no
unit other than lg_reconf and lg_regs was checked alone.

Coverage
--------

The CI sets of ``make test`` can run on testbenches built with Verilator's
line and cover-property counters (``--coverage-line --coverage-user``).
``make test COVERAGE=1`` runs them that way, and each run leaves its data
file. ``make coverage-check`` then merges the data with
``verilator_coverage`` and checks it with ``dv/coverage/report.py``.
``make coverage`` does both in turn. CI runs the two steps separately, so
the CI sets run only once, on the coverage builds (see the README for the
steps of ``.ci/run``). The reference model's own tests hold no RTL and run
unchanged.

The coverage builds live in ``build/cov/``, apart from the normal ones, so a
plain ``make test`` and the mutant runner never pick up an instrumented
model. ``make lint COVERAGE=1`` lints those builds, with the cover checkers
in them, and ``make test COVERAGE=1`` reuses them, as the plain targets do
with theirs. A unit Makefile takes ``COVERAGE=1`` together with a ``BUILD``
folder of its own (``dv/unit/verilator.mk`` stops without one), and each run
of its testbench writes its own data file under ``BUILD/coverage``.
``dv/tests/run_tests.py --coverage`` builds the top-level testbench in
``build/cov/<build>`` with the cover checkers added and writes
``coverage.dat`` beside each test's logs. ``dv/run_suite.py --coverage``
does both for every entry of the suite, after deleting the data of the last
run. To look at one unit, for example:

.. code-block:: text

    make -C dv/unit/cache test COVERAGE=1 BUILD=$PWD/build/cov/unit/cache
    python3 dv/coverage/report.py

The report then prints the table for the data it finds and fails, because
the data of every other run is missing.

Points are added up by file and position over every instance and every
testbench, so a line of lg_track counts once, whether the unit testbench or
a top-level test reached it. Only files under ``rtl/`` are counted. Code
that a build leaves out, such as lg_cache in the no-cache build, has no
points in that build's data, and the builds that contain it supply them.

.. list-table:: What the report counts
   :header-rows: 1
   :widths: 18 82

   * - Measure
     - Points
   * - Lines
     - Every source line that Verilator places in a statement block. A line
       is hit when any block that contains it has run. Continuous
       assignments have no line points in Verilator, so this measure
       covers procedural code only.
   * - Branches
     - Each arm of an ``if``, ``else if``, ``else`` and ``case`` item, and
       each side of a conditional operator.

Both must reach 90 % of the RTL's points, engine-wide, and every cover point
below must be hit at least once. The report works out from ``dv/suite.txt``
and ``dv/tests/tests.txt`` which runs the CI sets make, and merges the data
of exactly those runs, so a folder left from an older list never counts. It
fails when any of these runs left no data file or an empty one, when a data
file is older than the RTL, when a data line cannot be parsed or names a
file outside the tree, when one of the twelve units has no line or no branch
points, and when a cover point is missing from the data or a cover point in
the data is missing from the list read from the checkers. Lines and branches
that were not hit are written with their source to ``build/cov/missed.txt``.

A line that no input can reach may be left out, either by a
``/* verilator coverage_off */`` comment in the RTL that gives the reason or
by a line ``rtl/FILE:LINE | reason`` in ``dv/coverage/exclusions.txt``. The
comment must give its reason on its own line or just above, and must be
closed by ``coverage_on`` in the same file, or the report fails. A
listed line takes out the ``if``, ``else`` or ``case`` arm that starts on it
with all of that arm's lines, and otherwise only itself, so an exclusion never
hides the rest of a block. A listed line that has no point fails the report,
and the report prints every exclusion. A whole file or unit is never left
out. Two lines are excluded at present, the ``default`` arms of the state
cases in lg_queue_admit and lg_reduce_readout. Both state registers are reset
to idle and only ever given their six named states, so codes 6 and 7 never
occur.

Cover points
~~~~~~~~~~~~

The cover points are cover properties in three checkers that only the
coverage builds compile. ``lg_cover_chk`` is bound to lg_top and reads the
lane flags of lg_index, the T3 stage of lg_track and the table slots of
lg_regs by name, ``lg_cover_update_chk`` is bound to lg_update_slots and
``lg_cover_cache_chk`` to lg_cache. Their binds are in
``dv/checkers/lg_cover_bind.sv`` and, for the cache,
``dv/checkers/lg_cover_cache_bind.sv``. Verilator merges the cover properties of a
generate loop into one point, so every combination is written out.
``get_coverage()`` returns 0 in Verilator, and the report reads the counts
from the merged data instead.

``lg_cover_cache_chk`` is also bound to lg_cache in the coverage build of the
cache unit testbench, through the same bind file. The report counts a
point by its label and checker file, so the unit runs add to the same points
as the top-level runs.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 36 64

   * - Cover property
     - Hit when
   * - ``c_abort_lane_idle``
     - An abort is written while at least one index lane is idle.
   * - ``c_abort_lane_streaming``
     - An abort meets a lane of its queue that is still reading its bag.
   * - ``c_abort_lane_last_picked``
     - An abort meets a lane of its queue that has picked its last item but
       has not sent the end of its bag.
   * - ``c_abort_lane_ended``
     - An abort meets a lane of its queue whose bag has ended but whose
       record has not been taken.
   * - ``c_abort_lane_record_taken``
     - An abort meets a lane of its queue whose record has been taken and
       which waits for its reads and waiters to drain.
   * - ``c_abort_lane_stopped``
     - An abort meets a lane of its queue that an earlier abort or error has
       already stopped, before its record is taken.
   * - ``c_gather_allocates_wait_write``
     - A gather lookup allocates a tracker entry in T3 for a row with an
       engine write pending, so the entry starts in WAIT_WRITE.
   * - ``c_gather_merges_wait_write``
     - A gather lookup merges in T3 into an entry that is in WAIT_WRITE.
   * - ``c_two_generations_under_load``
     - Both generation slots of one table hold jobs while the tracker
       commits a lookup.
   * - ``c_activate_with_old_jobs``
     - An activation flips a table whose live generation still has jobs.
   * - ``c_oob_error``, ``c_oob_skip``, ``c_oob_clamp``
     - A gather job is admitted with that bounds mode.
   * - ``c_<format>_<pool>`` (24 points, ``c_fp32_sum`` to ``c_int4_max``)
     - A gather job is admitted on a table of that row format with that
       pool mode.
   * - ``c_abort_meets_stream_stall``
     - An abort is written while the stream sink holds off a valid beat.
   * - ``c_stream_stall_holds_aborting_queue``
     - A queue that is aborting still has results in lg_output while the
       stream sink holds off a valid beat.
   * - ``c_two_slots_busy`` to ``c_eight_slots_busy``
     - Exactly that many of the eight update slots are busy in one cycle.
   * - ``c_hit``
     - A lookup is served from the cache.
   * - ``c_miss_with_fill``
     - A lookup misses and allocates a way to fill.
   * - ``c_fetch_without_fill``
     - A lookup goes to memory without a fill. This happens when every way
       of the set is pending or has a copy queued, the row is already being
       filled, the table is being swept, or the tracker entry may not fill
       (an UPDATE read, a table without the cache or an invalidated entry).
   * - ``c_found_read_from_memory``
     - A row is found in the cache but read from memory, because the copy
       queue holds its backlog.
   * - ``c_fill_dropped_by_sweep``
     - A good fill lands while an invalidation sweep runs and is dropped.
   * - ``c_fill_dropped_by_update``
     - A good fill lands in the same cycle as an update invalidation of its
       set and is dropped.

A few points need two events in exactly the same cycle or a lane held in a
short state, and each has a test written for it:

.. list-table:: Tests aimed at the rare cover points
   :header-rows: 1
   :widths: 36 64

   * - Cover property
     - Test
   * - ``c_abort_lane_record_taken``
     - ``abort_stopped_and_freed_lanes``, first three rounds. The first bag
       of queue 1 ends on an OOB index at position 1 while its second index
       block takes 500 to 560 cycles, and the queue is aborted 200 to 400
       cycles after the first block is requested.
   * - ``c_abort_lane_stopped``
     - ``abort_stopped_and_freed_lanes``, last four rounds. Every other bag
       reads a row that returns SLVERR, which stops its lane. The write port
       refuses AW (two rounds) or holds off WREADY in 70 % of cycles under
       2 KB results (two rounds), so the output engine is late to take the
       error records. The queue is aborted 300 cycles after the job's first
       index read.
   * - ``c_fill_dropped_by_update``
     - The cache unit test ``fill_uinv``. Lookups of 40 rows of one set keep
       fills of that set leaving while updates of 24 rows of the same set
       (16 of them also looked up) invalidate it. Half the invalidations
       follow the row's landing within four cycles. The test counts the fill
       records that leave in the cycle of an invalidation of their set and
       fails if there are none.

Note that an OOB index ends a bag in the index lane (``ended_reg``) and
never stops it. Only a row read error selected in lg_assemble, or an abort,
sets ``stopped_reg``. The top-level case
``cache_fills_meet_update_invalidations`` was written for
``c_fill_dropped_by_update`` but did not hit it in its last coverage run.

No test tells the same-cycle drop from its absence. With the drop taken out of
a copy of lg_cache, all 30 cache unit runs still passed, and so did
``fill_uinv`` with seeds 1 to 6 once it sent invalidations within four cycles
of the landing. We expect this,
because the tag match of an update invalidation also covers pending lines and
its clear takes priority over the validate, so a fill of the updated row is
dropped either way. The drop only affects fills of other rows of that set.

Results
~~~~~~~

The figures below are those of the last measured ``.ci/run`` of this release
(README, Running), from ``make test COVERAGE=1`` and then ``make
coverage-check`` over 226 unit test runs and 261 top-level runs in the four
builds. Every run passed, and the check passed with every cover point hit.
The one line and eight branches missed are listed by the report in
``build/cov/missed.txt``.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26

   * - Unit
     - Lines
     - Branches
   * - lg_regs
     - 200 of 201 (99.5 %)
     - 149 of 150 (99.3 %)
   * - lg_queue
     - 197 of 197 (100.0 %)
     - 217 of 217 (100.0 %)
   * - lg_index
     - 200 of 200 (100.0 %)
     - 286 of 286 (100.0 %)
   * - lg_track
     - 154 of 154 (100.0 %)
     - 166 of 166 (100.0 %)
   * - lg_fetch
     - 50 of 50 (100.0 %)
     - 111 of 111 (100.0 %)
   * - lg_cache
     - 90 of 90 (100.0 %)
     - 145 of 145 (100.0 %)
   * - lg_assemble
     - 190 of 190 (100.0 %)
     - 258 of 258 (100.0 %)
   * - lg_convert
     - 22 of 22 (100.0 %)
     - 21 of 21 (100.0 %)
   * - lg_reduce
     - 94 of 94 (100.0 %)
     - 104 of 104 (100.0 %)
   * - lg_output
     - 203 of 203 (100.0 %)
     - 176 of 176 (100.0 %)
   * - lg_update
     - 350 of 350 (100.0 %)
     - 510 of 513 (99.4 %)
   * - lg_reconf
     - 69 of 69 (100.0 %)
     - 78 of 79 (98.7 %)
   * - lg_top
     - 4 of 4 (100.0 %)
     - 2 of 2 (100.0 %)
   * - common
     - 199 of 199 (100.0 %)
     - 264 of 267 (98.9 %)
   * - Engine
     - 2,022 of 2,023 (100.0 %)
     - 2,487 of 2,495 (99.7 %)

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cover property
     - Checker
     - Hits
   * - ``c_abort_lane_idle``
     - ``lg_cover_chk``
     - 100
   * - ``c_abort_lane_streaming``
     - ``lg_cover_chk``
     - 34
   * - ``c_abort_lane_last_picked``
     - ``lg_cover_chk``
     - 6
   * - ``c_abort_lane_ended``
     - ``lg_cover_chk``
     - 421
   * - ``c_abort_lane_record_taken``
     - ``lg_cover_chk``
     - 20
   * - ``c_abort_lane_stopped``
     - ``lg_cover_chk``
     - 1
   * - ``c_gather_allocates_wait_write``
     - ``lg_cover_chk``
     - 100
   * - ``c_gather_merges_wait_write``
     - ``lg_cover_chk``
     - 146
   * - ``c_two_generations_under_load``
     - ``lg_cover_chk``
     - 13,327
   * - ``c_activate_with_old_jobs``
     - ``lg_cover_chk``
     - 53
   * - ``c_oob_error``
     - ``lg_cover_chk``
     - 116
   * - ``c_oob_skip``
     - ``lg_cover_chk``
     - 2,133
   * - ``c_oob_clamp``
     - ``lg_cover_chk``
     - 49
   * - ``c_fp32_sum``
     - ``lg_cover_chk``
     - 1,338
   * - ``c_fp32_mean``
     - ``lg_cover_chk``
     - 92
   * - ``c_fp32_wsum``
     - ``lg_cover_chk``
     - 86
   * - ``c_fp32_max``
     - ``lg_cover_chk``
     - 120
   * - ``c_bf16_sum``
     - ``lg_cover_chk``
     - 385
   * - ``c_bf16_mean``
     - ``lg_cover_chk``
     - 46
   * - ``c_bf16_wsum``
     - ``lg_cover_chk``
     - 27
   * - ``c_bf16_max``
     - ``lg_cover_chk``
     - 40
   * - ``c_fp16_sum``
     - ``lg_cover_chk``
     - 16
   * - ``c_fp16_mean``
     - ``lg_cover_chk``
     - 16
   * - ``c_fp16_wsum``
     - ``lg_cover_chk``
     - 20
   * - ``c_fp16_max``
     - ``lg_cover_chk``
     - 12
   * - ``c_fp8_sum``
     - ``lg_cover_chk``
     - 5
   * - ``c_fp8_mean``
     - ``lg_cover_chk``
     - 5
   * - ``c_fp8_wsum``
     - ``lg_cover_chk``
     - 1
   * - ``c_fp8_max``
     - ``lg_cover_chk``
     - 5
   * - ``c_int8_sum``
     - ``lg_cover_chk``
     - 22
   * - ``c_int8_mean``
     - ``lg_cover_chk``
     - 14
   * - ``c_int8_wsum``
     - ``lg_cover_chk``
     - 16
   * - ``c_int8_max``
     - ``lg_cover_chk``
     - 17
   * - ``c_int4_sum``
     - ``lg_cover_chk``
     - 2
   * - ``c_int4_mean``
     - ``lg_cover_chk``
     - 6
   * - ``c_int4_wsum``
     - ``lg_cover_chk``
     - 5
   * - ``c_int4_max``
     - ``lg_cover_chk``
     - 2
   * - ``c_abort_meets_stream_stall``
     - ``lg_cover_chk``
     - 4
   * - ``c_stream_stall_holds_aborting_queue``
     - ``lg_cover_chk``
     - 180
   * - ``c_two_slots_busy``
     - ``lg_cover_update_chk``
     - 30,735
   * - ``c_three_slots_busy``
     - ``lg_cover_update_chk``
     - 9,320
   * - ``c_four_slots_busy``
     - ``lg_cover_update_chk``
     - 5,036
   * - ``c_five_slots_busy``
     - ``lg_cover_update_chk``
     - 3,578
   * - ``c_six_slots_busy``
     - ``lg_cover_update_chk``
     - 5,343
   * - ``c_seven_slots_busy``
     - ``lg_cover_update_chk``
     - 4,752
   * - ``c_eight_slots_busy``
     - ``lg_cover_update_chk``
     - 70,031
   * - ``c_hit``
     - ``lg_cover_cache_chk``
     - 12,871
   * - ``c_miss_with_fill``
     - ``lg_cover_cache_chk``
     - 27,571
   * - ``c_fetch_without_fill``
     - ``lg_cover_cache_chk``
     - 4,021
   * - ``c_found_read_from_memory``
     - ``lg_cover_cache_chk``
     - 4,226
   * - ``c_fill_dropped_by_sweep``
     - ``lg_cover_cache_chk``
     - 23
   * - ``c_fill_dropped_by_update``
     - ``lg_cover_cache_chk``
     - 24

``c_fill_dropped_by_update`` is reached only in a one-cycle window. A fill's
validate record keeps its ok bit until the edge after an update
invalidation of its set, because ``kill_set`` clears the queued ok bits one
cycle later, so the point is reached only when the record leaves its queue
in the cycle of that invalidation. The cache unit test ``fill_uinv`` aims at
that cycle, and its two seeds give 11 and 13 of the point's 24 hits. The top-level case
``cache_fills_meet_update_invalidations`` passes without reaching it.
``c_fill_dropped_by_sweep`` has the same window at the start of a sweep, and
``cache_sweeps_under_fill_load`` reaches it by starting 32 sweeps of a
second cached table while fills land in most cycles.
``c_abort_lane_record_taken`` and ``c_abort_lane_stopped`` are hit by
``abort_stopped_and_freed_lanes``.

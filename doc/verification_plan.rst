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
``dv/tests/known_failures.txt`` (top level) with its reason.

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
       bf16, fp16 and e4m3 code. lg_convert on all six formats with random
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
       completion write errors, generation capture while the live slot
       flips, reset in mid-traffic.
   * - lg_index
     - Empty, all-pad and pad-tailed bags, 65,535- and 65,536-index bags,
       I32 and I64, negative indices, CLAMP at both ends, OOB ERROR in
       mid-bag with later bags on the same lane, read errors, staging depth,
       the window limit, lookup rate.
   * - lg_track
     - Random lookups with heavy merging, full buckets, back-to-back lookups
       in one bucket, landing in the same and adjacent cycles as a merge, 512
       small rows in flight, hazards, orphans, and each counterexample of
       the tracker models. Exactly-once delivery and pool return.
   * - lg_cache
     - Hits and misses over a skewed row distribution, two misses to one set
       in flight, all four ways fill-pending, rows of one to eight beats at
       every landing offset and a nine-beat row, 40 hits of one row followed
       by four misses in its set (R2-4), range invalidations and a
       define-style invalidation with lookups and fills in flight, fills that
       land around the start of a sweep, update invalidations, SLVERR on a
       fill, orphaned hit copies, pass-through rate. Copied beats are checked
       against a versioned row memory.
   * - lg_fetch
     - Address and split corners, ID and node reuse under reordering and
       back-pressure, the 512-beat cap, stream reads mixed with rows, pool
       return.
   * - lg_assemble
     - STRICT and RELAXED delivery against a model of the row bytes, errors
       ending bags, lanes passed over, sustained landing and delivery rates.
   * - lg_reduce
     - Interleaved lanes, back-to-back rows, FP32 half groups at full rate,
       MAX over NaN and signed zeros, empty bags in every mode, MEAN of one
       and of 65,535 rows.
   * - lg_output
     - Unaligned strides with WSTRB, 4 KB splits, BF16 and FP32, stream
       back-pressure and bag order, write errors, completion records.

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

The quick set runs in CI on the default build. The full set adds longer random
mixes and the measurements.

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

Every abort is timed at the ports from the start of the Q_CMD write to the
register read that shows ABORTED. The specification counts from the write
response, a few cycles later, and the poll reads without random delays, so
the figure errs high by the write and at most one read. A test fails on any
abort over 1,000 cycles. When ABORTED is read, the testbench also requires
Q_STATUS.quiet and IRQ_STATUS bit 19. For an ABORTED job, the bags with output must
be exactly the first ones, as many as the record counts, and the job must lie
below SQ_HEAD at the abort. Jobs above it must complete normally after
RESUME. The three invariants are then checked as in every test, and most
abort cases end by polling TBL_REFCNT to zero. The pools inside the engine
(tracker entries, read IDs, chunks, staging blocks) are not visible at the
ports, so a small leak is not caught.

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
   * - ``pause_two_deep_backlogs``
     - Two queues run a BF16 load alone, then beside two PAUSED queues with
       deep backlogs. The second run may take at most 10 % longer, from
       submission to the last completion record write.
   * - ``measure_abort_time``
     - Long set. BF16 load of the throughput case on four queues, one of
       them aborted six times. Reports the worst abort time.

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
     - Every framed bag yields exactly one result or error record, every
       completion record names the generation live at the job's admission,
       and the engine returns every read and goes idle at the end.
   * - Unit checkers
     - Handshake and pool rules inside lg_fetch, lg_assemble, lg_reduce,
       lg_output and lg_cache (victim never pending or under copy, no line
       valid and pending, no queue overflow).

Measurements
------------

``make test-long`` runs the BF16 dimension-128 throughput case (one million
rows, uniform random, 32 indices per bag, STRICT, cache off, fixed 200-cycle
latency) and reports row beats over the two ports' capacity and lane
occupancy, the longest queue stall caused by a table activation under that
load, and the worst abort time under it (``measure_abort_time``).

``make test`` reports the cache figures of ``cache_skewed_hits``. A row read
is an AR burst into the table's rows between two marks, and each row there is
one aligned 256-byte burst. The hit figure is 100 x (1 - row reads / counted
lookups) for the cache-on runs (cold, then warm), and the same ratio of the
cache-off run shows what merges in the tracker alone save.

Models and proofs
-----------------

``make model`` runs the Murphi models of the tracker protocol.
``dv/formal/`` holds SymbiYosys proofs at small sizes. Neither runs in CI.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate one-line test bugs, drawn by
``make mutants-draw`` and run by ``make mutants``. Each is applied to a copy
of the repository and run against the unit test named for it.

Not yet covered
---------------

Coverage collection and the INT8 throughput measurement are not built, so
the INT8 dimension-256 rate with the cache on (DR-10) is not measured. See
the known-issues list. The plan also adds this case from the design review
once UPDATE runs: an UPDATE of a row with a gather of it waiting, then an
abort of the update's queue before it writes, and a read error on the
update's row (R2-2).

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

UPDATE tests
~~~~~~~~~~~~

UPDATE tests run in the default and no-cache builds. The no-update and minimal
builds reject UPDATE with NO_UPDATE, which ``caps_and_update_rejects`` checks in
every build. The checker works out from the model what each index of a job
does (skipped, applied, or given an error record) and then compares, bit for
bit, every error record with its write ID, the completion record's status and
counts, the final value of every row and state word that was updated, and
the value carried by each row and state write in the order the writes were
made. A byte that a write strobe left out, a row written once too often or a
state word written by SGD fails the test. Bytes outside the rows, state words,
error records and results that the jobs may write must stay untouched.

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
     - Handshake and pool rules inside lg_fetch, lg_assemble, lg_reduce and
       lg_output.

Measurements
------------

``make test-long`` runs the BF16 dimension-128 throughput case (one million
rows, uniform random, 32 indices per bag, STRICT, cache off, fixed 200-cycle
latency) and reports row beats over the two ports' capacity and lane
occupancy, and the longest queue stall caused by a table activation under
that load.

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

Coverage collection, the cache and abort tests, and the INT8 throughput
measurement are not built. See the known-issues list. When they are, the plan
adds these cases from the design review:

* a burst of about 40 cache hits to one set followed by four misses to the
  same set, with 200-cycle memory, so a victim way still has a queued copy
  (R2-4);
* eight chained updates with gathers of each row from two queues, and an
  abort of one queue just before the first release, measuring the abort
  time against 1,000 cycles (R2-6).

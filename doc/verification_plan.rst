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

The quick set runs in CI on the default build. The reduced builds (no cache,
no update, minimal) run the reduced set, which holds the tests whose outcome
or path depends on LG_HAS_CACHE or LG_HAS_UPDATE (the CAPS register, UPDATE
jobs and their rejection, and table define and activate, which wait for the
cache invalidation) and a smoke set: register access, start-up, one gather,
every row format, merging, reset in mid-traffic and one random mix. The
other quick tests exercise only units that are the same in every build, so we
run them once. The full set adds longer random mixes and the measurements.

Every testbench, unit and top level, is built with Verilator's
``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` on the test's own seed, so every register without
a reset starts from a random value and a test that depends on an initial
value fails on some seed. Verilator keeps 2-state variables (``bit``, ``int``)
at zero, as the language defines, so only 4-state state is randomized.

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
``make mutants-draw`` (``dv/mutants/draw_mutants.py``, which picks lines with
``shuf`` and gives each the first operator of a fixed list that applies) and
run by ``make mutants``. Each row is applied to a copy of the repository under
``build/mutants/`` and run against the unit test named for it. A row is killed
when its test fails, an assertion or the testbench's cycle watchdog included.
A copy that does not build, or a run that passes its wall-clock limit, is not
a kill. A later draw only adds rows, and a row leaves the table only when it
does not build or its line is gone.

The copies run in parallel. Each starts from the unchanged unit build, and an
object file is compiled again only when the C++ it comes from changed, so a
row costs one Verilator run, a few compiles and its test up to the first
failure. ``make mutants-ci`` runs the rows of every unit whose tests pass in
CI and fails unless each ends as the table records.

Not yet covered
---------------

Coverage collection, the cache, UPDATE and abort tests, and the INT8
throughput measurement are not built. See the known-issues list. When they
are, the plan adds these cases from the design review:

* a burst of about 40 cache hits to one set followed by four misses to the
  same set, with 200-cycle memory, so a victim way still has a queued copy
  (R2-4);
* an UPDATE of a row with a gather of it waiting, then an abort of the
  update's queue before it writes, and a read error on the update's row
  (R2-2);
* eight chained updates with gathers of each row from two queues, and an
  abort of one queue just before the first release, measuring the abort
  time against 1,000 cycles (R2-6).

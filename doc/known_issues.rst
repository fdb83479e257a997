Known issues
============

Each entry is a limit of the design as built, a check that was not run, or a
target that is missed, with its reason. Figures name the make target that
measured them. The one top-level test listed as failing in
``dv/tests/known_failures.txt`` is the cache comparison of
``measure_int8_cached`` in ``make test-long``. No test of ``make test``
fails.

Targets missed
--------------

* On the hot-row INT8 load (INT8 row-wise rows of dimension 256, nine of ten
  indices on 256 hot rows) both figures meet the 90 % target, but the
  cached run of ``measure_int8_cached`` (seed 80) reaches 94.70 % against
  95.30 % for the same bags with the cache off, 0.6 points (434 cycles of
  69,201) below it, the same figures on the released RTL as before.
  ``measure_int8_uncached`` (seed 80) runs the other way, 95.21 % cached
  against 95.04 % with the cache off (both from ``make test-long`` on this
  release). Two design changes brought the load from 87.7 % (cache on) and 89.4 % (cache off) to these
  figures: merges into landed entries, so a hot row still in the landing
  buffer serves new lookups with no fetch or copy, and cache copies at two
  beats per cycle. The copy-backlog rule (a row found while two hit copies
  are queued is read from memory) was kept, because without it the cache
  unit test ``hot_rate`` took 2,369 cycles for 600 lookups instead of 600.
  The remaining gap is of the size by which the two runs move with the order
  in which they run (about 1.3 points, seen while the test was written), and
  it has not been traced further.

* With its six steps CI aims at half an hour on four cores. The ``.ci/run`` of this
  release took 76 minutes 2 seconds on four cores (README, Running), and 43
  minutes 34 seconds on eight. Two attempts have been made to bring it down:
  the parallel suite and mutant runners with lint builds reused by the
  tests, and the models at ``-O0`` with the steps side by side. This release
  runs the CI sets once, on the coverage builds, instead of twice. The
  default build's quick set on the coverage build and the tracker's formal
  cover task are the longest steps.

* ``make formal`` passes (27 tasks) but its tracker proofs are shallow. They
  are bounded from reset, and with every input free they stop at 12 cycles,
  before the first entry is freed (cycle 13), so the entry-freeing
  properties rest on the track unit test's concurrent assertions. Deeper
  runs did not fit the CI budget: with the landing ring cut to 128 chunks
  for the proofs, step 13 with free inputs took 239 seconds and step 14 did
  not finish, and abc pdr made no progress in five minutes. The 20-cycle
  abort and walk bounds under fair inputs are proved only for an abort or a
  lookup in the first two cycles, and the tightest abort bound is not known.
  lg_fetch_port has no finished abort-progress proof (a 16-cycle bound stalls
  at step 18 and an 8-cycle bound fails) and no unbounded ID-pool proof.
  Both are in ``make formal-full``, which fails and is outside CI.
* Abort progress has a bounded proof at small size for lg_track and
  lg_reduce only. The lg_reduce proof (4 jobs, one or two bag lanes, rows of
  one readout group) leaves out two MEAN lanes at once and rows of two
  readout groups, which the reduce unit test runs in simulation. lg_index,
  lg_assemble, lg_output and lg_update have no abort-progress proof and were
  not attempted, because a small harness first needs job-count parameters in
  each (lg_output and its blocks index the job table in about 50 places).
  lg_cache holds no per-queue resource. Their abort handling is checked in
  simulation by their unit tests and the top-level abort tests with
  ``lg_pool_chk``. The verification plan (Formal proofs) lists what each
  proof covers.
* The concurrent copies of the tracker's walk and abort bounds and of
  lg_fetch_port's node-return and orphan bounds (1,000 cycles each) are
  checked only in the ``progress`` tests of the track and fetch unit
  testbenches, which use a fixed-latency memory and sinks that never stall.
  Elsewhere they are off, because the memory model's random choice of read
  ID can starve one ID for thousands of cycles when a port is full. The
  concurrent check of lg_reduce's abort bound runs in the reduce unit test
  only, not in the top-level tests.

* ``make pnr`` has laid out eight modules clean (listed in the README):
  lg_fp_add_pipe, lg_fp_mul_pipe, lg_output_addr, lg_output_stream,
  lg_reduce_lane, lg_reconf (on its second attempt, with unbuffered ports and
  a sparser placement), lg_update_jobs and lg_track_pick. lg_output_pack is
  not laid out after two attempts. The second had a die sized for 25 %
  utilization and unbuffered ports, and its first detailed-routing pass
  still ended with 6,652 violations, mostly end-of-line keep-out on M2,
  before the router was stopped at 7.0 GB as its second pass began. Its best
  figure is the first attempt's 5,139 violations at 80 % of the first pass.
  The detailed router of lg_reconf peaked at 7.1 GB. The other 32 modules of
  ``syn/pnr_units.txt`` have not been laid out, and the die sizes of the
  modules that carry the job descriptors are not checked.

Design limits
-------------

* An Adagrad slot looks up its row once its gradient and state word are in,
  before its step factor is known. When the row arrives first (a merge into
  a landed entry or a cache copy), lg_update holds ``cv_ready_update`` low
  until the step is sent, which stalls lg_convert. In the update unit test
  such a wait lasted up to 195 cycles. The top-level quick set does not
  measure this stall.
* The ``lane_bank_idle`` bit of the bank a lane is not on also waits until
  the lane's window has nothing left to deliver or drop, because a frame
  empties the window. A draining lane therefore waits for up to 64 drops and
  the row in delivery before it can be framed again, but never for a walk.
* Update rows are delivered by lg_assemble through one delivery context in
  walk order, so a long update row delays the update rows behind it.
* A merge into a landed entry is refused once the landing ring's head is 256
  chunks past the entry's chunks, so that the entry drains and its chunks
  can be reused. A hot row is then fetched again (24 times in 6,000 lookups
  of the tracker unit test ``hot``).
* A stream job's completion record can be written while its last packets
  still wait in the 64-beat stream buffer for a stalled sink, as the
  interface specification (Stream port) allows.
* A row found in the cache while two hit copies are queued is read from
  memory, so on a hot workload the share of lookups served by the cache
  falls. ``cache_skewed_hits`` (seed 50) gives 74.9 % cold and 87.6 % warm.
* A fill beat that finds its port's eight-deep bank write queue full fails the
  fill. The row is still delivered, but its line stays invalid. In the cache
  unit test (``make -C dv/unit/cache test``, seeds 1 and 2) this happened to 5
  of 23,679 fill beats in ``skew`` and 2 of 1,011 in ``define``, and never in
  the other tests.
* Fills that finish while an invalidation sweep runs are dropped for every
  table, not only the one being swept.
* The cache's fill side needs ``ld_*`` to come at least one cycle after the
  entry's last beat on ``l0_*`` or ``l1_*``. lg_assemble's landing FIFOs give
  two or more.
* An orphan's row burst is dropped only once it reaches the head of its
  port's burst queue in lg_fetch. An orphan still in the address stages,
  behind a burst that waits for the port's 512-beat budget, waits with it.
* The tracker picks its free, unhashed, woken and walked entries a cycle
  ahead, so an entry freed in one cycle can be allocated for an unhashed
  lookup two cycles later, not one.
* Two rules of the row cache were added after the design review and have had
  no review of their own: the copy backlog above, and a row whose fill is
  still pending in its set is not filled a second time.
* lg_cache's ``lc_addr`` (the address it hands lg_fetch) is not reset. It is
  never X while its valid is high, and it is not a port of the engine.

Checks not run or not met
-------------------------

* The whole-engine timing of ``make synth`` has ideal wires and buffers
  inserted without a placement, so it shows that the logic fits 2.5 ns, not
  that a layout will. Timed with resizing alone, one unbuffered net of
  lg_reduce that drives 448 pins failed by 1,074 ps.
* lg_reduce's netlist keeps its lane stages as modules of their own
  (``SYNTH_HIERARCHICAL=1``), so no optimization crosses them. It has not been
  synthesized flat on the released RTL, because ABC was stopped by the kernel
  at 8 GB and at 11 GB in the two flat runs made beside other work.
* ``make gate-test`` passes on the whole engine only from a random start of
  the flops. From X, four-valued simulation keeps bit 0 of some of
  lg_queue's reset counters (its ring heads and tails and in-flight counts)
  X after reset, because synthesis folds the synchronous reset into the
  counter logic in a form whose result is 0 for either value of the flop,
  and the case stalls. The other units' netlists have not been checked for
  reset registers left X in the same way. ``make gate-reset`` sees such a
  register only when it drives a watched output.
* ``lg_pool_chk`` reads, at the end of every top-level test, the pools of
  every unit: tracker entries, waiter counts, walks and wakes, landing chunks
  and the window, delivery and reduction lanes, read nodes and IDs, index
  blocks, staging entries and bag lanes, the job slots with their in-flight
  counts and completion records, the generation reference counts, the
  write-hazard table, and in the builds that have them the cache's
  fill-pending ways and the update slots and contexts. Two planted leaks
  (mutant rows M43 and M44, a weight block of lg_index and a stream count of
  lg_fetch) show that its end-of-test check fails. Its reads of cache fills,
  update slots, job contexts and bag lanes have not been shown to fail on a
  planted leak, because a one-line leak there trips another checker or stops
  the test first. Pending wakes and unstages were never seen active in the
  five tests that were traced. A pool lost before a reset in mid-test is not
  seen.
* The mutant table has 44 rows, and ``make mutants-ci`` runs all of them:
  37 are killed, M01, M12, M30, M41 and M42 are proved equivalent, and M13
  and M40 are waived with their reasons. The M30 proof assumes that
  ``bag_done`` names only a valid job slot, which the output checker asserts
  in simulation (``a_bag_done_slot``) and no proof covers, and the M01
  entries proof runs at four entries.
* A top-level test run is stopped after 900 seconds of wall-clock time. With
  the machine loaded far beyond its cores (a load average of about 40), tests
  such as ``pause_two_deep_backlogs`` can run past that limit. They pass in a
  few minutes on four free cores.
* The Murphi models (``make model``) do not run in CI. One run with
  ``JOBS=2`` passed every model as expected in 6 minutes 55 seconds, the
  longest model in 190 seconds.
* The activation-stall figure compares the longest gap between one queue's
  row reads after an activation with the same before it, so it shows only
  that an activation adds no visible stall.
* No test tells lg_cache's drop of a fill that leaves in the cycle of an
  update invalidation of its set (``val_good``) from its absence. With the
  drop taken out of a copy of lg_cache, every cache unit run still passed,
  ``fill_uinv`` included. We believe the drop is only conservative, because
  an update invalidation's tag match also covers pending lines and its clear
  takes priority over the validate. The point ``c_fill_dropped_by_update`` is
  hit by the unit test ``fill_uinv`` only, and the top-level case
  ``cache_fills_meet_update_invalidations`` does not hit it.
* A few rules of the interface specification have no top-level check. The
  write IDs of GATHER results (0) and error records (1) are not compared,
  because ``check.py`` reads only the IDs of completion records and UPDATE
  writes. A TBL_CMD write while a command is pending is not tried, because
  how long a command stays pending is not specified. The testbench ties
  AWPROT and ARPROT to zero and makes no register write in the first cycle
  after reset. The 16-bit ring indices are never run past 65,535, and no
  case reaches a DEFINE that must first report a pending retirement.
* In CI the reduced builds run the tests whose path differs for them
  (``dv/tests/tests.txt``). The three abort cases of aborts run together
  (``abort_all_queues``, ``abort_wait_write_shared``,
  ``abort_update_gathers_waiting``) run in CI in the default and no-cache
  builds only. The pause cases run in CI in the default build only.

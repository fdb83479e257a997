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
  69,201) below it. ``measure_int8_uncached`` (seed 80) runs the other way,
  95.21 % cached against 95.04 % with the cache off. Both ran with
  ``dv/tests/run_tests.py full --only`` on the RTL before this release's
  lg_update and tag RAM changes, and were not run again. Two design changes
  brought the load from 87.7 % (cache on) and 89.4 % (cache off) to these
  figures: merges into landed entries, so a hot row still in the landing
  buffer serves new lookups with no fetch or copy, and cache copies at two
  beats per cycle. The copy-backlog rule (a row found while two hit copies
  are queued is read from memory) was kept, because without it the cache
  unit test ``hot_rate`` took 2,369 cycles for 600 lookups instead of 600.
  The remaining gap is of the size by which the two runs move with the order
  in which they run (about 1.3 points, seen while the test was written), and
  it has not been traced further.

* CI aims at ten minutes on four cores. The last ``.ci/run`` on four cores
  is given in the README (Running). Two attempts have been made to bring it
  down: the parallel suite and mutant runners with lint builds reused by the
  tests, and the models at ``-O0`` with the four steps side by side. The
  default build's quick set is the longest step, and it grew by the cover
  cases of this release. Coverage and the formal proofs are not in CI (see
  below), because either would add at least half an hour.

* ``make coverage`` has not been run to its end, so its 90 % line and
  branch bound and its cover points are unmet. The one run on a loaded
  machine was stopped after 68 minutes with two builds still compiling. A
  run of 44 default-build quick tests alone, without the unit testbenches or
  the reduced builds, reached 96.7 % of lines and 96.3 % of branches
  engine-wide (lowest lg_regs with 88.1 % and 86.0 %) and hit 37 of the 52
  cover points. Nine of the 15 missed points were format and pool pairs
  (FP8, INT8 and INT4 with the pools no test then gave them), two were
  fills dropped by a sweep or by an update invalidation, and four belonged
  to tests that did not run. Cases aimed at these points
  (``dv/tests/cases/cover.py``) were added afterwards and have not been run
  with coverage.

* ``make formal`` fails. Twice with ``FORMAL_JOBS=2`` on four loaded cores
  (about 29 minutes each), 21 tasks passed and the full-size bounded checks
  of lg_fetch_port and lg_track ran past the 840 seconds a task may take,
  mostly while building their models. The lg_fetch_port check passed alone
  in 506 seconds. Abort progress has no finished proof: its harness is kept
  and skipped, because an unbounded run went past 20 minutes and a bounded
  one stopped at frame 17. The tracker's waiter and entry-freeing properties
  are not proved at a small size, because lg_track, lg_track_front and
  lg_track_walk have no size parameters. The Murphi models and the track unit
  test check these properties instead.

* ``make pnr`` has not finished on any unit of this release. lg_reconf
  (9,451 cells) was placed, passed CTS with no setup violation after 473
  hold buffers and was globally routed with no overflow, and its detailed
  routing was still running at release, so its DRC count and final slacks
  are not known. The other eleven units have not been run with the current
  configuration and SDC. lg_regs (44,101 cells) is past the 40,000-cell
  limit and has no reduced size yet. lg_fp_add was laid out to the end
  before this release, with +1,152 ps worst setup slack.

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
* ``make gate-reset`` and ``make gate-test`` (outside CI) ran on netlists
  of lg_reconf, lg_regs, lg_assemble and lg_cache, alone and inside the RTL
  of the rest, made from the RTL before this release's address resets and
  tag RAM change. The whole engine was not simulated as one netlist, because
  its compile is estimated at about 7.7 GB, more than could be used beside
  the other runs. The other eight units' netlists have not been checked at
  the gate level. The results are in the verification plan (Gate level).
* ``lg_pool_chk`` reads, at the end of every top-level test, the tracker,
  landing chunks, read nodes and IDs, index blocks and staging entries,
  lg_index's bag lanes, every unit's queue-busy bits, the write-hazard table,
  the job slots, ``queue_q_busy``, ``lane_bank_idle``, and in the builds that
  have them the cache's fill-pending ways, fill entries and validate queue
  and the update slots, their hazards and job contexts. The checks added in
  this release have not been shown to fail on a planted leak, because the
  planted copies did not finish building. A leaked update slot also holds up
  its job, so the watchdog would end such a test before the end-of-test
  check. A pool lost before a reset in mid-test is not seen.
* Of the 40 mutant rows, 35 are killed by their unit tests in ``make
  mutants-ci`` with the runner that tells a crash from a kill (the release's
  ``.ci/run``), M01, M12 and M30 are proved equivalent, and M13 and M40 are
  waived with their reasons. The M30 proof assumes that ``bag_done`` names
  only a valid job slot. The output checker asserts this in simulation
  (``a_bag_done_slot``), and no proof covers it. ``make mutants-eqy`` was
  not run again on the released RTL.
* ``make test-long`` has not completed as a whole. On a loaded machine both
  of its entries stopped at the suite's one-hour limit. 34 of the 80 tests of
  the full set finished, 32 passed, and ``wrr_weights_order`` and
  ``define_busy_then_retire`` were stopped by the 900-second wall-clock limit
  before any check. The FP vector run checked its add, multiply, max,
  BF16 and divide vectors with no error. The measurements were run one by one
  (README, Measured results).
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
* In CI the reduced builds run the tests whose path differs for them
  (``dv/tests/tests.txt``). The three abort cases of aborts run together
  (``abort_all_queues``, ``abort_wait_write_shared``,
  ``abort_update_gathers_waiting``) run in CI in the default and no-cache
  builds only. The pause cases run in CI in the default build only.

Known issues
============

Each entry is a limit of the design as built, a check that was not run, or a
target that is missed, with its reason. Figures name the make target that
measured them. The one top-level test listed as failing is the cache
comparison of ``measure_int8_cached`` in ``make test-long``. No test of
``make test`` fails.

Targets missed
--------------

* On the hot-row INT8 load (INT8 row-wise rows of dimension 256, nine of ten
  indices on 256 hot rows) both figures now meet the 90 % target, but the
  cached run of ``measure_int8_cached`` (seed 80) reaches 94.70 % against
  95.30 % for the same bags with the cache off, 0.6 points (434 cycles of
  69,201) below it. ``measure_int8_uncached`` (seed 80) runs the other way,
  95.21 % cached against 95.04 % with the cache off. Both ran on the released
  RTL with ``dv/tests/run_tests.py full --only``. Two design changes brought
  the load from 87.7 % (cache on) and 89.4 % (cache off) to these figures:
  merges into landed entries, so a hot row still in the landing buffer
  serves new lookups with no fetch or copy, and cache copies at two beats per
  cycle. The copy-backlog rule (a row found while two hit copies are queued
  is read from memory) was kept, because without it the cache unit test
  ``hot_rate`` took 2,369 cycles for 600 lookups instead of 600. The
  remaining gap is of the size by which the two runs move with the order in
  which they run (about 1.3 points, seen while the test was written), and it
  has not been traced further. ``measure_int8_cached`` is listed in
  ``dv/tests/known_failures.txt``.

* The whole engine missed 2.5 ns by 82 ps at the slow corner with ideal
  wires in its last complete synthesis, which was of the RTL before this
  release (``ABC_AREA=1 make synth``, 426 failing endpoints, total negative
  slack 12,659 ps, every other unit met). The failing paths started at
  lg_reduce's first-stage registers and ended at the read address of the
  landing RAM macros, through lg_assemble's delivery choice. lg_convert's
  ``dl_ready`` already came from its output skid buffer, so in the RTL the
  only such path ran through ``acc_busy``, which lg_reduce now drives from a
  register that holds the next cycle's busy keys. The whole engine has not
  been timed again (see Checks below), so the fix is not confirmed.

* CI aims at ten minutes on four cores. The last ``.ci/run`` on four cores
  (``taskset -c 0-3`` from a clean clone with an empty ``HOME``) is given in
  the README, Running. Two attempts have been made to bring it down: the
  parallel suite and mutant runners with lint builds reused by the tests,
  and the models at ``-O0`` with the four steps side by side. The default
  build's quick set is the longest step.

Design limits
-------------

* lg_update sums the Adagrad squares of one slot at a time, at one gradient
  word per cycle, and starts a slot only once its last gradient beat is in.
  The fold, tree and scale of a slot (about 45 cycles) do not overlap the
  words of the next slot, so a row of dimension 1,024 keeps the sum unit for
  about 110 cycles. In the unit test (``make -C dv/unit/update test``, seeds
  1 to 3) an Adagrad row of dimension 1,024 waited up to 492 cycles from its
  last gradient beat to its step factor (1,210 before the sum ran at the
  gradient's word rate). UPDATE has no throughput target, and
  ``measure_update_throughput`` gives 11.97 Adagrad rows per 1,000 cycles at
  dimension 128 against 15.13 for SGD.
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

Checks not run or not met
-------------------------

* The released RTL has not been synthesized whole. A run of ``ABC_AREA=1
  make synth`` was started on it beside the CI run and the measurements, and
  ABC was stopped by the kernel's out-of-memory killer in lg_cache and in
  lg_update, so the linked timing did not run. The per-unit figures of the
  units that finished are in the README. lg_track now decides hazards on the
  table of T3's own cycle, so T3's commit depends on ``haz_valid`` and
  ``haz_release_*`` of that cycle, through an eight-bit mask of a registered
  match vector. Both signals come straight from registers in lg_reconf and
  lg_update. The split tracker has not been timed whole.
* ``make pnr`` has been run to the end on lg_fp_add alone. lg_regs (44,101
  cells) was tried at 40 % core utilization, where its 7,374 pins did not fit
  the die, then at 18 %, where global routing ended with 1,399 overflows,
  1,027 of them on M6. A third run with a lower routing layer adjustment was
  started and has no result yet. ``syn/pnr_report.sh`` and
  ``syn/pnr_report.tcl`` (the per-unit layout summary) have not yet run on a
  finished layout. The gate-level checks have not been built.
* ``lg_pool_chk`` reads, at the end of every top-level test, the tracker,
  landing chunks, read nodes and IDs, index blocks and staging entries, every
  unit's queue-busy bits, the write-hazard table (``haz_valid``), the job
  slots (``q_job_busy``), ``queue_q_busy`` and ``lane_bank_idle``. It does not
  read the cache's fill-pending ways or the update slots, which exist only in
  some builds. A pool lost before a reset in mid-test is not seen.
* Of the 40 mutant rows, 34 are killed, M01, M12, M30 and M35 are proved
  equivalent (``make mutants-eqy``), and M13 and M40 are waived with their
  reasons in the table. The tracker's rows do not run in ``make mutants-ci``,
  because ``track_unit`` is not listed in ``dv/mutants/ci_units.txt``, and
  M02 and M03 have not been run again since the tracker was split. The M01
  proof takes 44 minutes through ``dv/mutants/run_eqy.py --only M01`` on a
  loaded machine, under its own 90-minute limit.
* The M30 proof assumes that ``bag_done`` names only a valid job slot. No
  proof shows that lg_output keeps this rule. Its checker asserts only that
  a bag of the job is open (``a_bag_done``).
* Rows counted as killed before the mutant runner learned to tell a crash
  from a kill were not run again.
* Coverage is not collected.
* ``make test-long`` has not completed as a whole on the current design. Its
  measurement tests were run one by one with ``dv/tests/run_tests.py full
  --only`` (README, Measured results); the rest of the full set was not run.
* A top-level test run is stopped after 900 seconds of wall-clock time. With
  the machine loaded far beyond its cores (a load average of about 40),
  ``pause_two_deep_backlogs`` ran past that limit in one CI run. It passes in
  about four minutes on four free cores.
* The Murphi models (``make model``) do not run in CI. One run with
  ``JOBS=2`` on a loaded machine passed every model as expected in 18
  minutes 44 seconds; the four passing models took 348 to 633 seconds each,
  over the five-minute budget.
* The formal proofs (``make formal``) do not run in CI, and ``make formal``
  fails on the cover task of lg_track. The proofs of lg_fetch_port and
  lg_track are bounded to 8 cycles after reset, because neither module has
  size parameters and their full-size proofs do not finish (see the
  verification plan). At that depth the walk properties of lg_track are not
  reached. The cover of lg_track is reached in step 7 after about 310
  seconds, but writing its trace as a Verilog testbench, which sby always
  asks for, runs past the 840 seconds a task may take. The concurrent
  checkers of lg_wrr_arb and lg_regs_tables are not compiled into any
  testbench. Abort progress has no proof.
* The activation-stall figure compares the longest gap between one queue's
  row reads after an activation with the same before it, so it shows only
  that an activation adds no visible stall.
* The unit testbenches of lg_index, lg_queue, lg_regs, lg_reconf and the
  whole update unit build with Verilator ``-Wall`` and no warning. The other
  unit testbenches build with Verilator's default warnings, and because
  ``dv/unit/verilator.mk`` passes ``-Wno-fatal``, a new warning in one of
  them does not fail its build.
* Three batches of the update control testbench (``abort_write``,
  ``abort_lookup`` and ``abort_orphan``) place 3,000-row FP32 tables at
  address 0, where some rows can overlap a job's index or gradient array.
  They pass on their fixed seeds, but another seed could make a row write
  change an array that is still being read.
* In CI the reduced builds run the tests whose path differs for them
  (``dv/tests/tests.txt``). The three abort cases added with aborts run
  together (``abort_all_queues``, ``abort_wait_write_shared``,
  ``abort_update_gathers_waiting``) run in CI in the default and no-cache
  builds only. The pause cases run in CI in the default build only.

Known issues
============

Each entry is a limit of the design as built, a check that was not run, or a
target that is missed, with its reason. Figures name the make target that
measured them. No top-level test is listed as failing in this release
(``dv/tests/known_failures.txt`` is empty).

Design limits
-------------

* lg_queue withdraws an UPDATE job it has offered to lg_update when the job's
  queue is being aborted, so ``ujob_valid`` can fall without ``ujob_ready``.
  This breaks the valid and ready rule of the unit interfaces on purpose, for
  the abort alone.
* lg_update works out the Adagrad step factor for one slot at a time, and its
  sum of squares adds one gradient word per trip through the four-stage
  adder, so a second Adagrad slot waits for the first. In the unit test
  (``make -C dv/unit/update test``, seeds 1 to 3) an Adagrad row of dimension
  1,024 waited up to 1,210 cycles from its last gradient beat to its step
  factor. UPDATE has no throughput target.
* Update rows are delivered by lg_assemble through one delivery context in
  walk order, so a long update row delays the update rows behind it.
* lg_reconf takes one abort at a time, and a queue's lanes keep running until
  its own abort is broadcast. The second of two aborts written together
  therefore takes part of the first one's time on top of its own. In
  ``abort_two_queues_together`` (seed 79, ``make test``), two queues aborted
  by back-to-back Q_CMD writes under the BF16 load of two other queues took
  405 and 615 cycles, both within the 1,000 allowed. That is one seed and two
  queues. Three or more aborts written together, or two aborts that each
  need a full drain of a loaded port, have not been measured and may pass
  1,000 cycles.
* Queued fetches of orphan entries are issued in full and their data is
  discarded at landing, rather than dropped before issue. The abort waits for
  them, so they count against its 1,000 cycles.
* A stream job's completion record can be written while its last packets
  still wait in the 64-beat stream buffer for a stalled sink, as the
  interface specification (Stream port) allows.
* Hit copies leave the cache at one beat per cycle on ``lc_*``, which is 0.2
  INT8 rows of dimension 256 per cycle against the 0.225 the INT8 target
  needs. A row found while two copies are queued is therefore read from
  memory without a fill (DR-10). With 90 % of the indices on 256 hot rows
  the INT8 target is missed with the cache on (``measure_int8_cached``,
  87.74 %) and with it off (``measure_int8_uncached``, 89.36 %), both in
  ``make test-long``. The cache-on run is slower than the cache-off one, and
  the cause of both shortfalls has not been found.
* A fill beat that finds its port's eight-deep bank write queue full fails the
  fill. The row is still delivered, but its line stays invalid. How often this
  happens has not been measured.
* Fills that finish while an invalidation sweep runs are dropped for every
  table, not only the one being swept.
* The cache's fill side needs ``ld_*`` to come at least one cycle after the
  entry's last beat on ``l0_*`` or ``l1_*``. lg_assemble's landing FIFOs give
  two or more.

Checks not run or not met
-------------------------

* No timing figure exists yet for the whole engine or for lg_track,
  lg_cache and lg_update. A third run of the whole engine (``make synth``),
  the first with the cache and update units, passed the flow's memory check
  (no array over 4,096 bits) and was stopped after 82 minutes in the
  technology mapping of Yosys's fine synthesis, at 13 GB, when the shared
  8-core machine ran out of memory. A run of lg_track alone (``make synth
  SYNTH_TOPS=lg_track``), on the same heavily loaded machine, passed the
  memory check and then spent 75 minutes in ABC's technology mapping
  without finishing. The timing script of ``make synth``
  (``syn/synth_timing.tcl``) has only been run on a netlist of one lg_reduce
  lane synthesized by hand.
* The tracker's four 512-entry searches (free entry for an unhashed
  allocation, entry to free, woken entry and entry to walk) are now made a
  cycle ahead, so none of them feeds T3, the entry flops or the walk start in
  the same cycle. The lg_track run above was of the design before this
  change, and the new design has not been timed. The paths we expect to be
  next are T2's read of the entry flops, into which the same cycle's T3
  commit, landing, abort and invalidate marks are forwarded, and the
  ``commit`` signal, which enables every pipeline stage and reaches
  ``lk_ready``. The accumulator RAM's group write mask in lg_reduce and
  lg_assemble_deliver's oldest-bag-first issue choice have not been timed
  either.
* ``make pnr`` has been run on lg_fp_add alone. Other timing figures are from
  synthesis and floorplan only, one unit at a time.
* CI aims at ten minutes on four cores. ``.ci/run`` took 27 minutes on eight
  cores from a clean clone, most of it in the four Verilator builds of the
  top-level testbench, before its steps ran side by side and the top-level
  models were compiled at ``-O0``. The current ``.ci/run`` has not been timed
  as a whole.
* The pool invariant (every ID and tracker entry back in its pool) is checked
  at the ports only: every read burst answered, every write responded,
  STATUS.IDLE, the reference counts back to zero. The pool state that a bound
  checker could read is named in the architecture (Pool state seen by
  checkers), but no checker reads it yet, so a small leak of tracker entries,
  IDs, landing chunks or staging blocks would not be caught.
* The mutant table holds 40 rows. Of the first 30, 18 have been run with
  ``make mutants``. 14 of them are killed, M13 is waived with its reason,
  by ``lg_pool_chk`` at the end of every top-level test, on the pools named
  in the architecture (Pool state seen by checkers). It does not read the
  cache's fill-pending ways, the update slots and hazard entries, the job
  slots or the lane states, so a leak there is caught only if it later stops
  traffic or leaves STATUS.IDLE low. The check is made once, at the end, so a
  pool lost before a reset in mid-test is not seen. With the check in place,
  the quick set of the default build and the reduced sets of the no-cache
  and no-update builds pass. The reduced set of the minimal build has not
  been run with it.
* The mutant table holds the 30 rows drawn so far. Of the 18 rows run with
  ``make mutants``, 14 are killed, M13 is waived with its reason in the table,
  and three survive without a new test yet: M12 (lg_convert loads its value
  registers on a take without an advance), M18 (lg_output_addr stage 2 valid
  set in reset) and M25 (lg_queue_cmpl completion select). The rows of
  lg_track (M01 to M03) and lg_reduce (M15 to M17), M21 and M26 to M30 have
  not been run. The rows of lg_update (M31 to M36) have not been run. Of the
  lg_cache rows, M37 to M39 are killed and M40 is waived with its reason in
  the table, the second and last waiver the table may hold. ``make
  mutants-ci`` runs the lg_assemble, lg_fetch and lg_cache rows
  (``dv/mutants/ci_units.txt``).
  not been run. ``make mutants-ci`` runs the lg_assemble and lg_fetch rows
  (``dv/mutants/ci_units.txt``). No rows have been drawn for lg_update and
  lg_cache.
* The no-cache reduced set now holds every UPDATE test and the abort cases,
  and the minimal build runs ``abort_shared_row_slverr``, but only four UPDATE
  tests had been run in the no-cache build before, and no abort or pause case
  has been run in the no-cache or minimal build. Their first CI run is the
  first run there. In the no-update build every cache, abort and pause case
  that applies has been run and passed, apart from
  ``abort_two_queues_together`` and ``measure_abort_time``, which have not
  been run in a reduced build.
* Of the mutant rows M01 to M30, 29 have been run with ``make mutants``. 24
  are killed, M13 is waived and M12 is equivalent, each with its reason in the
  table, and three survive. M01 (the tracker's ``nomerge_reg`` set in reset)
  and M30 (lg_queue marks a freed job slot aborted) cannot be seen, we
  believe, because the flag is read only after the allocation or job write
  that sets it again, but neither has an eqy or mcy proof, and with M12 and
  M13 the table already holds the two rows it may waive. M15 (lg_reduce
  computes a reciprocal for a lane dropped by an abort) only delays the abort
  and other MEAN lanes by 27 cycles per dropped lane. The one run of M27 ended in a segmentation fault of the simulation,
  which is not a kill, and its cause has not been found. The rows of
  lg_track, lg_reduce and lg_queue therefore do not run in
  ``make mutants-ci``, and the time of ``make mutants-ci`` with the fp_units,
  output_unit, index_unit and regs_unit rows added has not been measured. This entry
  does not cover rows M31 to M40 of lg_update and lg_cache.
* The mutant table holds 40 rows. Of the 24 rows run with ``make mutants``,
  19 are killed, M13 and M35 are waived with their reasons in the table, and
  three survive without a new test yet: M12 (lg_convert loads its value
  registers on a take without an advance), M18 (lg_output_addr stage 2 valid
  set in reset) and M25 (lg_queue_cmpl completion select). The rows of
  lg_track (M01 to M03), lg_reduce (M15 to M17) and lg_cache (M37 to M40),
  M21 and M26 to M30 have not been run. ``make mutants-ci`` runs the
  lg_assemble, lg_fetch and lg_update rows (``dv/mutants/ci_units.txt``).
* Coverage is not collected.
* ``make test-long`` has not completed on the current design. Its one run
  (``make test-long JOBS=2`` on a shared 8-core machine under heavy load)
  failed because the top-level build of ``top_full`` passed the suite's
  one-hour build limit (``no build``), so no long top-level test ran.
  ``fp_units_long`` passed. The four measurement tests and
  ``relaxed_error_bound`` were then run on the finished build with
  ``run_tests.py full --only`` and passed, but the rest of the full set has
  not run on the current design.
* The Murphi models (``make model``) do not run in CI. One run with
  ``JOBS=2`` on the loaded machine passed every run as expected and took
  18 minutes 44 seconds. The four passing runs took 348 to 633 seconds each,
  over the five-minute budget (see the verification plan for the table).
* The formal proofs (``make formal``) do not run in CI, and ``make formal``
  has not been run as a whole on the current design. The full proof of
  lg_fetch_port does not finish within its 14-minute limit, so
  ``make formal`` fails. Its bounded task passed to 10 cycles in an earlier
  run and was not run again. With
  ``abc pdr`` in place of k-induction the run was stopped at the limit
  before the solver started, because Yosys alone took 13 minutes. The
  pairwise check that no two busy nodes of one ID share a sequence number
  makes up 163,200 of the harness's 223,192 cells. With one 16-bit key per
  node (one compare per pair) the design falls to 92,888 cells, but neither
  ``abc pdr`` (its AIG conversion did not end in 15 minutes) nor smtbmc with
  yices (base case and induction step both undecided after 10 minutes) gave
  a result, so that harness was not kept. lg_track could only be checked to a
  depth of about 10 cycles, which is too shallow to reach a walk. Abort
  progress has no proof.
* The activation-stall figure compares the longest gap between one queue's
  row reads after an activation with the same before it, so it shows only
  that an activation adds no visible stall.
* Two rules of the row cache were added after the design review and have had
  no review of their own: a row found while two hit copies are queued is
  fetched without a fill, and a row whose fill is still pending in its set is
  not filled a second time. They pass the lg_cache unit test (``make -C
  dv/unit/cache test``, seeds 1 and 2), ``make elab-default`` and the eight
  top-level cache cases of the quick set.
* The update unit's control half has no unit testbench of its own. It is
  checked by the top-level UPDATE tests and its bound checker
  (``lg_update_chk``).
* The unit testbenches of lg_index, lg_queue, lg_regs and lg_reconf build
  with Verilator ``-Wall`` and print no warning (their waivers, each with its
  reason, are in ``lint_waivers.vlt`` beside each testbench). The other unit
  testbenches build with Verilator's default warnings only, and because
  ``dv/unit/verilator.mk`` passes ``-Wno-fatal``, a new warning in any unit
  testbench does not fail its build.

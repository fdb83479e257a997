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
* Hit copies leave the cache at one beat per cycle on ``lc_*``. With INT8 rows
  of dimension 256 (five or six beats) and nearly every lookup a hit, the copy
  path alone gives about 0.17 to 0.2 rows per cycle against the 0.225 the INT8
  target needs. The INT8 throughput with the cache on has not been measured
  (DR-10).
* A fill beat that finds its port's eight-deep bank write queue full fails the
  fill. The row is still delivered, but its line stays invalid. How often this
  happens has not been measured.
* Fills that finish while an invalidation sweep runs are dropped for every
  table, not only the one being swept.
* A row looked up again after its first entry has landed, but before that
  entry's fill is validated, misses and can fill a second way of the set. Both
  lines hold the same row, a lookup uses the lower way, and every invalidation
  clears both.
* The cache's fill side needs ``ld_*`` to come at least one cycle after the
  entry's last beat on ``l0_*`` or ``l1_*``. lg_assemble's landing FIFOs give
  two or more.

Checks not run or not met
-------------------------

* ``make synth`` has not produced a netlist of the whole engine, so there is
  no cell count, area, macro count or timing of it, and lg_track, lg_cache and
  lg_update have no timing figure. The first run was stopped after 77 minutes
  in Yosys's resource sharing pass. The second, without resource sharing,
  finished coarse synthesis in 34 minutes and stopped at the flow's memory
  check on two tracker arrays (8,192 and 5,120 bits) that had been inferred as
  RAMs. They are now kept per entry, and no run has been made since. Both runs
  were of the design before the cache and update units were merged. The
  timing script of ``make synth`` (``syn/synth_timing.tcl``) has only been run
  on a netlist of one lg_reduce lane synthesized by hand. The accumulator
  RAM's group write mask now drives the write enables of 16 tiles per half
  instead of 1,024 mask pins, and lg_assemble_deliver serves the oldest bag
  first; neither change has been timed. The tracker's 512-entry searches (free
  entry for an unhashed allocation, entry to free, woken entry) feed T3 and
  the entry flops in the same cycle and are the first paths to look at.
* ``make pnr`` has been run on lg_fp_add alone. Other timing figures are from
  synthesis and floorplan only, one unit at a time.
* CI aims at ten minutes on four cores. ``.ci/run`` took 27 minutes on eight
  cores from a clean clone, most of it in the four Verilator builds of the
  top-level testbench.
* The pool invariant (every ID and tracker entry back in its pool) is checked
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
  not been run. ``make mutants-ci`` runs the lg_assemble and lg_fetch rows
  (``dv/mutants/ci_units.txt``). No rows have been drawn for lg_update and
  lg_cache.
* Coverage is not collected.
* The formal proofs (``make formal``) and the Murphi models (``make model``)
  do not run in CI. The full proof of lg_fetch_port does not finish within
  its 14-minute limit (it passes bounded to 10 cycles), and lg_track could
  only be checked to a depth of about 10 cycles, which is too shallow to
  reach a walk, so ``make formal`` fails. Abort progress has no proof. The
  Murphi runs take 5 to 11 minutes on a loaded machine, over the five-minute
  budget.
* The activation-stall figure compares the longest gap between one queue's
  row reads after an activation with the same before it, so it shows only
  that an activation adds no visible stall.
* The update unit's control half has no unit testbench of its own. It is
  checked by the top-level UPDATE tests and its bound checker
  (``lg_update_chk``).
* The unit testbenches of lg_index, lg_queue, lg_regs and lg_reconf build
  with ``-Wno-lint -Wno-style``.

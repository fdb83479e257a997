Known issues
============

Each entry is a feature not yet built, a test that fails, a check that was
not run, or a target that is missed, with its reason. Figures name the make
target that measured them.

Features not built
------------------

* lg_update is not built. It reports itself absent, so CAPS bit 1 reads zero
  and UPDATE jobs are rejected with cause NO_UPDATE. The hand-off from
  lg_queue carries only a status, not the counts of indices processed and
  errored that the completion record needs. Update waiters (512 and up) are
  released at once by lg_assemble.
* Abort is built in part. The units react to the abort broadcast and
  lg_reconf waits until no unit holds resources of the queue. The ABORTED
  records are checked end to end by the abort cases, but with a stalled stream sink
  the abort takes about 165,000 cycles against 1,000 allowed
  (``abort_stalled_stream``). A WAIT_WRITE entry shared with another queue
  keeps the aborted queue's waiter until it lands (R2-6).
* lg_fetch reports no per-queue busy bits, because stream reads carry no
  queue. Queued requests of orphan entries are fetched in full and their data
  discarded, rather than dropped before issue.
* A paused queue keeps the bags it had staged in lg_index. Each queue may
  hold at most eight of the 16 staging entries, but two paused queues with
  deep backlogs can still hold all 16 and stop every other queue from
  staging until one resumes (``pause_two_deep_backlogs``).
* Timing of lg_track has not been measured.

Failing tests
-------------

These tests stay in the suite and are listed in
``dv/tests/known_failures.txt``, so they do not fail CI.

* ``abort_stalled_stream``: abort is not fully built.
* ``abort_row_error_three_queues``: a bag of the aborted queue gets a
  ROW_READ record for a row read that failed after the abort was taken,
  where an ABORTED record is due.
* ``measure_abort_time``: abort is not fully built.
* ``abort_hazard_chain``, ``cache_gather_after_update``: they need UPDATE.
* ``pause_two_deep_backlogs``: two paused queues hold all 16 staging entries,
  and the other queues stop until the watchdog ends the test.
* ``update_sgd_repeated_rows``, ``update_adagrad_formats``,
  ``update_while_gather_in_flight``, ``caps_and_update_rejects``: UPDATE is
  not built.

Row cache limits
----------------

* Hit copies leave the cache at one beat per cycle on ``lc_*``. With INT8
  rows of dimension 256 (five or six beats) and nearly every lookup a hit,
  the copy path alone gives about 0.17 to 0.2 rows per cycle against the
  0.225 the INT8 target needs, and the read ports sit idle. The INT8
  throughput with the cache on has not been measured.
* A fill beat that finds its port's eight-deep bank write queue full fails
  the fill: the row is still delivered, but its line stays invalid. The two
  queues drain at least every other cycle, so this takes long runs of fill
  beats from both ports into one bank. How often it happens has not been
  measured.
* Fills that finish while an invalidation sweep runs are dropped, for every
  table, not only the one being swept.
* A row looked up again after its first entry has landed, but before that
  entry's fill is validated, misses and can fill a second way of the set.
  Both lines hold the same row, a lookup uses the lower way, and every
  invalidation clears both.
* Timing of lg_cache has not been measured. The tag compare, the victim
  choice and the flop updates sit in separate stages, and the bank read mux
  feeds a FIFO register.
* The fill side takes ``ld_*`` to come at least one cycle after the entry's
  last beat on ``l0_*`` or ``l1_*``. lg_assemble's landing FIFOs give two or
  more, and the cache unit testbench at least three.

Targets and checks
------------------

* CI aims at ten minutes and took 26 minutes (``.ci/run`` from a clean clone
  on a busy 8-core machine), mostly in Verilator builds of the unit and
  top-level testbenches.
* Coverage is not collected.
* The formal proofs (``make formal``) and the Murphi models (``make model``)
  do not run in CI. The full proof of lg_fetch_port does not finish within
  its 14-minute limit (it passes bounded to 10 cycles), and lg_track could
  only be checked to a depth of about 10 cycles, which is too shallow to
  reach a walk, so ``make formal`` fails. Abort progress has no proof. The
  Murphi runs take 5 to 11 minutes on a loaded machine, over the five-minute
  budget.
* The mutant table holds 20 of the 30 rows, for the tracker, fetch,
  assembly, arithmetic, reduction and output units, and none has been run to
  completion, so mutants are not in CI. The rows for lg_regs, lg_reconf,
  lg_queue and lg_index are not drawn yet.
* The INT8 dimension-256 throughput target has no measurement. The BF16
  figure in the README was measured before the last change to lg_assemble.
* The activation-stall figure compares the longest gap between one queue's
  row reads after an activation with the same before it, so it shows only
  that an activation adds no visible stall.
* ``make pnr`` has been run on lg_fp_add alone, and ``make synth`` of the
  whole engine has not been run. Other timing figures are from synthesis and
  floorplan only. Before placement the single gate that drives the
  accumulator RAM's 1,024 write-mask pins shows a large negative slack in
  lg_reduce, because it is not yet buffered.
* The top-level testbench builds with Verilator's ``-Wno-lint -Wno-style``.

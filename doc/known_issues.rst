Known issues
============

Each entry is a feature not yet built, a test that fails, a check that was
not run, or a target that is missed, with its reason. Figures name the make
target that measured them.

Features not built
------------------

* lg_cache is a pass-through. Every lookup goes to lg_fetch, nothing hits or
  fills, and invalidation of the cache finishes at once. CAPS bit 0 still
  reads as one in the default build. The cache findings (DR-7, DR-10 and
  second-review case R2-4) have no test.
* lg_update is built in the default and no-cache builds, and CAPS bit 1
  reads one there. UPDATE jobs have not yet been shown to run end to end at
  the top level (see Failing tests), so the interface specification still
  marks the Update section as not built. The update unit's checker
  (``lg_update_chk``) is bound in the top-level testbench, and the control
  half has no unit testbench of its own.
* Indices of an UPDATE job that the index front end has read but not yet
  placed in an update slot when the job's queue is aborted are dropped
  without an error record and are not counted as ended.
* The update unit names the queue of each of its stream reads
  (``su_req_queue``), but lg_fetch does not take it yet, so lg_fetch's
  per-queue busy bits do not cover update stream reads. The update unit
  counts its own outstanding reads in its busy bits.
* Abort is built in part. The units react to the abort broadcast and
  lg_reconf waits until no unit holds resources of the queue, but the
  ABORTED records are not checked end to end, and with a stalled stream sink
  the abort takes about 165,000 cycles against 1,000 allowed
  (``abort_stalled_stream``). A WAIT_WRITE entry shared with another queue
  keeps the aborted queue's waiter until it lands (R2-6).
* lg_fetch reports no per-queue busy bits, because stream reads carry no
  queue. Queued requests of orphan entries are fetched in full and their data
  discarded, rather than dropped before issue.
* A paused queue keeps the bags it had staged in lg_index. Each queue may
  hold at most eight of the 16 staging entries, but two paused queues with
  deep backlogs can still hold all 16 and stop every other queue from
  staging until one resumes. No test covers this.
* Timing of lg_track has not been measured.

Failing tests
-------------

These tests stay in the suite and are listed in
``dv/tests/known_failures.txt``, so they do not fail CI.

* ``abort_shared_row_slverr``, ``abort_stalled_stream``: abort is not fully
  built.
* ``caps_and_update_rejects`` and the UPDATE tests (``update_sgd_repeated_rows``,
  ``update_adagrad_formats``, ``update_while_gather_in_flight``,
  ``update_same_row_twice_gather_in_flight``,
  ``update_straddle_slow_second_burst``, ``update_two_queues_same_rows``,
  ``update_abort_with_gather_waiting``, ``update_read_and_write_errors``,
  ``update_oob_modes``, ``update_repeated_row_order``,
  ``update_four_slots_busy``, ``update_gather_random_mix``): no UPDATE job
  completes yet. Without the update unit the jobs are rejected. With the
  update unit as far as it is built, a job's indices, gradients and rows are
  read and nothing is written, so the job and every gather waiting on its
  rows stop.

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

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
* lg_update is not built. It reports itself absent, so CAPS bit 1 reads zero
  and UPDATE jobs are rejected with cause NO_UPDATE. The hand-off from
  lg_queue carries only a status, not the counts of indices processed and
  errored that the completion record needs. Update waiters (512 and up) are
  released at once by lg_assemble.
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
* ``update_sgd_repeated_rows``, ``update_adagrad_formats``,
  ``update_while_gather_in_flight``, ``caps_and_update_rejects``: UPDATE is
  not built.

Targets and checks
------------------

* CI aims at ten minutes on four cores and has no complete timed run since
  the build changes described in the README's Running section. The one run
  of ``.ci/run`` from a clean clone on four cores (``taskset -c 0-3``) was
  stopped after 36 minutes, still in ``make lint``, while the machine carried
  a load of 25 to 35 from other builds. That run compiled the top-level
  testbench in two concatenated files per build, and each file alone took
  over 27 minutes there; the testbench now compiles every generated file on
  its own. The earlier figure of 26 minutes was taken before random initial
  state and the reduced sets.
* Coverage is not collected.
* The formal proofs (``make formal``) and the Murphi models (``make model``)
  do not run in CI. The full proof of lg_fetch_port does not finish within
  its 14-minute limit (it passes bounded to 10 cycles), and lg_track could
  only be checked to a depth of about 10 cycles, which is too shallow to
  reach a walk, so ``make formal`` fails. Abort progress has no proof. The
  Murphi runs take 5 to 11 minutes on a loaded machine, over the five-minute
  budget.
* The mutant table holds all 30 rows (``make mutants-draw`` drew the last
  ten, for lg_regs, lg_reconf, lg_queue and lg_index). Of the 18 rows run so
  far with ``make mutants``, 14 are killed, M13 is waived with its reason in
  the table, and three survive without a new test yet: M12 (lg_convert loads
  its value registers on a take without an advance), M18 (lg_output_addr
  stage 2 valid set in reset) and M25 (lg_queue_cmpl completion select). The
  rows M21, M26 to M30 and those of lg_track (M01 to M03) and lg_reduce (M15
  to M17) have not been run. ``make mutants-ci`` fails until every row is
  killed or waived. Rows for lg_cache and lg_update will be drawn when those
  units are built.
* The reduced sets of the no-cache, no-update and minimal builds have not
  been run since the reduced set was introduced.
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
* The top-level testbench builds with ``-Wall``, and the warnings it still
  gives in testbench files are waived, each with its reason, in
  ``syn/lint_waivers_tb.vlt``. The unit testbenches of lg_index, lg_queue,
  lg_regs and lg_reconf still build with ``-Wno-lint -Wno-style``.

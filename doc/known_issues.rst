Known issues
============

Each line is a feature not yet built, a check that fails or was not run, or
a target that is missed, with its reason. Figures name the make target that
measured them.

Features not built
------------------

* lg_cache is a pass-through. Every lookup goes to lg_fetch, nothing hits or
  fills, and invalidation finishes at once. CAPS bit 0 still reads as one in
  the default build. The cache findings (DR-7, DR-10, second-review case 4)
  have no test.
* lg_update is not built. It reports itself absent, so CAPS bit 1 reads zero
  and UPDATE jobs are rejected with cause NO_UPDATE. The UPDATE top-level
  tests fail and are listed in ``dv/tests/known_failures.txt``. The update
  hand-off does not carry the counts of indices processed and errored that
  the completion record needs.
* Abort is built in part. The units react to the abort broadcast and
  lg_reconf waits for every unit's busy vector, but the ABORTED error records
  of the specification are not checked end to end and the 1,000-cycle bound is
  not met in every case (see the top-level results below).
* lg_fetch reports no per-queue busy bits (``fetch_q_busy`` is zero), because
  stream reads carry no queue. Queued requests of orphan entries are fetched
  in full and discarded rather than dropped.
* Update waiters (512 and up) are released at once by lg_assemble.

Targets and checks
------------------

* CI aims at ten minutes and takes longer (see the README for the measured
  time).
* Coverage is not collected, and the formal proofs and the Murphi models do
  not run in CI.
* The INT8 dimension-256 throughput target has no measurement.
* ``make pnr`` has been run on lg_fp_add alone. No other unit has been
  placed and routed, and ``make synth`` of the whole engine has not been run.

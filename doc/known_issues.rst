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
* Queued fetches of orphan entries are issued in full and their data
  discarded at landing, rather than dropped before issue. The abort still
  waits for them, so they count against its 1,000 cycles.
* ``measure_abort_time`` (the abort time under the BF16 load) has not been
  run on this design, and neither has most of the quick set nor any test of
  the minimal build.
* lg_reconf takes one abort at a time, and a queue's lanes keep running
  until its own abort is broadcast. The second of two aborts written
  together can therefore take the first one's time plus its own, which may
  pass 1,000 cycles. No test aborts two queues at once.
* Timing of lg_track has not been measured.

Failing tests
-------------

These tests stay in the suite and are listed in
``dv/tests/known_failures.txt``, so they do not fail CI.

* The lg_queue unit test (``make -C dv/unit/queue test``) does not finish:
  every one of its 19 cases passes when run alone (``+test=NAME``), but the
  run of all cases in one process stops making progress after some case and
  was stopped after 4 minutes. The case that leaves the testbench stuck has
  not been found.
* ``stalled_stream_sink``: the testbench ends the test at the last
  completion record, while a job's packets may still wait in the 64-beat
  stream buffer for the stalled sink after its record is written, as the
  specification allows (Stream port). The last three packets are not seen.
  The testbench must wait for the sink to take every packet.
* ``abort_hazard_chain``: UPDATE is not built, so its updates are rejected.
* ``update_sgd_repeated_rows``, ``update_adagrad_formats``,
  ``update_while_gather_in_flight``, ``caps_and_update_rejects``: UPDATE is
  not built.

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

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
  reads as one in the default build. The cache cases (DR-7 and second-review
  case R2-4 among them) therefore show only that the pass-through changes no
  result, and the cache's effect on the INT8 rate (DR-10) is not measured.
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
  staging until one resumes. No test covers this.
* Timing of lg_track has not been measured. The tracker's 512-entry
  searches (free entry for an unhashed allocation, entry to free, woken
  entry) feed T3 and the entry flops in the same cycle, and the watermark
  snapshot loads 4,096 flops on a take. These are the first paths to look
  at once ``make synth`` runs to completion.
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
  staging until one resumes (``pause_two_deep_backlogs``).
* Timing of lg_track has not been measured.
* The Adagrad step factor of lg_update_data is worked out for one slot at a
  time, and its sum of squares adds one gradient word per trip through the
  four-stage adder, so a second Adagrad slot waits for the first. In the unit
  test (``make -C dv/unit/update test``, seeds 1 to 3) an Adagrad row of
  dimension 1,024 waits up to 1,210 cycles from ``sd_grad_done`` to
  ``ds_step``, which includes waiting for its state word and for other
  slots. UPDATE has no throughput target.
* Update rows are delivered by lg_assemble through one delivery context in
  walk order, so a long update row delays the update rows behind it. The
  assemble unit test measures the longest wait from walk to first chunk.
* Timing of lg_update_data and of the new update context in lg_assemble has
  not been measured (no ``make synth`` run).

Failing tests
-------------

These tests stay in the suite and are listed in
``dv/tests/known_failures.txt``, so they do not fail CI.

* ``abort_shared_row_slverr``, ``abort_stalled_stream``: abort is not fully
  built.
* ``update_abort_with_gather_waiting``, ``update_read_and_write_errors``:
  when a read error or an abort cancels an update slot, the slot releases a
  write hazard it does not hold, and the bound checker of lg_update stops the
  run.
* ``caps_and_update_rejects`` and the other UPDATE tests pass in the default
  build (quick set, one seed each) but stay listed, because they have not
  been run in the nocache build since the update unit was built.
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
* ``abort_stalled_stream``: abort is not fully built.
* ``abort_row_error_three_queues``: a bag of the aborted queue gets a
  ROW_READ record for a row read that failed after the abort was taken,
  where an ABORTED record is due.
* ``abort_hazard_chain``, ``cache_gather_after_update``: they need UPDATE.
* ``pause_two_deep_backlogs``: two paused queues hold all 16 staging entries,
  and the other queues stop until the watchdog ends the test.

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
* The mutant table holds 20 of the 30 rows, for the tracker, fetch,
  assembly, arithmetic, reduction and output units, and none has been run to
  completion, so mutants are not in CI. The rows for lg_regs, lg_reconf,
  lg_queue and lg_index are not drawn yet.
* The activation-stall figure compares the longest gap between one queue's
  row reads after an activation with the same before it, so it shows only
  that an activation adds no visible stall.
* ``make pnr`` has been run on lg_fp_add alone. ``make synth`` has not run
  to completion on the whole engine. A run on a shared 8-core machine was
  stopped after 77 minutes while Yosys was still in coarse synthesis (the
  SHARE pass), before technology mapping, and a synthesis of lg_track alone,
  run by hand with the flow's Yosys steps, had not finished technology
  mapping after two hours. So there is no cell count, area, macro count or timing of the
  whole engine or of lg_track yet. The timing script of ``make synth``
  (``syn/synth_timing.tcl``) has only been run on a netlist of one
  lg_reduce lane synthesized by hand, not yet inside ``make synth``.
  Other timing figures are from synthesis and floorplan only. The
  accumulator RAM's group write mask now drives the write enables of 16
  tiles per half instead of 1,024 mask pins. The macro branch of the RAM
  wrapper was elaborated with Yosys to check the connection, but the
  change has not been timed.
* The top-level testbench builds with Verilator's ``-Wno-lint -Wno-style``.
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

Known issues
============

Each entry is a limit of the design as built, a check that was not run, or a
target that is missed, with its reason. Figures name the make target that
measured them.

The top-level tests below fail one check each, and
``dv/tests/known_failures.txt`` lists each of them with that check's message
(``*`` for a number). Any other failure of these tests fails the run, and no
other test of ``make test`` fails.

.. list-table:: Waived top-level checks
   :header-rows: 1
   :widths: 30 42 28

   * - Test (set)
     - Failing check
     - Reason
   * - ``measure_int8_cached`` (full)
     - ``cached_minus_uncached_percent = * misses the target >= 0.0``
     - Cached run below the cache-off run (Targets missed)
   * - ``readmit_after_oob_error_order``,
       ``readmit_after_oob_error_order_cached``,
       ``readmit_behind_full_port_order``,
       ``readmit_behind_full_port_order_cached`` (quick, and the first and
       third also in the no-cache build)
     - ``read of logged range 0 at cycle *, before the completion record of
       job * at cycle *``
     - A STRICT bag cannot let the re-admission come before the fetch
       (Checks not run or not met)

Targets missed
--------------

* On the hot-row INT8 load (INT8 row-wise rows of dimension 256, nine of ten
  indices on 256 hot rows) both figures meet the 90 % target, but the
  cached run of ``measure_int8_cached`` (seed 80) reaches 95.14 % against
  95.25 % for the same bags with the cache off, 0.11 points below it, in a
  run of that case on the RTL of this release beside three other
  measurements (94.62 % against 95.09 % on the release before).
  ``measure_int8_uncached`` (seed 80) runs the other way, 95.15 % cached
  against 94.90 % with the cache off, in the same run. Two design changes brought the load from 87.7 % (cache on) and 89.4 % (cache off) to these
  figures: merges into landed entries, so a hot row still in the landing
  buffer serves new lookups with no fetch or copy, and cache copies at two
  beats per cycle. The copy-backlog rule (a row found while two hit copies
  are queued is read from memory) was kept, because without it the cache
  unit test ``hot_rate`` took 2,369 cycles for 600 lookups instead of 600.
  The remaining gap is of the size by which the two runs move with the order
  in which they run (about 1.3 points, seen while the test was written), and
  it has not been traced further.

* With its six steps CI aims at half an hour. The last measured ``.ci/run``
  of this release took longer than that on eight cores, and this release has
  not been run on four (README, Running). Two attempts have been made to
  bring it down: the parallel suite and mutant runners with lint builds
  reused by the tests, and the models at ``-O0`` with the steps side by
  side. This release runs the CI sets once, on the coverage builds, instead
  of twice. The default build's quick set on the coverage build and the
  tracker's ``narrow`` proof are the longest steps.

* ``make pnr`` has laid out sixteen modules clean on the RTL of this
  release (listed in the README), with the driving cell and output load of
  ``syn/lg.sdc``, clean at both corners. lg_output_write, whose RTL this
  release changed, has no layout: two attempts, at 40 % and at 25 %
  utilization, ran out of memory in detailed routing (at 20.9 and 22.7 GB,
  with 13,083 and 6,878 violations left in the first pass, and no overflow
  in global routing). Its 16-beat buffer in flops is read through a 16:1
  select of 577 bits, and no cause inside the router was traced. Holding
  the buffer in a register-file macro, as the stream buffer is, is the next
  step. lg_reconf and lg_output_pack leave their ports unbuffered
  (``syn/config.mk``), so the driving cell and the load fall directly on
  their inner cells. The output load of ``syn/lg.sdc`` is the pins of four
  flop inputs (2.1 fF) with no wire, because the nets between modules are
  laid out only with their parents, which no run has done.
  lg_queue_admit's die is set by its pins, and it has no
  hold margin beyond the SDC's uncertainty.
* lg_output_pack failed in two attempts on its earlier RTL. The second had
  a die sized for 25 % utilization and unbuffered ports, and its first
  detailed-routing pass still ended with 6,652 violations, mostly
  end-of-line keep-out on M2. The cause was in its word shift. The shift by
  the start offset was written per output word with a computed index, which
  synthesis built as 32 word selectors of the whole 512-bit piece (8,192
  multiplexer inputs) behind a 4:1 select of the 2,048-bit group and 64
  BF16 converters, and its selects (``piece_reg[0]`` and
  ``offset_reg[3:2]``) drove 1,070 to 1,814 pins each. The module now
  converts only the half of the group in use and rotates in two one-hot
  steps, which takes it from 19,095 to 12,693 cells and from 50,388 to
  39,419 cell input pins in the flow's synthesis (``syn/run_pnr.sh`` with
  ``FLOW_TARGET`` set to the synthesis netlist), with the same behaviour at
  its ports cycle for cycle (the output unit test and the quick set pass).
  On that RTL it was laid out clean on its third attempt (README).
* lg_track_front failed global routing on its first attempt (2,907
  overflows in local hot spots, 1,796 of them on M6, at 19 % of the routing
  resources). Its second, with the cells spread (``PLACE_DENSITY`` of
  0.30), passed global routing and had not finished detailed routing when
  it was stopped. lg_index_blocks failed global routing on its first attempt
  the same way (922 overflows, 603 of them on M6, with no layer past 46 %
  used). Its second attempt, with the set-up described below, passed global
  routing with no overflow (M6 at 15.7 %) and was laid out clean (README).
  lg_queue_fetch (23,392 cells) failed global routing twice: at 40 %
  utilization with 14 overflows (9 on M6, at 22 % of the routing
  resources), its best figure, and on a larger die at 30 % with 1,832
  (1,056 on M6). lg_queue_cmpl's detailed routing was stopped by the kernel
  at 9.5 GB beside a whole-engine synthesis and other work, its second run
  that did not finish. lg_reduce_readout (98,692 cells) and lg_update_sum
  (159,351 cells) do not fit this machine's 23 GB in detailed routing:
  lg_reduce_readout's router was stopped by the kernel at 14.8 GB and at
  21.4 GB in two runs beside other work, and lg_update_sum's at 22.9 GB.
  Both passed global routing. They need a machine with more memory or a
  smaller layout unit. The other 19 modules of ``syn/pnr_units.txt`` have
  not been laid out to the end.
* The M6 hot spots of lg_index_blocks, lg_queue_fetch and lg_track_front
  all lie over a RAM tile (fakeregfile_128x64) or within 3 um of one, so
  their cause is in the floorplan set-up and not in the RTL. A tile blocks
  M1 to M4 over its 8.36 x 33.6 um footprint, so a net crosses it from west
  to east on M6 only, which after the flow's derating gives at most about
  390 tracks along its long side. With 2 um macro halos the macro placer put
  tiles 3 um from the die edge and 4 um apart, and the I/O placer then
  filled every M4 pin slot of the side edge beside such a tile. At
  lg_queue_fetch's tile 322 pins sat beside it at 40 % utilization and 662
  at 30 %, which is why the larger die made it worse, and at lg_track_front's
  tail RAM tile 777 entry-flag pins did. lg_index_blocks's 16 tiles, three
  quarters of its cell area, were packed in two rows of five with 4 um
  channels, and 4,040 of its 4,132 overflows in a run at 40 % were over or
  beside them. Global-routing runs (the flow's targets up to
  ``do-5_1_grt``) on the failed floorplans with no pins beside such tiles
  (``syn/pin_keepout.tcl``) ended with no overflow for lg_queue_fetch and 14
  for lg_track_front, all at a tile near the bottom edge, and lg_index_blocks
  at 30 % utilization with 4 um halos had none, with or without the
  keep-out. ``syn/config.mk`` now sets both. The macro placer found no
  tiling for 4 um halos at 40 %. Each figure is from one run, and the macro
  placement changes from run to run.

Design limits
-------------

* An Adagrad slot looks up its row once its gradient and state word are in,
  before its step factor is known. When the row arrives first (a merge into
  a landed entry or a cache copy), it waits in lg_assemble's update context
  until ``uslot_ready``, and the update rows behind it wait with it (up to
  330 cycles from walk to first chunk in the assemble unit test). Lane rows
  are not held.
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
* The tracker's own request FIFO toward lg_cache or lg_fetch (``u_rq_fifo``,
  four deep) does not drop orphan requests, so an orphan behind a live
  request there waits until that request moves on, about 64 cycles a request
  with the ports full of other queues' 4 KB rows. In the no-cache build this
  FIFO feeds lg_fetch's address stages directly. A lookup of an aborting
  queue that allocates in T3 also needs room in that FIFO.
* The tracker picks its free, unhashed, woken and walked entries a cycle
  ahead, so an entry freed in one cycle can be allocated for an unhashed
  lookup two cycles later, not one.
* Two rules of the row cache were added after the design review and have had
  no review of their own: the copy backlog above, and a row whose fill is
  still pending in its set is not filled a second time.
* lg_cache's ``lc_addr`` (the address it hands lg_fetch) is not reset. It is
  never X while its valid is high, and it is not a port of the engine.
* An INVALIDATE of zero rows keeps TBL_CMD_STAT.PENDING set for a few cycles
  after its write response, so a TBL_CMD written at once after it gets
  SLVERR (``iface_tbl_cmd_while_pending``). Software must wait for PENDING to
  clear, as for every command.

Checks not run or not met
-------------------------

* ``readmit_after_oob_error_order``, ``readmit_behind_full_port_order`` and
  their ``_cached`` twins fail their check that a job of another table was
  admitted into the slot before the fetch of a row that an ended bag still
  waited for. Their bags are STRICT, and a STRICT bag reports its first
  failure in index order, so the out-of-range bag's error record waits for
  the outcome of its earlier row and the window is never reached. The same
  runs without that check (``readmit_after_oob_error``,
  ``readmit_behind_full_port`` and their ``_cached`` twins) pass. The
  RELAXED twins (``_relaxed``) and the cases with an abort in place of the
  error reach the window and pass.
* Points found by reasoning or by probes and not tested: a geometry write
  and a row request of the same (table, generation slot) in one cycle give
  the old geometry, which is safe only because a DEFINE is refused while the
  slot is referenced and marks its entries. In a probe with a 5,000-cycle
  read latency (outside the requirement's conditions), an index read waited
  about 4,500 cycles behind row traffic on its port, and an abort of its
  queue whose row request was held behind a full port and shared with
  another queue took 4,054 cycles. lg_fetch does keep 32 read nodes per
  port for stream reads: in the fetch unit test ``stream_reserve`` each of
  32 stream reads on a port held full by 5,000-cycle row bursts had its AR
  taken within 3 cycles. The wait is in the IDs, which are not reserved.
  Once row bursts hold all 64 IDs of a port, a stream read shares an ID with
  a row burst, and because AXI returns one ID's bursts in order its data
  came 5,102 to 5,569 cycles after the request against its own 200 to 300.
  With one latency for every read, as in the requirement's conditions, the
  row burst ahead is due first. The abort time of the probe most likely has
  the same cause, which has not been checked at the top level. Keeping a
  few IDs per port for stream reads would remove the wait, and is a change
  of the plan.
* The admission-edge cases (``drain_cycle_after_admission``,
  ``abort_cycle_after_admission``) calibrate the admission delay on a quiet
  engine with fixed memory timing, so they say nothing about the same
  ordering under load. The index unit test's reset leaves ``job_valid`` set
  across the reset, and the lg_index abort harness retires only slots of
  queue 0, after its abort.

* ``make formal`` (37 tasks) passed whole in the last measured ``.ci/run``
  of this release (README, Running). ``make formal-full`` (10 tasks) has not
  been run whole.
* The tracker proofs are bounded from reset and shallow where the inputs are
  free. With every input free, ``lg_track_small`` ``bmc`` stops at 12
  cycles, before the first free (cycle 13). The ``narrow`` task reaches the
  first free (cycle 14) and the reuse of the freed entry (cycle 16) within
  its 18 cycles, but only with one queue, rows 0 and 1 of one beat, no fetch
  error, a fixed one-cycle memory latency, sinks that never stall, and no
  invalidation or abort. The reused entry's own landing, walk and second
  free (about cycle 23) are not reached by any proof, and a free under a
  second queue, an error, a stall or an invalidation rests on the track unit
  test's concurrent assertions. The 20-cycle abort and walk bounds under
  fair inputs are proved only for an abort or a lookup in the first two
  cycles, and the tightest abort bound is not known.
* The two tracker harnesses (``lg_track_formal`` at full size, used by
  ``make formal-full``, and ``lg_track_small_formal``) are still separate.
  They follow different models, so a shared harness would change what the
  full-size task checks.
* lg_fetch_port has no unbounded ID-pool proof. ``abc pdr`` at the small
  size does not converge, and with addresses, tags and most landing bits
  held constant it proved 8 of the outputs in 10 minutes and left the rest
  open in frame 5. The full-size ID-pool run takes 500 s or more. Both are
  in ``make formal-full``, which fails and is outside CI.
* Abort progress has bounded proofs at small sizes in ``make formal`` for
  lg_track, lg_fetch_port, lg_index and lg_reduce, and in ``make
  formal-full`` for lg_assemble. lg_output and lg_update have harnesses in
  ``make formal-full`` with no verdict (below). lg_cache holds no per-queue
  resource. What a proof leaves out is checked in simulation, by each unit's
  concurrent checker at the 1,000-cycle bound in its unit test and by the
  top-level abort tests with ``lg_pool_chk``. The lg_reduce proof leaves out
  two MEAN lanes at once and rows of two readout groups.
* The abort-progress proof of lg_fetch_port (``lg_fetch_port_abort``) is
  bounded to depths of 24 and 30 cycles, so it checks aborts in cycles 1 to
  7 only, at 2 nodes, 2 IDs and a 2-entry burst queue, with bursts of at
  most 2 beats. One task lets the memory stall for one cycle at a time and
  the other lets the sinks do so, but none has both. With one-cycle stalls
  on both sides the bound rises above 25 cycles and the run did not finish
  within the CI budget, so stalls on both sides at once, and longer stalls,
  are checked only in simulation. The proof also needs at most two stream
  reads after the abort, because stream reads go ahead of row bursts and a
  steady stream can hold an orphan's queued burst back without limit.
* The abort-progress proof of lg_index (``lg_index_abort``, depth 31, so
  abort times 1 to 14) has 2 staging entries, 2 lanes, 8 blocks and bags of
  up to 3 indices. It leaves out longer bags (block refills after the
  first), more lanes and entries, pause and give-back, ``lane_stop``, window
  retirements and the block pool count.
* The lg_index abort harness sets ``lane_bank_idle`` of an aborted lane's
  bank within two cycles and lets the tracker take a lookup within a fixed
  bound. A stopped lane now leaves ``index_q_busy`` without waiting for
  either, but no proof task runs without those two assumptions, so that
  independence is shown only by the index unit tests ``abort_lookup_stall``
  and ``abort_bank_wait``. ``lg_index_abort_sva`` runs in the index unit
  testbench only. lg_convert's per-lane counts are compared only in its
  unit test (``make -C dv/unit/fp test``), with no bound assertion of their
  own.
* ``lg_lane_bag_chk`` labels each item with its bag as it leaves
  lg_assemble, so it does not see an item of an earlier bag that lg_assemble
  itself would send after a frame. The top-level cases would show such an
  item only as a wrong result.
* The lane-reuse cases hit their window in a few rounds only:
  ``abort_lane_reuse`` failed in 4 of its 71 rounds on the RTL before the
  lane release waited for lg_convert, ``abort_lane_reuse_fast_memory`` in 9
  of 61, and ``lane_reuse_abort`` in about one round of 15. No check of
  these cases requires a GATHER bag of the aborted queue to end ABORTED, so
  by themselves they do not show that the abort met an item in flight.
  ``lane_reuse_early_end`` failed on neither RTL, and no case reuses a lane
  within one job after an early end.
* The bounded abort check of lg_assemble (``lg_assemble_abort_full``) has
  one lane with at most 4 of 8 slots open and aborts in cycles 1 to 4 (depth
  29, bound 24 cycles), and it is in ``make formal-full``, where it passed
  in 166 s. Two lanes, later aborts and full windows did not finish
  within several minutes per step. The proof also leaves out the landing
  buffer (its entries are lg_track's and may be shared, and it is deleted
  from the model), the update context and walked update waiters, and the
  drop FIFO of walks for dropped lanes. No bound is proved for the walk
  counts behind ``lane_bank_idle`` of an aborted lane's bank, because they
  wait for walks that the proof does not assume will come.
* The lg_assemble abort harness lets a freed lane be framed at once, so a
  frame there can meet an item of the old bag still in delivery, whose
  ``done_valid`` would mark the new bag's slot of the same number done. At
  the top level lg_index releases a lane only when ``lane_bank_idle`` of
  the bank it returns to is set, and lg_assemble_window sets it only when
  that bank's walk count is zero and the lane is quiet: no slot READY,
  ERROR, END or BUSY (a slot is BUSY from its selection until its
  ``done_valid``, drop items included) and no item of the lane in the output
  register. No slot of a quiet lane can turn READY again before the frame,
  because the walks of a dropped lane go to the drop FIFO without touching
  a slot. So we believe a frame cannot meet a delivery of its lane. This
  rests on reading lg_assemble_window and lg_index_lane only; no proof or
  assertion states it, and a cover for the case in the harness did not
  finish 10 steps in 3 minutes.
* The abort-progress check of lg_output (``lg_output_abort_full``, 4 jobs,
  two lanes) is not closed. On this lg_output, with the sub-bursts and the
  abort hold, only its ``cover`` task was run, and it passed in 7 minutes.
  Its ``bmc`` task (48-cycle bound) and ``bmc_small`` were not run on it.
  On the lg_output before, ``bmc`` never left its first bound step and
  ``bmc_small`` was not decided in 40 minutes. None of the three tasks is in
  ``make formal``.
  lg_output's abort progress rests on ``lg_output_abort_sva`` in the output
  unit test and on the top-level abort tests.
* Some waits of an abort still grow with other queues' traffic, found by a
  reading of every unit's abort conditions (the rest are bounded as the
  architecture's abort bound gives):

  - A lookup of the aborted queue in T0 to T3 (``track_q_busy``) waits for
    T3 to commit the lookup ahead of it, and a T3 allocation waits for
    landing chunks. The landing ring frees its chunks in order, so a STRICT
    lane of another queue whose earlier slot waits in a WAIT_WRITE entry
    behind an update can hold the ring's tail for as long as that update
    takes, 1,000 cycles or more. No top-level case builds this load.
  - RREADY of a read port drops when two ports land in one landing bank in
    the same cycle and when both ports' stream FIFOs fill. Each drop lasts a
    few cycles, but in a pattern where every beat meets one, a port lands
    one beat every two cycles, and the read drain would grow from about 590
    to about 975 cycles. The abort cases did not come near this.
  - lg_update takes an update chunk in two to four cycles, and longer while
    gradient beats of several slots write the bank that the chunk's result
    needs. Only the measured figure bounds this (five cycles in a row in the
    update unit test).
  - An item of an aborted lane that already sits in lg_assemble's output
    register at the abort waits for ``dl_ready``. No test has hit this.
  - A failed result write response waits while lg_output_resp's failed-write
    FIFO (four deep) is full, which holds BREADY low, and the error records
    that would drain that FIFO need their own responses. This is older than
    the sub-bursts and no test has reached it.

* The abort-progress proof of lg_update (``lg_update_abort_full``) is
  bounded and short. Its ``bmc`` task (28-cycle bound, depth 50) passes, so
  aborts in cycles 1 to 20 are checked, of which only cycles 19 and 20 meet
  a slot. Aborts from cycle 21 on, among them those that meet a slot with
  its lookup out or in its write, are not proved: those steps did not finish
  within 25 minutes. Its ``cover`` task passes, with an abort that meets a
  write reached in step 24. The earlier pass of ``bmc`` at depth 60 showed
  less than it seemed, because the harness's tracker model never took a
  hazard or delivered a row (its take condition compared two counts that
  always grew together), so no slot ever wrote. The proof leaves out the
  data half, multi-beat rows, reordered memory and tracker answers and jobs
  of more than 3 indices, and the harness offers each job once.
  ``lg_update_abort_sva`` is bound in the update_ctl unit test (3 of 3
  seeds passed), not at the top level.
* The tracker's walk and abort bounds, lg_fetch_port's node-return and
  orphan bounds and lg_reduce's abort bound (1,000 cycles each) are checked
  at the top level only in fair runs (``+fair``), which are on the default
  build only. There the memory models serve the burst or response that has
  been due longest first, and no ready, valid or TREADY stall lasts more
  than two cycles. Six cases run fair in the quick set and the other 14
  abort cases in the full set. In the unfair runs the bounds are off,
  because the read model's random choice of ID can starve one ID of a full
  port without limit. Judged from the fair runs, the 1,000-cycle bounds hold
  for read latencies up to about 750 cycles, and no case that runs fair
  draws one above 600.
* lg_reduce's abort checker records no worst case, so its margin under the
  bound at the top level is not known, and it was not shown to fire at the
  top level. Neither a read that never returns nor a stream sink that never
  raises TREADY holds a reduce lane past an abort, and no fault inside
  lg_reduce was planted for the top level.
* The tracker abort and orphan bounds were reached in only 11 of the 20 fair
  runs. In the other nine every such resource was already free when the
  abort arrived, so those runs check nothing for these two bounds.
* Fair mode cuts TREADY stalls short, so ``abort_stalled_stream`` and
  ``abort_stream_buffer_full`` do not hold the stream port in their fair
  runs. Their unfair runs still do.
* The full set (``make test-long``) has not been run since
  ``iface_ring_index_wrap`` and the 14 fair runs were added to it. The ring
  case alone simulates 936,584 cycles and took 3,450 s of wall-clock time on
  a loaded machine, so it is not in the quick set.
* The whole-engine timing of ``make synth`` has ideal wires and buffers
  inserted without a placement, so it shows that the logic fits 2.5 ns, not
  that a layout will. Timed with resizing alone, one unbuffered net of
  lg_reduce that drives 448 pins failed by 1,074 ps.
* lg_reduce's netlist keeps its lane stages as modules of their own
  (``SYNTH_HIERARCHICAL=1``), so no optimization crosses them. It has not been
  synthesized flat on the released RTL, because ABC was stopped by the kernel
  at 8 GB and at 11 GB in the two flat runs made beside other work.
* ``make gate-reset`` fails on the whole engine of this release: of the
  227,708 flops still X at the end of reset, 227,665 belong to registers
  without a reset and 35 are folded resets, but 8 are not classed, because
  the RTL lookup does not find their names (one unnamed flop of lg_regs, and
  ``haz_take_slot[2:0]`` and ``s3_queue[3:0]`` of lg_track, named after
  wires), and their trials did not show a folded reset. Whether any of
  them lacks a reset has not been settled. ``make gate-test`` has not been
  run on this release's netlists.
* ``make gate-test`` passes on the whole engine only from a random start of
  the flops. From X, four-valued simulation keeps bit 0 of some of
  lg_queue's reset counters (its ring heads and tails and in-flight counts)
  X after reset, because synthesis folds the synchronous reset into the
  counter logic in a form whose result is 0 for either value of the flop,
  and the case stalls. The other units' netlists have not been checked for
  reset registers left X in the same way. ``make gate-reset`` sees such a
  register only when it drives a watched output.
* ``lg_pool_chk`` reads, at the end of every top-level test, the pools of
  every unit: tracker entries, waiter counts, walks and wakes, landing chunks
  and the window, delivery and reduction lanes, read nodes and IDs, index
  blocks, staging entries and bag lanes, the job slots with their in-flight
  counts and completion records, the generation reference counts, the
  write-hazard table, and in the builds that have them the cache's
  fill-pending ways and the update slots and contexts. Two planted leaks
  (mutant rows M43 and M44, a weight block of lg_index and a stream count of
  lg_fetch) show that its end-of-test check fails. Its reads of cache fills,
  update slots, job contexts and bag lanes have not been shown to fail on a
  planted leak, because a one-line leak there trips another checker or stops
  the test first. Pending wakes and unstages were never seen active in the
  five tests that were traced. A pool lost before a reset in mid-test is not
  seen.
* The mutant table has 52 rows, and ``make mutants-ci`` runs all of them:
  45 are killed, M01, M12, M30, M41 and M42 are proved equivalent, and M13
  and M40 are waived with their reasons. The M30 proof assumes that
  ``bag_done`` names only a valid job slot, which the output checker asserts
  in simulation (``a_bag_done_slot``) and no proof covers, and the M01
  entries proof runs at four entries.
* A top-level test run is stopped after 900 seconds of wall-clock time. With
  the machine loaded far beyond its cores (a load average of about 40), tests
  such as ``pause_two_deep_backlogs`` can run past that limit. They pass in a
  few minutes on four free cores.
* The Murphi models (``make model``) do not run in CI. One run with
  ``JOBS=2`` passed every model as expected in 6 minutes 55 seconds, the
  longest model in 190 seconds.
* ``measure_activation_stall`` (``make test-long``) admits jobs in every
  queue on both sides of its ACTIVATE, but whether an admission falls inside
  the 12 cycles of the command itself depends on the seed. On seed 33 no
  queue's SQ_HEAD moved between the reads just before and just after the
  command, and on seeds 2 and 5 queue 0's did. Each queue gathers from its
  own quarter of the table in that test, so no fetch is shared across queues
  there.
* No test tells lg_cache's drop of a fill that leaves in the cycle of an
  update invalidation of its set (``val_good``) from its absence. With the
  drop taken out of a copy of lg_cache, every cache unit run still passed,
  ``fill_uinv`` included. We believe the drop is only conservative, because
  an update invalidation's tag match also covers pending lines and its clear
  takes priority over the validate. The point ``c_fill_dropped_by_update`` is
  hit by the unit test ``fill_uinv`` only, and the top-level case
  ``cache_fills_meet_update_invalidations`` does not hit it.
* The specification does not say how long a table command stays pending,
  so ``iface_tbl_cmd_while_pending`` accepts an OKAY whenever the first
  command may already have finished (on seed 131, five of its seven pairs
  met a pending command and got SLVERR). No case writes TBL_CMD with
  command 0 while a command is pending.
* Some rules of the interface specification have no check in the testbench.
  Apart from the low bits of SQ_BASE_LO and CQ_BASE_LO, no case reads back
  bits written outside a register's fields, and Q_STATUS is compared at
  reset with bit 4 masked. The counts of a REJECTED completion record (bytes
  12 to 19) are not compared, and no case makes an error record write fail.
* No case can place a DEFINE exactly in the cycles between a reference count
  reaching zero and the retirement being reported, so that rule is checked
  only as far as the 995 refused tries of ``iface_define_reports_retirement``
  reach.
* Only the AWPROT check of the ``iface_`` cases was shown to fail on a
  planted RTL fault. The TBL_CMD, first-cycle, DEFINE and ring checks were
  shown to fail on copies of real dumps with one answer changed.
* In CI the reduced builds run the tests whose path differs for them
  (``dv/tests/tests.txt``). The three abort cases of aborts run together
  (``abort_all_queues``, ``abort_wait_write_shared``,
  ``abort_update_gathers_waiting``) run in CI in the default and no-cache
  builds only. The pause cases run in CI in the default build only.

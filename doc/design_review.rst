Design review
=============

The plan of record was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below was shown with a concrete
failing case and the plan was changed. A second review of the plan added
findings R2-1 to R2-6, and a review of the later plan changes (merges into
landed entries, cache copies at two beats per cycle, hazard decisions in T3,
aborts together, Adagrad at beat rate) added R3-1 to R3-5. A review of the
change that gave each unit its own job context added R4-1 to R4-7. Rows T-1 and on
are design faults that tests, checks and reasoning found later. The last column
names the test or run that covers the finding and says where that check has
not been built yet.

Severity is *serious* when the case corrupts data, hangs or misses a stated
target, and *minor* otherwise.

.. list-table:: Findings
   :header-rows: 1
   :widths: 7 33 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A lookup reads an entry's state in T1 while a landed event for that
       entry is written in T3, then merges into it in T2. Its waiter is
       linked after the walk has passed and is never delivered. Two
       allocations two cycles apart can also take the same free way.
     - serious
     - Entry state lives in flops that T2 reads directly. Key RAM writes
       keep a two-deep history compared in T2 and held across stalls.
       Events write flops, not T3.
     - Tracker cycle model, whose run with a one-deep history fails (``make model``). lg_track unit tests ``landmerge``, ``back_to_back`` and ``bucket``.
   * - DR-2
     - An update takes the hazard on row R, a gather of R creates a
       WAIT_WRITE entry, and the update's own lookup merges into it, so the
       update waits for itself. Without the merge the WAIT_WRITE entry holds
       chunks ahead of the update's allocation.
     - serious
     - The hazard take and the update's lookup are one tracker operation
       that stalls before the hazard is visible when it lacks an entry or
       chunks. Update lookups never merge into WAIT_WRITE entries.
     - Tracker message model. Top-level ``update_same_row_twice_gather_in_flight``
       (a gather of the row in flight, an UPDATE of it, a second gather of
       it, and 4 KB rows of another table holding landing chunks), passing.
   * - DR-3
     - A gather of a row that crosses 4 KB has one burst on each port. An
       update of the row writes between the two bursts, so the gather
       returns half old and half new data. Entries in T1 and T2 or unhashed
       ones escape the no-fill marking and refill the cache with the old row.
     - serious
     - The update's row write waits for an allocation-order watermark.
       Unhashed entries never fill. The marking covers T1 and T2. The cache
       line is invalidated after the write and before the release.
     - lg_track unit tests ``take_race`` and ``watermark``. Top-level
       ``update_same_row_twice_gather_in_flight`` (the row crosses a beat and
       4 KB with its bursts on both ports, random latency, cacheable table)
       and ``update_straddle_slow_second_burst``, both passing.
   * - DR-4
     - OOB ERROR ends a bag at position 10 while positions 0 to 9 are in
       flight. The lane is framed again and its new waiters overwrite links
       that are still in old lists.
     - serious
     - A lane that ends early is not framed again until every window slot
       is empty, its record is taken and its stream reads are back.
     - lg_index unit tests ``oob_error_lane`` and ``lane_stop``. Top-level tests ``oob_error_mid_bag``, ``row_read_errors`` and ``abort_shared_row_slverr`` (abort with shared rows).
   * - DR-5
     - A bag of one row followed by 99 pads fills the window with skips and
       never closes. An empty or all-pad bag sends nothing and gets no
       result.
     - serious
     - Skips take no window slot. An end-of-bag marker with the row count
       follows the last row, and the bag closes on it with zeros when no row
       came.
     - lg_index unit test ``edge_bags``. Top-level test ``empty_and_pad_tails`` in every pool mode.
   * - DR-6
     - An abort frees an entry whose cache copy or queued fetch still runs,
       and its late beats land in the entry's next owner.
     - serious
     - Abort marks such entries orphans, which keep their source, discard
       their data as it lands and are freed then.
     - lg_track unit tests ``abort``, ``wait_orphan``, ``wait_shared`` and ``abort_release``. lg_assemble unit test ``abort``. lg_cache unit test ``orphan`` (every beat of an orphaned hit copy still lands). Top-level ``cache_abort_hit_copies`` (abort while hit copies and cold fetches are in flight, another queue allocating right after) and ``abort_shared_row_slverr``, both passing. The abort-progress proof is not built.
   * - DR-7
     - An FP32 row of dimension 124 starting at byte 48 spans nine beats and
       overflows a 512-byte cache line. Two misses in one set choose the same
       victim and interleave their fills.
     - serious
     - A row qualifies for the cache by span (at most eight beats). The
       victim is chosen at the miss and marked fill-pending.
     - lg_cache unit tests ``span`` (rows of one to eight beats at every
       landing offset, a nine-beat row that asks to fill and must not) and
       ``same_set`` (two misses to one set in flight, then all four ways
       pending). Top-level ``cache_set_conflict_burst`` and
       ``cache_row_spans`` (nine-beat FP32 rows of dimension 124 at byte 48,
       eight-beat rows, BF16 rows across 4 KB).
   * - DR-8
     - Landed and freed events routed through T3 cost three T3 cycles per
       row, capping the tracker at a third of a row per cycle against 0.425
       needed.
     - serious
     - Events write flops and T3 carries lookups only. Window slot states
       are flops.
     - lg_track unit test ``rate`` (one lookup per cycle). lg_assemble ``rate``. Top-level ``measure_bf16_throughput`` (``make test-long``).
   * - DR-9
     - One staged bag per job and a six-cycle accumulate loop hold a lane
       about 558 cycles per 32-index bag, so the BF16 target needs all eight
       lanes.
     - serious
     - A shared pool of 16 staged index blocks, a four-cycle accumulate loop
       with the adder result forwarded, and delivery that passes over a lane
       whose group is in the adder.
     - lg_index unit test ``staging_one`` (16 bags staged for a lone job). lg_reduce rate scenarios. Top-level ``measure_bf16_throughput``.
   * - DR-10
     - Four tag reads, a write and an LRU update per lookup on one
       single-port tag RAM allow 0.17 to 0.2 lookups per cycle against 0.225
       needed.
     - serious
     - Tags in four way-banks read in parallel, with valid, pending and LRU
       bits in flops. Hit copies leave the cache at one beat per cycle, which
       with nearly every lookup a hit also falls short (0.2 INT8 rows per
       cycle), so a row found while two copies are queued is fetched
       without a fill and the read ports carry the rest.
     - Built as planned: one parallel tag read and at most one tag write per
       lookup. lg_cache unit tests ``backlog`` (copy output stalled, only the
       first two hits copied, the rest fetched and the lines kept) and
       ``hot_rate`` (600 lookups of cached eight-beat rows at one per
       cycle), checker assertions ``a_copy_backlog`` and
       ``a_found_fetched``. Top-level ``measure_int8_cached``
       (``make test-long``) gives 87.74 % against the 90 % target, and
       ``measure_int8_uncached``, the same jobs with the cache off, gives
       89.36 %. Backlogs of one, three and four gave 84.10 %, 87.56 % and
       86.91 %, so the INT8 target with hot rows is not met.
   * - DR-11
     - Bounds check, chunk allocation and address each read the descriptor
       store, 1.275 reads per cycle on one port.
     - serious
     - The table descriptor is copied into the job slot at admission. The
       span comes from low address bits. The store serves admission alone.
     - Top-level ``measure_bf16_throughput``.
   * - DR-12
     - A one-row SUM or MAX bag passes an FP16 NaN through unchanged, giving
       0x7F802000 in FP32 and infinity in BF16.
     - minor
     - Conversion makes every NaN 0x7FC00000, and BF16 output NaN is 0x7FC0.
     - FP unit tests of every bf16, fp16 and e4m3 code. Top-level ``max_nan_and_zeros`` and ``row_formats``.
   * - DR-13
     - Indices 6, 7 and 8 of one UPDATE name one row, and a lowest-slot
       grant runs 8 before 7.
     - minor
     - A released hazard goes to the waiting slot with the oldest index.
     - Top-level ``update_repeated_row_order`` (one row at positions 6, 7,
       8 and 13 of an Adagrad job with the other slots busy), checked
       against the model, passing. The lg_update unit test (``make -C
       dv/unit/update_ctl test``, batch ``repeat``) checks the lookup order
       per row at the ports, passing.
   * - DR-14
     - An eight-per-cycle abort sweep of a one-port RAM cannot be built, and
       an uncapped port could hold all 1,024 landing beats.
     - minor
     - Orphan marking from flops in one cycle. At most 512 outstanding row
       beats per port.
     - lg_fetch unit test ``cap`` (512 outstanding beats reached on both ports and never passed). Every top-level abort is timed against 1,000 cycles (at most 702 cycles in the quick and reduced sets), and ``measure_abort_time`` (``make test-long``) reports the worst case under the BF16 load.
   * - DR-15
     - With 256 chunks of four beats at most 256 of the 512 entries can be
       live.
     - minor
     - 512 chunks of two beats.
     - lg_track unit test ``full512`` (512 one-chunk rows in flight, the 513th held).
   * - DR-16
     - FP32 rows arrive as half groups, and a hazard kept per group makes
       the second half wait for the first.
     - minor
     - Hazards per 32-lane half.
     - lg_reduce rate scenario with FP32 half groups at one chunk per cycle.
   * - DR-17
     - The product add and a 64-bit base add in one stage take about 2.6 ns.
     - minor
     - The base add has its own stage.
     - Floorplan timing of lg_fetch_port at 2.5 ns (+864 ps worst setup slack). In the whole engine (``ABC_AREA=1 make synth``) lg_fetch has +895 ps, after its free-node pick became a tree.
   * - DR-18
     - A stalled stream sink holds finished bags in their lanes, and an
       abort of that queue never finishes.
     - minor
     - Abort drops the queue's finished bags that have not started. A
       started packet completes. A packet starts only when the 64-beat
       stream buffer has room for all of it and leaves its lane for the
       buffer at once, so a stalled sink never holds a lane of a started
       packet.
     - lg_output unit test ``abort_stream`` (the queue's output is free 72
       cycles after the abort with the sink stalled throughout, against 300
       allowed). Top-level ``abort_stalled_stream`` (the abort takes 96
       cycles).
   * - R2-1
     - The hazard is checked in T0 and taken in T3. A gather that passed T0
       before the take allocates a FETCHING entry younger than the
       watermark and can return a torn row. A gather that saw the hazard in
       T0 can allocate a WAIT_WRITE entry after the release and never wake.
     - serious
     - The hazard check is repeated in T3, including takes and releases of
       that cycle, and only that result chooses WAIT_WRITE or FETCHING.
     - lg_track unit test ``take_race``. The tracker cycle model, whose run without the T3 check fails.
       Top-level ``update_straddle_slow_second_burst`` (the update is
       issued while the gather's slow second burst is out), passing.
   * - R2-2
     - An aborted UPDATE keeps its hazard, so gathers of the row in other
       queues wait for ever, and the abort reports done without counting
       update slots.
     - serious
     - On abort or read error a slot that has issued no write is cancelled
       and releases its hazard. A slot that has started writing finishes.
       Abort completion waits for the queue's update slots. Specified in the
       interface specification, Abort.
     - Top-level ``update_abort_with_gather_waiting`` (abort of an UPDATE
       while a gather of another queue waits for its row) and
       ``update_read_and_write_errors`` (gathers of rows whose update fails
       after its row read), both passing. The bound checker of lg_update
       asserts that no slot writes before its hazard and watermark and that
       a release follows both write responses and the invalidation. The
       lg_update unit test (batches ``errors``, ``abort_write`` and
       ``abort_lookup``) checks the same at the ports, and that
       ``update_q_busy`` holds the queue while any of its transfers is
       outstanding, passing.
   * - R2-3
     - An abort finishes while staged index reads are in flight, and their
       late data lands in a block given to another queue.
     - serious
     - Reads are counted per staged block and per lane. A block returns to
       the pool only when its count is zero, and the counts hold the abort.
     - lg_index unit test ``abort`` (every staged block returns only after its reads are back). lg_fetch reports each queue's outstanding stream reads (``fetch_q_busy``), so the abort also waits for the reads themselves. Top-level ``abort_staged_unframed``.
   * - R2-4
     - A queued cache copy reads a way that a later miss took as its victim,
       and delivers the new row as the old.
     - serious
     - A pending-copy count per way excludes the way from victim choice.
       With no way free the row is fetched without a fill.
     - Built as a compare of the set against every queued copy record,
       which excludes the same ways as a count. lg_cache unit test ``r24``
       (40 hits of one row with the copy output slowed, then four misses in
       its set) and the checker assertion ``a_victim_free``. Top-level
       ``cache_set_conflict_burst``.
   * - R2-5
     - After an abort, a landed and walked entry is orphaned and never
       freed, and the waiters of an unlanded orphan are neither delivered
       nor dropped, so the abort never completes.
     - serious
     - Only unlanded entries become orphans, and their lists are walked at
       landing to count the drops. A draining lane drops its ready slots.
     - lg_track unit tests ``abort`` and ``wait_orphan``. lg_assemble unit test ``abort`` (a lane in drop mode drops its ready slots). Top-level ``abort_strict_landed_unlanded``.
   * - R2-6
     - Chained hazards over eight updates keep an aborted queue's waiter in
       a WAIT_WRITE entry for over 1,600 cycles.
     - serious
     - A WAIT_WRITE entry holds the waiters of one queue only, because a
       lookup of another queue allocates an entry of its own. At abort every
       WAIT_WRITE entry of the queue is walked at once, its waiters dropped
       and the entry freed. The watermark waits only for unlanded entries of
       the same row (and for unhashed entries, whose keys are not at hand).
     - lg_track unit tests ``wait_orphan`` (a WAIT_WRITE entry of the aborted queue is walked at once) and ``wait_shared`` (two queues wait on one row, the abort of one walks its waiters at once, the other gets the row after the release). Top-level ``abort_hazard_chain`` (abort behind a chain of write hazards on shared rows), passing.
   * - R3-1
     - Update U takes the hazard of row R while gather G of R is in T2. G
       allocates a FETCHING entry the cycle after the take, so U's watermark
       does not wait for it, and a row that crosses 4 KB returns half old,
       half new. A release during G's T1 leaves a WAIT_WRITE entry that
       never fetches.
     - serious
     - T3 decides between WAIT_WRITE and FETCHING against the hazard table
       of its own cycle, that cycle's take and release included. The key
       compare is made a stage early into a match vector per slot. A release
       and a retake of one slot in the same cycle count the woken entries in
       the retake's watermark (a fault the gap test found).
     - lg_track unit test ``haz_gap`` (release and retake of one key at gaps
       0 to 4 with gathers in every stage, every gap seen). Checker
       ``lg_track_chk`` asserts the ordering both ways.
   * - R3-2
     - The last waiter of a LANDED entry is delivered while lookup G merges
       in T2. The free is decided on a count of zero while G is in T3, so the
       chunks are reused and G's bag reads another row. An abort in the same
       cycle orphans the entry while G's queue bit is being written.
     - serious
     - A merge in T3 counts as a waiter, with its queue bit, in the free and
       orphan decisions of its cycle. T2 never merges into an entry that is
       about to be freed, and the free search skips the entry T3 merges into.
     - lg_track unit test ``landfree`` (merge, free and abort in one cycle)
       and ``hot`` (one row looked up in most of 6,000 cycles). Checker
       ``lg_track_chk``. Pool checker at the end of every top-level test.
   * - R3-3
     - Update slot U of queue 9 holds the hazard of row R and its own lookup
       entry is an orphan after an abort of queue 9, so U never writes or
       releases, and every later gather of R waits for ever.
     - serious
     - An abort ends its queue's update slots. A slot that has not issued
       its row write releases its hazard at once, a slot that has issued it
       releases after its B responses, and a slot is reused only after its
       own lookup's waiter is delivered or dropped.
     - Top-level ``abort_update_gathers_waiting`` (368 cycles) and the R3-3
       phase of ``measure_abort_time``. lg_update unit batch ``abort_orphan``
       (unwritten slots release within 10 cycles while the aborted queue's
       rows come 400 cycles late).
   * - R3-4
     - A lookup of a draining lane merges into a LANDED entry after the lane
       was flushed. The waiter is never walked or counted, so the entry and
       its chunks leak and lookups stall for good.
     - serious
     - Every lookup ends in exactly one ``wk`` transfer, a merge into a
       LANDED entry straight from T3. lg_assemble drops a waiter of a
       draining lane or of a bank its lane has left and sends its ``dd``.
     - Top-level ``hot_rows_oob_and_abort`` (OOB early ends and an abort on
       six rows shared by two queues). lg_assemble unit tests ``banks`` and
       ``aborts``. Pool checker.
   * - R3-5
     - Queues 3 and 5 wait on one row behind an update whose watermark waits
       about 720 cycles, then its write and B, then the row's read. Queue 3
       is aborted, and its lane cannot drain until the row is walked, well
       past 1,000 cycles.
     - serious
     - Two banks of 64 waiter numbers per lane, changed at each framing. A
       lane is framed again once the bank it moves to has no outstanding
       waiters, and waiters of a bank the lane has left are dropped on
       arrival, so an abort never waits for an entry that another queue
       shares. A WAIT_WRITE entry still holds the waiters of one queue only
       (R2-6).
     - Top-level ``abort_wait_write_shared`` (280 cycles) and the R3-5 phase
       of ``measure_abort_time``. lg_index unit test ``abort_bank`` and
       lg_assemble unit test ``banks``.
   * - R4-1
     - Queue 3's job in slot 6 (table 5) leaves a lookup of row r in a
       WAIT_WRITE entry behind an UPDATE of r. Its bag ends early (OOB
       error, or an abort of queue 3 while queue 5 shares the entry), the
       job completes, and a job of table 7 is admitted into slot 6. When
       the hazard is released, lg_fetch reads base and stride at slot 6 and
       fetches table 7's bytes into the entry, which a later lookup of
       table 5's row r merges into and the cache keeps. A request held
       behind a full read port has the same exposure.
     - serious
     - lg_fetch takes base and stride from its own copy per (table,
       generation slot), written at DEFINE, never by job slot. A DEFINE is
       refused while its slot is referenced and marks the slot's entries
       no-merge and no-fill, including lookups then in T0 to T3.
     - Top-level ``readmit_after_shared_abort`` and
       ``readmit_after_shared_abort_cached`` (abort with a shared entry,
       table 7's jobs in both slots before the fetch, cache off and on)
       passed on the RTL before the change and pass after it.
       ``readmit_after_oob_error_relaxed``,
       ``readmit_behind_full_port_relaxed`` and their cached twins (the
       bag ended by an out-of-range index in RELAXED order, whose end now
       leaves at once) reach the window and pass. On a copy of the RTL
       before the change with the early end added for every bag, the four
       cases of this route failed as the row predicts: each fetched table
       7's bytes for table 5's row r (``foreign_row_reads`` = 1), the
       full-port case then reduced the wrong row for queue 5, and its
       cached twin served that line from the cache to two later jobs. The
       STRICT cases
       ``readmit_after_oob_error``, ``readmit_behind_full_port`` and their
       cached twins cannot bring the re-admission before the fetch, because
       a STRICT bag reports its first failure in index order and its record
       must wait for row r. They pass without that check, and their
       ``_order`` twins, which add it, fail it and are listed in
       ``dv/tests/known_failures.txt``. lg_fetch unit test
       ``geometry``, lg_track unit test ``inv_pipe`` and assertion
       ``ap_define_marks_pipeline``, which found that lookups in T0 to T3
       escaped the mark.
   * - R4-2
     - The plan gave lg_update no index count and no index width, so an
       UPDATE could not be split or stopped.
     - serious
     - Both fields are in lg_update's context.
     - The UPDATE tests of the quick set with 32- and 64-bit indices, run
       after the change.
   * - R4-3
     - Aborted queue 3 has look-ahead index blocks and UPDATE gradient reads
       outstanding. If the abort finished before they return, a new job in
       the same slot would stage the old indices or take the old gradient.
     - serious
     - The abort waits for the queue's stream reads, counted per queue in
       lg_fetch.
     - Top-level ``abort_reuse_slot_index_reads`` and
       ``abort_reuse_slot_gradient_reads`` (reads of 560 to 640 cycles
       outstanding at the abort, new jobs admitted at once into both slots
       after RESUME), passing before and after the change.
   * - R4-4
     - A copy one register late hides a just-admitted job from drain, abort
       and FENCE checks for a cycle.
     - minor
     - Every context is written on the edge that sets the slot valid, and
       lg_queue's checks use its own state. The queue also turns IDLE after
       a DRAIN only once an admission already under way has ended.
     - Top-level ``drain_cycle_after_admission`` and
       ``abort_cycle_after_admission`` (the command written at every offset
       from 12 cycles before to 4 after the admission). The drain case
       found a queue IDLE with a job still running when DRAIN came in the
       three cycles before the slot was set, on the RTL before the change
       and after it, which the drain condition now fixes. lg_queue unit
       tests ``drain_after_admission`` and ``abort_after_admission``, and
       ``lg_job_ctx_chk`` on every context.
   * - R4-5
     - The whole record sent to every unit leaves hundreds of dead input
       pins per unit.
     - minor
     - Each unit gets its own slice.
     - ``make port-bits``: lg_index takes 1,039 input bits (26,818 before),
       lg_output 3,756 (29,689) and lg_queue drives 2,120 output bits
       (27,440). The README gives every unit.
   * - R4-6
     - The plan gave lg_convert no format and lg_fetch no beat count.
     - minor
     - lg_convert keeps the format on the chunk tag, and requests keep the
       exact beat count.
     - The row format and 4 KB boundary tests of the quick set
       (``row_formats``, ``formats_every_pool``,
       ``row_straddles_beat_and_page``).
   * - R4-7
     - A slot freed at the record's issue, before the reference-count
       decrement, would let a new admission decrement the wrong generation.
     - minor
     - A slot is written again only after the completion record and the
       decrement.
     - Top-level ``slot_reuse_across_activation`` (seven jobs back to back
       in one slot with a new generation defined and activated between each
       two, reference counts zero at the end). lg_queue unit test
       ``slot_reuse_generations`` and assertion ``a_slot_reuse``.
   * - T-1
     - Queue 1 is aborted while lg_output reads out a finished bag of it. The
       lane in readout is still active in lg_reduce with ``lane_done``
       cleared, so the abort takes it for an open bag and closes it again as
       ABORTED. ``lane_done`` rises during the readout and stays set after
       the lane is freed, although the bag's result is already leaving.
     - serious
     - The abort skips the lane that lg_reduce is reading out, because its
       result has started to leave. lg_reduce_chk asserts that ``lane_done``
       stays low on a lane during its readout (``a_done_reading``).
     - Top-level ``abort_draining_and_error`` (seed 100, no-cache build),
       where the ABORT meets the readout of a lane of the draining queue.
   * - T-2
     - The engine leaves reset with ``m_axi_rd0_araddr``,
       ``m_axi_rd1_araddr`` and ``m_axi_wr_awaddr`` unknown until the first
       request, because the AR address register of lg_fetch_port and the
       output word of lg_output_write's AW skid buffer were not reset. No
       protocol is broken, since VALID is low, but an address output is a
       control output that must be known after reset.
     - minor
     - Both registers are reset. The skid buffer takes ``RESET_DATA``, which
       also keeps its output word until a word is taken.
     - ``make gate-reset GATE_RTL=1`` (every watched output known from
       reset cycle 1).
   * - T-3
     - A lookup of queue 3 that passed the abort broadcast while in T0 to T3
       allocates its entry as an orphan. A lookup of the same row from
       running queue 5 that stands in T2 in that cycle merges into it,
       because the front forwarded the no-merge of an allocation only for an
       update's take. lg_fetch may drop the orphan's burst and lg_assemble
       writes no data for an orphan, yet the entry lands without an error,
       so queue 5's bag reduces a row that was never read.
     - serious
     - An orphan allocation is a same-cycle mark of its entry
       (``mark_now`` in lg_track_entries), which the front forwards to T2 as
       no-merge. lg_track_chk asserts that only a lookup of an aborting
       queue merges into an orphan (``ap_orphan_merge_aborting``).
     - lg_track unit tests ``orphan_merge_alloc`` (which failed before the
       fix, with the assertion and the testbench's check of never-written
       rows), ``orphan_merge_mark``, ``orphan_merge_wait`` and
       ``orphan_merge_inv``, each of which counts the cycle alignments it
       hit and fails on none.
   * - T-4
     - Queue 7 is aborted while rows of its bags on lanes 0 to 5 are in
       delivery, and queue 0 waits for lanes. lg_reduce closes lane 2 once
       its own stages hold nothing of it, and the ABORTED record is taken in
       the cycle the end marker of queue 7's bag enters lg_convert. Lane 2
       is framed for queue 0's next bag, which clears its drop flag in
       lg_reduce, and the old end marker then closes the new bag with
       queue 7's partial sum. Queue 0's result is wrong and its completion
       reports no error.
     - serious
     - lg_convert counts the chunks and end markers of each lane that it
       holds (``lane_busy``), and lg_index does not release a lane while
       the count is nonzero, as it already waits for lg_assemble on
       ``lane_bank_idle``. So a lane is framed only when nothing of its last
       bag is left ahead of lg_reduce. ``lg_lane_bag_chk`` asserts that
       every item lg_reduce counts belongs to the bag framed on its lane
       (``a_item_of_lane_bag``).
     - Top-level cases ``abort_lane_reuse`` and
       ``abort_lane_reuse_fast_memory`` (this case at every abort time of
       those ranges, default and minimal builds) and ``lane_reuse_abort``,
       which failed before the fix with queue 0's bags written with 1024.0
       or 2048.0. lg_convert unit test (``fp_units``), which compares
       ``lane_busy`` with the chunks inside in every cycle under
       backpressure, and ``a_item_of_lane_bag`` in every top-level test.
   * - T-5
     - Queue 7 is aborted with two framed bags while queue 12's lanes hold
       4 KB FP32 results (single-row MAX bags of dimension 1,024) and queue
       2's row-wise Adagrad updates write 4 KB rows. lg_output picks finished
       lanes in plain round robin, so queue 7's ABORTED bags wait for the
       other lanes' results, each of 64 beats and sharing the write port
       burst by burst with the update writes, and the error and completion
       records then wait their turn on the port as well. The abort takes
       over 1,500 cycles.
     - serious
     - lg_output picks an eligible lane of an aborted queue before any
       other, and its write port grants error and completion records (one
       beat each) before the next result or update sub-burst (see T-6).
       An aborted bag waits for at most the one result the engine has
       started to read out.
     - Top-level case ``abort_behind_page_results`` (this load in three
       rounds, default and no-cache builds, quick, full and reduced sets),
       which failed before the fix in two of its three rounds (1,554 and
       1,557 cycles), and the 1,000-cycle check of every top-level abort.
   * - T-6
     - Queue 7 is aborted with eight framed bags while queues 2 and 5 write
       4 KB FP32 rows of row-wise Adagrad updates. A burst keeps the write
       port to its last beat and lg_update gives a row's beats as it
       computes them, so each update burst holds the port for about 190
       cycles. lg_output_rec forms one record every four cycles, and a
       ready burst takes the port between two records, so each pair of
       ABORTED records waits for a whole update burst. The abort takes up
       to 1,027 cycles.
     - serious
     - lg_output_write collects a result or update burst into a 16-beat
       buffer and sends it as sub-bursts of at most 16 beats, each only
       once all its beats are in, and merges the sub-bursts' write
       responses into one per burst. While lg_output holds a record of an
       aborting queue, no sub-burst starts, and lg_output_rec takes such
       records first. ``lg_output_write_chk`` asserts continuous WVALID,
       the sub-burst length and one merged response per burst.
     - Top-level case ``abort_beside_update_writes`` (seeds 175 to 179,
       quick, full and reduced sets, default and no-cache builds), which
       failed before the fix on seeds 177, 178 and 179 (1,027, 1,005 and
       1,026 cycles). Output unit tests ``sub_bursts`` and ``abort_hold``,
       which failed on the earlier write port.
   * - T-7
     - Queue 7's last index reads go out just before the abort, behind other
       queues' 4 KB row reads and gradient reads on the same port. A port
       may then hold 512 row beats and 32 stream reads of up to 64 beats,
       so the reads come back up to 900 cycles later, and a result that
       crosses 4 KB then holds the write port ahead of the completion
       records. A stream request of the queue that lg_fetch has not taken
       waits for other queues' reads to free room before its own trip. The
       abort takes up to 1,122 cycles.
     - serious
     - Each port has at most 256 row beats and 128 stream beats
       outstanding. Stream requests of queues in abort go ahead of every
       other read, with 16 read nodes and 48 stream beats kept for them.
       lg_update withdraws an aborted job's index request that its read
       arbiter has not taken, and lg_queue withdraws the descriptor read of
       a queue that has stopped. The write port is mended by T-6.
     - Top-level case ``abort_behind_row_reads`` (seeds 180 to 185, quick
       and full sets), which failed before the fix on seeds 182, 183 and
       184 (1,101, 1,077 and 1,122 cycles). Fetch unit tests ``cap`` and
       ``abort_first`` and queue unit test ``abort_descriptor_read``.
       ``measure_bf16_throughput`` for the cost of the lower row limit.
   * - T-8
     - An orphan's row request waits in lg_fetch's address stages or split
       register, or ahead of lg_fetch in lg_cache's FIFOs, behind up to
       thirteen requests of other queues for 4 KB rows that each wait for
       row room on a saturated port. It is dropped only at the head of a
       port's burst queue, about 200 + 13 x 64 cycles after the abort.
     - serious
     - Orphan requests are dropped in place wherever they wait: in
       lg_cache's FIFOs, in lg_fetch's address stages and split register
       (one per cycle, oldest first) and at the head of a burst queue, each
       reported once on ``drop_*``. The lg_fetch drop checker asserts that
       an orphan request leaves the stages within 16 cycles and that every
       request's beats are issued or dropped exactly once.
     - Fetch unit test ``orphan_stages``, which failed before the fix, and
       the cache unit test of the FIFO drops.
   * - T-9
     - Queue 2's Adagrad row is walked before lg_update has its step
       factor. Its first chunk waits at lg_convert's output, and every lane
       behind it, an aborted queue's end markers included, waits with it
       for up to about 600 cycles.
     - serious
     - lg_update tells lg_assemble per slot whether its row chunks are taken
       at once (``uslot_ready``), and the update context issues only then.
       ``lg_update_row_chk`` asserts that no update chunk of a slot that is
       not ready reaches ``dl_*`` or lg_convert.
     - Assemble unit test ``update`` and mutant M47.
   * - T-10
     - Inside lg_assemble, a young lane of an aborted queue waits for its
       dropped slots and end marker behind older lanes' 4 KB rows, because
       the delivery issue serves the oldest bag first, and its row in
       delivery issues chunk by chunk behind ``acc_busy``. The queue stays
       on ``assemble_q_busy`` for over 600 cycles.
     - serious
     - Lanes of aborted queues go first at the window's selection and at
       the delivery issue, the rest of such a lane's row leaves as one
       drop, and its items no longer wait for ``dl_ready``.
       ``lg_assemble_abort_sva`` asserts the pick.
     - Assemble unit test ``abort_young``, which failed before the fix
       (437 to 678 cycles), mutant M51 and the ``lg_assemble_abort``
       proofs.
   * - T-11
     - An aborted queue's lane is held by an item in lg_index's last issue
       stage that lg_track does not take while its front stalls, or waits
       for the bank it will return to, whose waiters may sit in other
       queues' entries behind an update. A cancelled update slot of the
       queue waits for its row to pass lg_assemble behind other rows. Each
       keeps its queue busy for as long as the other queues' traffic lasts.
       lg_queue's completion records of the queue can wait behind up to 31
       other records in its round robin.
     - serious
     - The issue pipeline drops a stopped lane's items and withdraws its
       lookup, and a lane that waits only for its return bank no longer
       counts in ``index_q_busy``. A cancelled slot hands over its ABORTED
       record once its reads are back and its hazard released, and waits
       for its row off ``update_q_busy``. lg_queue_cmpl takes records and
       rejects of aborting queues ahead of its round robin.
     - Index unit tests ``abort_lookup_stall`` and ``abort_bank_wait``,
       update_ctl unit test, queue unit tests ``abort_records_first`` and
       ``abort_reject_first``, which failed before the fix, and mutants
       M48, M49 and M50.

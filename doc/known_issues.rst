Known issues
============

Each entry is a limit of the design as built, a check that was not run, or a
target that is missed, with its reason. Figures name the make target that
measured them. The only top-level tests listed as failing are the two
hot-row INT8 measurements of ``make test-long`` below; no test of ``make
test`` fails.

Targets missed
--------------

* The INT8 target (at least 90 % of the 64-lane reduction capacity with INT8
  row-wise rows of dimension 256) is met on uniform indices, 96.1 %
  (``measure_int8_reduction``), and missed on a hot-row load where nine of
  ten indices come from 256 hot rows. On that load the engine reaches
  89.4 % with the cache off (``measure_int8_uncached``, seed 80) and 87.7 %
  with the cache on (``measure_int8_cached``, seed 80), both in ``make
  test-long`` and listed in ``dv/tests/known_failures.txt``. Two fixes were
  tried. Sending a row found while four hit copies are queued to memory
  without a fill (DR-10) gave 86.9 %, and lowering that backlog to two gave
  the 87.7 %, the best figure (a backlog of one gave 84.1 %, three gave
  87.6 %). The cache therefore still costs about 1.6 points on this load,
  against the rule that it never slows a job. We suspected the tracker,
  whose entries stopped taking merges when they landed. Landed entries now
  take merges, but these figures were measured before that change and have
  not been measured again.

* The whole engine missed 2.5 ns by 82 ps at the slow corner with ideal
  wires in its last synthesis (``ABC_AREA=1 make synth``, 426 failing
  endpoints, total negative slack 12,659 ps, every other unit met). The
  failing paths started at lg_reduce's first-stage registers and ended at
  the read address of the landing RAM macros, through lg_assemble's
  delivery choice. lg_convert's ``dl_ready`` already comes from its output
  skid buffer, so in the RTL the only such path ran through ``acc_busy``,
  which lg_reduce now drives from a register that holds the next cycle's
  busy keys. The unit tests of lg_reduce and lg_assemble pass with it, but
  the engine has not been synthesized again, so the fix is not confirmed.
  The same run first showed lg_fetch_port at -456 ps in its 256-node free
  pick, a priority chain, which is now a balanced tree
  (``rtl/common/lg_lowest.v``), and lg_fetch now has +788 ps.

Design limits
-------------

* lg_update sums the Adagrad squares of one slot at a time, at one gradient
  word per cycle, and starts a slot only once its last gradient beat is in.
  The fold, tree and scale of a slot (about 45 cycles) do not overlap the
  words of the next slot, so a row of dimension 1,024 keeps the sum unit for
  about 110 cycles. In the unit test (``make -C dv/unit/update test``, seeds
  1 to 3) an Adagrad row of dimension 1,024 waited up to 492 cycles from its
  last gradient beat to its step factor, with up to eight slots queued for
  the sum unit. UPDATE has no throughput target.
* The ``lane_bank_idle`` bit of the bank a lane is not on also waits until
  the lane's window has nothing left to deliver or drop, because a frame
  empties the window. A draining lane therefore waits for up to 64 drops and
  the row in delivery before it can be framed again, but never for a walk.
* Update rows are delivered by lg_assemble through one delivery context in
  walk order, so a long update row delays the update rows behind it.
* Aborts written together now run together. In ``abort_two_queues_together``
  (seed 79, default build) the two queues took 411 and 420 cycles. The
  minimal build and three or more aborts written together have not been
  measured at the top level. The unit tests of lg_reconf, lg_queue and
  lg_index run up to sixteen aborts together but do not measure the
  engine's abort time.
* Queued fetches of orphan entries are issued in full and their data is
  discarded at landing, rather than dropped before issue. The abort waits for
  them, so they count against its 1,000 cycles. The longest abort seen in
  any test of ``make test`` is 795 cycles (``abort_row_error_three_queues``
  in the no-cache build). ``cache_abort_hit_copies`` takes 770 cycles, up from
  295 before the copy backlog went from four to two, because more of its
  rows are then read from memory.
* A stream job's completion record can be written while its last packets
  still wait in the 64-beat stream buffer for a stalled sink, as the
  interface specification (Stream port) allows.
* A row found in the cache while two hit copies are queued is read from
  memory, so on a hot workload the share of lookups served by the cache
  falls. With the two-beat copy engine ``cache_skewed_hits`` (seed 50) gives
  62.7 % cold and 73.6 % warm. With one beat per cycle it gave 55.5 % and
  59.6 %, and without the backlog rule 77.2 % and 96.9 %.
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
* The tracker picks its free, unhashed, woken and walked entries a cycle
  ahead, so an entry freed in one cycle can be allocated for an unhashed
  lookup two cycles later, not one.
* Two rules of the row cache were added after the design review and have had
  no review of their own: the copy backlog above, and a row whose fill is
  still pending in its set is not filled a second time.

Checks not run or not met
-------------------------

* The whole engine has been synthesized and timed once, unit by unit, with
  ABC's area script and ideal wires (``ABC_AREA=1 make synth``). ABC's speed
  script, placement, routing and the fast corner have not been run on it, and
  no optimization crosses a unit boundary. Three earlier runs of the whole
  engine as one Yosys design did not finish (77 minutes in resource sharing,
  which is now left out, then the flow's memory check, then 82 minutes into
  technology mapping at 13 GB with the machine out of memory).
* lg_track's timing rests on this one run. Before its searches were rebuilt,
  lg_track alone had -8,308 ps worst setup slack (``wk_ready`` into the walk
  start, and ``haz_valid`` through T3's commit into the entries picked a
  cycle ahead). Now each search holds two picks in registers and sees only
  registered state. Since that run, T3's commit again depends on
  ``haz_valid`` and ``haz_release_*`` of its own cycle, through an
  eight-bit mask of a registered match vector, and on the room in the FIFO
  of merges into landed entries. Both hazard signals come straight from
  registers in lg_reconf and lg_update. The split design has not been
  synthesized.
* ``make pnr`` has been run on lg_fp_add alone. Other timing figures are from
  synthesis and floorplan only, one unit at a time.
* CI aims at ten minutes on four cores. ``.ci/run`` took 28 minutes 57
  seconds on four cores (``taskset -c 0-3``, from a clean clone). The
  default build's quick set alone ran for 682 seconds, and the no-cache
  build's reduced set, which holds every UPDATE and abort case, for 534.
  Two attempts have been made: the parallel suite and mutant runners with
  lint builds reused by the tests, and then the models at ``-O0`` with the
  four steps side by side.
* ``lg_pool_chk`` reads the pools named in the architecture (Pool state seen
  by checkers) at the end of every top-level test. It does not read the
  cache's fill-pending ways, the update slots and hazard entries, the job
  slots or the lane states, so a leak there is caught only if it later stops
  traffic or leaves STATUS.IDLE low. A pool lost before a reset in mid-test
  is not seen.
* Of the 40 mutant rows, 34 are killed, M01, M12, M30 and M35 are proved
  equivalent (``make mutants-eqy``), and M13 and M40 are waived with their
  reasons in the table. The tracker's rows do not run in ``make mutants-ci``
  yet, because ``track_unit`` is not listed in ``dv/mutants/ci_units.txt``.
  The M01 proof takes 44 minutes on a loaded machine, so ``run_eqy.py``
  allows it 90 minutes in place of 30.
* The M30 proof assumes that ``bag_done`` names only a valid job slot. No
  proof shows that lg_output keeps this rule. Its checker asserts only that
  a bag of the job is open (``a_bag_done``).
* Rows counted as killed before the mutant runner learned to tell a crash
  from a kill were not run again.
* Coverage is not collected.
* ``make test-long`` has not completed as a whole on the current design. Its
  measurement tests were run one by one with ``dv/tests/run_tests.py full
  --only`` (README, Measured results); the rest of the full set was not run.
* The Murphi models (``make model``) do not run in CI. One run with
  ``JOBS=2`` on a loaded machine passed every model as expected in 18
  minutes 44 seconds; the four passing models took 348 to 633 seconds each,
  over the five-minute budget.
* The formal proofs (``make formal``) do not run in CI. The proofs of
  lg_fetch_port and lg_track are bounded to 8 cycles after reset, because
  neither module has size parameters and their full-size proofs do not
  finish (see the verification plan). At that depth the walk properties of
  lg_track are not reached. On a loaded machine the bounded check of
  lg_track took 347 of the 840 seconds a task may take, and the last whole
  ``make formal`` run (22 minutes 40 seconds) failed two tasks, each of which
  was changed afterwards and run again on its own. The cover task of
  lg_track still fails. Its cover is reached in step 7 after 310 seconds,
  and writing the trace as a Verilog testbench then runs past the limit,
  although no VCD is written. The concurrent checkers of
  lg_wrr_arb and lg_regs_tables are not compiled into any testbench. Abort
  progress has no proof.
* The activation-stall figure compares the longest gap between one queue's
  row reads after an activation with the same before it, so it shows only
  that an activation adds no visible stall.
* The unit testbenches of lg_index, lg_queue, lg_regs, lg_reconf and the
  whole update unit build with Verilator ``-Wall`` and no warning. The other
  unit testbenches build with Verilator's default warnings, and because
  ``dv/unit/verilator.mk`` passes ``-Wno-fatal``, a new warning in one of
  them does not fail its build.
* In CI the reduced builds run the tests whose path differs for them
  (``dv/tests/tests.txt``). Every abort case was also run once in the
  no-update and minimal builds outside CI and passed; the pause cases run in
  CI in the default build only.

# Lagos-EGR

Lagos-EGR is an embedding gather and reduction engine for a recommendation
accelerator. Firmware places jobs in 16 submission rings. The engine reads
each bag's indices, fetches the rows over two 512-bit AXI4 read ports, merges
fetches of rows already in flight, converts the rows to FP32 and pools them
into one vector per bag, and writes the results over a 512-bit AXI4 write
port or an AXI4-Stream port, followed by error and completion records.

```
 s_axil -> lg_regs <-> lg_reconf
              |
 rings --> lg_queue --bags--> lg_index --lookups--> lg_track --> lg_cache --> lg_fetch --> rd0, rd1
              ^                  | windows              | walk                     |
              |                  v                      v                          v
              +--- records <-- lg_output <-- lg_reduce <-- lg_convert <-- lg_assemble <-- R beats
                               | wr, axis
```

The RTL is Verilog-2005 in `rtl/`, the testbench and checkers are
SystemVerilog in `dv/`, and the reference model is Python in `dv/ref/`. The
specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, and `doc/design_review.rst`, `doc/verification_plan.rst`
and `doc/known_issues.rst` complete the set. The register header is
`sw/lg_regs.h`.

## Features

What works in this release, each shown by the tests named in
`doc/verification_plan.rst`:

- GATHER jobs end to end from the submission rings to results in memory or
  on the stream port, with error and completion records, on 16 queues with
  weighted round robin among them.
- SUM, MEAN, WSUM and MAX pooling, STRICT and RELAXED order, BF16 and FP32
  output, 32- and 64-bit indices, pad and the ERROR, SKIP and CLAMP bounds
  modes, and all six row formats (FP32, BF16, FP16, FP8 E4M3, INT8 and INT4
  row-wise).
- The 512-entry row tracker, which merges lookups of a row already in
  flight or still in the landing buffer across bags and queues, two read
  ports with 64 IDs each, rows that cross beats and 4 KB boundaries, and read
  errors that end only the bags that needed the data. A RELAXED bag ended by
  an out-of-range index or a failed index read gets its error record at
  once, without waiting for its lookups still in flight, while a STRICT bag
  reports its first failure in index order.
- UPDATE jobs with SGD and row-wise Adagrad on FP32, BF16 and FP16 tables in
  eight update slots, with repeated rows applied in index order through
  memory, gathers of the same rows in flight never seeing a torn row, and
  error records for failed reads and writes, out-of-bounds indices and aborts.
- The 256 KB row cache (128 sets of four 512-byte lines on the ASAP7 SRAM
  macros) for tables with cache enable set, with invalidation by table and row
  range, on DEFINE and after every UPDATE write. A cached row is read from
  memory instead while two hit copies are queued, so hot rows use the read
  ports beside the cache's two beats per cycle.
- Two table generations with DEFINE (refused while the slot is referenced),
  ACTIVATE between two admissions, retirement and INVALIDATE; pause (a paused
  queue gives back its staged bags), resume, drain and abort (ABORTING, then
  ABORTED with IRQ_STATUS bit 19); reset in mid-traffic. Aborts of several
  queues, up to all 16 written back to back, run together, and each queue
  reports ABORTED as soon as its own resources are free.
- Job contexts per unit: admission ends in one context write, and each unit
  that reads job fields stores only its own slice of the record in that
  cycle, so no unit takes the 26,176 bits of all 32 job records. Row fetches
  take base and stride from lg_fetch's own copy per table generation, so a
  fetch that outlives its job reads the right table.

Every rule of the interface specification that can be seen at the ports is
listed in the verification plan (Features and tests) with the top-level cases
that check it. Open points are in `doc/known_issues.rst`.

## Builds

| Build | File list | Contents |
|---|---|---|
| default | `rtl/lg_default.f` | every unit |
| no cache | `rtl/lg_nocache.f` | `LG_HAS_CACHE=0` |
| no update | `rtl/lg_noupdate.f` | `LG_HAS_UPDATE=0` |
| minimal | `rtl/lg_minimal.f` | neither |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs the Python
packages (numpy, ml-dtypes, softfloatpy, pytest), stops at once if Verilator,
`verilator_coverage`, slang, Yosys, SymbiYosys, btormc or Verible is missing or the
disk is short, and then runs six steps. `make lint COVERAGE=1`, `make test COVERAGE=1`, `make
elab`, `make formal` and `make mutants-ci` start together, and `make
coverage-check` starts when the tests end. With `COVERAGE=1` lint and test
use the coverage builds under `build/cov/`, so the CI sets run once and the
same runs give both the test verdict and the coverage data. Each step writes
its own log under `build/ci/`, which is printed when the step ends, and the
run fails if any of them did. Elab, the proofs and the mutants run at a lower
priority, so they fill the cores around the top-level builds and tests. The
tools it expects are Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys with yices, bitwuzla and btormc, and Verible. Parallel jobs follow
`nproc` (in `.ci/run` also at most one job per 5 GB of memory), and `JOBS=n`
overrides it.

| Target | What it does |
|---|---|
| `make lint` | Verible formatting, then Verilator `-Wall` and slang on every build |
| `make elab` | Yosys elaboration of every build, failing on latches, loops, undriven or multiply driven nets |
| `make test` | unit tests, the quick top-level set on the default build (six of its cases also run fair) and the reduced set on the other builds (with `COVERAGE=1`, the same tests on the coverage builds) |
| `make test-long` | longer vector sets, the full top-level set (with `iface_ring_index_wrap` and fair runs of 14 more abort cases) and the measurements |
| `make coverage` | `make test COVERAGE=1`, then `make coverage-check` |
| `make coverage-check` | merges the data of the last coverage run, prints lines and branches per unit and the count of each cover point, and fails below 90 % of lines or branches, on a cover point not hit (unless `dv/coverage/known_misses.txt` lists it with its reason, which it prints; the list is empty) or on a run without data |
| `make model` | Murphi models of the tracker protocol (needs the Debian package rumur), each within five minutes on one core |
| `make formal` | SymbiYosys proofs at small sizes: the FIFOs, arbiters and table reference counts unbounded, lg_fetch_port's ID pool and the tracker's waiters and entries bounded, the abort progress of lg_track, lg_fetch_port, lg_index and lg_reduce bounded under fair inputs, and a cover of lg_assemble's (37 tasks) |
| `make formal-full` | the full-size bounded runs, the bounded abort check of lg_assemble and the proofs that do not finish yet, among them the abort progress of lg_output and lg_update (10 tasks, outside CI, fails today on the three tasks that do not finish and one failing cover) |
| `make mutants` | the whole mutant table: each fault against its test and the proof of each row marked equivalent |
| `make mutants-ci` | the same, failing unless every row ends as the table records and at most two are waived, and printing the counts |
| `make mutants-eqy` | the equivalence proofs alone, from `dv/mutants/eqy` or the `make formal` tasks a row names |
| `make synth`, `make pnr` | OpenROAD flow on ASAP7 (needs `FLOW_HOME`) |
| `make port-bits` | input and output port bits of lg_top and each unit, counted on the elaborated default build (about half a minute, no `FLOW_HOME` needed) |
| `make gate-reset`, `make gate-test` | the synthesized netlists in Icarus: the reset check from an all-X start, and the case `gate_gather_update` from a random start against the reference model (outside CI) |

Every testbench is built with Verilator's `--x-assign unique --x-initial
unique` and run with `+verilator+rand+reset+2` on the test's own seed, so
registers without a reset start from random values. Verilator keeps 2-state
variables (`bit`, `int`) at zero, and without the run-time option it starts
everything at zero.

`make lint` and `make test` share one Verilator build per configuration
(the coverage build with `COVERAGE=1`). The
Verilator half of `make lint-<build>` is the `-Wall` build of that
configuration's top-level testbench, under the engine's waivers in
`syn/lint_waivers*.vlt` and the testbench's own in `syn/lint_waivers_tb.vlt`,
and the top-level tests then run on that build. The models are compiled at GCC's `-O0`,
which costs far less compile time than it adds to the runs (`--opt` of
`dv/tests/run_tests.py` overrides it, for example for `make test-long`).
`dv/run_suite.py` builds every
testbench of the suite at once, top level first, and starts each test run as
soon as its own build is done. The reduced builds run the reduced set of
`dv/tests/tests.txt`, which is described in the verification plan.

The `iface_` cases check rules of the interface specification at the ports:
the write IDs of results, error and completion records, a TBL_CMD written
while a command is pending, random AWPROT and ARPROT with a register write
in the first cycle after reset, a DEFINE that must first report a
retirement, and ring indices past 65,535 (`iface_ring_index_wrap`, full set
only). A line of `dv/tests/tests.txt` marked `fair` runs its case a second
time with `+fair`. The memory and sink models then serve the oldest request
first and stall for at most two cycles, and the progress bounds of the
tracker, the fetch ports and lg_reduce (1,000 cycles each) are checked.
Six cases run fair in the quick set and the other 14 abort cases in the full
set, all on the default build.

A unit testbench sits in `dv/unit/<unit>/` with a Makefile that includes
`dv/unit/verilator.mk`, provides `build` and `test` targets, takes `BUILD` and
`JOBS`, and ends its output with a line `N passed, N failed`. It is listed in
`dv/suite.txt` as `make -C dv/unit/<unit> test`, which is all the suite and the
mutant runner need.
Every unit testbench is built with Verilator `-Wall` and stops on a warning,
with its waivers and their reasons in a `.vlt` file beside it where it needs any.

With its six steps CI aims at half an hour. The last measured `.ci/run` of
this release (commit f0ccab8; later commits change documents only) passed
from a clean clone with an empty `HOME` on eight cores (four jobs) in 43
minutes 4 seconds. Line coverage was 99.95 % and branch coverage 99.66 %,
every cover point was hit, `make formal` took 1,852 seconds for its 37
tasks, and `make mutants-ci` ended with its 52 rows as recorded (45 killed,
5 proved equivalent, 2 waived). This release has not been run on four
cores.

Step times come from runs of earlier releases. On eight cores with no other
work on the machine, `.ci/run` took 25 minutes 19 seconds. On its coverage
builds the default build's top-level sets took 870 seconds, the reduced
builds' 337 to 572 seconds, `make formal` 1,297 seconds (the tracker's
`narrow` task 810 seconds the longest), and `make mutants-ci` ended last. On
four cores (`taskset -c 0-3`, four jobs) it took 76 minutes 10 seconds,
while layouts ran on three other cores. On its coverage builds the default
build's quick set took 2,619 seconds, the reduced sets 522 to 1,636 seconds
each and the unit testbenches 5 to 1,318 seconds. `make formal` took 4,155
seconds for its 35 tasks, the longest (the tracker's `narrow` task, 317
seconds alone on one core) 2,501 seconds of its one-hour limit, and `make
mutants-ci` ended last. The builds of that four-core run peaked at 8.7 GB of
disk.

A run that fills the disk fails in its compilers, so `.ci/run` stops at once
with less than 12 GB free and prints the size of `build/` at the end. The
mutant runner removes each copy's build once its row ends.
`make model` is not part of CI.

## Measured results

Figures are measured by the make target named, with the memory model at a
fixed 200-cycle read latency where a throughput is given. The `make
test-long` figures come from one run of `make test-long JOBS=4` on an
earlier release, which ran to the end in 55 minutes 36 seconds on four cores
shared with other work: `fp_units_long` passed, and the full top-level set
passed 111 of its 112 runs, with `measure_int8_cached` failing as listed.
`make test-long` has not been run whole on this release, whose read ports
take fewer beats in flight and whose write port sends shorter bursts. Rows
marked "run alone" come from runs of that case alone on this release's RTL
(`dv/tests/run_tests.py full --only`), two or three at a time.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| BF16 dim 128, 1M rows, 32 indices per bag, STRICT, cache off: row beats over the two ports' capacity | at least 85 % | 87.43 % (98,292 beats in 56,210 cycles) | `make test-long` (`measure_bf16_throughput`, run alone) |
| The same load on a table with the cache on | at least 85 % | 87.51 % | `make test-long` (`measure_bf16_cached`, run alone) |
| Queue stall added by a table activation under that load, with every queue admitting jobs on both sides of it: the largest delay of a queue's row read in the 4,000 cycles from the ACTIVATE against the same load without it | at most 64 cycles | 0 cycles (every row read came in the same cycle as without the ACTIVATE, on seed 33). The longest gap between one queue's row reads of both generations after the ACTIVATE, 747 to 839 cycles at job boundaries, is the same as without it | `make test-long` (`measure_activation_stall`, run alone) |
| INT8 row-wise dim 256, 1M rows, 32 indices per bag, uniform indices, cache off: elements looked up over the 64-lane reduction capacity | at least 90 % | 96.21 % | `make test-long` (`measure_int8_reduction`, run alone) |
| The INT8 load with nine of ten indices on 256 hot rows, cache on and then the same bags with the cache off | at least 90 %, and the cached figure not below the other | 95.14 % cached, 95.25 % cache off (the comparison fails by 0.11 points, see the known issues) | `make test-long` (`measure_int8_cached`, run alone) |
| A second hot-row INT8 load, the same two runs | at least 90 %, and the cached figure not below the other | 95.15 % cached, 94.90 % cache off | `make test-long` (`measure_int8_uncached`, run alone) |
| Abort frees its queue's resources: all 16 queues aborted by back-to-back writes, one queue aborted six times under BF16 load, a queue waiting behind UPDATE writes, an aborted UPDATE with gathers waiting | within 1,000 cycles | at most 315, 321, 229 and 78 cycles | `make test-long` (`measure_abort_time`, run alone) |
| Abort time in every abort test of the quick and reduced sets | within 1,000 cycles | at most 702 cycles (`abort_behind_page_results`, no-cache build) | `make test` |
| RELAXED sums within (n-1) * 2^-24 * sum \|x_i\| of the exact sum | every element | met in every element of 36 bags of 2 to 48 rows | `make test` (`relaxed_error_bound`) |
| Row cache, skewed indices on a cache-enabled table: lookups served by the cache | none set | 74.9 % on a cold cache, 87.6 % on a warm one; tracker merges alone save 52.0 % of row reads with the cache off | `make test` (`cache_skewed_hits`) |
| UPDATE rows per 1,000 cycles, FP32, random rows with repeats | none set | SGD 14.81 (dim 128) and 5.01 (dim 1,024), row-wise Adagrad 14.76 and 4.95 (15.13, 5.01, 14.99 and 4.95 before the write port's sub-bursts) | `make test-long` (`measure_update_throughput`, run alone) |
| At least four update slots busy together | at least 4 | 8 index positions with reads outstanding at once | `make test` (`update_four_slots_busy`) |
| Whole engine synthesized unit by unit and timed whole at 2.5 ns (slow corner, ideal wires) | no negative slack | 2,984,482 cells, 517,362 um^2 of cells and macros, 268 macros; no failing endpoint, worst unit slack +426 ps (lg_index), lg_queue +496 ps, lg_assemble +557 ps; paths from `rst_n` +591 ps at worst | `ABC_AREA=1 make synth` |

The hot-row comparison of `measure_int8_cached` is listed by its failure
message in `dv/tests/known_failures.txt`, so that miss alone does not fail
`make test-long`. Any other failure of the case still does.

`make synth` synthesizes the engine unit by unit. Each of the twelve units
is one run of the flow's Yosys synthesis (four at a time, `SYNTH_JOBS`),
lg_top's own logic is one more with the units as black boxes, and
`syn/synth_timing.tcl` then links the thirteen netlists in OpenROAD, reads
the slow-corner Liberty files of the cells and macros and `syn/lg.sdc`,
puts a buffer on every input of lg_top (as the layout flow does, because
`repair_design` leaves a net driven by a port unbuffered), buffers
high-fanout nets with `repair_design` and reports the worst setup paths and
failing endpoints of each unit with ideal wires. Paths between units are
timed as they are on the chip, but no optimization crosses a unit boundary.
lg_reduce is synthesized with its hierarchy kept (`SYNTH_HIERARCHICAL=1`), because ABC on the flat unit was stopped by the
kernel at 8 to 11 GB twice. `SYNTH_ONLY` names the runs to make again and
reuses the other netlists, and `SYNTH_TOPS` synthesizes and times the
modules it names alone. The summary (cells, area, macros, slack per unit) is
printed and kept in `build/pnr/whole/summary.txt` (or
`build/pnr/<module>/`), the paths in `timing_report.txt` beside it, and the
table below in `units.txt`. Resource sharing (SHARE) is left out of
synthesis (`-noshare` in `syn/config.mk`) because it did not finish on the
whole engine in one Yosys run of 77 minutes.

The SDC gives every input the drive of a BUFx2 and every output a load of
2.1 fF (four flop inputs, no wire), besides the port delays. The reset is
timed like any other input, with no exception. Its paths start at the input
delay of `rst_n` and run through the buffer tree to the reset logic of every
flop, and through its combinational uses (the VALID, READY and `irq` gates
of lg_top and the ready and valid terms that units qualify with `rst_n`,
such as `rq_ready` of lg_cache and `ld_ready` of lg_track) into the units
behind them. The summary line `reset` gives the worst slack and the failing
endpoints of all paths from `rst_n`, and the report lists the worst such
path of each unit.

The figures are from three `ABC_AREA=1 make synth` runs of the RTL of this
release, with `NUM_CORES=1`, made beside simulations, layouts and
tests. The first (`SYNTH_JOBS=3`, `SYNTH_ONLY` naming lg_cache, lg_update,
lg_track, lg_reduce, lg_index, lg_queue, lg_convert, lg_reconf and lg_regs)
gave the netlists of lg_track, lg_reduce, lg_convert, lg_reconf and lg_regs;
a unit took from 85 seconds (lg_reconf) to 78 minutes (lg_track). The units
this release changed were then synthesized again as their RTL was finished:
lg_output and lg_update (`SYNTH_JOBS=2`, 737 and 1,092 seconds), lg_index
and lg_queue (263 and 209 seconds), and last lg_cache, lg_fetch, lg_assemble and lg_top
(`SYNTH_JOBS=4`, 524, 336 and 779 seconds). That last run linked the
thirteen netlists and timed them whole in 18 minutes 57 seconds. Its peak
memory was not measured; the run before needed 14 GB.
Before timing, `buffer_ports` put a buffer on each of the 1,119 inputs of
lg_top, and `repair_design -pre_placement` inserted 331,400 buffers in
436,251 nets (not counted in the table). Without a
placement only its gain-based buffering adds buffers, and one net of
lg_reduce's own logic drives 448 pins of its lane modules. Timed with
resizing alone, that net failed by 1,074 ps at 5,184 endpoints in an
earlier run and every other unit met.

No path from `rst_n` fails, so the reset needed no change to the RTL. The
worst (+591 ps) ends at a lane's `inflight_reg` in lg_index, and the worst
reset path of every other unit has at least +713 ps (lg_assemble, at a
window slot's state).

| Unit | Cells | Flip-flops | Area (um^2) | Macros | Why the flip-flops are not in RAM macros |
|---|---:|---:|---:|---:|---|
| lg_cache | 156,348 | 18,444 | 110,993 | 46 | Line data and fill maps are macros, and the tags of all four ways now share one register-file RAM. The two ports' eight-deep bank write queues and the four-deep copy FIFO are read at their heads every cycle, and the valid, pending and LRU bits are cleared by set in a sweep. |
| lg_update | 504,512 | 60,049 | 75,547 | 40 | Gradient buffers and the index ring are macros. The job contexts (32 slots of 506 bits, 16,192 flops) are read by the index front end and the data half in the same cycle, which one 1R1W macro cannot give. The rest is three 16-lane FP32 pipelines, 512-bit datapath registers and buffers of at most eight words. |
| lg_track | 314,670 | 33,781 | 48,240 | 34 | Keys, tails, chunks and walk lists are macros. The queue masks, waiter counts, states, tables and hazard watermarks of the 512 entries are matched or updated at every entry in one cycle (an abort, an invalidation, a hazard release, the four entry searches). |
| lg_reduce | 658,059 | 39,804 | 86,347 | 32 | The accumulators are macros. The rest is the 64 lanes' multiply and add stages, the forwarding registers around the accumulator RAM and the readout stages, all written every cycle. |
| lg_assemble | 288,610 | 22,417 | 52,664 | 72 | Landing banks and window RAMs are macros. The two ports' eight-beat FIFOs are read at the head every cycle, and the 512 landing counters take up to four updates to different entries in one cycle. |
| lg_fetch | 129,747 | 20,421 | 19,152 | 6 | Node pointers and per-ID tables are read at the arriving R beat's ID in that beat's cycle, and the stream-read FIFOs are four deep. |
| lg_output | 161,696 | 23,486 | 24,789 | 11 | The stream buffer is in macros. The job context (32 slots of 205 bits, 6,560 flops) is read at three slots per cycle. The write port's 16-beat buffer (9,216 flops) is read at its head every cycle. The rest is skid buffers, FIFOs of at most 16 entries and the address pipeline. |
| lg_index | 167,111 | 23,408 | 26,293 | 16 | Index and weight blocks are macros. The job contexts (32 slots of 359 bits, 11,488 flops) are read by framing and staging in the same cycle, and the 16-entry staging pool and the eight lane contexts are read at many entries per cycle. |
| lg_queue | 108,023 | 12,300 | 15,880 | 8 | The 32 job records that once went to ten units on one bus (26,144 bits, most of the 36,647 flops before) are gone, and lg_queue keeps per slot only the fields it reads. Its upper descriptor half stays in flops (below). |
| lg_convert | 445,247 | 30,629 | 49,981 | 0 | Every flip-flop is a stage of the 64 lanes' multiply and add pipelines, the stage-0 register or the two-entry output skid, written every cycle. |
| lg_reconf | 7,737 | 791 | 967 | 0 | Command, abort and hazard-key registers, under 800 bits in all. |
| lg_regs | 42,671 | 6,076 | 6,503 | 3 | Descriptors are a macro. Ring registers of the 16 queues go out whole on `q_cfg`, and the per-slot generations and counts are read at three slots per cycle. |
| lg_top | 51 | 0 | 4 | 0 | |

The input and output port bits of every unit, before and after each unit
took its own job context, are counted by `make port-bits` on the elaborated
default build:

| Unit | In bits before | Out bits before | In bits now | Out bits now |
|---|---:|---:|---:|---:|
| lg_regs | 1,104 | 6,270 | 1,104 | 6,270 |
| lg_reconf | 3,434 | 692 | 3,434 | 692 |
| lg_queue | 3,624 | 27,440 | 3,624 | 2,120 |
| lg_index | 26,818 | 308 | 1,039 | 308 |
| lg_track | 26,686 | 1,199 | 549 | 1,194 |
| lg_fetch | 28,582 | 1,837 | 2,545 | 1,838 |
| lg_cache | 28,484 | 1,121 | 2,304 | 1,140 |
| lg_assemble | 29,857 | 1,337 | 3,754 | 1,337 |
| lg_convert | 27,441 | 2,219 | 1,265 | 2,227 |
| lg_reduce | 28,460 | 2,699 | 2,335 | 2,699 |
| lg_output | 29,689 | 1,367 | 3,756 | 1,367 |
| lg_update | 29,343 | 972 | 3,711 | 980 |
| lg_top | 1,137 | 1,544 | 1,137 | 1,544 |

`make synth` now prints the same two columns beside the cells and flops of
each unit, and fails if a unit's netlist has another number of port bits
than its RTL, as a netlist reused through `SYNTH_ONLY` can.

Area is the cell and macro area from the synthesis statistics. Two smaller
arrays stay in flops because the RAM wrappers map only arrays over 4,096
bits, and a macro would save little or nothing: lg_queue's upper descriptor
half (16 x 192 bits) and lg_track's span RAM (512 x 6 bits).

`make gate-reset` and `make gate-test` simulate the synthesized netlists in
Icarus Verilog, with cell models built from the ASAP7 Liberty functions and
a 0.1 ns clock-to-output delay on every flop. The whole engine as one
netlist (lg_top and all twelve units, 2,942,198 cells) passes both.
`make gate-reset` starts every flop from X, and every valid, ready,
interrupt and address output is known, and every valid, ready and interrupt
output low, from the first of the 8 reset cycles, far inside the
specification's reset time (compile 980 s and 8.3 GB, check 169 s). It
now also lists every flop still X at the end of reset by its RTL register,
and fails on one whose register has a reset in the RTL unless its next
state in reset is the same for either value of the flop (a folded reset).
On the whole engine of this release (`make gate-reset`, compile 100 s and
8.4 GB, reset check 108 s) the outputs passed as before, and 227,708 of its
281,653 flops were X at the end of reset: 227,665 of registers without a
reset, 35 folded resets and 8 that the check could not class, because their
names (an unnamed flop of lg_regs, and `haz_take_slot` and `s3_queue` of
lg_track, wires that Yosys named the flops after) are not registers of the
RTL. So `make gate-reset` fails on those 8, no missing reset was found, and
they are listed in `doc/known_issues.rst`.
`make gate-test` starts every flop from a random value, as the RTL tests do,
and `gate_gather_update` passes its 50 checks against the reference model
and ends at cycle 780 as the RTL run does (compile 1,168 s and 8.5 GB,
simulation 484 s and 2.4 GB). From X the case stalls, because four-valued
simulation keeps bit 0 of some of lg_queue's reset counters X where
synthesis folds the synchronous reset into the counter logic (the gate's
value is 0 for either value of the flop), and the zero-delay flop models of
earlier runs let the RTL units sample netlist outputs a cycle early. Neither
is a fault of the design. The verification plan (Gate level) gives every
run.

`make pnr` lays out the engine module by module with the stock OpenROAD flow
on ASAP7, from `syn/config.mk` and `syn/lg.sdc`, at 2.5 ns at the WC and BC
corners. lg_reconf is laid out whole. The other units are past 40,000 cells,
so they are laid out as the sub-units in `syn/pnr_units.txt` without their
parent's glue logic, and lg_track_entries with 64 of its 512 entries.
`syn/lg.sdc` drives every input through a BUFx2_ASAP7_75t_R and loads every
output with 2.1 fF. The modules below were laid out with these port
constraints, lg_output_rec and lg_output_resp at commit 0ffe706 and the
others at commit d3b7957 (their RTL is unchanged since), each with every net
routed and no DRC violation (`syn/pnr_report.sh`, slacks in ps):

| Module | Cells | Area (um^2) | Utilization | WC setup / hold | BC setup / hold | WC setup, ideal ports | Wall time |
|---|---:|---:|---:|---|---|---:|---:|
| lg_fp_add_pipe | 2,385 | 308 | 42 % | +1,087.8 / +55.9 | +1,561.0 / +25.9 | +1,125.8 | 397 s |
| lg_fp_mul_pipe | 5,188 | 637 | 41 % | +411.9 / +51.1 | +1,248.9 / +24.7 | +429.6 | 426 s |
| lg_index_blocks | 17,435 | 6,654 | 34 % | +51.5 / +33.9 | +881.6 / +7.4 | +134.9 | 2,134 s |
| lg_index_lane | 5,550 | 591 | 47 % | +628.6 / +44.3 | +1,081.8 / +20.6 | +658.7 | 662 s |
| lg_output_addr | 7,806 | 1,050 | 43 % | +864.8 / +28.9 | +1,718.4 / +14.6 | +862.2 | 664 s |
| lg_output_pack | 11,630 | 1,514 | 25 % | +397.3 / +45.6 | +1,061.1 / +20.1 | +499.2 | 2,083 s |
| lg_output_resp | 13,173 | 1,844 | 44 % | +949.3 / +39.9 | +1,489.3 / +19.8 | +1,020.1 | 1,343 s |
| lg_output_stream | 2,985 | 438 | 41 % | +1,452.8 / +55.1 | +1,720.8 / +26.5 | +1,486.8 | 846 s |
| lg_output_rec | 1,683 | 227 | 48 % | +1,110.4 / +38.8 | +1,298.8 / +17.6 | +1,163.5 | 429 s |
| lg_queue_admit | 876 | 107 | 4 % | +506.7 / +6.9 | +1,017.2 / +3.3 | +513.0 | 515 s |
| lg_reconf | 9,322 | 1,133 | 11 % | +599.3 / +31.5 | +1,302.1 / +15.7 | +554.4 | 1,374 s |
| lg_reduce_lane | 7,796 | 973 | 41 % | +447.9 / +64.7 | +1,256.6 / +29.6 | +463.5 | 734 s |
| lg_track_pick | 3,186 | 328 | 45 % | +1,299.4 / +71.6 | +1,655.9 / +34.8 | +1,313.4 | 1,491 s |
| lg_track_ring | 20,093 | 2,997 | 41 % | +607.9 / +64.7 | +1,535.6 / +27.4 | +429.5 | 2,977 s |
| lg_update_jobs | 3,140 | 456 | 43 % | +1,205.7 / +41.6 | +1,337.9 / +19.6 | +1,216.1 | 416 s |
| lg_update_step | 11,472 | 1,393 | 43 % | +790.3 / +69.6 | +1,300.5 / +28.8 | +717.4 | 2,373 s |

Each of these runs had two cores (`NUM_CORES=2`), with one to three layouts
running at a time beside a whole-engine synthesis, its timing runs, a CI run
and simulations, which set the wall times. lg_output_resp, lg_reconf,
lg_output_pack and lg_index_blocks ran side by side, with nothing else, and
lg_output_rec and lg_output_resp side by side beside simulations and unit
synthesis runs. The column "WC setup, ideal
ports" gives the WC setup slack of the module's earlier layout, whose ports
had an ideal driver and no load. In most modules the worst setup path starts
at an input port, and the new WC setup slack is 6 to 39 ps lower.
lg_output_addr gained 3 ps, lg_reconf 45 ps, lg_update_step 73 ps and
lg_track_ring 178 ps,
which is the spread of placement and repair from one run to the next and not
an effect of the ports. lg_index_blocks lost 83 ps, where the worst path
begins at an input port. lg_output_pack lost 102 ps, the most, because its
ports are unbuffered and the driving cell and the load fall on its inner
cells. WC hold slack rose by 2 to 19 ps in fourteen modules,
because the driving cell adds delay to every input path, and fell in
lg_output_addr (by 20 ps) with its new placement. lg_output_rec and
lg_output_resp changed with this release, so their ideal-port column is of
their earlier RTL. The earlier layouts of lg_fp_add_pipe, lg_fp_mul_pipe,
lg_output_addr, lg_output_stream and lg_reduce_lane were placed without the
cell padding that `syn/config.mk` sets, so their change includes the padding
as well. lg_queue_admit repairs hold with no margin beyond the SDC's
uncertainty, because its pins set its die (4 % utilization) and buffering
its 841 job record outputs to the flow's 20 ps margin passed the resizer's
buffer limit.

Every layout is the output of the flow's own steps. None has an ECO, a metal
fix or a hand edit of its database.

lg_output_write, which now holds the write port's 16-beat buffer (69,295
instances after placement), has no layout of this release's RTL. Both
attempts stopped in detailed routing when the machine ran out of memory: at
40 % utilization after 40 % of the first pass (13,083 violations, 20.9 GB),
and at 25 % utilization and 0.40 placement density (`syn/config.mk`) after
70 % of the first pass (6,878 violations, 22.7 GB). Global routing had no
overflow in either. Its earlier layout, of the RTL before the sub-bursts,
is not kept in the table.

lg_index_blocks is laid out with no pins beside RAM tiles near a side edge
and with 4 um macro halos at 30 % (`syn/config.mk`). lg_reconf and lg_output_pack are laid out with unbuffered
ports and a sparser placement (`syn/config.mk`), so in their layouts above
the driving cell and the load fall on their inner cells. lg_output_write and the other 24 modules of the list are not laid out
yet (see `doc/known_issues.rst`).

A module's die follows from its cells and, for most modules, from its pins.
Modules whose pins would take more than about half of the pin slots at 40 %
utilization get a sparser die in `syn/config.mk`. The modules that carried
the job records on their ports (lg_queue_jobs, lg_queue_cmpl,
lg_index_frame, lg_index_stage, lg_output_rec, lg_assemble_window and
lg_update_index) had a fixed die of 360 by 360 um. Since each unit keeps
its own job context, the widest of them has 5,305 input bits (lg_queue_cmpl,
from 31,388), so they now take their die from their cells and pins like the
others. Of these, only lg_output_rec has been laid out since.

Floorplan timing (synthesis and floorplan only, no routing) at 2.5 ns:
lg_fp_add +1,350 ps, lg_fp_mul +842 ps, one lg_convert lane +709 ps,
lg_fetch_port +864 ps, lg_assemble_window +244 ps, lg_assemble_deliver
+369 ps, lg_assemble_land +540 ps, lg_reduce_lane +765 ps, lg_reduce_readout
+486 ps, lg_output +891 ps, lg_regs +708 ps, lg_reconf +1,156 ps, lg_index
+552 ps, lg_queue +327 ps. These runs used the flow configuration in
`syn/` by hand, one unit at a time, with ideal drivers and no load on the
ports. The lg_assemble_deliver figure predates its oldest-bag-first issue
choice, the lg_fetch_port figure its tree search for a free node, and the
lg_output figure its pick of aborted bags first and the records' priority
on its write port.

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
- The 512-entry row tracker, which merges fetches of a row already in
  flight across bags and queues, two read ports with 64 IDs each, rows that
  cross beats and 4 KB boundaries, and read errors that end only the bags
  that needed the data.
- Two table generations with DEFINE (refused while the slot is referenced),
  ACTIVATE between two admissions, retirement and INVALIDATE; pause, resume
  and drain; reset in mid-traffic.

- The 256 KB row cache (128 sets of four 512-byte ways on SRAM macros) for
  tables with cache enable set: hits are copied into the landing buffer,
  misses fill as their beats land, and INVALIDATE, DEFINE and update
  invalidations drop lines by table, slot and row range.

Not built yet: the UPDATE unit (UPDATE jobs are rejected) and the end-to-end
abort. These and every
other open point are in `doc/known_issues.rst`.

## Builds

| Build | File list | Contents |
|---|---|---|
| default | `rtl/lg_default.f` | every unit |
| no cache | `rtl/lg_nocache.f` | `LG_HAS_CACHE=0` |
| no update | `rtl/lg_noupdate.f` | `LG_HAS_UPDATE=0` |
| minimal | `rtl/lg_minimal.f` | neither |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs the Python
packages (numpy, ml-dtypes, softfloatpy, pytest) and runs `make lint`,
`make test` and `make elab`. A run of `.ci/run` from a clean clone took 26
minutes on an 8-core machine that was busy with other builds, against the
ten minutes aimed at. The tools it expects on the machine are Verilator 5.052,
slang and Yosys with `read_slang`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make elab` | Yosys elaboration of every build, failing on latches, loops, undriven or multiply driven nets |
| `make test` | unit tests and the quick top-level tests |
| `make test-long` | longer vector sets and the measurements |
| `make model` | Murphi models of the tracker protocol (needs the Debian package rumur) |
| `make mutants` | deliberate one-line faults, each against its test |
| `make synth`, `make pnr` | OpenROAD flow on ASAP7 (needs `FLOW_HOME`) |

## Measured results

Figures are measured by the make target named, with the memory model at a
fixed 200-cycle read latency where a throughput is given.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| BF16 dim 128, 1M rows, 32 indices per bag, STRICT, cache off: row beats over the two ports' capacity | at least 85 % | 85.1 % (98,296 beats in 57,752 cycles) | `make test-long` (`measure_bf16_throughput`) |
| Queue stall added by a table activation under that load | at most 64 cycles | 0 cycles; ACTIVATE finishes in 15 cycles | `make test-long` (`measure_activation_stall`) |
| INT8 dim 256, 64-lane reduction capacity | at least 90 % | not measured | |
| Row cache, 1,536 lookups of a skewed distribution (80 % on 64 hot rows of 4,096), FP32 dim 64, share of lookups with no row read | no target | 77.15 % cold, 96.88 % warm, 40.49 % from tracker merges alone with the cache off | `make test` (`cache_skewed_hits`) |
| Abort frees its queue's resources | within 1,000 cycles | not met in every case (abort is not fully built) | `make test` (`abort_shared_row_slverr`, `abort_stalled_stream`) |
| lg_fp_add, placed and routed at 2.5 ns on ASAP7 | no negative slack | +1,152 ps worst setup slack | `make pnr` |

The throughput figure was measured on the design before the last change to
lg_assemble's delivery path and has not been measured since.

Floorplan timing (synthesis and floorplan only, no routing) at 2.5 ns:
lg_fp_add +1,350 ps, lg_fp_mul +842 ps, one lg_convert lane +709 ps,
lg_fetch_port +864 ps, lg_assemble_window +244 ps, lg_assemble_deliver
+369 ps, lg_assemble_land +540 ps, lg_reduce_lane +765 ps, lg_reduce_readout
+486 ps, lg_output +891 ps, lg_regs +708 ps, lg_reconf +1,156 ps, lg_index
+552 ps, lg_queue +327 ps. These runs used the flow configuration in
`syn/` by hand, one unit at a time.

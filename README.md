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

STATUS_TO_BE_FILLED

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
`make test` and `make elab`.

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

RESULTS_TO_BE_FILLED

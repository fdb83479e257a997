# lg_fetch_port at full size (256 read nodes, 64 IDs). The prove task runs
# k-induction over the node pool invariants in the harness. The bmc task
# checks the same properties without the invariants for the first 10 cycles.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
prove: read_slang -DLG_FORMAL_INDUCTION -I . --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
bmc: read_slang -I . --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
cover: read_slang -I . --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
prep -top lg_fetch_port_formal
memory_map
opt -fast

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_lowest.v
../../rtl/lg_fetch_port.v
lg_fetch_port_formal.sv

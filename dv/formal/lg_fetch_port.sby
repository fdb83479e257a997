# lg_fetch_port at full size (256 read nodes, 64 IDs), bounded to the first 8
# cycles after reset. The port has no size parameters, and at full size the
# k-induction does not finish.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -I . --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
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

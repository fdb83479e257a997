# lg_fetch_port at full size (256 read nodes, 64 IDs), bounded to 8 cycles
# after reset, and the unbounded attempt at the small size of
# lg_fetch_port.sby. These run outside make formal, because the full size
# takes 500 s or more and abc pdr does not converge.
[tasks]
bmc
cover
small_pdr

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8
small_pdr: mode prove

[engines]
bmc: abc bmc3
cover: smtbmc yices
small_pdr: abc pdr

[script]
bmc: read_slang --no-implicit-memories -I . --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
cover: read_slang --no-implicit-memories -I . --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
small_pdr: read_slang --no-implicit-memories -I . -G NODES=4 -G NODE_W=2 -G IDS=2 -G ID_W=1 -G SEQ_W=3 -G ROW_NODE_LIMIT=3 -G ROW_BEAT_LIMIT=8 -G ROW_BEAT_W=8 -G STREAM_LIMIT=4 -G ABORT_NODES=1 -G ABORT_BEATS=2 -G ROW_BEATS_MAX=4 -G STREAM_BEATS_MAX=2 --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
prep -top lg_fetch_port_formal
memory_map
opt -fast
bmc: flatten
bmc: techmap
bmc: setundef -anyseq
small_pdr: flatten
small_pdr: techmap
small_pdr: setundef -anyseq

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_lowest.v
../../rtl/lg_fetch_port.v
lg_fetch_port_formal.sv

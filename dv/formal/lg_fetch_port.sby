# lg_fetch_port at full size (256 read nodes, 64 IDs) and at two small sizes.
# The small tasks have 4 nodes, 2 IDs, a row budget of 3 nodes and 8 beats,
# row bursts of 1 to 4 beats and stream reads of 1 or 2 beats. The abort tasks
# have 2 nodes, 2 IDs, a row budget of 1 node and 4 beats, row bursts of 1 or
# 2 beats and stream reads of 1 beat, and an abort bound of 16 cycles. The bmc
# tasks are bounded to their depth in cycles after reset. small_unbounded,
# abort and abort_cover ran past 10 to 20 minutes without a result, so make
# formal skips them.
[tasks]
bmc
cover
small
small_unbounded
abort
abort_cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8
small: mode bmc
small: depth 9
small_unbounded: mode prove
abort: mode prove
abort_cover: mode cover
abort_cover: depth 32

[engines]
bmc: abc bmc3
cover: smtbmc yices
small: abc bmc3
small_unbounded: abc pdr
abort: abc pdr
abort_cover: smtbmc yices

[script]
bmc: read_slang --no-implicit-memories -I . --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
cover: read_slang --no-implicit-memories -I . --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
small: read_slang --no-implicit-memories -I . -G NODES=4 -G NODE_W=2 -G IDS=2 -G ID_W=1 -G SEQ_W=3 -G ROW_NODE_LIMIT=3 -G ROW_BEAT_LIMIT=8 -G ROW_BEAT_W=8 -G ROW_BEATS_MAX=4 -G STREAM_BEATS_MAX=2 --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
small_unbounded: read_slang --no-implicit-memories -I . -G NODES=4 -G NODE_W=2 -G IDS=2 -G ID_W=1 -G SEQ_W=3 -G ROW_NODE_LIMIT=3 -G ROW_BEAT_LIMIT=8 -G ROW_BEAT_W=8 -G ROW_BEATS_MAX=4 -G STREAM_BEATS_MAX=2 --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
abort: read_slang --no-implicit-memories -I . -G NODES=2 -G NODE_W=1 -G IDS=2 -G ID_W=1 -G SEQ_W=2 -G ROW_NODE_LIMIT=1 -G ROW_BEAT_LIMIT=4 -G ROW_BEAT_W=8 -G ROW_BEATS_MAX=2 -G STREAM_BEATS_MAX=1 -G ABORT_BOUND=16 --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
abort_cover: read_slang --no-implicit-memories -I . -G NODES=2 -G NODE_W=1 -G IDS=2 -G ID_W=1 -G SEQ_W=2 -G ROW_NODE_LIMIT=1 -G ROW_BEAT_LIMIT=4 -G ROW_BEAT_W=8 -G ROW_BEATS_MAX=2 -G STREAM_BEATS_MAX=1 -G ABORT_BOUND=16 --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
prep -top lg_fetch_port_formal
memory_map
opt -fast
bmc: flatten
bmc: techmap
bmc: setundef -anyseq
small: flatten
small: techmap
small: setundef -anyseq
small_unbounded: flatten
small_unbounded: techmap
small_unbounded: setundef -anyseq
abort: flatten
abort: techmap
abort: setundef -anyseq

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_lowest.v
../../rtl/lg_fetch_port.v
lg_fetch_port_formal.sv

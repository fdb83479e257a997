# lg_fetch_port at 4 nodes and 2 IDs, with a row budget of 3 nodes and 8
# beats, a stream budget of 4 beats of which 2 beats and 1 node are kept for
# queues in abort, row bursts of 1 to 4 beats and stream reads of 1 or 2
# beats, bounded to 9 cycles after reset
[tasks]
small
small_cover

[options]
small: mode bmc
small: depth 9
small_cover: mode cover
small_cover: depth 9

[engines]
small: abc bmc3
small_cover: smtbmc yices

[script]
small: read_slang --no-implicit-memories -I . -G NODES=4 -G NODE_W=2 -G IDS=2 -G ID_W=1 -G SEQ_W=3 -G ROW_NODE_LIMIT=3 -G ROW_BEAT_LIMIT=8 -G ROW_BEAT_W=8 -G STREAM_LIMIT=4 -G ABORT_NODES=1 -G ABORT_BEATS=2 -G ROW_BEATS_MAX=4 -G STREAM_BEATS_MAX=2 --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
small_cover: read_slang --no-implicit-memories -I . -G NODES=4 -G NODE_W=2 -G IDS=2 -G ID_W=1 -G SEQ_W=3 -G ROW_NODE_LIMIT=3 -G ROW_BEAT_LIMIT=8 -G ROW_BEAT_W=8 -G STREAM_LIMIT=4 -G ABORT_NODES=1 -G ABORT_BEATS=2 -G ROW_BEATS_MAX=4 -G STREAM_BEATS_MAX=2 --top lg_fetch_port_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_formal.sv
prep -top lg_fetch_port_formal
memory_map
opt -fast
small: flatten
small: techmap
small: setundef -anyseq

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_lowest.v
../../rtl/lg_fetch_port.v
lg_fetch_port_formal.sv

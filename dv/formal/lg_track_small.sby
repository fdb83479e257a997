# lg_track at 2 buckets of 2 ways (4 entries), bounded from reset
[tasks]
bmc
progress
cover

[options]
bmc: mode bmc
bmc: depth 20
progress: mode bmc
progress: depth 40
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
bmc: read_slang -I . -G BUCKET_W=1 -G WAY_W=1 --top lg_track_small_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_small_formal.sv
cover: read_slang -I . -G BUCKET_W=1 -G WAY_W=1 --top lg_track_small_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_small_formal.sv
progress: read_slang -I . -G BUCKET_W=1 -G WAY_W=1 -G PROGRESS=1 --top lg_track_small_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_small_formal.sv
prep -top lg_track_small_formal
setundef -zero
opt -fast

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_lowest.v
../../rtl/lg_track_pick.v
../../rtl/lg_track_ring.v
../../rtl/lg_track_walk.v
../../rtl/lg_track_entries.v
../../rtl/lg_track_front.v
../../rtl/lg_track.v
lg_track_small_formal.sv

# lg_track at full size (512 entries), bounded to the first 8 cycles after
# reset. The first walk comes in cycle 10, so this depth checks allocation,
# merging and fetch requests, and not the walk. The walk and the free are
# checked at the small size in lg_track_small.sby.
[tasks]
bmc

[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top lg_track_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_job_ctx.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_formal.sv
prep -top lg_track_formal
setundef -zero
opt -fast

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_lowest.v
../../rtl/common/lg_job_ctx.v
../../rtl/lg_track_pick.v
../../rtl/lg_track_ring.v
../../rtl/lg_track_walk.v
../../rtl/lg_track_entries.v
../../rtl/lg_track_front.v
../../rtl/lg_track.v
lg_track_formal.sv

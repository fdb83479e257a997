# lg_track at 2 buckets of 2 ways (4 entries) with 4 waiters and a landing
# ring of 128 chunks, bounded from reset. The bmc task leaves every input
# free for 12 cycles, which reaches the first walks but not the first free
# (cycle 13). The narrow task checks the same properties for 18 cycles with
# one queue looking up rows 0 and 1 of one beat, the sinks always ready and
# every fetch landing without error in the cycle after its request. That
# reaches the first free (cycle 14) and a new allocation of the freed entry
# (cycle 16), which narrow_cover shows. The fair task makes the memory land
# a fetch within 2 cycles of its request and lg_fetch and lg_assemble take
# every request and walked waiter at once, lets queue 0 abort once, and
# checks the progress bounds (20 cycles) for 24 cycles. Out-of-range bits of
# constant selects are set to zero instead of free. The cover tasks run on
# btormc, which reached their covers several times faster than smtbmc.
[tasks]
bmc
fair
cover
narrow
narrow_cover

[options]
bmc: mode bmc
bmc: depth 12
fair: mode bmc
fair: depth 24
cover: mode cover
cover: depth 11
narrow: mode bmc
narrow: depth 18
narrow_cover: mode cover
narrow_cover: depth 17

[engines]
bmc: abc bmc3
fair: abc bmc3
cover: btor btormc
narrow: abc bmc3
narrow_cover: btor btormc

[script]
bmc: read_slang -I . -G BUCKET_W=1 -G WAY_W=1 -G CHUNK_W=7 --top lg_track_small_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_job_ctx.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_small_formal.sv
fair: read_slang -I . -G BUCKET_W=1 -G WAY_W=1 -G CHUNK_W=7 -G FAIR=1 -G MEM_BOUND=2 -G SINK_BOUND=1 -G WALK_BOUND=20 -G ABORT_BOUND=20 --top lg_track_small_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_job_ctx.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_small_formal.sv
cover: read_slang -I . -G BUCKET_W=1 -G WAY_W=1 -G CHUNK_W=7 -G FAIR=1 -G MEM_BOUND=2 -G SINK_BOUND=1 -G WALK_BOUND=20 -G ABORT_BOUND=20 --top lg_track_small_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_job_ctx.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_small_formal.sv
narrow: read_slang -I . -G BUCKET_W=1 -G WAY_W=1 -G CHUNK_W=7 -G NARROW=1 -G MEM_BOUND=1 --top lg_track_small_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_job_ctx.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_small_formal.sv
narrow_cover: read_slang -I . -G BUCKET_W=1 -G WAY_W=1 -G CHUNK_W=7 -G NARROW=1 -G MEM_BOUND=1 --top lg_track_small_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_job_ctx.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_small_formal.sv
prep -top lg_track_small_formal
setundef -zero
opt -fast
bmc: flatten
bmc: memory_map
bmc: opt -fast
bmc: techmap t:$shiftx t:$shift
bmc: setundef -anyseq
fair: flatten
fair: memory_map
fair: opt -fast
fair: techmap t:$shiftx t:$shift
fair: setundef -anyseq
narrow: flatten
narrow: memory_map
narrow: opt -fast
narrow: techmap t:$shiftx t:$shift
narrow: setundef -anyseq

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
lg_track_small_formal.sv

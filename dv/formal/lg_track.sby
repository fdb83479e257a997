# lg_track at full size (512 entries), bounded to the first 8 cycles after
# reset. Only lg_track_entries has size parameters, and deeper runs do not
# finish in the time make formal allows. The first walk comes in cycle 10, so
# this depth checks allocation, merging and fetch requests, and not the walk.
# The cover task reaches its cover in step 7, but writing the trace as a
# Verilog testbench runs past the task limit, so make formal skips it.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8
# No VCD is written for the cover trace, because at 512 entries writing it
# took longer than the task limit.
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top lg_track_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track_front.v lg_track.v lg_track_formal.sv
prep -top lg_track_formal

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
lg_track_formal.sv

# lg_track at full size (512 entries), bounded to the first 12 cycles after
# reset. The first lookup reaches its walk in cycle 10, so the depth covers a
# lookup, its fetch, landing and walk, and later lookups merged into it.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top lg_track_formal lg_fifo.v lg_ram_1r1w.v lg_lowest.v lg_track_pick.v lg_track_ring.v lg_track_walk.v lg_track_entries.v lg_track.v lg_track_formal.sv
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
../../rtl/lg_track.v
lg_track_formal.sv

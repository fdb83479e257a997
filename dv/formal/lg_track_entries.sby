# lg_track_entries at 4 entries, unbounded. The entries share no state, so
# the per-entry invariants do not depend on the entry count.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -I . --top lg_track_entries_formal lg_track_entries.v lg_track_entries_formal.sv
prep -top lg_track_entries_formal

[files]
../../rtl/lg_defines.vh
../../rtl/lg_track_entries.v
lg_track_entries_formal.sv

# lg_track reads an entry's nomerge flag only while the entry is open. The
# flag reaches lg_track only through the e_nomerge port of lg_track_front, so
# the front is compared with a copy that sees the flag masked by e_open. Every
# register and RAM wrapper is cut into inputs and outputs shared by both
# copies, so one step with no depth bound compares outputs and next state
# from every state. The copy is made by one substitution that must apply.
[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
exec -q -expect-return 0 -- sed -e "s/e_nomerge\[way_entry\])/(e_nomerge[way_entry] \&\& e_open[way_entry]))/" -e "s/^module lg_track_front /module lg_track_front_open /" lg_track_front.v > lg_track_front_open.v
exec -q -expect-return 0 -- grep -q "(e_nomerge\[way_entry\] && e_open\[way_entry\]))" lg_track_front_open.v
exec -q -expect-return 0 -- grep -q "^module lg_track_front_open " lg_track_front_open.v

read_slang --best-effort-hierarchy --no-implicit-memories -I . --top lg_track_front lg_ram_1r1w.v lg_track_front.v
blackbox lg_ram_1r1w$*
hierarchy -top lg_track_front
proc
flatten
opt_clean
dffunmap
expose -evert-dff -dff lg_track_front
expose -evert -dff lg_track_front
opt_clean
select -assert-none lg_track_front/t:$*ff* lg_track_front/t:$mem* lg_track_front/t:$*latch* lg_track_front/t:lg_*
design -stash design

read_slang --best-effort-hierarchy --no-implicit-memories -I . --top lg_track_front_open lg_ram_1r1w.v lg_track_front_open.v
blackbox lg_ram_1r1w$*
hierarchy -top lg_track_front_open
proc
flatten
opt_clean
dffunmap
expose -evert-dff -dff lg_track_front_open
expose -evert -dff lg_track_front_open
opt_clean
select -assert-none lg_track_front_open/t:$*ff* lg_track_front_open/t:$mem* lg_track_front_open/t:$*latch* lg_track_front_open/t:lg_*
design -stash open

design -copy-from design -as lg_track_front lg_track_front
design -copy-from open -as lg_track_front_open lg_track_front_open
miter -equiv -flatten -make_assert lg_track_front lg_track_front_open lg_track_nomerge_miter
hierarchy -top lg_track_nomerge_miter
setundef -undriven -anyseq
prep -top lg_track_nomerge_miter

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_ram_1r1w.v
../../rtl/lg_track_front.v

# M01: lg_track_entries sets nomerge_reg of every entry in reset

# Part 1: lg_track reads the nomerge port of lg_track_entries only where the
# entry is open. The second copy masks the port with open_reg, made from the
# design by one substitution that must apply.
exec -q -expect-return 0 -- sed 's/\(assign[[:space:]]*nomerge\[e\][[:space:]]*=[[:space:]]*nomerge_reg\[e\]\);/\1\&\&open_reg[e];/' rtl/lg_track_entries.v > build/mutants-eqy/M01/lg_track_entries_open.v
exec -q -expect-return 0 -- grep -q 'nomerge_reg\[e\]&&open_reg\[e\];' build/mutants-eqy/M01/lg_track_entries_open.v

# Both copies get every register turned into an input and an output and every
# RAM wrapper cut the same way, so the miter compares outputs and next state
# from one shared state. The other names of the unmasked port (in lg_track
# and lg_track_front) are hidden, so the flag register is named alike in both
# copies.
read_slang --best-effort-hierarchy --no-implicit-memories -I rtl --top lg_track rtl/common/lg_fifo.v rtl/common/lg_ram_1r1w.v rtl/common/lg_lowest.v rtl/lg_track_pick.v rtl/lg_track_ring.v rtl/lg_track_walk.v rtl/lg_track_entries.v rtl/lg_track_front.v rtl/lg_track.v
blackbox lg_ram_1r1w$*
hierarchy -top lg_track
proc
flatten
rename -hide w:e_nomerge w:u_entries.nomerge w:u_front.e_nomerge
opt_clean
dffunmap
expose -evert-dff -dff lg_track
expose -evert -dff lg_track
opt_clean
select -assert-none lg_track/t:$*ff* lg_track/t:$mem* lg_track/t:$*latch* lg_track/t:lg_*
rename lg_track lg_track_design
design -stash design

read_slang --best-effort-hierarchy --no-implicit-memories -I rtl --top lg_track rtl/common/lg_fifo.v rtl/common/lg_ram_1r1w.v rtl/common/lg_lowest.v rtl/lg_track_pick.v rtl/lg_track_ring.v rtl/lg_track_walk.v build/mutants-eqy/M01/lg_track_entries_open.v rtl/lg_track_front.v rtl/lg_track.v
blackbox lg_ram_1r1w$*
hierarchy -top lg_track
proc
flatten
rename -hide w:e_nomerge w:u_entries.nomerge w:u_front.e_nomerge
opt_clean
dffunmap
expose -evert-dff -dff lg_track
expose -evert -dff lg_track
opt_clean
select -assert-none lg_track/t:$*ff* lg_track/t:$mem* lg_track/t:$*latch* lg_track/t:lg_*
rename lg_track lg_track_open
design -stash open

design -copy-from design -as lg_track_design lg_track_design
design -copy-from open -as lg_track_open lg_track_open
miter -equiv -flatten -make_assert lg_track_design lg_track_open lg_track_miter
hierarchy -top lg_track_miter
setundef -undriven -anyseq
opt_clean
write_smt2 -wires build/mutants-eqy/M01/lg_track_miter.smt2
design -reset

# With no register left, one step is the whole proof. Bitwuzla is used
# because Yosys's own SAT and ABC's AIG flow ran out of time or memory here.
exec -expect-return 0 -expect-stdout PASSED -- yosys-smtbmc -s bitwuzla --noprogress -t 1 build/mutants-eqy/M01/lg_track_miter.smt2

# Part 2: miter of lg_track_entries and the faulty copy
read_slang --no-implicit-memories -I rtl --top lg_track_entries_miter rtl/lg_track_entries.v build/mutants-eqy/M01/lg_track_entries.v dv/mutants/eqy/lg_track_entries_miter.sv
prep -top lg_track_entries_miter
hierarchy -smtcheck -top lg_track_entries_miter

# Model preparation as sby does it for smtbmc
memory_nordff
memory_map
async2sync
chformal -assume -early
opt_clean
formalff -setundef -clk2ff -ff2anyinit -hierarchy
chformal -live -fair -cover -remove
opt_clean
check -assert
setundef -undriven -anyseq
opt -fast
formalff -assume
dffunmap
write_smt2 -wires build/mutants-eqy/M01/miter.smt2

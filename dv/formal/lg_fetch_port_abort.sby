# lg_fetch_port abort progress at 2 nodes and 2 IDs, a row budget of 1 node
# and 4 beats, and burst and stream FIFOs of 2 entries. Entry 0 is aborted
# once at a free time.
# bmc: the memory stalls an AR or the R channel for at most one cycle at a
# time and the sinks never stall, bound 16 cycles, depth 24.
# sink: the sinks stall for at most one cycle at a time and the memory never
# stalls, bound 22 cycles, depth 30.
# Both check every abort from cycle 1 to 7.
# cover: an abort that meets bursts of entry 0 queued and in flight, with
# neither the memory nor the sinks stalling, depth 12.
[tasks]
bmc
sink
cover

[options]
bmc: mode bmc
bmc: depth 24
sink: mode bmc
sink: depth 30
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
sink: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I . -G ABORT_BOUND=16 -G MEM_STALL=1 -G SINK_STALL=0 --top lg_fetch_port_abort_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_abort_formal.sv
sink: read_slang -I . -G ABORT_BOUND=22 -G MEM_STALL=0 -G SINK_STALL=1 --top lg_fetch_port_abort_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_abort_formal.sv
cover: read_slang -I . -G MEM_STALL=0 -G SINK_STALL=0 --top lg_fetch_port_abort_formal lg_fifo.v lg_rr_arb.v lg_ram_1r1w.v lg_lowest.v lg_fetch_port.v lg_fetch_port_abort_formal.sv
prep -top lg_fetch_port_abort_formal
flatten
memory_map
opt -fast
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
../../rtl/lg_defines.vh
../../rtl/common/lg_fifo.v
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_ram_1r1w.v
../../rtl/common/lg_lowest.v
../../rtl/lg_fetch_port.v
lg_fetch_port_abort_formal.sv

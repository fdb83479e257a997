# lg_fifo at the depths the design uses, plus one depth that is not a power of two
[tasks]
d3 prove
d4 prove
d8 prove
d16 prove
c8 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
d3: read_slang -I rtl -G WIDTH=4 -G DEPTH=3 -G ADDR_W=2 --top lg_fifo_formal lg_fifo.v lg_fifo_formal.sv
d4: read_slang -I rtl -G WIDTH=4 -G DEPTH=4 -G ADDR_W=2 --top lg_fifo_formal lg_fifo.v lg_fifo_formal.sv
d8: read_slang -I rtl -G WIDTH=4 -G DEPTH=8 -G ADDR_W=3 --top lg_fifo_formal lg_fifo.v lg_fifo_formal.sv
c8: read_slang -I rtl -G WIDTH=4 -G DEPTH=8 -G ADDR_W=3 --top lg_fifo_formal lg_fifo.v lg_fifo_formal.sv
d16: read_slang -I rtl -G WIDTH=4 -G DEPTH=16 -G ADDR_W=4 --top lg_fifo_formal lg_fifo.v lg_fifo_formal.sv
prep -top lg_fifo_formal

[files]
../../rtl/common/lg_fifo.v
lg_fifo_formal.sv

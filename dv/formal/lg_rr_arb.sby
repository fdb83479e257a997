# lg_rr_arb at every size the design uses
[tasks]
n3 prove
n4 prove
n8 prove
n16 prove
n24 prove
c8 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
n3: read_slang -G N=3 -G IDX_W=2 --top lg_rr_arb_formal lg_rr_arb.v lg_rr_arb_formal.sv
n4: read_slang -G N=4 -G IDX_W=2 --top lg_rr_arb_formal lg_rr_arb.v lg_rr_arb_formal.sv
n8: read_slang -G N=8 -G IDX_W=3 --top lg_rr_arb_formal lg_rr_arb.v lg_rr_arb_formal.sv
c8: read_slang -G N=8 -G IDX_W=3 --top lg_rr_arb_formal lg_rr_arb.v lg_rr_arb_formal.sv
n16: read_slang -G N=16 -G IDX_W=4 --top lg_rr_arb_formal lg_rr_arb.v lg_rr_arb_formal.sv
n24: read_slang -G N=24 -G IDX_W=5 --top lg_rr_arb_formal lg_rr_arb.v lg_rr_arb_formal.sv
prep -top lg_rr_arb_formal

[files]
../../rtl/common/lg_rr_arb.v
lg_rr_arb_formal.sv

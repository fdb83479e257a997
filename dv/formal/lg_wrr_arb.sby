# lg_wrr_arb at the size lg_queue uses (16 queues, 4-bit weights) and at a
# small size where every cover is reached within a short trace
[tasks]
n16 prove
n4 prove
c4 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
n16: read_slang -G N=16 -G IDX_W=4 -G WEIGHT_W=4 --top lg_wrr_arb_formal lg_rr_arb.v lg_wrr_arb.v lg_wrr_arb_formal.sv
n4: read_slang -G N=4 -G IDX_W=2 -G WEIGHT_W=2 --top lg_wrr_arb_formal lg_rr_arb.v lg_wrr_arb.v lg_wrr_arb_formal.sv
c4: read_slang -G N=4 -G IDX_W=2 -G WEIGHT_W=2 --top lg_wrr_arb_formal lg_rr_arb.v lg_wrr_arb.v lg_wrr_arb_formal.sv
prep -top lg_wrr_arb_formal

[files]
../../rtl/common/lg_rr_arb.v
../../rtl/common/lg_wrr_arb.v
lg_wrr_arb_formal.sv

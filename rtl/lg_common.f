+incdir+rtl
rtl/common/lg_fifo.v
rtl/common/lg_skid.v
rtl/common/lg_rr_arb.v
rtl/common/lg_wrr_arb.v
rtl/common/lg_ram_sp.v
rtl/common/lg_ram_1r1w.v

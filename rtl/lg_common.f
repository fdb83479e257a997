+incdir+rtl
rtl/common/lg_fifo.v
rtl/common/lg_drop_fifo.v
rtl/common/lg_skid.v
rtl/common/lg_rr_arb.v
rtl/common/lg_lowest.v
rtl/common/lg_wrr_arb.v
rtl/common/lg_ram_sp.v
rtl/common/lg_ram_1r1w.v
rtl/common/lg_job_ctx.v
rtl/common/lg_fp_lzc.v
rtl/common/lg_fp_add_pipe.v
rtl/common/lg_fp_mul_pipe.v
rtl/common/lg_fp_add.v
rtl/common/lg_fp_mul.v
rtl/common/lg_fp_max.v
rtl/common/lg_fp_bf16_to_fp32.v
rtl/common/lg_fp_fp16_to_fp32.v
rtl/common/lg_fp_e4m3_to_fp32.v
rtl/common/lg_fp_uint8_to_fp32.v
rtl/common/lg_fp_fp32_to_bf16.v
rtl/common/lg_fp_fp32_to_fp16.v
rtl/common/lg_fp_recip.v
rtl/common/lg_fp_round.v
rtl/common/lg_fp_div.v
rtl/common/lg_fp_sqrt.v

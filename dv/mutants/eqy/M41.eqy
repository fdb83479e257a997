# M41: root_killed_reg of lg_update_step reset to 1 instead of 0
[gold]
read_verilog -Irtl rtl/lg_update_step.v rtl/common/lg_rr_arb.v dv/mutants/eqy/lg_update_step_reset.v
read_verilog -lib rtl/common/lg_fp_add_pipe.v rtl/common/lg_fp_sqrt.v rtl/common/lg_fp_div.v
prep -top lg_update_step_reset
flatten
script dv/mutants/eqy/lg_update_step_units.ys
opt_clean

[gate]
read_verilog -Irtl build/mutants-eqy/M41/lg_update_step.v rtl/common/lg_rr_arb.v dv/mutants/eqy/lg_update_step_reset.v
read_verilog -lib rtl/common/lg_fp_add_pipe.v rtl/common/lg_fp_sqrt.v rtl/common/lg_fp_div.v
prep -top lg_update_step_reset
flatten
script dv/mutants/eqy/lg_update_step_units.ys
opt_clean

[match lg_update_step_reset]
# Reset path, both sequencers and their kill flags stay inside partitions
gold-nomatch started
gate-nomatch started
gold-nomatch u_step.rst_n
gate-nomatch u_step.rst_n
gold-nomatch u_step.root_state_reg
gate-nomatch u_step.root_state_reg
gold-nomatch u_step.div_state_reg
gate-nomatch u_step.div_state_reg
gold-nomatch u_step.root_killed_reg
gate-nomatch u_step.root_killed_reg
gold-nomatch u_step.div_killed_reg
gate-nomatch u_step.div_killed_reg
# The hand-over is kept with the root state, or the divide stage could take
# a hand-over from a free cut point while the root stage is idle
gold-nomatch u_step.hand
gate-nomatch u_step.hand
# Port copies of the wrapper inputs
gold-nomatch u_step.slot_*
gate-nomatch u_step.slot_*
gold-nomatch u_step.step_request
gate-nomatch u_step.step_request
gold-nomatch u_step.kill_mask
gate-nomatch u_step.kill_mask
gold-nomatch u_step.clk
gate-nomatch u_step.clk

[collect lg_update_step_reset]
# A few wide partitions instead of one per bit
group *done*
group *step_factor*
group *step_state*
group *u_pick_arb.*
group *slot_*

[strategy pdr]
use sby
engine abc pdr

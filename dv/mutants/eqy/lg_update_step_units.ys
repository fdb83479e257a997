# Black-boxed arithmetic units take the outside reset. A net into a black box
# is always cut, which would leave the sequencer reset free.
cd lg_update_step_reset
connect -port u_step.u_add rst_n rst_n
connect -port u_step.u_eps_add rst_n rst_n
connect -port u_step.u_root rst_n rst_n
connect -port u_step.u_divide rst_n rst_n
cd ..

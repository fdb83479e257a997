# Black-boxed arithmetic units take the outside reset. A net into a black box
# is always cut, which would leave the sequencer reset free.
cd lg_update_step_reset
connect -port u_step.u_recip rst_n rst_n
connect -port u_step.u_root rst_n rst_n
connect -port u_step.u_divide rst_n rst_n
connect -port u_step.g_lane[0].u_mul rst_n rst_n
connect -port u_step.g_lane[0].u_add rst_n rst_n
connect -port u_step.g_lane[1].u_mul rst_n rst_n
connect -port u_step.g_lane[1].u_add rst_n rst_n
connect -port u_step.g_lane[2].u_mul rst_n rst_n
connect -port u_step.g_lane[2].u_add rst_n rst_n
connect -port u_step.g_lane[3].u_mul rst_n rst_n
connect -port u_step.g_lane[3].u_add rst_n rst_n
connect -port u_step.g_lane[4].u_mul rst_n rst_n
connect -port u_step.g_lane[4].u_add rst_n rst_n
connect -port u_step.g_lane[5].u_mul rst_n rst_n
connect -port u_step.g_lane[5].u_add rst_n rst_n
connect -port u_step.g_lane[6].u_mul rst_n rst_n
connect -port u_step.g_lane[6].u_add rst_n rst_n
connect -port u_step.g_lane[7].u_mul rst_n rst_n
connect -port u_step.g_lane[7].u_add rst_n rst_n
connect -port u_step.g_lane[8].u_mul rst_n rst_n
connect -port u_step.g_lane[8].u_add rst_n rst_n
connect -port u_step.g_lane[9].u_mul rst_n rst_n
connect -port u_step.g_lane[9].u_add rst_n rst_n
connect -port u_step.g_lane[10].u_mul rst_n rst_n
connect -port u_step.g_lane[10].u_add rst_n rst_n
connect -port u_step.g_lane[11].u_mul rst_n rst_n
connect -port u_step.g_lane[11].u_add rst_n rst_n
connect -port u_step.g_lane[12].u_mul rst_n rst_n
connect -port u_step.g_lane[12].u_add rst_n rst_n
connect -port u_step.g_lane[13].u_mul rst_n rst_n
connect -port u_step.g_lane[13].u_add rst_n rst_n
connect -port u_step.g_lane[14].u_mul rst_n rst_n
connect -port u_step.g_lane[14].u_add rst_n rst_n
connect -port u_step.g_lane[15].u_mul rst_n rst_n
connect -port u_step.g_lane[15].u_add rst_n rst_n
cd ..

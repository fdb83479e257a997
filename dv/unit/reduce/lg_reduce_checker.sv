`include "lg_defines.vh"

// Handshake and invariant assertions for lg_reduce, bound to every instance
module lg_reduce_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          cv_valid,
    input logic                          cv_update,
    input logic                          cv_ready_reduce,
    input logic                          ro_req_valid,
    input logic                          ro_req_ready,
    input logic                          ro_req_discard,
    input logic [      `LG_LANE_W-1:0]   ro_req_lane,
    input logic                          ro_valid,
    input logic                          ro_ready,
    input logic [      `LG_LANE_W-1:0]   ro_lane,
    input logic [     `LG_GROUP_W-1:0]   ro_group,
    input logic [ `LG_LANE_DATA_W-1:0]   ro_data,
    input logic [       `LG_LANES-1:0]   ro_mask,
    input logic                          ro_last,
    input logic [   `LG_NUM_LANES-1:0]   lane_done,
    input logic                          max_write,
    input logic                          sum_valid
);

    // Readout groups hold until taken
    property p_ro_stable;
        @(posedge clk) disable iff (!rst_n)
        ro_valid && !ro_ready |=> ro_valid && $stable(ro_lane) && $stable(ro_group) &&
                                  $stable(ro_data) && $stable(ro_mask) && $stable(ro_last);
    endproperty
    a_ro_stable: assert property (p_ro_stable);

    // Only finished lanes are read out
    property p_req_done;
        @(posedge clk) disable iff (!rst_n)
        ro_req_valid && ro_req_ready |-> lane_done[ro_req_lane];
    endproperty
    a_req_done: assert property (p_req_done);

    // One accumulator write per cycle: max and sum writes never meet
    property p_one_write;
        @(posedge clk) disable iff (!rst_n)
        !(max_write && sum_valid);
    endproperty
    a_one_write: assert property (p_one_write);

    // A readout is never accepted in the middle of another
    property p_req_idle;
        @(posedge clk) disable iff (!rst_n)
        ro_valid |-> !ro_req_ready;
    endproperty
    a_req_idle: assert property (p_req_idle);

    c_stall: cover property (@(posedge clk) cv_valid && !cv_update && !cv_ready_reduce);
    c_discard: cover property (@(posedge clk) ro_req_valid && ro_req_ready && ro_req_discard);

endmodule

bind lg_reduce lg_reduce_checker u_reduce_checker (.*);

`include "lg_defines.vh"

// The top-level testbench turns the check off outside its fair runs, because
// a sink that stalls without limit can hold an aborted bag's readout
package lg_reduce_abort_pkg;
  bit enabled = 1'b1;
endpackage

// Abort progress of lg_reduce: a lane that holds a bag of an aborted queue
// is freed within Bound cycles of the abort
module lg_reduce_abort_sva #(
    parameter int Bound = 1000
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   abort_valid,
    input logic [               `LG_NUM_QUEUES-1:0] abort_mask,
    input logic [                `LG_NUM_LANES-1:0] lane_active,
    input logic [                    `LG_JOB_W-1:0] lane_job   [`LG_NUM_LANES],
    input logic                                   free_valid,
    input logic [                   `LG_LANE_W-1:0] free_lane
);

  localparam int Lanes = `LG_NUM_LANES;

  logic [Lanes-1:0] catch;
  logic [Lanes-1:0] free;
  logic [Lanes-1:0] late;

  // Lanes caught by an abort, from the abort until their free
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      free[l]  = free_valid && free_lane == l[`LG_LANE_W-1:0];
      catch[l] = abort_valid && lane_active[l] && abort_mask[lane_job[l][`LG_JOB_W-1:1]];
    end
  end

  lg_abort_hold #(
      .Count(Lanes),
      .Bound(Bound)
  ) u_lane_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .catch(catch),
      .free (free),
      .late (late)
  );

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    a_reduce_abort_freed :
    assert property (@(posedge clk) disable iff (!rst_n || !lg_reduce_abort_pkg::enabled) !late[l])
    else $error("lg_reduce lane %0d still holds an aborted bag %0d cycles after the abort", l, Bound);
  end

endmodule

bind lg_reduce lg_reduce_abort_sva u_abort_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .abort_valid(abort_valid),
    .abort_mask (abort_mask),
    .lane_active(lane_active_reg),
    .lane_job   (lane_job_reg),
    .free_valid (free_valid),
    .free_lane  (free_lane)
);

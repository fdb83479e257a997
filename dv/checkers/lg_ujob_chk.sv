`include "lg_defines.vh"

// UPDATE job hand-off from lg_queue to lg_update
module lg_ujob_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ujob_valid,
    input logic                 ujob_ready,
    input logic [`LG_JOB_W-1:0] ujob_job
);

  // An offered job is held, also when its queue is aborting
  a_ujob_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ujob_valid && !ujob_ready |=> ujob_valid && $stable(ujob_job))
  else $error("update hand-off: job %0d dropped or changed while not taken", $past(ujob_job));

endmodule

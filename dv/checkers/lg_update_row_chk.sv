`include "lg_defines.vh"

// Update rows reach lg_convert only for slots that take them at once, so an
// update chunk never holds the lanes' chunks behind it while its slot waits
// for the step factor
module lg_update_row_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic [`LG_NUM_USLOTS-1:0] uslot_ready,
    input logic                      dl_valid,
    input logic                      dl_update,
    input logic                      dl_end,
    input logic [   `LG_USLOT_W-1:0] dl_uslot,
    input logic                      cv_valid,
    input logic                      cv_update,
    input logic                      cv_end,
    input logic [   `LG_USLOT_W-1:0] cv_uslot
);

  ap_update_delivery_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_valid && dl_update && !dl_end |-> uslot_ready[dl_uslot])
  else $error("update row chunk of slot %0d on dl_* while its slot is not ready", dl_uslot);

  ap_update_convert_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    cv_valid && cv_update && !cv_end |-> uslot_ready[cv_uslot])
  else $error("update row chunk of slot %0d on cv_* while its slot is not ready", cv_uslot);

endmodule

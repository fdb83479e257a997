`include "lg_defines.vh"

// Update slots busy at one time
module lg_cover_update_chk #(
    parameter int SLOTS = `LG_NUM_USLOTS
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SLOTS-1:0] slot_busy
);

  c_two_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_busy) == 2);
  c_three_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_busy) == 3);
  c_four_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_busy) == 4);
  c_five_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_busy) == 5);
  c_six_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_busy) == 6);
  c_seven_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_busy) == 7);
  c_eight_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(slot_busy) == 8);

endmodule

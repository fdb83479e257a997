`include "lg_defines.vh"

// Outcome of each cache lookup and of each fill as it lands
module lg_cover_cache_chk #(
    parameter int SET_W = `LG_CACHE_SET_W
) (
    input logic             clk,
    input logic             rst_n,
    input logic             look,
    input logic             found,
    input logic             hit,
    input logic             fill,
    input logic             fill_result,
    input logic             fill_ok,
    input logic             sweep_busy,
    input logic             update_invalidate,
    input logic [SET_W-1:0] lookup_set,
    input logic [SET_W-1:0] fill_set
);

  c_hit : cover property (@(posedge clk) disable iff (!rst_n) hit);
  c_miss_with_fill : cover property (@(posedge clk) disable iff (!rst_n) fill);
  c_fetch_without_fill :
  cover property (@(posedge clk) disable iff (!rst_n) look && !found && !fill);
  c_found_read_from_memory : cover property (@(posedge clk) disable iff (!rst_n) found && !hit);
  c_fill_dropped_by_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) fill_result && fill_ok && sweep_busy);
  c_fill_dropped_by_update :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_result && fill_ok && !sweep_busy && update_invalidate && (lookup_set == fill_set));

endmodule

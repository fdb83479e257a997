// Ring and hold invariants of lg_update_sum
module lg_update_sum_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pop,
    input logic       drain_move,
    input logic       fresh,
    input logic       move_last,
    input logic [2:0] drain_left,
    input logic [1:0] pending,
    input logic       hold_full,
    input logic       hold_release
);

  // A sum leaving the ring must find the hold registers free
  a_pop_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !hold_full)
  else $error("lg_update_sum %m: partial sum popped into full hold registers");

  // Every slot makes at least four moves, so the previous slot's sums are out
  // by its last move
  a_last_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) move_last |-> drain_left <= 3'd1)
  else $error("lg_update_sum %m: slot ended with %0d sums of the slot before still in the ring", drain_left);

  a_drain_before_first :
  assert property (@(posedge clk) disable iff (!rst_n) drain_move |-> fresh)
  else $error("lg_update_sum %m: drain move after the next slot's first move");

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 2'd2)
  else $error("lg_update_sum %m: %0d slots with sums in the ring", pending);

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n) hold_release |-> hold_full)
  else $error("lg_update_sum %m: hold released while empty");

endmodule

bind lg_update_sum lg_update_sum_chk u_sum_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pop         (pop),
    .drain_move  (drain_move),
    .fresh       (fresh_reg),
    .move_last   (move_last),
    .drain_left  (drain_left_reg),
    .pending     (pending_reg),
    .hold_full   (hold_full_reg),
    .hold_release(fold_release)
);

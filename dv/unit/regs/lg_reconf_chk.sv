// Bound assertions for lg_reconf
`include "lg_defines.vh"

module lg_reconf_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     tbl_cmd_valid,
    input logic [                              2:0] cmd_state_reg,
    input logic                                     tbl_cmd_done,
    input logic [               `LG_NUM_TABLES-1:0] tbl_live,
    input logic [             2*`LG_NUM_TABLES-1:0] tbl_defined,
    input logic [2*`LG_NUM_TABLES*`LG_REFCNT_W-1:0] tbl_refcnt,
    input logic                                     tbl_wr_valid,
    input logic [                  `LG_TABLE_W-1:0] tbl_wr_table,
    input logic                                     tbl_wr_slot,
    input logic                                     tbl_flip_valid,
    input logic [                  `LG_TABLE_W-1:0] tbl_flip_table,
    input logic                                     retire_valid,
    input logic [                  `LG_TABLE_W-1:0] retire_table,
    input logic                                     abort_valid,
    input logic [               `LG_NUM_QUEUES-1:0] abort_mask,
    input logic [               `LG_NUM_QUEUES-1:0] abort_active,
    input logic                                     abort_done_valid,
    input logic [                  `LG_QUEUE_W-1:0] abort_done_queue,
    input logic                                     cinv_valid,
    input logic                                     cinv_ready,
    input logic [                  `LG_TABLE_W-1:0] cinv_table,
    input logic [                              1:0] cinv_slot_mask,
    input logic [                    `LG_ROW_W-1:0] cinv_first,
    input logic [                   `LG_ROWS_W-1:0] cinv_count,
    input logic [               `LG_NUM_USLOTS-1:0] haz_valid,
    input logic                                     haz_take_valid,
    input logic [                  `LG_USLOT_W-1:0] haz_take_slot,
    input logic                                     haz_release_valid,
    input logic [                  `LG_USLOT_W-1:0] haz_release_slot
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    wire [`LG_TABLE_W:0] wr_index = {tbl_wr_table, tbl_wr_slot};
    wire [`LG_TABLE_W:0] flip_new = {tbl_flip_table, !tbl_live[tbl_flip_table]};
    wire [`LG_TABLE_W:0] retire_old = {retire_table, !tbl_live[retire_table]};

    // One command at a time
    a_cmd_idle : assert property (tbl_cmd_valid |-> cmd_state_reg == 3'd0);
    a_done_pulse : assert property (tbl_cmd_done |=> !tbl_cmd_done);

    // Slot writes and flips touch only unreferenced or defined slots
    a_wr_pending : assert property (tbl_wr_valid |-> tbl_wr_slot != tbl_live[tbl_wr_table]);
    a_wr_free :
    assert property (tbl_wr_valid |->
        tbl_refcnt[wr_index*`LG_REFCNT_W+:`LG_REFCNT_W] == {`LG_REFCNT_W{1'b0}});
    a_flip_defined : assert property (tbl_flip_valid |-> tbl_defined[flip_new]);
    a_retire_unused :
    assert property (retire_valid |->
        tbl_refcnt[retire_old*`LG_REFCNT_W+:`LG_REFCNT_W] == {`LG_REFCNT_W{1'b0}});

    // Cache request holds until taken
    a_cinv_hold :
    assert property (cinv_valid && !cinv_ready |=> cinv_valid && $stable(cinv_table) &&
        $stable(cinv_slot_mask) && $stable(cinv_first) && $stable(cinv_count));

    // A queue is broadcast once per abort, stays active until its own
    // abort is done, and is done at most once
    logic [`LG_NUM_QUEUES-1:0] active_d1;
    logic [`LG_NUM_QUEUES-1:0] sent_d1;
    logic [`LG_NUM_QUEUES-1:0] sent_d2;

    always_ff @(posedge clk) begin
        active_d1 <= abort_active;
        sent_d1   <= abort_valid ? abort_mask : '0;
        sent_d2   <= sent_d1;
    end

    a_abort_new : assert property (abort_valid |-> abort_mask != '0 && (abort_mask & active_d1) == '0);
    a_abort_active : assert property (abort_valid |-> (abort_mask & ~abort_active) == '0);
    a_abort_done :
    assert property (abort_done_valid |-> active_d1[abort_done_queue] &&
        !abort_active[abort_done_queue] && !sent_d1[abort_done_queue] && !sent_d2[abort_done_queue]);

    c_abort_overlap : cover property (abort_valid && (active_d1 & ~abort_mask) != '0);

    // A hazard is taken free and released held
    a_haz_take :
    assert property (haz_take_valid |-> !haz_valid[haz_take_slot] ||
        (haz_release_valid && haz_release_slot == haz_take_slot));
    a_haz_release : assert property (haz_release_valid |-> haz_valid[haz_release_slot]);

    c_retire : cover property (retire_valid);
    c_cinv_stall : cover property (cinv_valid && !cinv_ready);
    c_flip_adm : cover property (tbl_flip_valid);

endmodule

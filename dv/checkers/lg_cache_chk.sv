`include "lg_defines.vh"

// Handshake and line-state rules of lg_cache, bound to the cache instance
module lg_cache_chk #(
    parameter FQ_W = `LG_ENTRY_W + `LG_TABLE_W + 1 + `LG_ROW_W + `LG_CHUNK_W + `LG_BEATS_W
) (
    input logic            clk,
    input logic            rst_n,
    input logic            rq_ready,
    input logic            fq_valid,
    input logic            fq_ready,
    input logic [FQ_W-1:0] fq_payload,
    input logic [   511:0] entry_orphan,
    input logic            lc_valid,
    input logic            lc_ready,
    input logic [  1050:0] lc_payload,
    input logic            cinv_ready,
    input logic            cinv_done,
    input logic            sweep_active,
    input logic            uinv_valid,
    input logic            uinv_ready,
    input logic [   511:0] line_valid,
    input logic [   511:0] line_pending,
    input logic            fill,
    input logic [     1:0] victim,
    input logic [     3:0] set_pending,
    input logic [     3:0] copy_busy,
    input logic            found,
    input logic            hit,
    input logic [     1:0] hit_way,
    input logic [     3:0] set_valid,
    input logic            miss,
    input logic            miss_ready,
    input logic            copy_push,
    input logic [     3:0] copy_count,
    input logic            lc_push,
    input logic            lc_room,
    input logic            vq_push,
    input logic            vq_pop,
    input logic [     5:0] vq_count
);

    localparam int COPY_DEPTH = 8;
    localparam int VQ_DEPTH = 32;

    // Outputs are quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |-> !fq_valid && !lc_valid && !rq_ready && !cinv_ready && !uinv_ready);

    // Handshakes hold their payload until taken. A request to lg_fetch may
    // instead leave as an orphan drop.
    a_fq_hold :
    assert property (@(posedge clk) disable iff (!rst_n) fq_valid && !fq_ready |=> (fq_valid && $stable(
        fq_payload
    )) || entry_orphan[$past(
        fq_payload[FQ_W-1-:`LG_ENTRY_W]
    )]);
    a_lc_hold :
    assert property (@(posedge clk) disable iff (!rst_n) lc_valid && !lc_ready |=> lc_valid && $stable(
        lc_payload
    ));
    a_uinv_ready :
    assert property (@(posedge clk) disable iff (!rst_n) uinv_ready |-> uinv_valid);
    a_cinv_done :
    assert property (@(posedge clk) disable iff (!rst_n) cinv_done |-> sweep_active);

    // A line is never valid and fill-pending at once
    a_valid_pending :
    assert property (@(posedge clk) disable iff (!rst_n) (line_valid & line_pending) == '0);

    // A victim is neither pending nor the way of a queued copy
    a_victim_free :
    assert property (@(posedge clk) disable iff (!rst_n) fill |-> !set_pending[victim] && !copy_busy[victim]);
    a_hit_line :
    assert property (@(posedge clk) disable iff (!rst_n) hit |-> set_valid[hit_way] && !set_pending[hit_way]);

    // A row found with the copy backlog full is fetched and never filled
    a_copy_backlog :
    assert property (@(posedge clk) disable iff (!rst_n) hit |-> (int'(copy_count) < `LG_CACHE_COPY_BACKLOG));
    a_found_fetched :
    assert property (@(posedge clk) disable iff (!rst_n) found && !hit |-> miss && !fill);

    // Credits keep every queue from overflowing
    a_miss_room :
    assert property (@(posedge clk) disable iff (!rst_n) miss |-> miss_ready);
    a_copy_room :
    assert property (@(posedge clk) disable iff (!rst_n) copy_push |-> (int'(copy_count) < COPY_DEPTH));
    a_lc_room :
    assert property (@(posedge clk) disable iff (!rst_n) lc_push |-> lc_room);
    a_vq_room :
    assert property (@(posedge clk) disable iff (!rst_n) vq_push && !vq_pop |-> (int'(vq_count) < VQ_DEPTH));

endmodule

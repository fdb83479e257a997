// Bound assertions for lg_queue
`include "lg_defines.vh"

module lg_queue_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [  `LG_NUM_QUEUES*`LG_QS_W-1:0] q_state,
    input logic [           `LG_NUM_QUEUES-1:0] q_frame_en,
    input logic                                 adm_valid,
    input logic                                 rel_valid,
    input logic                                 abort_req_valid,
    input logic [              `LG_QUEUE_W-1:0] abort_req_queue,
    input logic [    `LG_NUM_JOBS*`LG_JI_W-1:0] job_info,
    input logic [             `LG_NUM_JOBS-1:0] job_valid,
    input logic                                 bag_valid,
    input logic                                 bag_ready,
    input logic [                `LG_JOB_W-1:0] bag_job,
    input logic [                `LG_BAG_W-1:0] bag_num,
    input logic                                 bag_done_valid,
    input logic [                `LG_JOB_W-1:0] bag_done_job,
    input logic                                 cmp_valid,
    input logic                                 cmp_ready,
    input logic [              `LG_QUEUE_W-1:0] cmp_queue,
    input logic [               `LG_ADDR_W-1:0] cmp_addr,
    input logic [                 `LG_CR_W-1:0] cmp_data,
    input logic                                 ujob_valid,
    input logic                                 ujob_ready,
    input logic [                `LG_JOB_W-1:0] ujob_job,
    input logic                                 sq_req_valid,
    input logic                                 sq_req_ready,
    input logic [               `LG_ADDR_W-1:0] sq_req_addr,
    input logic [             `LG_SR_TAG_W-1:0] sq_req_tag,
    input logic                                 admit_busy,
    input logic                                 consume_valid,
    input logic [           `LG_NUM_QUEUES-1:0] desc_valid,
    input logic [           `LG_NUM_QUEUES-1:0] running
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    wire [`LG_JI_W-1:0] bag_info = job_info[bag_job*`LG_JI_W+:`LG_JI_W];
    wire [`LG_JI_W-1:0] ujob_info = job_info[ujob_job*`LG_JI_W+:`LG_JI_W];
    wire [`LG_QS_W-1:0] abort_state = q_state[abort_req_queue*`LG_QS_W+:`LG_QS_W];

    // Offers hold until taken
    // A bag of a queue whose abort is pending may be withdrawn
    a_bag_hold :
    assert property (bag_valid && !bag_ready && (q_state[bag_job[`LG_JOB_W-1:1]*`LG_QS_W+:`LG_QS_W] != `LG_QS_ABORTING)
                     |=> bag_valid && $stable(bag_job) && $stable(bag_num));
    a_cmp_hold :
    assert property (cmp_valid && !cmp_ready |=>
        cmp_valid && $stable(cmp_queue) && $stable(cmp_addr) && $stable(cmp_data));
    a_ujob_hold : assert property (ujob_valid && !ujob_ready |=> ujob_valid && $stable(ujob_job));
    a_sq_hold :
    assert property (sq_req_valid && !sq_req_ready |=>
        sq_req_valid && $stable(sq_req_addr) && $stable(sq_req_tag));

    // Offers name live jobs of the right kind
    a_bag_job : assert property (bag_valid |-> bag_info[`LG_JI_VALID] && bag_info[`LG_JI_OP] == `LG_OP_GATHER);
    a_bag_range : assert property (bag_valid |-> bag_num < bag_info[`LG_JI_BAGS+:`LG_BAG_W]);
    a_ujob_job : assert property (ujob_valid |-> ujob_info[`LG_JI_VALID] && ujob_info[`LG_JI_OP] == `LG_OP_UPDATE);
    a_done_job : assert property (bag_done_valid |-> job_valid[bag_done_job]);

    // Records and addresses
    a_cmp_align : assert property (cmp_valid |-> cmp_addr[4:0] == 5'd0);
    a_cmp_queue : assert property (cmp_valid |-> cmp_data[`LG_CR_QUEUE+:8] == {4'd0, cmp_queue});
    a_sq_align : assert property (sq_req_valid |-> sq_req_addr[6:0] == 7'd0);

    // Admission
    a_adm_pulse : assert property (adm_valid |=> !adm_valid);
    a_adm_busy : assert property (adm_valid |-> admit_busy);
    a_consume : assert property (consume_valid |-> !admit_busy && (desc_valid & running) != 0);

    // Abort requests come one cycle at a time for a queue that is aborting
    a_abort_pulse : assert property (abort_req_valid |=> !abort_req_valid || $changed(abort_req_queue));
    a_abort_state : assert property (abort_req_valid |-> abort_state == `LG_QS_ABORTING);

    // Framing follows the state
    genvar q;
    generate
        for (q = 0; q < `LG_NUM_QUEUES; q = q + 1) begin : g_frame
            wire [`LG_QS_W-1:0] state = q_state[q*`LG_QS_W+:`LG_QS_W];
            a_frame :
            assert property (q_frame_en[q] |->
                state == `LG_QS_RUNNING || state == `LG_QS_DRAINING || state == `LG_QS_ERROR);
        end
    endgenerate

    wire unused_bits = |{rel_valid};

endmodule

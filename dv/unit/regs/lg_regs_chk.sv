// Bound assertions for lg_regs
`include "lg_defines.vh"

module lg_regs_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     s_axil_awvalid,
    input logic                                     s_axil_awready,
    input logic                                     s_axil_wvalid,
    input logic                                     s_axil_wready,
    input logic                                     s_axil_bvalid,
    input logic                                     s_axil_bready,
    input logic [                              1:0] s_axil_bresp,
    input logic                                     s_axil_rvalid,
    input logic                                     s_axil_rready,
    input logic [              `LG_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [                              1:0] s_axil_rresp,
    input logic                                     irq,
    input logic [                    `LG_IRQ_W-1:0] irq_status_reg,
    input logic [                    `LG_IRQ_W-1:0] irq_enable_reg,
    input logic                                     q_cmd_valid,
    input logic                                     tbl_cmd_valid,
    input logic                                     tbl_cmd_done,
    input logic                                     cmd_pending_reg,
    input logic                                     adm_valid,
    input logic                                     adm_slot,
    input logic                                     adm_defined,
    input logic [                  `LG_TABLE_W-1:0] adm_table,
    input logic                                     rel_valid,
    input logic [                  `LG_TABLE_W-1:0] rel_table,
    input logic                                     rel_slot,
    input logic [2*`LG_NUM_TABLES*`LG_REFCNT_W-1:0] tbl_refcnt,
    input logic [             2*`LG_NUM_TABLES-1:0] tbl_defined
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    wire [`LG_TABLE_W:0]    adm_index = {adm_table, adm_slot};
    wire [`LG_TABLE_W:0]    rel_index = {rel_table, rel_slot};
    wire [`LG_REFCNT_W-1:0] rel_count = tbl_refcnt[rel_index*`LG_REFCNT_W+:`LG_REFCNT_W];
    wire [`LG_REFCNT_W-1:0] adm_count = tbl_refcnt[adm_index*`LG_REFCNT_W+:`LG_REFCNT_W];
    wire                    adm_take = adm_valid && adm_defined;

    // AXI4-Lite responses hold until taken
    a_b_hold :
    assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
    a_r_hold :
    assert property (s_axil_rvalid && !s_axil_rready |=>
        s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));
    a_resp_code : assert property (s_axil_bvalid |-> s_axil_bresp == 2'd0 || s_axil_bresp == 2'd2);

    // Commands to the peers
    a_qcmd_pulse : assert property (q_cmd_valid |=> !q_cmd_valid);
    a_tcmd_pending : assert property (tbl_cmd_valid |-> cmd_pending_reg);
    a_tdone_pending : assert property (tbl_cmd_done |-> cmd_pending_reg && !tbl_cmd_valid);

    // Reference counts neither wrap nor go below zero
    a_rel_nonzero :
    assert property (rel_valid && !(adm_take && adm_index == rel_index) |-> rel_count != 0);
    a_adm_no_wrap : assert property (adm_take |-> adm_count != {`LG_REFCNT_W{1'b1}});
    a_rel_defined : assert property (rel_valid |-> tbl_defined[rel_index]);

    // Interrupt follows the enabled status one cycle later
    a_irq : assert property (irq == $past(|(irq_status_reg & irq_enable_reg)));

    c_aw_w_same : cover property (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready);
    c_b_stall : cover property (s_axil_bvalid && !s_axil_bready);
    c_r_stall : cover property (s_axil_rvalid && !s_axil_rready);
    c_adm_rel_same : cover property (adm_take && rel_valid && adm_index == rel_index);

endmodule

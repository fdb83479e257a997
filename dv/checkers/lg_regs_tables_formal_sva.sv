`include "lg_defines.vh"

// Concurrent forms of the lg_regs_tables proof properties, against a model
// of every table's two slots
module lg_regs_tables_formal_sva (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     adm_valid,
    input logic [                  `LG_TABLE_W-1:0] adm_table,
    input logic                                     adm_slot,
    input logic                                     adm_defined,
    input logic [                     `LG_TD_W-1:0] adm_desc,
    input logic                                     rel_valid,
    input logic [                  `LG_TABLE_W-1:0] rel_table,
    input logic                                     rel_slot,
    input logic                                     wr_valid,
    input logic [                  `LG_TABLE_W-1:0] wr_table,
    input logic                                     wr_slot,
    input logic [                     `LG_TD_W-1:0] wr_desc,
    input logic                                     flip_valid,
    input logic [                  `LG_TABLE_W-1:0] flip_table,
    input logic [               `LG_NUM_TABLES-1:0] tbl_live,
    input logic [             2*`LG_NUM_TABLES-1:0] tbl_defined,
    input logic [2*`LG_NUM_TABLES*`LG_REFCNT_W-1:0] tbl_refcnt,
    input logic [   2*`LG_NUM_TABLES*`LG_GEN_W-1:0] tbl_gens
);

  localparam int Slots = 2 * `LG_NUM_TABLES;

  logic [`LG_NUM_TABLES-1:0] model_live;
  logic [Slots-1:0] model_defined;
  int model_count[Slots];
  logic [`LG_TD_W-1:0] model_desc[Slots];
  logic capture_valid;
  logic [`LG_TD_W-1:0] capture_desc;
  logic [`LG_TABLE_W:0] adm_index;
  logic adm_counts;

  assign adm_index  = {adm_table, model_live[adm_table]};
  assign adm_counts = adm_valid && model_defined[adm_index];

  always @(posedge clk) begin
    if (!rst_n) begin
      model_live <= '0;
      model_defined <= '0;
      for (int s = 0; s < Slots; s++) model_count[s] <= 0;
      capture_valid <= 1'b0;
    end else begin
      if (flip_valid) model_live[flip_table] <= !model_live[flip_table];
      if (wr_valid) begin
        model_defined[{wr_table, wr_slot}] <= 1'b1;
        model_desc[{wr_table, wr_slot}] <= wr_desc;
      end
      for (int s = 0; s < Slots; s++) begin
        model_count[s] <= model_count[s] + int'(adm_counts && int'(adm_index) == s)
                          - int'(rel_valid && int'({rel_table, rel_slot}) == s);
      end
      capture_valid <= adm_counts;
      capture_desc  <= model_desc[adm_index];
    end
  end

  // Promises of lg_queue and lg_reconf
  m_tables_release :
  assume property (@(posedge clk) disable iff (!rst_n) rel_valid |-> model_count[{rel_table, rel_slot}] != 0);

  m_tables_define :
  assume property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_slot != model_live[wr_table]);

  // Properties
  a_tables_admit_slot :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> adm_slot == model_live[adm_table]);

  a_tables_admit_defined :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> adm_defined == model_defined[adm_index]);

  a_tables_admit_desc :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> adm_desc == capture_desc);

  a_tables_live :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_live == model_live);

  a_tables_defined :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_defined == model_defined);

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    a_tables_refcnt :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(tbl_refcnt[s*`LG_REFCNT_W+:`LG_REFCNT_W]) == model_count[s]);

    a_tables_gen :
    assert property (@(posedge clk) disable iff (!rst_n)
        model_defined[s] |-> tbl_gens[s*`LG_GEN_W+:`LG_GEN_W] == model_desc[s][`LG_TD_GEN+:`LG_GEN_W]);
  end

endmodule

bind lg_regs_tables lg_regs_tables_formal_sva u_regs_tables_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .adm_valid  (adm_valid),
    .adm_table  (adm_table),
    .adm_slot   (adm_slot),
    .adm_defined(adm_defined),
    .adm_desc   (adm_desc),
    .rel_valid  (rel_valid),
    .rel_table  (rel_table),
    .rel_slot   (rel_slot),
    .wr_valid   (wr_valid),
    .wr_table   (wr_table),
    .wr_slot    (wr_slot),
    .wr_desc    (wr_desc),
    .flip_valid (flip_valid),
    .flip_table (flip_table),
    .tbl_live   (tbl_live),
    .tbl_defined(tbl_defined),
    .tbl_refcnt (tbl_refcnt),
    .tbl_gens   (tbl_gens)
);

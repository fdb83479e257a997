`include "lg_defines.vh"

// Formal harness for lg_regs_tables at full size. One table, chosen freely,
// is followed against a model of its two slots: reference counts, the live
// slot an admission captures, and the descriptor that follows it.
module lg_regs_tables_formal (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   adm_valid,
    input wire [`LG_TABLE_W-1:0] adm_table,
    input wire                   rel_valid,
    input wire [`LG_TABLE_W-1:0] rel_table,
    input wire                   rel_slot,
    input wire                   wr_valid,
    input wire [`LG_TABLE_W-1:0] wr_table,
    input wire                   wr_slot,
    input wire [   `LG_TD_W-1:0] wr_desc,
    input wire                   flip_valid,
    input wire [`LG_TABLE_W-1:0] flip_table
);

  localparam SLOTS = 2 * `LG_NUM_TABLES;

  wire                          adm_slot;
  wire                          adm_defined;
  wire [          `LG_TD_W-1:0] adm_desc;
  wire [    `LG_NUM_TABLES-1:0] tbl_live;
  wire [             SLOTS-1:0] tbl_defined;
  wire [SLOTS*`LG_REFCNT_W-1:0] tbl_refcnt;
  wire [   SLOTS*`LG_GEN_W-1:0] tbl_gens;

  lg_regs_tables u_dut (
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

  // Reset in the first cycle, free afterwards
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Followed table, fixed for the whole run
  reg [`LG_TABLE_W-1:0] target;

  always @(posedge clk) target <= target;

  // Model of the followed table
  reg                     model_live;
  reg  [             1:0] model_defined;
  reg  [`LG_REFCNT_W-1:0] model_count                                       [0:1];
  reg  [    `LG_TD_W-1:0] model_desc                                        [0:1];
  reg                     capture_valid;
  reg                     capture_slot;
  reg  [    `LG_TD_W-1:0] capture_desc;

  wire                    adm_hit = adm_valid && (adm_table == target);
  wire                    adm_counts = adm_hit && model_defined[model_live];
  wire                    rel_hit = rel_valid && (rel_table == target);
  wire                    wr_hit = wr_valid && (wr_table == target);
  wire                    flip_hit = flip_valid && (flip_table == target);

  // What lg_queue and lg_reconf promise. A release names a slot that an
  // admitted job captured, at most 32 jobs are admitted at once, and a DEFINE
  // writes the pending slot only.
  always @(*) begin
    if (reset_seen && rst_n) begin
      if (rel_hit) assume (model_count[rel_slot] != 0);
      if (adm_counts) assume (model_count[0] + model_count[1] < `LG_NUM_JOBS);
      if (wr_hit) assume (wr_slot != model_live);
    end
  end

  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_live    <= 1'b0;
      model_defined <= 2'b00;
      model_count[0] <= 0;
      model_count[1] <= 0;
      capture_valid <= 1'b0;
    end else begin
      if (flip_hit) model_live <= !model_live;
      if (wr_hit) begin
        model_defined[wr_slot] <= 1'b1;
        model_desc[wr_slot]    <= wr_desc;
      end
      for (s = 0; s < 2; s = s + 1) begin
        model_count[s] <= model_count[s] + (adm_counts && model_live == s) - (rel_hit && rel_slot == s);
      end
      capture_valid <= adm_counts;
      capture_slot  <= model_live;
      capture_desc  <= model_desc[model_live];
    end
  end

  // Descriptor store matches the model, so that induction closes
  wire [`LG_TABLE_W:0] index0 = {target, 1'b0};
  wire [`LG_TABLE_W:0] index1 = {target, 1'b1};

  always @(*) begin
    if (reset_seen) begin
      if (model_defined[0]) assert (u_dut.u_desc_ram.g_flops.mem_reg[index0] == model_desc[0]);
      if (model_defined[1]) assert (u_dut.u_desc_ram.g_flops.mem_reg[index1] == model_desc[1]);
      if (capture_valid) assert (u_dut.u_desc_ram.g_flops.rd_data_reg == capture_desc);
    end
  end

  // Properties
  always @(*) begin
    if (reset_seen) begin
      assert (tbl_refcnt[index0*`LG_REFCNT_W+:`LG_REFCNT_W] == model_count[0]);
      assert (tbl_refcnt[index1*`LG_REFCNT_W+:`LG_REFCNT_W] == model_count[1]);
      assert (tbl_live[target] == model_live);
      assert (tbl_defined[index0] == model_defined[0]);
      assert (tbl_defined[index1] == model_defined[1]);
      if (model_defined[0])
        assert (tbl_gens[index0*`LG_GEN_W+:`LG_GEN_W] == model_desc[0][`LG_TD_GEN+:`LG_GEN_W]);
      if (model_defined[1])
        assert (tbl_gens[index1*`LG_GEN_W+:`LG_GEN_W] == model_desc[1][`LG_TD_GEN+:`LG_GEN_W]);
      if (adm_hit) begin
        assert (adm_slot == model_live);
        assert (adm_defined == model_defined[model_live]);
      end
      if (capture_valid) assert (adm_desc == capture_desc);
    end
  end

  // An activation between two admissions moves the second one to the new slot
  reg last_adm_valid;
  reg last_adm_slot;

  always @(posedge clk) begin
    if (!rst_n) last_adm_valid <= 1'b0;
    else if (adm_counts) begin
      last_adm_valid <= 1'b1;
      last_adm_slot  <= model_live;
    end
  end

  always @(*) begin
    if (reset_seen && rst_n) begin
      cover (adm_counts && last_adm_valid && last_adm_slot != model_live && model_count[last_adm_slot] != 0);
      cover (adm_counts && rel_hit && rel_slot == model_live);
      cover (model_count[0] == 3 && model_count[1] == 2);
    end
  end

endmodule

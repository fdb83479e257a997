// Concurrent forms of the lg_wrr_arb proof properties
module lg_wrr_arb_formal_sva #(
    parameter int N        = 16,
    parameter int IDX_W    = 4,
    parameter int WEIGHT_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [         N-1:0] request,
    input logic [N*WEIGHT_W-1:0] weight,
    input logic                  advance,
    input logic [         N-1:0] grant,
    input logic [     IDX_W-1:0] grant_index,
    input logic                  grant_valid
);

  localparam int MaxWeight = (1 << WEIGHT_W) - 1;
  localparam int LostLimit = (N - 1) * MaxWeight;

  logic take;
  logic run_active;
  logic [IDX_W-1:0] run_index;
  int run_count;
  int run_budget;
  int grant_budget;
  logic same_holder;
  logic over_budget;

  assign take = advance && grant_valid;
  assign grant_budget = (weight[grant_index*WEIGHT_W+:WEIGHT_W] == 0) ? 1 : int'(weight[grant_index*WEIGHT_W+:WEIGHT_W]);
  assign same_holder = run_active && grant_index == run_index;
  assign over_budget = same_holder && run_count >= run_budget;

  // Runs of grants to one holder
  always @(posedge clk) begin
    if (!rst_n) begin
      run_active <= 1'b0;
      run_count  <= 0;
      run_budget <= 0;
    end else if (take) begin
      if (!same_holder || over_budget) begin
        run_active <= 1'b1;
        run_index  <= grant_index;
        run_count  <= 1;
        run_budget <= grant_budget;
      end else begin
        run_count <= run_count + 1;
      end
    end
  end

  a_wrr_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_wrr_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_wrr_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (request != '0));

  a_wrr_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  a_wrr_budget :
  assert property (@(posedge clk) disable iff (!rst_n) take && over_budget |-> (request & ~grant) == '0);

  for (genvar i = 0; i < N; i++) begin : g_wait
    int lost;

    always @(posedge clk) begin
      if (!rst_n || !request[i]) lost <= 0;
      else if (take) lost <= grant[i] ? 0 : lost + 1;
    end

    a_wrr_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) request[i] && take && lost == LostLimit |-> grant[i]);
  end

endmodule

bind lg_wrr_arb lg_wrr_arb_formal_sva #(
    .N       (N),
    .IDX_W   (IDX_W),
    .WEIGHT_W(WEIGHT_W)
) u_wrr_arb_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .weight     (weight),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);

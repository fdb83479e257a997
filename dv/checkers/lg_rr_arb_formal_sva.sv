// Concurrent forms of the lg_rr_arb proof properties
module lg_rr_arb_formal_sva #(
    parameter int N     = 4,
    parameter int IDX_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] request,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_index,
    input logic             grant_valid
);

  a_rr_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_rr_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_rr_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (request != '0));

  a_rr_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  // Advances lost by each requester while it kept asking
  for (genvar i = 0; i < N; i++) begin : g_wait
    int lost;

    always @(posedge clk) begin
      if (!rst_n || !request[i]) lost <= 0;
      else if (advance && grant_valid) lost <= grant[i] ? 0 : lost + 1;
    end

    a_rr_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) request[i] && advance && grant_valid && lost == N - 1 |-> grant[i]);
  end

endmodule

bind lg_rr_arb lg_rr_arb_formal_sva #(
    .N    (N),
    .IDX_W(IDX_W)
) u_rr_arb_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);

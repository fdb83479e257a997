// Formal harness for lg_rr_arb: grants go to requesters, one at a time, and
// a request that stays up is granted within N - 1 advances of others
module lg_rr_arb_formal #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] request,
    input wire         advance
);

  localparam WAIT_W = IDX_W + 1;

  wire [    N-1:0] grant;
  wire [IDX_W-1:0] grant_index;
  wire             grant_valid;

  lg_rr_arb #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Reset in the first cycle, free afterwards
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // Pointer range, so that induction closes
  always @(*) begin
    if (reset_seen) assert (u_dut.ptr_reg < N);
  end

  // Grant shape
  always @(*) begin
    if (reset_seen) begin
      assert ((grant & ~request) == 0);
      assert ((grant & (grant - 1'b1)) == 0);
      assert (grant_valid == (request != 0));
      assert ((grant != 0) == grant_valid);
      if (grant_valid) assert (grant[grant_index]);
    end
  end

  // Advances lost by each requester while it kept asking
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_wait
      reg [WAIT_W-1:0] lost_reg;

      always @(posedge clk) begin
        if (!rst_n || !request[i]) lost_reg <= 0;
        else if (advance && grant_valid) begin
          if (grant[i]) lost_reg <= 0;
          else lost_reg <= lost_reg + 1'b1;
        end
      end

      // Each lost advance moves the pointer at least one place closer
      wire [IDX_W:0] distance = (i >= u_dut.ptr_reg) ? i - u_dut.ptr_reg : i + N - u_dut.ptr_reg;

      always @(*) begin
        if (reset_seen) begin
          assert (lost_reg <= N - 1);
          assert (lost_reg + distance <= N - 1);
        end
      end

      always @(*) begin
        if (reset_seen && rst_n) cover (lost_reg == N - 1 && request[i] && advance && grant[i]);
      end
    end
  endgenerate

endmodule

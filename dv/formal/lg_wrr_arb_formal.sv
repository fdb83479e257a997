// Formal harness for lg_wrr_arb: grants go to requesters, a holder takes at
// most its weight in grants in a row while others wait, and a request that
// stays up is granted within (N - 1) times the largest weight advances
module lg_wrr_arb_formal #(
    parameter N        = 16,
    parameter IDX_W    = 4,
    parameter WEIGHT_W = 4
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [         N-1:0] request,
    input wire [N*WEIGHT_W-1:0] weight,
    input wire                  advance
);

  localparam MAX_WEIGHT = (1 << WEIGHT_W) - 1;
  localparam LOST_LIMIT = (N - 1) * MAX_WEIGHT;
  localparam LOST_W = 12;

  wire [    N-1:0] grant;
  wire [IDX_W-1:0] grant_index;
  wire             grant_valid;

  lg_wrr_arb #(
      .N       (N),
      .IDX_W   (IDX_W),
      .WEIGHT_W(WEIGHT_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .weight     (weight),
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

  wire take = advance && grant_valid;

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

  // Runs of grants to one holder, with the weight read when the run began
  wire [WEIGHT_W-1:0] grant_weight = weight[grant_index*WEIGHT_W+:WEIGHT_W];
  wire [WEIGHT_W-1:0] grant_budget = (grant_weight == 0) ? 1 : grant_weight;

  reg                 run_active;
  reg  [   IDX_W-1:0] run_index;
  reg  [WEIGHT_W-1:0] run_count;
  reg  [WEIGHT_W-1:0] run_budget;

  wire                same_holder = run_active && (grant_index == run_index);
  wire                over_budget = same_holder && (run_count >= run_budget);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_active <= 1'b0;
      run_index  <= 0;
      run_count  <= 0;
      run_budget <= 0;
    end else if (take) begin
      if (!same_holder || over_budget) begin
        run_active <= 1'b1;
        run_index  <= grant_index;
        run_count  <= 1;
        run_budget <= grant_budget;
      end else begin
        run_count <= run_count + 1'b1;
      end
    end
  end

  // A holder past its budget is granted again only when nobody else asks
  always @(*) begin
    if (reset_seen && take && over_budget) assert ((request & ~grant) == 0);
  end

  // Holder state matches the runs, so that induction closes
  wire [IDX_W:0] holder_next = (u_dut.holder_reg == N - 1) ? 0 : u_dut.holder_reg + 1'b1;

  always @(*) begin
    if (reset_seen) begin
      assert (u_dut.holding_reg == run_active);
      assert (u_dut.u_rr.ptr_reg < N);
      if (run_active) begin
        assert (u_dut.holder_reg == run_index);
        assert (run_count >= 1 && run_count <= run_budget);
        assert (run_budget >= 1);
        assert (u_dut.credit_reg == run_budget - run_count);
        assert (u_dut.u_rr.ptr_reg == holder_next);
      end else begin
        assert (u_dut.credit_reg == 0);
      end
    end
  end

  // Advances lost by each requester while it kept asking
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_wait
      reg [LOST_W-1:0] lost_reg;
      wire [ IDX_W:0] distance = (i >= u_dut.u_rr.ptr_reg) ? i - u_dut.u_rr.ptr_reg
                                                            : i + N - u_dut.u_rr.ptr_reg;
      wire [WEIGHT_W-1:0] other_credit = (run_active && run_index != i) ? u_dut.credit_reg : 0;

      always @(posedge clk) begin
        if (!rst_n || !request[i]) lost_reg <= 0;
        else if (take) begin
          if (grant[i]) lost_reg <= 0;
          else lost_reg <= lost_reg + 1'b1;
        end
      end

      // The holder's credit plus a full budget for every requester the
      // pointer must pass still bounds what is left to lose
      always @(*) begin
        if (reset_seen) begin
          assert (lost_reg <= LOST_LIMIT);
          assert (lost_reg + other_credit + MAX_WEIGHT * distance <= LOST_LIMIT);
        end
      end
    end
  endgenerate

  // Reachability
  always @(*) begin
    if (reset_seen && rst_n) begin
      cover (take && !same_holder && run_active && request[run_index] && run_count == run_budget);
      cover (take && same_holder && run_count == MAX_WEIGHT - 1);
      cover (g_wait[0].lost_reg == LOST_LIMIT && take && grant[0]);
    end
  end

endmodule

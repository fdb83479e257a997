// Cycles each resource has been held since an abort caught it. A resource is
// caught when catch is high, and let go when free is high, which wins. late
// is high from the Bound-th cycle held on.
module lg_abort_hold #(
    parameter int Count = 1,
    parameter int Bound = 1000
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Count-1:0] catch,
    input  logic [Count-1:0] free,
    output logic [Count-1:0] late
);

  localparam int AgeW = $clog2(Bound + 1) + 1;

  logic [Count-1:0] held;
  logic [ AgeW-1:0] age  [Count];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      for (int i = 0; i < Count; i++) age[i] <= '0;
    end else begin
      for (int i = 0; i < Count; i++) begin
        if (free[i]) begin
          held[i] <= 1'b0;
          age[i]  <= '0;
        end else if (held[i]) begin
          if (age[i] <= AgeW'(Bound)) age[i] <= age[i] + 1'b1;
        end else if (catch[i]) begin
          held[i] <= 1'b1;
          age[i]  <= '0;
        end
      end
    end
  end

  for (genvar i = 0; i < Count; i++) begin : g_late
    assign late[i] = held[i] && age[i] >= AgeW'(Bound);
  end

endmodule

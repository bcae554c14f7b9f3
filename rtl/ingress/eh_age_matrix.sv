// Age order of a set of requesters, as the upper triangle of an older-than matrix.
module eh_age_matrix #(
    parameter int unsigned NUM = 10
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [NUM-1:0]          enter,  // requester goes to the back of the order
    output logic [NUM-1:0][NUM-1:0] older   // older[i][j]: i is ahead of j
);

  // upper triangle only, i < j
  logic [NUM-1:0][NUM-1:0] upper_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upper_q <= '1;
    end else begin
      for (int i = 0; i < NUM; i++) begin
        for (int j = i + 1; j < NUM; j++) begin
          // requesters entering together keep index order
          upper_q[i][j] <= enter[j] || (!enter[i] && upper_q[i][j]);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM; i++) begin
      for (int j = 0; j < NUM; j++) begin
        if (i < j) begin
          older[i][j] = upper_q[i][j];
        end else if (i > j) begin
          older[i][j] = !upper_q[j][i];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

endmodule

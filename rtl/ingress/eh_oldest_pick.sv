// One-hot choice of the oldest active requester by an age matrix.
module eh_oldest_pick #(
    parameter int unsigned NUM = 10
) (
    input  logic [NUM-1:0]          request,
    input  logic [NUM-1:0][NUM-1:0] older,
    output logic [NUM-1:0]          grant
);

  always_comb begin
    for (int i = 0; i < NUM; i++) begin
      grant[i] = request[i];
      for (int j = 0; j < NUM; j++) begin
        if (j != i && request[j] && older[j][i]) begin
          grant[i] = 1'b0;
        end
      end
    end
  end

endmodule

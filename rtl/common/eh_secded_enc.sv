// Extended Hamming SECDED check bits.
module eh_secded_enc #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned ECC_W  = 8
) (
    input  logic [DATA_W-1:0] data,
    output logic [ ECC_W-1:0] ecc
);

  localparam int unsigned HAM_W = ECC_W - 1;
  localparam logic [63:0][7:0] POS = eh_secded_pkg::positions(DATA_W);

  always_comb begin
    ecc = '0;
    for (int k = 0; k < HAM_W; k++) begin
      for (int i = 0; i < DATA_W; i++) begin
        if (POS[i][k]) begin
          ecc[k] = ecc[k] ^ data[i];
        end
      end
    end
    ecc[HAM_W] = ^{data, ecc[HAM_W-1:0]};
  end

endmodule

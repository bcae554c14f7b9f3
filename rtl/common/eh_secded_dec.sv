// Extended Hamming SECDED check and single-bit correction.
module eh_secded_dec #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned ECC_W  = 8
) (
    input  logic [DATA_W-1:0] data,
    input  logic [ ECC_W-1:0] ecc,
    output logic [DATA_W-1:0] data_out,
    output logic              ce,        // single error, corrected in data_out
    output logic              ue         // double error
);

  localparam int unsigned HAM_W = ECC_W - 1;
  localparam logic [63:0][7:0] POS = eh_secded_pkg::positions(DATA_W);

  logic [HAM_W-1:0] syndrome;
  logic             parity;

  always_comb begin
    syndrome = ecc[HAM_W-1:0];
    for (int k = 0; k < HAM_W; k++) begin
      for (int i = 0; i < DATA_W; i++) begin
        if (POS[i][k]) begin
          syndrome[k] = syndrome[k] ^ data[i];
        end
      end
    end
    parity = ^{data, ecc};
  end

  // a single error with a zero syndrome hit the overall parity bit
  always_comb begin
    data_out = data;
    for (int i = 0; i < DATA_W; i++) begin
      if (parity && syndrome == POS[i][HAM_W-1:0]) begin
        data_out[i] = !data[i];
      end
    end
  end

  assign ce = parity;
  assign ue = !parity && (syndrome != '0);

endmodule

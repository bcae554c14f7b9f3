// SECDED check and correction of the eight ways of one filter row.
module eh_filter_decode
  import eh_pkg::*;
  import eh_filter_pkg::*;
(
    input  logic          [ROW_BITS-1:0] row,
    output filter_entry_t [NUM_WAYS-1:0] entry,
    output logic          [NUM_WAYS-1:0] ce,
    output logic          [NUM_WAYS-1:0] ue
);

  filter_word_t [NUM_WAYS-1:0] word;

  assign word = row;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    eh_secded_dec #(
        .DATA_W(FILTER_ENTRY_W),
        .ECC_W (FILTER_ECC_W)
    ) u_dec (
        .data    (word[w].entry),
        .ecc     (word[w].ecc),
        .data_out(entry[w]),
        .ce      (ce[w]),
        .ue      (ue[w])
    );
  end

endmodule

// Check bits and write mask of a filter row, with an injected flip in one way.
module eh_filter_row_enc
  import eh_pkg::*;
  import eh_filter_pkg::*;
(
    input filter_entry_t [NUM_WAYS-1:0] entry,
    input logic          [NUM_WAYS-1:0] way_write,
    input logic                         inject,
    input logic          [   WAY_W-1:0] inj_way,
    input logic     [FILTER_WORD_W-1:0] flip,

    output filter_word_t [NUM_WAYS-1:0]                    data,
    output logic         [NUM_WAYS-1:0][FILTER_WORD_W-1:0] mask
);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    logic [FILTER_ECC_W-1:0] ecc;

    eh_secded_enc #(
        .DATA_W(FILTER_ENTRY_W),
        .ECC_W (FILTER_ECC_W)
    ) u_enc (
        .data(entry[w]),
        .ecc (ecc)
    );

    assign data[w] = {SPARE_W'(0), ecc, entry[w]} ^ ((inject && inj_way == WAY_W'(w)) ? flip : '0);
    assign mask[w] = {FILTER_WORD_W{way_write[w]}};
  end

endmodule

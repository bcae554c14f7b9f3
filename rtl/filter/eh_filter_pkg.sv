// Storage formats of the snoop filter arrays.
package eh_filter_pkg;
  import eh_pkg::*;

  localparam int unsigned ROW_BITS = NUM_WAYS * FILTER_WORD_W;
  localparam int unsigned PLRU_BITS = PLRU_W + 1;
  localparam int unsigned SPARE_W = FILTER_WORD_W - FILTER_ENTRY_W - FILTER_ECC_W;

  // PLRU TREE
  // Node 0 is the root, nodes 1 and 2 split the two halves, nodes 3 to 6 pick a way of a pair. A node
  // that is set points at its upper subtree as the less recently used one.
  localparam int unsigned HALF_NODE = 1;
  localparam int unsigned PAIR_NODE = 3;

  typedef struct packed {
    logic [SPARE_W-1:0]      spare;
    logic [FILTER_ECC_W-1:0] ecc;
    filter_entry_t           entry;
  } filter_word_t;

  typedef struct packed {
    logic              parity;  // even over the tree
    logic [PLRU_W-1:0] tree;
  } plru_word_t;

  // written over a way found uncorrectable
  localparam filter_entry_t ERR_ENTRY = '{tag: '0, state: FST_ERR, presence: '1};

  // SECDED CHECK
  // The lookup splits the SECDED decoder across its F2 register. Syndrome and overall parity are taken
  // from the macro outputs in F1, and the correction is made in F2.
  localparam int unsigned SYNDROME_W = FILTER_ECC_W - 1;
  localparam logic [63:0][7:0] ENTRY_POS = eh_secded_pkg::positions(FILTER_ENTRY_W);

  typedef struct packed {
    logic                  parity;  // odd after a single error
    logic [SYNDROME_W-1:0] syndrome;
  } filter_check_t;

  function automatic filter_check_t check_of(input filter_entry_t entry,
                                             input logic [FILTER_ECC_W-1:0] ecc);
    filter_check_t check;
    check.syndrome = ecc[SYNDROME_W-1:0];
    for (int k = 0; k < SYNDROME_W; k++) begin
      for (int i = 0; i < FILTER_ENTRY_W; i++) begin
        if (ENTRY_POS[i][k]) begin
          check.syndrome[k] = check.syndrome[k] ^ entry[i];
        end
      end
    end
    check.parity = ^{entry, ecc};
    return check;
  endfunction

  // a single error with a zero syndrome hit the overall parity bit
  function automatic filter_entry_t corrected(input filter_entry_t entry, input filter_check_t check);
    logic [FILTER_ENTRY_W-1:0] bits;
    bits = entry;
    for (int i = 0; i < FILTER_ENTRY_W; i++) begin
      if (check.parity && (check.syndrome == ENTRY_POS[i][SYNDROME_W-1:0])) begin
        bits[i] = !bits[i];
      end
    end
    return bits;
  endfunction

endpackage

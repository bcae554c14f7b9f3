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

endpackage

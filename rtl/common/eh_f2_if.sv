// F2 lookup result and the decision table's answer, both in the same cycle.
interface eh_f2_if;
  import eh_pkg::*;

  // pipeline side
  logic                      valid;
  f2_lookup_t                lk;

  // decision side
  f2_outcome_e               outcome;
  logic                      wr_valid;  // write wr_entry into wr_way at F3
  logic          [WAY_W-1:0] wr_way;
  filter_entry_t             wr_entry;
  logic                      plru_valid;  // make plru_way the most recently used
  logic          [WAY_W-1:0] plru_way;

  modport filter(
      output valid,
      output lk,
      input outcome,
      input wr_valid,
      input wr_way,
      input wr_entry,
      input plru_valid,
      input plru_way
  );
  modport engine(
      input valid,
      input lk,
      output outcome,
      output wr_valid,
      output wr_way,
      output wr_entry,
      output plru_valid,
      output plru_way
  );
  modport monitor(
      input valid,
      input lk,
      input outcome,
      input wr_valid,
      input wr_way,
      input wr_entry,
      input plru_valid,
      input plru_way
  );
endinterface

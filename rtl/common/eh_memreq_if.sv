// Memory reads and writes of the protocol engine and their completions.
interface eh_memreq_if;
  import eh_pkg::*;

  // reads are never refused, the read queue holds one per tracker
  logic                   rd_valid;
  logic [      TRK_W-1:0] rd_trk;
  logic [LINE_ADDR_W-1:0] rd_line;

  // write data is read from the tracker's slot
  logic                   wr_valid;
  logic                   wr_ready;
  logic [      TRK_W-1:0] wr_trk;
  logic [LINE_ADDR_W-1:0] wr_line;
  logic                   wr_poison;  // every beat written poisoned
  logic [      BEATS-1:0] wr_poison_beats;  // these beats written poisoned
  logic                   wr_masked;  // only the slot's byte mask is written

  logic                   rd_done;  // all four beats are in the slot
  logic [      TRK_W-1:0] rd_done_trk;
  logic                   rd_done_poison;
  logic                   wr_done;  // write response received
  logic [      TRK_W-1:0] wr_done_trk;
  logic                   wr_done_err;

  modport engine(
      output rd_valid,
      output rd_trk,
      output rd_line,
      output wr_valid,
      input wr_ready,
      output wr_trk,
      output wr_line,
      output wr_poison,
      output wr_poison_beats,
      output wr_masked,
      input rd_done,
      input rd_done_trk,
      input rd_done_poison,
      input wr_done,
      input wr_done_trk,
      input wr_done_err
  );
  modport mem(
      input rd_valid,
      input rd_trk,
      input rd_line,
      input wr_valid,
      output wr_ready,
      input wr_trk,
      input wr_line,
      input wr_poison,
      input wr_poison_beats,
      input wr_masked,
      output rd_done,
      output rd_done_trk,
      output rd_done_poison,
      output wr_done,
      output wr_done_trk,
      output wr_done_err
  );
  modport monitor(
      input rd_valid,
      input rd_trk,
      input rd_line,
      input wr_valid,
      input wr_ready,
      input wr_trk,
      input wr_line,
      input wr_poison,
      input wr_poison_beats,
      input wr_masked,
      input rd_done,
      input rd_done_trk,
      input rd_done_poison,
      input wr_done,
      input wr_done_trk,
      input wr_done_err
  );
endinterface

// Released chain waiters and parked lookups going back into F0, ahead of new allocations when they can enter.
interface eh_reissue_if;
  import eh_pkg::*;

  logic                 valid;
  logic     [TRK_W-1:0] trk;
  trk_req_t             req;
  logic                 ready;

  modport tracker(output valid, output trk, output req, input ready);
  modport filter(input valid, input trk, input req, output ready);
  modport monitor(input valid, input trk, input req, input ready);
endinterface

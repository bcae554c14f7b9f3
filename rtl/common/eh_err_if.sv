// Error events reported to the error manager.
interface eh_err_if;
  import eh_pkg::*;

  logic             filt_ce;  // correctable filter error, corrected in place
  logic [SET_W-1:0] filt_ce_set;
  logic [WAY_W-1:0] filt_ce_way;
  logic             filt_ue;  // uncorrectable filter error, way written ERR
  logic [SET_W-1:0] filt_ue_set;
  logic [WAY_W-1:0] filt_ue_way;
  logic             plru_err;  // PLRU parity error, set's bits reset
  logic [SET_W-1:0] plru_err_set;
  logic             lb_ue;  // uncorrectable line buffer error, beat poisoned
  logic [TRK_W-1:0] lb_ue_trk;
  logic             mem_poison;  // poisoned beat or error response from memory
  logic [TRK_W-1:0] mem_poison_trk;

  modport filter(
      output filt_ce,
      output filt_ce_set,
      output filt_ce_way,
      output filt_ue,
      output filt_ue_set,
      output filt_ue_way,
      output plru_err,
      output plru_err_set
  );
  modport lbuf(output lb_ue, output lb_ue_trk);
  modport mem(output mem_poison, output mem_poison_trk);
  modport mgr(
      input filt_ce,
      input filt_ce_set,
      input filt_ce_way,
      input filt_ue,
      input filt_ue_set,
      input filt_ue_way,
      input plru_err,
      input plru_err_set,
      input lb_ue,
      input lb_ue_trk,
      input mem_poison,
      input mem_poison_trk
  );
endinterface

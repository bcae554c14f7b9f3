// Error events reported to the error manager.
interface eh_err_if;
  import eh_pkg::*;

  // lookups
  logic             filt_ce;  // correctable filter error, corrected in place
  logic [SET_W-1:0] filt_ce_set;
  logic [WAY_W-1:0] filt_ce_way;
  logic             filt_ue;  // uncorrectable filter error, way written ERR
  logic [SET_W-1:0] filt_ue_set;
  logic [WAY_W-1:0] filt_ue_way;
  logic             plru_err;  // PLRU parity error, set's bits reset
  logic [SET_W-1:0] plru_err_set;

  // scrub reads, counted in the same records as the lookups
  logic             scrub_ce;
  logic [SET_W-1:0] scrub_ce_set;
  logic [WAY_W-1:0] scrub_ce_way;
  logic             scrub_ue;
  logic [SET_W-1:0] scrub_ue_set;
  logic [WAY_W-1:0] scrub_ue_way;
  logic             scrub_plru_err;
  logic [SET_W-1:0] scrub_plru_err_set;

  // line buffer, one report a bank
  logic [LB_BANKS-1:0]            lb_ue;  // uncorrectable line buffer error, beat poisoned
  logic [LB_BANKS-1:0][TRK_W-1:0] lb_ue_trk;
  logic [LB_BANKS-1:0]            lb_ce;  // correctable line buffer error, corrected on the read
  logic [LB_BANKS-1:0][TRK_W-1:0] lb_ce_trk;

  // memory
  logic             mem_poison;  // poisoned beat or error response from memory
  logic [TRK_W-1:0] mem_poison_trk;

  // protocol engine
  logic                   lost;  // a line was written poisoned because its holder was fenced
  logic [LINE_ADDR_W-1:0] lost_line;
  logic                   broadcast;  // a broadcast recovery snoop went out

  // fence control
  logic                       fence;  // a cluster was fenced
  logic [CLUSTER_INDEX_W-1:0] fence_cluster;
  logic [  FENCE_CAUSE_W-1:0] fence_cause;  // 0 snoop answer, 1 tracker wait, 2 link credit, 3 register
  logic [    LINE_ADDR_W-1:0] fence_line;  // line of the overdue wait, 0 for a register fence

  modport filter(
      output filt_ce,
      output filt_ce_set,
      output filt_ce_way,
      output filt_ue,
      output filt_ue_set,
      output filt_ue_way,
      output plru_err,
      output plru_err_set,
      output scrub_ce,
      output scrub_ce_set,
      output scrub_ce_way,
      output scrub_ue,
      output scrub_ue_set,
      output scrub_ue_way,
      output scrub_plru_err,
      output scrub_plru_err_set
  );
  modport lbuf(output lb_ue, output lb_ue_trk, output lb_ce, output lb_ce_trk);
  modport mem(output mem_poison, output mem_poison_trk);
  modport engine(output lost, output lost_line, output broadcast);
  modport fencing(output fence, output fence_cluster, output fence_cause, output fence_line);
  modport mgr(
      input filt_ce,
      input filt_ce_set,
      input filt_ce_way,
      input filt_ue,
      input filt_ue_set,
      input filt_ue_way,
      input plru_err,
      input plru_err_set,
      input scrub_ce,
      input scrub_ce_set,
      input scrub_ce_way,
      input scrub_ue,
      input scrub_ue_set,
      input scrub_ue_way,
      input scrub_plru_err,
      input scrub_plru_err_set,
      input lb_ue,
      input lb_ue_trk,
      input lb_ce,
      input lb_ce_trk,
      input mem_poison,
      input mem_poison_trk,
      input lost,
      input lost_line,
      input broadcast,
      input fence,
      input fence_cluster,
      input fence_cause,
      input fence_line
  );
endinterface

// Agent timeouts, fencing of clusters and their re-admission.
interface eh_fence_if;
  import eh_pkg::*;

  // registers
  logic [TIMEOUT_W-1:0]    limit;         // agent timer limit in cycles
  logic [MAX_CLUSTERS-1:0] force_fence;   // pulse: fence these clusters now
  logic [MAX_CLUSTERS-1:0] readmit_req;   // pulse: arm these clusters, ignored before their sweep is done

  // other slice
  logic [MAX_CLUSTERS-1:0] peer_fenced;   // level, the other slice has fenced these clusters
  logic [MAX_CLUSTERS-1:0] peer_armed;    // level, armed in the other slice, all ones with one slice

  // shared agent timer tick, a quarter of the limit apart
  logic                    tick;

  // timeout detectors, pulses
  logic [MAX_CLUSTERS-1:0] snp_timeout;   // a snoop answer is overdue
  logic [TRK_W-1:0]        snp_timeout_trk;
  logic [MAX_CLUSTERS-1:0] trk_timeout;   // CompAck, WriteData or an atomic operand is overdue
  logic [TRK_W-1:0]        trk_timeout_trk;
  logic [MAX_CLUSTERS-1:0] link_timeout;  // a downstream message waited too long for a credit
  logic [TRK_W-1:0]        link_timeout_trk;
  logic [MAX_CLUSTERS-1:0] snp_credit_timeout;  // a queued snoop waited too long for an SNP credit
  logic [TRK_W-1:0]        snp_credit_timeout_trk;
  logic [MAX_CLUSTERS-1:0] resv_timeout;  // a reservation or PCrdGrant went unused

  // fence state
  logic [MAX_CLUSTERS-1:0] fenced;        // level, from the cycle after the timeout until re-admission
  logic [MAX_CLUSTERS-1:0] fence_now;     // pulse in the first cycle of fenced
  logic [MAX_CLUSTERS-1:0] armed;         // level, READMIT taken, fenced until armed in both slices
  logic [MAX_CLUSTERS-1:0] readmit;       // pulse: fenced falls, full link credits are returned again

  modport ctl(
      input limit,
      input force_fence,
      input readmit_req,
      input peer_fenced,
      input peer_armed,
      input snp_timeout,
      input snp_timeout_trk,
      input trk_timeout,
      input trk_timeout_trk,
      input link_timeout,
      input link_timeout_trk,
      input snp_credit_timeout,
      input snp_credit_timeout_trk,
      input resv_timeout,
      output tick,
      output fenced,
      output fence_now,
      output armed,
      output readmit
  );
  modport regs(output limit, output force_fence, output readmit_req, input fenced, input armed);
  modport snoop(
      input limit,
      input tick,
      output snp_timeout,
      output snp_timeout_trk,
      output snp_credit_timeout,
      output snp_credit_timeout_trk,
      input fenced,
      input fence_now
  );
  modport engine(input limit, output trk_timeout, output trk_timeout_trk, input fenced, input fence_now);
  modport router(
      input limit,
      input tick,
      output link_timeout,
      output link_timeout_trk,
      input fenced,
      input fence_now,
      input readmit
  );
  modport unit(input tick, output resv_timeout, input fenced, input fence_now, input readmit);
  modport monitor(
      input limit,
      input force_fence,
      input readmit_req,
      input peer_fenced,
      input peer_armed,
      input snp_timeout,
      input snp_timeout_trk,
      input trk_timeout,
      input trk_timeout_trk,
      input link_timeout,
      input link_timeout_trk,
      input snp_credit_timeout,
      input snp_credit_timeout_trk,
      input resv_timeout,
      input tick,
      input fenced,
      input fence_now,
      input armed,
      input readmit
  );
endinterface

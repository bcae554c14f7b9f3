// Allocation of a tracker and entry into filter stage F0, in the same cycle.
interface eh_alloc_if;
  import eh_pkg::*;

  logic valid;  // ingress offers its oldest eligible head
  trk_req_t req;
  logic f0_ready;  // F0 takes it this cycle: no re-issue that can enter, set interlock and bank free
  logic [TRK_W-1:0] trk;  // tracker the head gets, valid while agent_slots is not zero
  logic [TRK_W:0] agent_slots;  // trackers agents may still take, registered
  logic init_done;  // filter initialization over, nothing is accepted before

  // allocation happens exactly when both are high
  logic fire;
  assign fire = valid && f0_ready;

  modport ingress(
      output valid,
      output req,
      input f0_ready,
      input trk,
      input agent_slots,
      input init_done,
      input fire
  );
  modport tracker(
      input valid,
      input req,
      input f0_ready,
      output trk,
      output agent_slots,
      input fire
  );
  modport filter(input valid, input req, output f0_ready, input trk, output init_done, input fire);
  modport init(input init_done);
  modport monitor(
      input valid,
      input req,
      input f0_ready,
      input trk,
      input agent_slots,
      input init_done,
      input fire
  );
endinterface

// Snoop issue from the protocol engine and the per-tracker answer state of the snoop unit.
// A snoop is taken when valid is high and every target has room.
interface eh_snp_if;
  import eh_pkg::*;

  logic valid;
  logic [MAX_CLUSTERS-1:0] room;  // that cluster's snoop queue takes one more snoop
  logic [TRK_W-1:0] trk;
  snp_op_e opcode;
  logic [MAX_CLUSTERS-1:0] targets;  // multicast set, never empty
  logic [LINE_ADDR_W-1:0] line;
  logic [AGENT_W-1:0] req_agent;
  logic [TXN_W-1:0] req_txn;

  logic [NUM_TRK-1:0] pending;  // a snoop of this tracker is queued, in flight or unanswered
  logic [NUM_TRK-1:0] proxy;  // pulse: its snoop to a fenced cluster was answered on its behalf, held 0

  modport engine(
      output valid,
      input room,
      output trk,
      output opcode,
      output targets,
      output line,
      output req_agent,
      output req_txn,
      input pending,
      input proxy
  );
  modport snoop(
      input valid,
      output room,
      input trk,
      input opcode,
      input targets,
      input line,
      input req_agent,
      input req_txn,
      output pending,
      output proxy
  );
  modport monitor(
      input valid,
      input room,
      input trk,
      input opcode,
      input targets,
      input line,
      input req_agent,
      input req_txn,
      input pending,
      input proxy
  );
endinterface

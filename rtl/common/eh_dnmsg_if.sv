// Downstream message descriptors to the router, queued per destination cluster and sent in order.
// A message is taken when valid is high and room[cluster] is high.
interface eh_dnmsg_if;
  import eh_pkg::*;

  logic                       valid;
  logic    [MAX_CLUSTERS-1:0] room;  // that cluster's queue takes a message this cycle
  logic    [             2:0] cluster;
  dn_msg_t                    msg;

  logic    [     NUM_TRK-1:0] sent;  // last flit of a message of that tracker went onto its link

  modport source(output valid, input room, output cluster, output msg, input sent);
  modport router(input valid, output room, input cluster, input msg, output sent);
  modport monitor(input valid, input room, input cluster, input msg, input sent);
endinterface

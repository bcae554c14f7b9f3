// Cluster model: an L2 with MESI-like states that drives one cluster link of the home node.
package eh_tb_cluster_pkg;
  import eh_pkg::*;
  import eh_tb_pkg::*;

  import "DPI-C" function void eh_ref_hang(input int cluster);
  import "DPI-C" function void eh_ref_readmit(input int cluster);
  import "DPI-C" function void eh_ref_err_set(input int set);
  import "DPI-C" function void eh_ref_err_clear();

  // HANG POINTS
  typedef enum int {
    HANG_NONE,
    HANG_NOW,         // at once: nothing more is sent and no credit is returned
    HANG_SNOOP,       // at the next snoop answer due
    HANG_COMP_ACK,    // instead of a CompAck
    HANG_WRITE_DATA,  // at the DBIDResp of a WriteBack
    HANG_OPERAND,     // at the DBIDResp of an Atomic
    HANG_FORWARD,     // after hang_beats beats of a FwdData
    HANG_FORWARD_RESP // after the SnpResp of a forward, sent first, and hang_beats beats of its FwdData
  } hang_point_e;

  // OWN REQUEST
  class eh_tb_cl_req;
    req_op_e            op;
    line_t              line;
    int                 txn;
    bit                 allow_retry       = 1;
    bit                 retried;
    int                 beats;
    line_data_t         data;
    logic         [3:0] poison;
    cache_state_e       granted;
    int                 ack_count;
    bit                 have_data;
    bit                 have_comp;
    int                 inv_acks;
    int                 htid;
    bit                 done;
    int unsigned        start_cycle;
    int unsigned        sent_cycle;
    int unsigned        retry_cycle;
    int unsigned        resend_cycle;
    int unsigned        done_cycle;
    bit                 sent_with_credit;
  endclass

  // OWN FAR ATOMIC
  class eh_tb_cl_atomic extends eh_tb_cl_req;
    eh_tb_atomic       atomic;
    int unsigned       offset;  // byte in the line
    atomic_op_e        atomic_op;
    bit                wide;  // 64 bit
    logic [DATA_W-1:0] operand;  // the operand beat as sent
    bit                answered;
    bit                err;
    bit                poisoned;
    logic [DATA_W-1:0] returned;
    logic [63:0]       old_value;
    bit                old_poison;
    int unsigned       latency;  // operand at the home to AtomicData at the cluster
  endclass

  // RSP DOWN MESSAGE WAITING IN ITS BUFFER
  // A REQ flit sent on purpose while the cluster holds no REQ credit. It goes at the first cycle from due
  // on in which the cluster holds none, and is dropped unsent once that cycle passes due + window.
  class eh_tb_cl_unpaid;
    req_op_e     op;
    line_t       line;
    int          txn;
    int unsigned due;
    int unsigned window;
    int unsigned sent_cycle;  // 0 while not sent
    bit          skipped;
  endclass

  class eh_tb_rspd_held;
    rsp_dn_op_e   op;
    int           txn;
    int           htid;
    int           ack_count;
    cache_state_e state;
    int unsigned  due;
  endclass

  // RECEIVED SNOOP
  class eh_tb_cl_snoop;
    snp_op_e     op;
    int          htid;
    line_t       line;
    int unsigned arrival;
    bit          own_open;  // the cluster had its own request of the line outstanding
  endclass

  // UPSTREAM MESSAGES
  typedef class eh_tb_up_rsp;

  class eh_tb_up_data;
    dat_up_op_e         op;
    int                 htid;
    line_t              line;
    cache_state_e       state = CST_I;  // used on FwdData, driven known on every message
    bit                 dirty;
    bit                 shared;
    bit                 still_valid;
    line_data_t         data;
    logic         [3:0] poison;
    int                 next_beat;
    int                 beats = BEATS;  // one for AtomicData
    eh_tb_up_rsp        then_rsp;  // sent once the last beat is out
    eh_tb_cl_req        finishes;  // WriteBack that completes with the last beat
    bit                 from_owner;  // answer of a unique copy
  endclass

  class eh_tb_up_rsp;
    rsp_up_op_e   op;
    int           htid;
    bit           held;
    bit           dirty;
    bit           fwd;
    bit           shared;
    line_t        line;
    int           txn = -1;  // CompAck: the request it ends
    int unsigned  due;  // not sent before this cycle
    eh_tb_up_data then_data;  // queued once this response is out
    bit           from_owner;  // answer of a unique copy
  endclass

  class eh_tb_cluster;
    int id;
    virtual eh_tb_link_if vif;

    // KNOBS
    int unsigned max_outstanding = 4;
    bit evict_shared = 1;  // Evict a dropped SC line, else drop it silently
    int unsigned credit_delay = 0;  // most cycles a SNP, RSP down or DAT down credit is held back
    int unsigned snoop_delay = 0;  // most cycles a snoop waits before it is answered
    int unsigned forward_order = 0;  // 0 random, 1 data first, 2 response first
    bit interleave = 1;  // interleave upstream data messages
    int unsigned snp_buffers = 8;
    int unsigned rspd_buffers = 8;
    int unsigned datd_buffers = 8;
    int unsigned capacity = 64;  // lines held before the random traffic evicts
    int unsigned ack_delay = 0;  // cycles a CompAck is held back
    int unsigned snoop_wait = 0;  // cycles a snoop waits after its arrival
    int unsigned fwd_resp_delay = 0;  // SnpResp held back after the last FwdData beat
    int unsigned resend_hold = 0;  // cycles a granted credit waits before the re-send
    bit hold_rspd_credits = 0;  // RSP down credits are not returned
    bit hold_datd_credits = 0;  // DAT down credits are not returned
    int unsigned rspd_delay = 0;  // cycles an RSP down message waits in its buffer before it is seen
    bit log_snoops = 0;

    // HANG
    hang_point_e hang_at = HANG_NONE;
    bit hang_any_line = 1;
    line_t hang_line;
    int unsigned hang_beats = 0;  // HANG_FORWARD and HANG_FORWARD_RESP: beats sent before the stop
    bit hung;
    bit hang_next;  // HANG_FORWARD_RESP: stop at the next cycle
    int unsigned hang_cycle;
    int unsigned last_down_cycle;  // last flit the home sent on this link
    int unsigned down_after_hang;  // flits the home sent after the hang
    int unsigned fence_seen;  // cycle the test saw the fence in FENCE_STATUS
    bit awaiting_home;  // re-admitted, no credit from the home yet
    bit lost_lines[line_t];  // unique copies lost with the hang, all beats
    bit maybe_lost[line_t];  // may or may not have become lost, depending on the home's order
    logic [3:0] lost_beats[line_t];  // copies cut in mid-message: beats never sent

    // LINE STORAGE
    cache_state_e state[line_t];
    line_data_t data[line_t];
    logic [3:0] poison[line_t];
    bit leaving[line_t];  // eviction buffer: WriteBack or Evict not complete

    // OWN REQUESTS
    eh_tb_cl_req by_txn[int];
    eh_tb_cl_req by_line[line_t];
    eh_tb_cl_req send_queue[$];
    eh_tb_cl_req retry_queue[$];
    eh_tb_cl_unpaid unpaid_queue[$];
    bit unpaid_txn[int];  // txn IDs of uncredited flits, kept out of use until released
    int protocol_credits;  // all slices
    int retries_open;
    int retries_of[NUM_SLICES];  // RetryAcks not yet answered, by the slice of the request
    int unsigned store_count;
    int unsigned snoop_count[int];  // by snoop opcode
    int unsigned completed;
    int unsigned stale_writebacks;  // WriteData sent with still_valid low
    int unsigned grant_cycles[$];  // arrival of each unused protocol credit
    int grant_slices[$];  // slice of each of those credits
    int unsigned new_while_reserved;  // allow_retry 1 sends while a credit was unused
    int unsigned retried_while_reserved;
    int unsigned resent_count;
    int unsigned longest_retry_wait;  // last RetryAck to completion
    int unsigned answer_sent[line_t];  // cycle the last snoop answer of a line reached the home
    eh_tb_cl_snoop snoop_log[$];
    int unsigned operand_cycle[int];  // by htid: cycle the operand flit reached the home

    // LINK STATE
    int req_credits;
    int rspu_credits;
    int datu_credits;
    int snp_home_credits;
    int rspd_home_credits;
    int datd_home_credits;
    eh_tb_rspd_held rspd_held[$];
    int unsigned snp_due[$];
    int unsigned rspd_due[$];
    int unsigned datd_due[$];
    eh_tb_cl_snoop snoops[$];
    int unsigned snoop_ready_cycle;
    eh_tb_up_rsp rsp_queue[$];
    eh_tb_up_data data_queue[$];
    bit datd_open;  // a DAT down message is part way through
    int datd_txn;
    int datd_next_beat;

    function new(int cluster_id, virtual eh_tb_link_if link);
      id  = cluster_id;
      vif = link;
    endfunction

    function string name();
      return $sformatf("cluster %0d", id);
    endfunction

    // RESET
    function void reset();
      state.delete();
      data.delete();
      poison.delete();
      leaving.delete();
      by_txn.delete();
      by_line.delete();
      send_queue.delete();
      retry_queue.delete();
      unpaid_queue.delete();
      snoops.delete();
      rspd_held.delete();
      rsp_queue.delete();
      data_queue.delete();
      snp_due.delete();
      rspd_due.delete();
      datd_due.delete();
      protocol_credits = 0;
      retries_open     = 0;
      retries_of       = '{default: 0};
      grant_cycles.delete();
      grant_slices.delete();
      req_credits       = 0;
      rspu_credits      = 0;
      datu_credits      = 0;
      snp_home_credits  = 0;
      rspd_home_credits = 0;
      datd_home_credits = 0;
      datd_open         = 0;
      for (int i = 0; i < snp_buffers; i++) snp_due.push_back(0);
      for (int i = 0; i < rspd_buffers; i++) rspd_due.push_back(0);
      for (int i = 0; i < datd_buffers; i++) datd_due.push_back(0);
      drive_idle();
    endfunction

    function void drive_idle();
      vif.req_valid   <= 1'b0;
      vif.rspu_valid  <= 1'b0;
      vif.datu_valid  <= 1'b0;
      vif.snp_credit  <= 1'b0;
      vif.rspd_credit <= 1'b0;
      vif.datd_credit <= 1'b0;
    endfunction

    // QUERIES
    function cache_state_e state_of(line_t line);
      if (state.exists(line)) return state[line];
      return CST_I;
    endfunction

    // A held CompAck keeps its line busy, because the home still counts the request open.
    function bit busy(line_t line);
      if (by_line.exists(line) || leaving.exists(line)) return 1;
      foreach (rsp_queue[i])
      if (rsp_queue[i].op == RSPU_COMP_ACK && rsp_queue[i].line == line) return 1;
      return 0;
    endfunction

    // A transaction stays outstanding until its CompAck has left, so its txn_id is not reused before.
    function bit acking(int txn);
      foreach (rsp_queue[i])
      if (rsp_queue[i].op == RSPU_COMP_ACK && rsp_queue[i].txn == txn) return 1;
      return 0;
    endfunction

    function int outstanding();
      return by_txn.num();
    endfunction

    function bit idle();
      return by_txn.num() == 0 && snoops.size() == 0 && rsp_queue.size() == 0 &&
             data_queue.size() == 0 && retry_queue.size() == 0 && send_queue.size() == 0 &&
             unpaid_queue.size() == 0;
    endfunction

    function int held_lines();
      return state.num();
    endfunction

    // LOCAL ACCESSES
    function bit load(line_t line);
      if (state_of(line) == CST_I) begin
        fail($sformatf("%s: load of line 0x%07h that is not held", name(), line));
        return 0;
      end
      return golden.check_line(line, data[line], poison[line], $sformatf("%s load", name()));
    endfunction

    function void store(line_t line, int beat);
      logic [DATA_W-1:0] value;
      if (!(state_of(line) inside {CST_UC, CST_UD}) || leaving.exists(line)) begin
        fail($sformatf("%s: store to line 0x%07h in state %s", name(), line, state_of(line).name()
             ));
        return;
      end
      store_count++;
      value = make_value(8'hC0 + 8'(id), store_count, line, beat);
      data[line][beat*DATA_W+:DATA_W] = value;
      poison[line][beat] = 1'b0;
      state[line] = CST_UD;
      golden.store_beat(line, beat, value);
    endfunction

    function void drop_line(line_t line);
      state.delete(line);
      data.delete(line);
      poison.delete(line);
    endfunction

    // Returns 0 when the line cannot take a new request now.
    function bit can_start(req_op_e op, line_t line);
      if (busy(line) || by_txn.num() >= 32) return 0;
      case (op)
        REQ_WRITE_BACK: return state_of(line) == CST_UD;
        REQ_EVICT:      return state_of(line) inside {CST_UC, CST_SC};
        default:        return 1;
      endcase
    endfunction

    function eh_tb_cl_req start(req_op_e op, line_t line);
      eh_tb_cl_req request;
      if (!can_start(op, line)) begin
        fail($sformatf(
             "%s: %s on line 0x%07h cannot start (state %s, busy %0d)",
             name(),
             op.name(),
             line,
             state_of(
                 line
             ).name(),
             busy(
                 line
             )
             ));
        return null;
      end
      request = new();
      request.op = op;
      request.line = line;
      request.start_cycle = cycle;
      for (int txn = 0; txn < 32; txn++)
      if (!by_txn.exists(txn) && !acking(txn) && !unpaid_txn.exists(txn)) begin
        request.txn = txn;
        break;
      end
      by_txn[request.txn] = request;
      by_line[line] = request;
      if (op inside {REQ_WRITE_BACK, REQ_EVICT}) leaving[line] = 1;
      send_queue.push_back(request);
      return request;
    endfunction

    // UNCREDITED FLITS
    function eh_tb_cl_unpaid send_unpaid(req_op_e op, line_t line, int unsigned due, int unsigned window);
      eh_tb_cl_unpaid flit = new();
      flit.op     = op;
      flit.line   = line;
      flit.due    = due;
      flit.window = window;
      flit.txn    = -1;
      for (int txn = 31; txn >= 0; txn--)
      if (!by_txn.exists(txn) && !acking(txn) && !unpaid_txn.exists(txn)) begin
        flit.txn = txn;
        break;
      end
      if (flit.txn < 0) begin
        fail($sformatf("%s: no free txn ID for an uncredited flit", name()));
        return flit;
      end
      unpaid_txn[flit.txn] = 1;
      unpaid_queue.push_back(flit);
      return flit;
    endfunction

    function void release_unpaid();
      unpaid_txn.delete();
    endfunction

    function void finish(eh_tb_cl_req request);
      request.done = 1;
      request.done_cycle = cycle;
      if (request.resend_cycle != 0) begin
        resent_count++;
        if (cycle - request.retry_cycle > longest_retry_wait)
          longest_retry_wait = cycle - request.retry_cycle;
      end
      by_txn.delete(request.txn);
      by_line.delete(request.line);
      completed++;
    endfunction

    // DOWNSTREAM RESPONSES
    function eh_tb_cl_req own(int txn, string what);
      if (!by_txn.exists(txn)) begin
        fail($sformatf("%s: %s for txn %0d that is not outstanding", name(), what, txn));
        return null;
      end
      return by_txn[txn];
    endfunction

    function void on_rspd(rsp_dn_op_e op, int txn, int htid, int ack_count, cache_state_e st);
      eh_tb_cl_req request;
      case (op)
        RSPD_PCRD_GRANT: begin
          int slice = slice_of_htid(htid);
          if (slice >= NUM_SLICES || retries_of[slice] == 0) begin
            fail($sformatf("%s: PCrdGrant of slice %0d without an open RetryAck of that slice", name(), slice));
          end else begin
            retries_of[slice]--;
            retries_open--;
            protocol_credits++;
            grant_cycles.push_back(cycle);
            grant_slices.push_back(slice);
          end
          credit_grants++;
        end

        RSPD_RETRY_ACK: begin
          request = own(txn, "RetryAck");
          if (request == null) return;
          if (!request.allow_retry || request.retried)
            fail($sformatf("%s: RetryAck for txn %0d sent without allow_retry", name(), txn));
          if (slice_of_htid(htid) != slice_of_line(request.line))
            fail($sformatf("%s: RetryAck from slice %0d for txn %0d of slice %0d", name(),
                           slice_of_htid(htid), txn, slice_of_line(request.line)));
          request.retried = 1;
          request.retry_cycle = cycle;
          retries_of[slice_of_line(request.line)]++;
          last_retry_cycle = cycle;
          if (request.sent_with_credit) retried_while_reserved++;
          retries_open++;
          retries++;
          retry_queue.push_back(request);
        end

        RSPD_COMP: begin
          request = own(txn, "Comp");
          if (request == null) return;
          if (request.op == REQ_EVICT) begin
            if (st != CST_I) fail($sformatf("%s: Comp for Evict with state %s", name(), st.name()));
            leaving.delete(request.line);
            drop_line(request.line);
            finish(request);
          end else if (request.op == REQ_CLEAN_UNIQUE) begin
            if (request.have_comp || request.have_data)
              fail($sformatf("%s: second completion for CleanUnique txn %0d", name(), txn));
            if (st != CST_UC)
              fail($sformatf("%s: Comp for CleanUnique with state %s", name(), st.name()));
            if (state_of(request.line) != CST_SC)
              fail($sformatf(
                   "%s: Comp without data for CleanUnique of line 0x%07h, which is held %s",
                   name(),
                   request.line,
                   state_of(
                       request.line
                   ).name()
                   ));
            request.have_comp = 1;
            request.ack_count = ack_count;
            request.htid = htid;
            try_complete(request);
          end else begin
            fail($sformatf("%s: Comp for %s txn %0d", name(), request.op.name(), txn));
          end
        end

        RSPD_DBID_RESP: begin
          request = own(txn, "DBIDResp");
          if (request == null) return;
          if (hang_on_dbid(request)) return;
          if (request.op == REQ_ATOMIC) begin
            send_operand(request, htid);
            return;
          end
          if (request.op != REQ_WRITE_BACK) begin
            fail($sformatf("%s: DBIDResp for %s txn %0d", name(), request.op.name(), txn));
            return;
          end
          send_write_data(request, htid);
        end

        RSPD_INV_ACK: begin
          request = own(txn, "InvAck");
          if (request == null) return;
          if (!(request.op inside {REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE}))
            fail($sformatf("%s: InvAck for %s txn %0d", name(), request.op.name(), txn));
          request.inv_acks++;
          try_complete(request);
        end

        default: fail($sformatf("%s: RSP down opcode %0d", name(), op));
      endcase
    endfunction

    function void send_write_data(eh_tb_cl_req request, int htid);
      eh_tb_up_data message = new();
      message.op          = DATU_WRITE_DATA;
      message.htid        = htid;
      message.line        = request.line;
      message.still_valid = state_of(request.line) == CST_UD;
      message.data        = data.exists(request.line) ? data[request.line] : '0;
      message.poison      = poison.exists(request.line) ? poison[request.line] : '0;
      message.finishes    = request;
      if (!message.still_valid) stale_writebacks++;
      data_queue.push_back(message);
      leaving.delete(request.line);
      drop_line(request.line);
    endfunction

    function void on_datd(dat_dn_op_e op, int txn, int htid, int beat, cache_state_e st,
                          int ack_count, bit err, bit poisoned, logic [DATA_W-1:0] value);
      eh_tb_cl_req request;
      if (op == DATD_ATOMIC_DATA) begin
        on_atomic_data(txn, htid, beat, err, poisoned, value);
        return;
      end
      if (datd_open && (txn != datd_txn || beat != datd_next_beat))
        fail($sformatf(
             "%s: DAT down beat %0d of txn %0d inside the message of txn %0d",
             name(),
             beat,
             txn,
             datd_txn
             ));
      else if (!datd_open && beat != 0)
        fail($sformatf("%s: DAT down message of txn %0d starts with beat %0d", name(), txn, beat));
      datd_open      = beat != BEATS - 1;
      datd_txn       = txn;
      datd_next_beat = beat + 1;

      if (op != DATD_COMP_DATA) begin
        fail($sformatf("%s: DAT down opcode %0d for txn %0d", name(), op, txn));
        return;
      end
      request = own(txn, "CompData");
      if (request == null) return;
      if (!(request.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE}) || request.have_comp) begin
        fail($sformatf("%s: CompData for %s txn %0d", name(), request.op.name(), txn));
        return;
      end
      if (request.retried)
        fail($sformatf("%s: CompData for txn %0d that waits for a retry", name(), txn));
      if (beat == 0) begin
        request.granted   = st;
        request.ack_count = ack_count;
        request.htid      = htid;
      end else if (st != request.granted || ack_count != request.ack_count || htid != request.htid) begin
        fail($sformatf(
             "%s: CompData beat %0d of txn %0d differs in state, ack count or htid",
             name(),
             beat,
             txn
             ));
      end
      if (err) fail($sformatf("%s: CompData with err for txn %0d", name(), txn));
      request.data[beat*DATA_W+:DATA_W] = value;
      request.poison[beat] = poisoned;
      request.beats++;
      if (request.beats < BEATS) return;

      request.have_data = 1;
      if (request.op == REQ_READ_SHARED && (st != CST_SC || ack_count != 0))
        fail($sformatf(
             "%s: ReadShared txn %0d granted %s with ack count %0d",
             name(),
             txn,
             st.name(),
             ack_count
             ));
      if (request.op != REQ_READ_SHARED && !(st inside {CST_UC, CST_UD}))
        fail($sformatf("%s: %s txn %0d granted %s", name(), request.op.name(), txn, st.name()));
      void'(golden.check_line(
          request.line, request.data, request.poison, $sformatf("%s CompData txn %0d", name(), txn)
      ));
      try_complete(request);
    endfunction

    function void try_complete(eh_tb_cl_req request);
      eh_tb_up_rsp ack;
      if (!(request.have_data || request.have_comp)) return;
      if (request.inv_acks > request.ack_count) begin
        fail($sformatf(
             "%s: %0d InvAcks for txn %0d with ack count %0d",
             name(),
             request.inv_acks,
             request.txn,
             request.ack_count
             ));
        return;
      end
      if (request.inv_acks < request.ack_count) return;
      if (request.have_data) begin
        state[request.line]  = request.op == REQ_READ_SHARED ? CST_SC : request.granted;
        data[request.line]   = request.data;
        poison[request.line] = request.poison;
      end else if (data.exists(request.line)) begin
        state[request.line] = CST_UC;
      end
      if (hang_matches(HANG_COMP_ACK, request.line)) begin
        finish(request);
        hang_now();
        return;
      end
      ack = new();
      ack.op = RSPU_COMP_ACK;
      ack.htid = request.htid;
      ack.line = request.line;
      ack.txn = request.txn;
      ack.due = cycle + ack_delay;
      rsp_queue.push_back(ack);
      finish(request);
    endfunction

    // SNOOPS
    function void answer(eh_tb_cl_snoop snoop);
      cache_state_e current = state_of(snoop.line);
      bit           held = current != CST_I;
      bit           dirty = current == CST_UD;
      eh_tb_up_rsp  response = new();
      eh_tb_up_data message;
      int unsigned  order;

      snoop_count[snoop.op]++;
      if (log_snoops) snoop_log.push_back(snoop);
      if (evict_buffered(snoop.line)) begin
        answer_not_held(snoop);
        return;
      end
      response.op   = RSPU_SNP_RESP;
      response.htid = snoop.htid;
      response.line = snoop.line;
      response.from_owner = current inside {CST_UC, CST_UD};
      if (held && data.exists(snoop.line)) begin
        message            = new();
        message.htid       = snoop.htid;
        message.line       = snoop.line;
        message.data       = data[snoop.line];
        message.poison     = poison[snoop.line];
        message.from_owner = response.from_owner;
      end

      case (snoop.op)
        SNP_INV: begin
          response.op   = RSPU_INV_ACK;
          response.held = held;
          rsp_queue.push_back(response);
          to_state(snoop.line, CST_I);
        end

        SNP_UNIQUE, SNP_SHARED: begin
          if (dirty) begin
            message.op     = DATU_SNP_RESP_DATA;
            message.dirty  = 1;
            message.shared = snoop.op == SNP_SHARED;
            data_queue.push_back(message);
          end else begin
            response.held   = held;
            response.shared = snoop.op == SNP_SHARED && held;
            rsp_queue.push_back(response);
          end
          to_state(snoop.line, snoop.op == SNP_SHARED ? CST_SC : CST_I);
        end

        SNP_FWD_SHARED, SNP_FWD_UNIQUE: begin
          if (!held) begin
            rsp_queue.push_back(response);
          end else begin
            message.op      = DATU_FWD_DATA;
            message.state   = snoop.op == SNP_FWD_SHARED ? CST_SC : (dirty ? CST_UD : CST_UC);
            response.held   = 1;
            response.fwd    = 1;
            response.dirty  = dirty;
            response.shared = snoop.op == SNP_FWD_SHARED;
            order           = forward_order == 0 ? urand_range(0, 2) : forward_order;
            if (hang_matches(HANG_FORWARD_RESP, snoop.line)) order = 2;
            if (order == 1) begin
              message.then_rsp = response;
              data_queue.push_back(message);
              forwards_data_first++;
            end else if (order == 2) begin
              response.then_data = message;
              rsp_queue.push_back(response);
              forwards_resp_first++;
            end else begin
              data_queue.push_back(message);
              rsp_queue.push_back(response);
            end
          end
          to_state(snoop.line, snoop.op == SNP_FWD_SHARED ? CST_SC : CST_I);
        end

        default: fail($sformatf("%s: snoop opcode %0d", name(), snoop.op));
      endcase
    endfunction

    function void to_state(line_t line, cache_state_e next);
      if (state_of(line) == CST_I) return;
      if (next == CST_I && !leaving.exists(line)) drop_line(line);
      else state[line] = next;
    endfunction

    // oldest unused protocol credit of a slice, or -1
    function int first_grant(int slice);
      foreach (grant_slices[i]) if (grant_slices[i] == slice) return i;
      return -1;
    endfunction

    // CREDIT RETURN
    function void schedule(ref int unsigned due[$]);
      due.push_back(cycle + urand_range(0, credit_delay));
    endfunction

    function bit pulse(ref int unsigned due[$]);
      foreach (due[i])
      if (due[i] <= cycle) begin
        due.delete(i);
        return 1;
      end
      return 0;
    endfunction

    // ONE CYCLE
    function void tick();
      eh_tb_cl_snoop snoop;
      eh_tb_cl_req   request;
      eh_tb_up_rsp   response;
      eh_tb_up_data  message;
      int            pick;
      bit snp_pulse, rspd_pulse, datd_pulse;

      if (hang_at == HANG_NOW || hang_next) hang_now();
      if (hung) begin
        hung_tick();
        return;
      end
      if (vif.snp_valid || vif.rspd_valid || vif.datd_valid) last_down_cycle = cycle;
      release_credits();

      // credits from the home
      if (vif.req_credit) req_credits++;
      if (vif.rspu_credit) rspu_credits++;
      if (vif.datu_credit) datu_credits++;
      if (req_credits > REQ_CREDITS || rspu_credits > RSP_UP_CREDITS || datu_credits > DAT_UP_CREDITS)
        fail($sformatf(
             "%s: home returned more link credits than it owns (REQ %0d RSP %0d DAT %0d)",
             name(),
             req_credits,
             rspu_credits,
             datu_credits
             ));

      // downstream channels
      if (vif.rspd_valid) begin
        eh_tb_rspd_held held = new();
        if (rspd_home_credits == 0) fail($sformatf("%s: RSP down flit without a credit", name()));
        rspd_home_credits--;
        held.op = rsp_dn_op_e'(vif.rspd_opcode);
        held.txn = vif.rspd_txn_id;
        held.htid = vif.rspd_htid;
        held.ack_count = vif.rspd_ack_count;
        held.state = cache_state_e'(vif.rspd_state);
        held.due = cycle + rspd_delay;
        rspd_held.push_back(held);
      end
      while (rspd_held.size() > 0 && rspd_held[0].due <= cycle) begin
        eh_tb_rspd_held held = rspd_held.pop_front();
        schedule(rspd_due);
        on_rspd(held.op, held.txn, held.htid, held.ack_count, held.state);
      end
      if (vif.datd_valid) begin
        if (datd_home_credits == 0) fail($sformatf("%s: DAT down flit without a credit", name()));
        datd_home_credits--;
        schedule(datd_due);
        on_datd(dat_dn_op_e'(vif.datd_opcode), vif.datd_txn_id, vif.datd_htid, vif.datd_beat,
                cache_state_e'(vif.datd_state), vif.datd_ack_count, vif.datd_err, vif.datd_poison,
                vif.datd_data);
      end
      if (vif.snp_valid) begin
        if (snp_home_credits == 0) fail($sformatf("%s: SNP flit without a credit", name()));
        snp_home_credits--;
        snoop          = new();
        snoop.op       = snp_op_e'(vif.snp_opcode);
        snoop.htid     = vif.snp_htid;
        snoop.line     = vif.snp_line;
        snoop.arrival  = cycle;
        snoop.own_open = by_line.exists(snoop.line);
        snoops.push_back(snoop);
      end

      // one snoop answered a cycle
      if (snoops.size() > 0 && cycle >= snoop_ready_cycle &&
          cycle >= snoops[0].arrival + snoop_wait && hang_matches(HANG_SNOOP, snoops[0].line))
        hang_now();
      if (hung) begin
        hung_tick();
        return;
      end
      if (snoops.size() > 0 && cycle >= snoop_ready_cycle &&
          cycle >= snoops[0].arrival + snoop_wait) begin
        snoop = snoops.pop_front();
        answer(snoop);
        schedule(snp_due);
        snoop_ready_cycle = cycle + urand_range(1, snoop_delay + 1);
      end

      // re-send a retried request once a protocol credit of its slice is held
      foreach (retry_queue[i]) begin
        int grant = first_grant(slice_of_line(retry_queue[i].line));
        if (grant < 0 || cycle < grant_cycles[grant] + resend_hold) continue;
        request = retry_queue[i];
        retry_queue.delete(i);
        request.retried = 0;
        request.allow_retry = 0;
        protocol_credits--;
        grant_cycles.delete(grant);
        grant_slices.delete(grant);
        send_queue.push_back(request);
        break;
      end

      // REQ
      vif.req_valid <= 1'b0;
      if (req_credits > 0 && send_queue.size() > 0) begin
        request = send_queue.pop_front();
        req_credits--;
        if (request.sent_cycle == 0) request.sent_cycle = cycle + 1;
        if (!request.allow_retry) request.resend_cycle = cycle + 1;
        else if (first_grant(slice_of_line(request.line)) >= 0) begin
          request.sent_with_credit = 1;
          new_while_reserved++;
        end
        vif.req_valid       <= 1'b1;
        vif.req_opcode      <= request.op;
        vif.req_txn_id      <= TXN_W'(request.txn);
        vif.req_addr        <= {request.line, 6'b0};
        vif.req_allow_retry <= request.allow_retry;
        vif.req_atomic_op   <= '0;
        vif.req_atomic_size <= 1'b0;
        drive_atomic(request);
        if (request.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE})
          req_sent_cycle[request.line] = cycle + 1;
      end else begin
        while (unpaid_queue.size() > 0 && cycle > unpaid_queue[0].due + unpaid_queue[0].window) begin
          unpaid_queue[0].skipped = 1;
          void'(unpaid_queue.pop_front());
        end
        if (unpaid_queue.size() > 0 && req_credits == 0 && cycle >= unpaid_queue[0].due) begin
          eh_tb_cl_unpaid flit = unpaid_queue.pop_front();
          flit.sent_cycle = cycle + 1;
          vif.req_valid       <= 1'b1;
          vif.req_opcode      <= flit.op;
          vif.req_txn_id      <= TXN_W'(flit.txn);
          vif.req_addr        <= {flit.line, 6'b0};
          vif.req_allow_retry <= 1'b1;
          vif.req_atomic_op   <= '0;
          vif.req_atomic_size <= 1'b0;
        end
      end

      // RSP UP
      vif.rspu_valid <= 1'b0;
      pick = -1;
      foreach (rsp_queue[i])
      if (rsp_queue[i].due <= cycle) begin
        pick = i;
        break;
      end
      if (rspu_credits > 0 && pick >= 0) begin
        response = rsp_queue[pick];
        rsp_queue.delete(pick);
        rspu_credits--;
        if (response.op != RSPU_COMP_ACK) answer_sent[response.line] = cycle + 1;
        vif.rspu_valid  <= 1'b1;
        vif.rspu_opcode <= response.op;
        vif.rspu_htid   <= LINK_HTID_W'(response.htid);
        vif.rspu_held   <= response.held;
        vif.rspu_dirty  <= response.dirty;
        vif.rspu_fwd    <= response.fwd;
        vif.rspu_shared <= response.shared;
        if (response.then_data != null) data_queue.push_back(response.then_data);
      end

      // DAT UP
      vif.datu_valid <= 1'b0;
      if (datu_credits > 0 && data_queue.size() > 0) begin
        pick = interleave ? urand_range(0, data_queue.size() - 1) : 0;
        message = data_queue[pick];
        // The stop waits for the next cycle, because a REQ or SnpResp driven in this one must still
        // reach the home and the reference model before the hang.
        if (message.op == DATU_FWD_DATA && message.next_beat == hang_beats &&
            (hang_matches(HANG_FORWARD, message.line) || hang_matches(HANG_FORWARD_RESP, message.line))) begin
          hang_next = 1;
          vif.snp_credit  <= 1'b0;
          vif.rspd_credit <= 1'b0;
          vif.datd_credit <= 1'b0;
          return;
        end
        datu_credits--;
        vif.datu_valid       <= 1'b1;
        vif.datu_opcode      <= message.op;
        vif.datu_htid        <= LINK_HTID_W'(message.htid);
        vif.datu_beat        <= BEAT_W'(message.next_beat);
        vif.datu_state       <= message.state;
        vif.datu_dirty       <= message.dirty;
        vif.datu_shared      <= message.shared;
        vif.datu_still_valid <= message.still_valid;
        vif.datu_poison      <= message.poison[message.next_beat];
        vif.datu_data        <= beat_of(message.data, message.next_beat);
        message.next_beat++;
        if (message.op == DATU_ATOMIC_DATA) operand_cycle[message.htid] = cycle + 1;
        if (message.next_beat == message.beats) begin
          data_queue.delete(pick);
          if (!(message.op inside {DATU_WRITE_DATA, DATU_ATOMIC_DATA}))
            answer_sent[message.line] = cycle + 1;
          if (message.then_rsp != null) begin
            message.then_rsp.due = cycle + fwd_resp_delay;
            rsp_queue.push_back(message.then_rsp);
          end
          if (message.finishes != null) finish(message.finishes);
        end
      end

      // credits to the home
      snp_pulse  = pulse(snp_due);
      rspd_pulse = hold_rspd_credits ? 1'b0 : pulse(rspd_due);
      datd_pulse = hold_datd_credits ? 1'b0 : pulse(datd_due);
      snp_home_credits += snp_pulse;
      rspd_home_credits += rspd_pulse;
      datd_home_credits += datd_pulse;
      vif.snp_credit  <= snp_pulse;
      vif.rspd_credit <= rspd_pulse;
      vif.datd_credit <= datd_pulse;
    endfunction

    // EVICTION BUFFER
    function bit evict_buffered(line_t line);
      return leaving.exists(line) && by_line.exists(line) && by_line[line].op == REQ_EVICT;
    endfunction

    // A clean line waiting for its Evict's Comp answers every snoop as not held and is dropped.
    function void answer_not_held(eh_tb_cl_snoop snoop);
      eh_tb_up_rsp response = new();
      response.op   = snoop.op == SNP_INV ? RSPU_INV_ACK : RSPU_SNP_RESP;
      response.htid = snoop.htid;
      response.line = snoop.line;
      rsp_queue.push_back(response);
      state.delete(snoop.line);
      data.delete(snoop.line);
      poison.delete(snoop.line);
    endfunction

    // HANG
    function bit hang_matches(hang_point_e point, line_t line);
      return !hung && hang_at == point && (hang_any_line || line == hang_line);
    endfunction

    function bit hang_on_dbid(eh_tb_cl_req request);
      if (request.op == REQ_WRITE_BACK && hang_matches(HANG_WRITE_DATA, request.line) ||
          request.op == REQ_ATOMIC && hang_matches(HANG_OPERAND, request.line)) begin
        hang_now();
        return 1;
      end
      return 0;
    endfunction

    // The cluster stops. Every unique copy it holds, and every owner's answer it has not sent, is
    // lost once the home fences it, so the golden memory marks those lines poisoned now.
    function void hang_now();
      if (hung) return;
      hung       = 1;
      hang_next  = 0;
      hang_cycle = cycle;
      collect_lost();
      foreach (by_txn[txn])
        if (by_txn[txn].op inside {REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE} && maybe_lost.exists(by_txn[txn].line))
          golden.uncertain[by_txn[txn].line] = 1;
      foreach (lost_lines[line]) golden.set_line(line, golden.get(line), 4'hF);
      foreach (lost_beats[line])
        golden.set_line(line, golden.get(line), golden.get_poison(line) | lost_beats[line]);
      eh_ref_hang(id);
      $display("[cycle %0d] %s hangs (%s): %0d lines lost, %0d cut, %0d uncertain", cycle, name(),
               hang_at.name(), lost_lines.num(), lost_beats.num(), maybe_lost.num());
    endfunction

    function void collect_lost();
      bit data_pending[line_t];

      // unique copies, and requests that may have made the cluster the owner
      foreach (state[line])
        if (state[line] inside {CST_UC, CST_UD}) begin
          if (evict_buffered(line)) maybe_lost[line] = 1;
          else lost_lines[line] = 1;
        end
      foreach (by_txn[txn]) begin
        eh_tb_cl_req request = by_txn[txn];
        if (!(request.op inside {REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE}) || lost_lines.exists(request.line))
          continue;
        if (request.have_data || request.have_comp || request.beats > 0 || request.inv_acks > 0)
          lost_lines[request.line] = 1;
        else maybe_lost[request.line] = 1;
      end
      foreach (rspd_held[i])
        if (rspd_held[i].op inside {RSPD_COMP, RSPD_INV_ACK} && by_txn.exists(rspd_held[i].txn) &&
            by_txn[rspd_held[i].txn].op inside {REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE})
          lost_lines[by_txn[rspd_held[i].txn].line] = 1;

      // Owner's data cut short. Only a forward keeps the beats that went out.
      foreach (data_queue[i]) begin
        eh_tb_up_data message = data_queue[i];
        if (message.op == DATU_WRITE_DATA) begin
          if (!message.still_valid) continue;
          if (message.next_beat == 0) lost_lines[message.line] = 1;
          else maybe_lost[message.line] = 1;
        end else if (message.from_owner) begin
          data_pending[message.line] = 1;
          if (message.next_beat == 0 || message.op != DATU_FWD_DATA) lost_lines[message.line] = 1;
          else lost_beats[message.line] = 4'hF << message.next_beat;
        end
      end

      // Owner's answers not sent. A forward whose line is all at the home completes with it.
      foreach (rsp_queue[i]) begin
        eh_tb_up_rsp response = rsp_queue[i];
        if (!response.from_owner || response.op == RSPU_COMP_ACK || data_pending.exists(response.line))
          continue;
        if (response.then_data != null || !response.fwd) lost_lines[response.line] = 1;
      end
      foreach (lost_lines[line]) begin
        maybe_lost.delete(line);
        lost_beats.delete(line);
      end
    endfunction

    // A hung cluster takes nothing in and sends nothing out.
    function void hung_tick();
      if (vif.datd_valid && vif.datd_opcode == DATD_COMP_DATA) completion_after_hang(vif.datd_txn_id);
      if (vif.rspd_valid && vif.rspd_opcode inside {RSPD_COMP, RSPD_INV_ACK})
        completion_after_hang(vif.rspd_txn_id);
      if (vif.snp_valid || vif.rspd_valid || vif.datd_valid) begin
        last_down_cycle = cycle;
        down_after_hang++;
        if (fence_seen != 0 && cycle > fence_seen + 2)
          fail($sformatf("%s: a flit was sent to the cluster %0d cycles after its fence was seen",
                         name(), cycle - fence_seen));
      end
      vif.req_valid   <= 1'b0;
      vif.rspu_valid  <= 1'b0;
      vif.datu_valid  <= 1'b0;
      vif.snp_credit  <= 1'b0;
      vif.rspd_credit <= 1'b0;
      vif.datd_credit <= 1'b0;
    endfunction

    // A completion or relayed InvAck that reaches the link after the stop left the home before the
    // fence, so the lookup had made this cluster the U owner and the line is lost.
    function void completion_after_hang(int txn);
      line_t line;
      if (!by_txn.exists(txn) || !(by_txn[txn].op inside {REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE})) return;
      line = by_txn[txn].line;
      if (lost_lines.exists(line)) return;
      lost_lines[line] = 1;
      maybe_lost.delete(line);
      golden.uncertain.delete(line);
      golden.set_line(line, golden.get(line), 4'hF);
    endfunction

    // RE-ADMISSION
    // The cluster comes back as after its own reset, with an empty cache, and returns its downstream
    // credits only once the home's first credit shows that the fence has fallen.
    function void readmit();
      restart();
      eh_ref_readmit(id);
    endfunction

    // A test that re-admits in two slices restarts the cluster first and tells the reference model
    // only at the joint re-admission, because until then both slices treat the cluster as fenced.
    function void restart();
      hung       = 0;
      hang_next  = 0;
      hang_at    = HANG_NONE;
      fence_seen = 0;
      lost_lines.delete();
      lost_beats.delete();
      maybe_lost.delete();
      reset();
      foreach (snp_due[i]) snp_due[i] = '1;
      foreach (rspd_due[i]) rspd_due[i] = '1;
      foreach (datd_due[i]) datd_due[i] = '1;
      awaiting_home = 1;
    endfunction

    function void release_credits();
      if (!awaiting_home || !(vif.req_credit || vif.rspu_credit || vif.datu_credit)) return;
      awaiting_home = 0;
      foreach (snp_due[i]) snp_due[i] = cycle;
      foreach (rspd_due[i]) rspd_due[i] = cycle;
      foreach (datd_due[i]) datd_due[i] = cycle;
    endfunction

    // FAR ATOMICS
    int unsigned atomics_done;
    int unsigned atomics_failed;  // answered err 1

    // The operand beat holds the operand or compare value in bits 63:0 and the swap value in 127:64,
    // the low 32 bits of each half for a 32-bit atomic.
    function eh_tb_cl_atomic start_atomic(line_t line, int unsigned offset, atomic_op_e kind,
                                          bit wide, logic [DATA_W-1:0] operand);
      eh_tb_cl_atomic request;
      int             bytes = wide ? 8 : 4;
      if (busy(line) || by_txn.num() >= 32) begin
        fail($sformatf("%s: Atomic on line 0x%07h cannot start", name(), line));
        return null;
      end
      request                = new();
      request.op             = REQ_ATOMIC;
      request.line           = line;
      request.start_cycle    = cycle;
      request.atomic         = new();
      request.atomic.line    = line;
      request.atomic.offset  = offset;
      request.atomic.bytes   = bytes;
      request.atomic.op      = kind;
      request.atomic.operand = wide ? operand[63:0] : operand[31:0];
      request.atomic.swap    = wide ? operand[127:64] : operand[95:64];
      request.offset         = offset;
      request.atomic_op      = kind;
      request.wide           = wide;
      request.operand        = operand;
      for (int txn = 0; txn < 32; txn++)
      if (!by_txn.exists(txn) && !acking(txn) && !unpaid_txn.exists(txn)) begin
        request.txn = txn;
        break;
      end
      by_txn[request.txn] = request;
      by_line[line] = request;
      send_queue.push_back(request);
      return request;
    endfunction

    function void drive_atomic(eh_tb_cl_req request);
      eh_tb_cl_atomic atomic_request;
      if (request.op != REQ_ATOMIC || !$cast(atomic_request, request)) return;
      vif.req_addr        <= {request.line, 6'(atomic_request.atomic.offset)};
      vif.req_atomic_op   <= atomic_request.atomic.op;
      vif.req_atomic_size <= atomic_request.atomic.bytes == 8;
    endfunction

    // One beat, the compare or operand in the low half and the swap value in the high half.
    function void send_operand(eh_tb_cl_req request, int htid);
      eh_tb_cl_atomic atomic_request;
      eh_tb_up_data   message = new();
      void'($cast(atomic_request, request));
      message.op     = DATU_ATOMIC_DATA;
      message.htid   = htid;
      message.line   = request.line;
      message.beats  = 1;
      message.poison = '0;
      message.data   = '0;
      message.data[DATA_W-1:0] = atomic_request.operand;
      golden.atomic_begin(atomic_request.atomic);
      data_queue.push_back(message);
    endfunction

    function void on_atomic_data(int txn, int htid, int beat, bit err, bit poisoned,
                                 logic [DATA_W-1:0] value);
      eh_tb_cl_req    request;
      eh_tb_cl_atomic atomic_request;
      eh_tb_atomic    atomic;
      logic    [63:0] mask;
      if (datd_open) fail($sformatf("%s: AtomicData inside the CompData of txn %0d", name(), datd_txn));
      if (beat != 0) fail($sformatf("%s: AtomicData beat %0d", name(), beat));
      request = own(txn, "AtomicData");
      if (request == null) return;
      if (request.op != REQ_ATOMIC || !$cast(atomic_request, request)) begin
        fail($sformatf("%s: AtomicData for %s txn %0d", name(), request.op.name(), txn));
        return;
      end
      atomic                  = atomic_request.atomic;
      atomic_request.answered = 1;
      atomic_request.err      = err;
      atomic_request.poisoned = poisoned;
      atomic_request.returned = value;
      atomic_request.htid     = htid;
      atomic_request.old_poison = poisoned;
      atomic_request.latency  = operand_cycle.exists(htid) ? cycle - operand_cycle[htid] : 0;
      mask = atomic.bytes == 8 ? '1 : 64'h0000_0000_FFFF_FFFF;
      if (!atomic.aligned()) begin
        if (!err)
          fail($sformatf("%s: misaligned Atomic at offset %0d size %0d answered without err",
                         name(), atomic.offset, atomic.bytes));
        atomics_failed++;
      end else if (err) begin
        fail($sformatf("%s: %s on line 0x%07h offset %0d size %0d answered err", name(),
                       atomic.op.name(), atomic.line, atomic.offset, atomic.bytes));
        atomics_failed++;
      end else begin
        golden.atomic_settle(atomic, value[63:0]);
        atomic_request.old_value = atomic.old & mask;
        if ((value[63:0] & mask) !== (atomic.old & mask))
          fail($sformatf("%s: %s size %0d on line 0x%07h offset %0d returned %h, expected %h",
                         name(), atomic.op.name(), atomic.bytes, atomic.line, atomic.offset,
                         value[63:0] & mask, atomic.old & mask));
        if (poisoned !== atomic.old_poison)
          fail($sformatf("%s: Atomic on line 0x%07h returned poison %0d, expected %0d", name(),
                         atomic.line, poisoned, atomic.old_poison));
        atomics_done++;
        atomic_seen[atomic.op][atomic.bytes == 8]++;
        if (atomic.op == ATOM_CAS) begin
          if ((atomic.old & mask) == (atomic.operand & mask)) cas_matched++;
          else cas_failed++;
        end
      end
      golden.atomic_end(atomic);
      finish(request);
    endfunction

    // Credits the home holds for this cluster's buffers and credits this cluster holds for the home's.
    function bit credits_home_full();
      return req_credits == REQ_CREDITS && rspu_credits == RSP_UP_CREDITS &&
             datu_credits == DAT_UP_CREDITS;
    endfunction
  endclass

endpackage

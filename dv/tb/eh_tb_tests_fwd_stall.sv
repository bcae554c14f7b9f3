    // FORWARD CUT AFTER THE OWNER'S SNPRESP
    // The owner answers a forward with its SnpResp first, sends 0 to 3 FwdData beats and stops. Its answer
    // timer must run until the last beat, so it is fenced in time and the forward completes with the
    // missing beats poisoned. A control forward with all four beats after the SnpResp must not fence.
    localparam int unsigned FWD_STALL_TIMEOUT = 64;
    localparam int unsigned FWD_STALL_LATEST = FWD_STALL_TIMEOUT + FWD_STALL_TIMEOUT / 4 + 16;
    localparam int unsigned FWD_STALL_GIVE_UP = 5000;  // cycles after the snoop
    localparam int unsigned FWD_STALL_BOUND = 2000;  // fenced work done within this of the fence

    // OWNER'S LINK
    // Flits are read at the negative edge, so they are on the link in the cycle after the current one.
    bit          fwd_stall_watching;
    int unsigned fwd_stall_responses;
    int unsigned fwd_stall_response_at;
    int unsigned fwd_stall_beats_sent;
    int unsigned fwd_stall_first_beat_at;
    int unsigned fwd_stall_snoop_beats;  // SnpRespData beats

    task automatic fwd_stall_watch(int owner);
      virtual eh_tb_link_if link = clusters[owner].vif;
      fwd_stall_responses     = 0;
      fwd_stall_response_at   = 0;
      fwd_stall_beats_sent    = 0;
      fwd_stall_first_beat_at = 0;
      fwd_stall_snoop_beats   = 0;
      while (fwd_stall_watching) begin
        @(negedge ctl.clk);
        if (link.rspu_valid === 1'b1 && link.rspu_opcode == RSPU_SNP_RESP) begin
          fwd_stall_responses++;
          fwd_stall_response_at = cycle + 1;
        end
        if (link.datu_valid === 1'b1 && link.datu_opcode == DATU_FWD_DATA) begin
          if (fwd_stall_beats_sent == 0) fwd_stall_first_beat_at = cycle + 1;
          fwd_stall_beats_sent++;
        end
        if (link.datu_valid === 1'b1 && link.datu_opcode == DATU_SNP_RESP_DATA) fwd_stall_snoop_beats++;
      end
    endtask

    task automatic fwd_stall_watch_start(int owner);
      fwd_stall_watching = 1;
      fork
        fwd_stall_watch(owner);
      join_none
      #0;
    endtask

    // The SnpResp goes in the cycle after the snoop, and no beat goes before it.
    function void fwd_stall_flits(string what, int unsigned arrival, int beats);
      expect_value({what, ": SnpResp flits of the owner"}, fwd_stall_responses, 1);
      expect_value({what, ": FwdData beats of the owner"}, fwd_stall_beats_sent, beats);
      if (fwd_stall_responses == 1 && fwd_stall_response_at != arrival + 1)
        fail($sformatf("%s: the owner's SnpResp went in cycle %0d, not in the cycle after its snoop in cycle %0d",
                       what, fwd_stall_response_at, arrival));
      if (fwd_stall_beats_sent > 0 && fwd_stall_first_beat_at < fwd_stall_response_at)
        fail($sformatf("%s: FwdData beat 0 in cycle %0d, before the SnpResp in cycle %0d", what,
                       fwd_stall_first_beat_at, fwd_stall_response_at));
    endfunction

    // Cycle in which the owner's snoop of the line was on its link, or 0.
    task automatic fwd_stall_snoop(int owner, line_t line, output int unsigned arrival);
      int unsigned begin_cycle = cycle;
      arrival = 0;
      while (arrival == 0 && cycle - begin_cycle < 400) begin
        @(negedge ctl.clk);
        foreach (clusters[owner].snoop_log[i])
          if (clusters[owner].snoop_log[i].line == line) arrival = clusters[owner].snoop_log[i].arrival;
      end
      if (arrival == 0) fail($sformatf("no snoop of line 0x%07h reached cluster %0d", line, owner));
    endtask

    // The first fenced cycle is after the setup of the last read that missed it and no later than the
    // setup of the first read that saw it.
    task automatic fwd_stall_poll(int slice, int owner, int unsigned deadline, output int unsigned prior,
                                  output int unsigned seen);
      logic [31:0] value;
      prior = cycle;
      seen  = 0;
      while (cycle < deadline) begin
        csr_read_at(slice, REG_FENCE_STATUS, value);
        if (value[owner]) begin
          seen = last_setup + reset_cycle;
          return;
        end
        prior = last_setup + reset_cycle;
      end
    endtask

    task automatic fwd_stall_own(int owner, line_t line, output line_data_t data, output logic [3:0] poison);
      eh_tb_cl_req request;
      op(owner, REQ_READ_UNIQUE, line, request);
      expect_grant("owner's ReadUnique", request, CST_UC, 0, 1);
      for (int beat = 0; beat < BEATS; beat++) clusters[owner].store(line, beat);
      data   = clusters[owner].data[line];
      poison = clusters[owner].poison[line];
    endtask

    task automatic fwd_stall_drop(int c, line_t line);
      eh_tb_cl_req request;
      case (clusters[c].state_of(line))
        CST_UD:         op(c, REQ_WRITE_BACK, line, request);
        CST_UC, CST_SC: op(c, REQ_EVICT, line, request);
        default:        ;
      endcase
    endtask

    // Beats before the cut as the owner sent them, the others poisoned with zero data.
    function void fwd_stall_beats(string what, line_data_t value, logic [3:0] poison, line_data_t sent,
                                  logic [3:0] sent_poison, int beats);
      for (int beat = 0; beat < BEATS; beat++) begin
        logic [DATA_W-1:0] expected = beat < beats ? beat_of(sent, beat) : '0;
        logic expected_poison = beat < beats ? sent_poison[beat] : 1'b1;
        if (poison[beat] !== expected_poison)
          fail($sformatf("%s beat %0d: poison %b, expected %b", what, beat, poison[beat], expected_poison));
        if (beat_of(value, beat) !== expected)
          fail($sformatf("%s beat %0d: data %h, expected %h", what, beat, beat_of(value, beat), expected));
      end
    endfunction

    function logic [3:0] fwd_stall_poison(logic [3:0] sent_poison, int beats);
      return sent_poison | (4'hF << beats);
    endfunction

    task automatic fwd_stall_lost(string what, line_t line, int count);
      int home = slice_of_line(line);
      for (int slice = 0; slice < NUM_SLICES; slice++)
        expect_csr_at(slice, $sformatf("%s: ERR_LOST count of slice %0d", what, slice), REG_LOST_COUNT, 32'hFFFF,
                      slice == home ? 32'(count) : 32'd0);
      if (count > 0)
        expect_csr_at(home, {what, ": ERR_LOST first"}, REG_LOST_FIRST, 32'hC3FF_FFFF,
                      32'h8000_0000 | 32'(line));
    endtask

    // The slice of the line fences on the timeout and the other slice follows with cause 4.
    task automatic fwd_stall_records(string what, int owner, line_t line, bit check_cause);
      int home = slice_of_line(line);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        string where = $sformatf("%s, slice %0d", what, slice);
        expect_csr_at(slice, {where, ": FENCE_STATUS.FENCED"}, REG_FENCE_STATUS, 32'hFF, 32'(1) << owner);
        expect_csr_at(slice, {where, ": ERR_FENCE count"}, REG_FENCE_COUNT, 32'hFFFF, 32'd1);
        if (check_cause) begin
          expect_csr_at(slice, {where, ": ERR_FENCE first"}, REG_FENCE_FIRST, 32'hC000_0077,
                        32'h8000_0000 | 32'(owner) | 32'(slice == home ? 0 : 4) << 4);
          expect_csr_at(slice, {where, ": ERR_FENCE line"}, REG_FENCE_LINE, 32'h03FF_FFFF,
                        slice == home ? 32'(line) : 32'd0);
        end
        expect_csr_at(slice, {where, ": IRQ_STATUS.FENCE"}, REG_IRQ_STATUS, 32'h4, 32'h4);
      end
    endtask

    task automatic fwd_stall_clear();
      csr_write_slices(REG_ERR_CLEAR, 32'hFFFF_FFFF);
      csr_write_slices(REG_IRQ_STATUS, 32'h7);
    endtask

    // CONTROL
    task automatic fwd_stall_control(bit unique_read, int owner, int reader, line_t line);
      eh_tb_cl_req request, reading;
      line_data_t  sent;
      logic  [3:0] sent_poison;
      int unsigned arrival, writes_before;
      logic [31:0] status;
      string       what = $sformatf("control %s, owner %0d, requester %0d, line 0x%07h",
                                    unique_read ? "SnpFwdUnique" : "SnpFwdShared", owner, reader, line);

      fwd_stall_clear();
      fwd_stall_own(owner, line, sent, sent_poison);
      wait_quiet();
      writes_before = writes_of(line);
      clusters[owner].forward_order = 2;
      clusters[owner].log_snoops = 1;
      fwd_stall_watch_start(owner);
      reading = clusters[reader].start(unique_read ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
      fwd_stall_snoop(owner, line, arrival);
      wait_done(reading, {what, ": forwarded request"});
      while (cycle < arrival + FWD_STALL_LATEST + 200) @(negedge ctl.clk);
      wait_quiet();
      fwd_stall_watching = 0;
      fwd_stall_flits(what, arrival, BEATS);

      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        csr_read_at(slice, REG_FENCE_STATUS, status);
        if (fenced_mask(status) != 0)
          fail($sformatf("%s: FENCE_STATUS 0x%08h in slice %0d, no cluster should be fenced", what, status, slice));
        expect_csr_at(slice, {what, ": ERR_FENCE count"}, REG_FENCE_COUNT, 32'hFFFF, 32'd0);
      end
      fwd_stall_lost(what, line, 0);
      if (reading.done) begin
        expect_grant(what, reading, unique_read ? CST_UD : CST_SC, 0, 1);
        fwd_stall_beats({what, ": CompData"}, reading.data, reading.poison, sent, sent_poison, BEATS);
      end
      expect_value({what, ": memory writes"}, writes_of(line) - writes_before, unique_read ? 0 : 1);
      if (!unique_read)
        fwd_stall_beats({what, ": memory"}, memory.line_of_image(line), memory.poison_of_image(line), sent,
                        sent_poison, BEATS);

      clusters[owner].forward_order = 0;
      clusters[owner].log_snoops = 0;
      clusters[owner].snoop_log.delete();
      fwd_stall_drop(reader, line);
      fwd_stall_drop(owner, line);
    endtask

    // ONE CUT FORWARD
    // Returns stuck when the forward never completed, because nothing later can run on that line.
    task automatic fwd_stall_case(int index, bit unique_read, int beats, int owner, int reader, line_t line,
                                  output bit stuck);
      eh_tb_cl_req reading, others[$];
      int          other_cluster[$];
      line_data_t  sent;
      logic  [3:0] sent_poison, expected_poison;
      int          home = slice_of_line(line);
      int unsigned arrival, prior, seen, swept, writes_before, done_by;
      bit          forced;
      string       what = $sformatf("case %0d (%s, %0d beats, owner %0d, requester %0d, line 0x%07h, slice %0d)",
                                    index, unique_read ? "SnpFwdUnique" : "SnpFwdShared", beats, owner, reader,
                                    line, home);
      stuck = 0;

      fwd_stall_clear();
      fwd_stall_own(owner, line, sent, sent_poison);
      wait_quiet();
      writes_before = writes_of(line);
      expected_poison = fwd_stall_poison(sent_poison, beats);

      // the owner stops after its SnpResp and the given beats
      clusters[owner].log_snoops    = 1;
      clusters[owner].hang_any_line = 0;
      clusters[owner].hang_line     = line;
      clusters[owner].hang_beats    = beats;
      clusters[owner].hang_at       = HANG_FORWARD_RESP;
      fwd_stall_watch_start(owner);
      reading = clusters[reader].start(unique_read ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
      fwd_stall_snoop(owner, line, arrival);
      for (int c = 0; c < num_clusters; c++)
        if (c != owner) begin
          other_cluster.push_back(c);
          others.push_back(clusters[c].start(REQ_READ_SHARED, fresh_line_at(c % NUM_SLICES)));
        end

      // fence window from the snoop
      fwd_stall_poll(home, owner, arrival + FWD_STALL_GIVE_UP, prior, seen);
      if (!clusters[owner].hung) fail($sformatf("%s: the owner never stopped", what));
      if (seen == 0) begin
        logic [31:0] status;
        csr_read_at(home, REG_FENCE_STATUS, status);
        fail($sformatf("%s: cluster %0d not fenced within %0d cycles of its snoop in cycle %0d, FENCE_STATUS 0x%08h, requester %s",
                       what, owner, FWD_STALL_GIVE_UP, arrival, status, reading.done ? "done" : "without CompData"));

        // A forced fence lets the remaining checks run. Its record names cause 3, so it is not checked.
        forced = 1;
        csr_write_at(home, REG_FENCE_FORCE, 32'(1) << owner);
        fwd_stall_poll(home, owner, cycle + 100, prior, seen);
        if (seen == 0) begin
          fail($sformatf("%s: FENCE_FORCE did not fence cluster %0d", what, owner));
          fwd_stall_watching = 0;
          stuck = 1;
          return;
        end
      end else begin
        $display("fwd_stall %s: snoop in cycle %0d, first fenced cycle in %0d to %0d (limit %0d to %0d)", what,
                 arrival, prior + 1, seen, arrival + FWD_STALL_TIMEOUT + 1, arrival + FWD_STALL_LATEST + 1);
        if (seen - 1 < arrival + FWD_STALL_TIMEOUT)
          fail($sformatf("%s: the owner's answer ran out at most %0d cycles after the snoop, before the limit %0d",
                         what, seen - 1 - arrival, FWD_STALL_TIMEOUT));
        if (prior > arrival + FWD_STALL_LATEST)
          fail($sformatf("%s: the owner's answer ran out at least %0d cycles after the snoop, after %0d", what,
                         prior - arrival, FWD_STALL_LATEST));
      end
      clusters[owner].fence_seen = seen;
      fwd_stall_watching = 0;
      fwd_stall_flits(what, arrival, beats);
      wait_cycles(8);
      fwd_stall_records(what, owner, line, !forced);

      // the requester's line
      done_by = seen + FWD_STALL_BOUND;
      while (!reading.done && cycle < done_by) @(negedge ctl.clk);
      if (!reading.done) begin
        fail($sformatf("%s: requester %0d had no CompData within %0d cycles of the fence", what, reader,
                       FWD_STALL_BOUND));
        stuck = 1;
        return;
      end
      if (!unique_read) expect_grant(what, reading, CST_SC, 0, 1);
      else begin
        if (!(reading.granted inside {CST_UC, CST_UD}))
          fail($sformatf("%s: ReadUnique granted %s", what, reading.granted.name()));
        expect_value({what, ": ack count"}, reading.ack_count, 0);
      end
      fwd_stall_beats({what, ": CompData"}, reading.data, reading.poison, sent, sent_poison, beats);
      foreach (others[i]) wait_done(others[i], {what, ": read of another cluster while the owner hung"});
      wait_healthy_quiet(owner);

      // memory, LOST record and golden memory
      expect_value({what, ": memory writes"}, writes_of(line) - writes_before, 1);
      fwd_stall_beats({what, ": memory"}, memory.line_of_image(line), memory.poison_of_image(line), sent,
                      sent_poison, beats);
      fwd_stall_lost(what, line, 1);
      if (golden.get_poison(line) !== expected_poison)
        fail($sformatf("%s: golden memory poison %b, expected %b", what, golden.get_poison(line), expected_poison));

      // re-admission after the sweep, and no further write of the line
      readmit_cluster(owner, swept);
      expect_value({what, ": memory writes after the sweep"}, writes_of(line) - writes_before, 1);
      clusters[owner].hang_any_line = 1;
      clusters[owner].hang_beats    = 0;
      clusters[owner].log_snoops    = 0;
      clusters[owner].snoop_log.delete();
      begin
        eh_tb_cl_req request;
        line_t       back = fresh_line_at(home);
        op(owner, REQ_READ_SHARED, back, request);
        if (!request.done) fail($sformatf("%s: re-admitted cluster %0d got no answer", what, owner));
        else void'(clusters[owner].load(back));
        fwd_stall_drop(owner, back);
      end
      fwd_stall_drop(reader, line);
      foreach (others[i]) fwd_stall_drop(other_cluster[i], others[i].line);
    endtask

    task automatic test_fwd_stall();
      int only;
      if (!$value$plusargs("fwd_stall_case=%d", only)) only = -1;
      start_up();
      csr_write_slices(REG_IRQ_ENABLE, 32'h7);
      csr_write_slices(REG_TIMEOUT, FWD_STALL_TIMEOUT);

      if (only < 0)
        for (int kind = 0; kind < 2; kind++)
          fwd_stall_control(kind, 0, num_clusters - 1, fresh_line_at(kind % NUM_SLICES));

      // Owners and requesters rotate, and on two slices each kind and each beat count meets both slices.
      for (int index = 0; index < 8; index++) begin
        bit unique_read = index >= 4;
        int beats = index % 4;
        int owner = 1 + index % (num_clusters - 1);
        int reader = (owner + 1 + index / (num_clusters - 1)) % num_clusters;
        int slice = (index + index / 4) % NUM_SLICES;
        bit stuck;
        if (only >= 0 && index != only) continue;
        fwd_stall_case(index, unique_read, beats, owner, reader, fresh_line_at(slice), stuck);
        if (stuck) return;
      end
      final_check();
    endtask

    // OWNER ANSWERS CUT BY A FENCE
    // A dirty owner stops inside its SnpRespData for an I/O read, or inside a forward it answered with
    // its SnpResp first. The SnpRespData case is fenced by the snoop timer and must write the line
    // poisoned whole. A forward is fenced by FENCE_FORCE and keeps the beats that went out.
    localparam int unsigned CUT_TIMEOUT = 64;
    localparam int unsigned CUT_FENCE_LIMIT = 400;  // cycles from the stop
    localparam int unsigned CUT_BOUND = 2000;  // fenced work done within this of the fence
    localparam int CUT_IO_ID = 3;

    // OWNER'S LINK
    // The watcher of fwd_stall counts the owner's flits.
    task automatic cut_watch_stop();
      wait_cycles(2);
      fwd_stall_watching = 0;
      @(negedge ctl.clk);
    endtask

    // SNPRESPDATA CUT
    task automatic cut_snoop_case(int index, int cut, int owner, line_t line);
      eh_tb_cl_req request;
      eh_tb_io_txn reading;
      int unsigned start, seen, swept, writes_before;
      bit          stopped;
      string       what = $sformatf("case %0d (I/O read, SnpRespData cut after %0d beats, owner %0d, line 0x%07h)",
                                    index, cut, owner, line);

      clear_records();
      op(owner, REQ_READ_UNIQUE, line, request);
      for (int beat = 0; beat < BEATS; beat++) clusters[owner].store(line, beat);
      wait_quiet();
      writes_before = writes_of(line);
      fwd_stall_watch_start(owner);
      reading = masters[0].start_read(line, CUT_IO_ID);

      // stop the owner before the beat numbered cut
      start = cycle;
      while (!stopped && cycle - start < 1000) begin
        @(negedge ctl.clk);
        foreach (clusters[owner].data_queue[i])
          if (clusters[owner].data_queue[i].op == DATU_SNP_RESP_DATA &&
              clusters[owner].data_queue[i].line == line && clusters[owner].data_queue[i].next_beat == cut)
            stopped = 1;
      end
      if (!stopped) begin
        fail($sformatf("%s: the owner never reached beat %0d of its SnpRespData", what, cut));
        fwd_stall_watching = 0;
        return;
      end
      clusters[owner].hang_at = HANG_NOW;
      wait_fenced(owner, CUT_FENCE_LIMIT, seen);
      cut_watch_stop();
      expect_value({what, ": SnpRespData beats of the owner"}, fwd_stall_beats_sent + fwd_stall_snoop_beats, cut);
      expect_fence_record(what, owner, 0);
      expect_csr({what, ": ERR_FENCE line"}, REG_FENCE_LINE, 32'h03FF_FFFF, 32'(line));

      while (!reading.done && cycle < seen + CUT_BOUND) @(negedge ctl.clk);
      if (!reading.done) begin
        fail($sformatf("%s: the I/O read had no data within %0d cycles of the fence", what, CUT_BOUND));
        return;
      end
      expect_value({what, ": RRESP"}, reading.resp, RESP_SLVERR);
      expect_value({what, ": memory writes"}, writes_of(line) - writes_before, 1);
      expect_memory_poison(what, line, 4'hF);
      if (golden.get_poison(line) !== 4'hF)
        fail($sformatf("%s: golden memory poison %b, expected 1111", what, golden.get_poison(line)));
      fwd_stall_lost(what, line, 1);
      readmit_cluster(owner, swept);
    endtask

    // FORWARD CUT AFTER THE SNPRESP
    task automatic cut_forward_case(int index, bit unique_read, int beats, bit forced, int owner, int reader,
                                    line_t line);
      eh_tb_cl_req reading;
      line_data_t  sent;
      logic  [3:0] sent_poison, expected_poison;
      int unsigned start, seen, swept, writes_before;
      string       what = $sformatf("case %0d (%s, SnpResp and %0d beats, %s, owner %0d, requester %0d, line 0x%07h)",
                                    index, unique_read ? "SnpFwdUnique" : "SnpFwdShared", beats,
                                    forced ? "FENCE_FORCE" : "timeout", owner, reader, line);

      clear_records();
      fwd_stall_own(owner, line, sent, sent_poison);
      expected_poison = fwd_stall_poison(sent_poison, beats);
      wait_quiet();
      writes_before = writes_of(line);

      clusters[owner].forward_order = 2;
      clusters[owner].hang_any_line = 0;
      clusters[owner].hang_line     = line;
      clusters[owner].hang_beats    = beats;
      clusters[owner].hang_at       = HANG_FORWARD;
      fwd_stall_watch_start(owner);
      reading = clusters[reader].start(unique_read ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
      start = cycle;
      while (!clusters[owner].hung && cycle - start < 1000) @(negedge ctl.clk);
      if (!clusters[owner].hung) begin
        fail($sformatf("%s: the owner never stopped", what));
        fwd_stall_watching = 0;
        return;
      end

      // A forced fence comes well inside the answer timer of 1,024 cycles.
      if (forced) begin
        wait_cycles(8);
        csr_write(REG_FENCE_FORCE, 32'(1) << owner);
        wait_fenced(owner, 100, seen);
      end else begin
        wait_fenced(owner, CUT_FENCE_LIMIT, seen);
      end
      cut_watch_stop();
      expect_value({what, ": SnpResp flits of the owner"}, fwd_stall_responses, 1);
      expect_value({what, ": FwdData beats of the owner"}, fwd_stall_beats_sent + fwd_stall_snoop_beats, beats);
      expect_fence_record(what, owner, forced ? 3 : 0);

      while (!reading.done && cycle < seen + CUT_BOUND) @(negedge ctl.clk);
      if (!reading.done) begin
        fail($sformatf("%s: requester %0d had no CompData within %0d cycles of the fence", what, reader, CUT_BOUND));
        return;
      end
      if (unique_read) begin
        if (!(reading.granted inside {CST_UC, CST_UD}))
          fail($sformatf("%s: ReadUnique granted %s", what, reading.granted.name()));
      end else begin
        expect_grant(what, reading, CST_SC, 0, 1);
      end
      fwd_stall_beats({what, ": CompData"}, reading.data, reading.poison, sent, sent_poison, beats);
      wait_healthy_quiet(owner);
      expect_value({what, ": memory writes"}, writes_of(line) - writes_before, 1);
      fwd_stall_beats({what, ": memory"}, memory.line_of_image(line), memory.poison_of_image(line), sent,
                      sent_poison, beats);
      if (golden.get_poison(line) !== expected_poison)
        fail($sformatf("%s: golden memory poison %b, expected %b", what, golden.get_poison(line), expected_poison));
      fwd_stall_lost(what, line, 1);

      readmit_cluster(owner, swept);
      clusters[owner].forward_order = 0;
      clusters[owner].hang_any_line = 1;
      clusters[owner].hang_beats    = 0;
      fwd_stall_drop(reader, line);
    endtask

    task automatic test_fence_cut_answers();
      int only;
      int index = 0;
      if (!$value$plusargs("fence_cut_case=%d", only)) only = -1;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      csr_write_slices(REG_TIMEOUT, CUT_TIMEOUT);

      for (int cut = 1; cut < BEATS; cut++, index++)
        if (only < 0 || only == index) cut_snoop_case(index, cut, 1 + index % (num_clusters - 1), fresh_line_at(0));

      // A slow memory W channel lets the write of a cut forward end after the CompData, as well as before.
      memory.ready_low = 50;
      for (int forced = 0; forced < 2; forced++) begin
        csr_write_slices(REG_TIMEOUT, forced ? 32'd1024 : CUT_TIMEOUT);
        for (int kind = 0; kind < 2; kind++)
          for (int beats = 0; beats < BEATS; beats++, index++) begin
            int owner = 1 + index % (num_clusters - 1);
            if (only >= 0 && only != index) continue;
            cut_forward_case(index, kind, beats, forced, owner, (owner + 1) % num_clusters, fresh_line_at(0));
          end
      end
      memory.ready_low = 0;
      final_check();
    endtask

    // COVER POINTS AND COVERGROUP BINS
    // Each case fails when the point it is written for is not reached, so the covergroup bins and the
    // cover points of the plan it stands for are required rather than reached by chance.
    int unsigned cover_snoop_data[MAX_CLUSTERS];  // SnpRespData beats
    int unsigned cover_snoop_resp[MAX_CLUSTERS];  // SnpResp flits
    int unsigned cover_comp_ack[MAX_CLUSTERS];  // cycle of the last CompAck
    logic [STRB_W-1:0] cover_mem_strb[$];  // WSTRB of every memory W beat
    int unsigned cover_w_beats[NUM_AGENTS];  // I/O W handshakes by port
    int unsigned cover_comp_data[MAX_CLUSTERS];  // cycle of the last CompData beat
    int unsigned cover_inv_acks[MAX_CLUSTERS][$];  // cycles of relayed InvAcks
    bit cover_watching;

    // Link, memory and I/O port flits as the home sees them, sampled where the models' outputs are stable.
    task automatic cover_watch();
      while (cover_watching) begin
        @(negedge ctl.clk);
        for (int c = 0; c < num_clusters; c++) begin
          if (clusters[c].vif.datu_valid && clusters[c].vif.datu_opcode == DATU_SNP_RESP_DATA)
            cover_snoop_data[c]++;
          if (clusters[c].vif.rspu_valid && clusters[c].vif.rspu_opcode == RSPU_SNP_RESP) cover_snoop_resp[c]++;
          if (clusters[c].vif.rspu_valid && clusters[c].vif.rspu_opcode == RSPU_COMP_ACK)
            cover_comp_ack[c] = cycle;
          if (clusters[c].vif.datd_valid && clusters[c].vif.datd_opcode == DATD_COMP_DATA &&
              clusters[c].vif.datd_beat == BEATS - 1)
            cover_comp_data[c] = cycle;
          if (clusters[c].vif.rspd_valid && clusters[c].vif.rspd_opcode == RSPD_INV_ACK)
            cover_inv_acks[c].push_back(cycle);
        end
        if (memory.vif.wvalid && memory.vif.wready) cover_mem_strb.push_back(memory.vif.wstrb);
        for (int p = 0; p < num_io; p++)
          if (masters[p].vif.wvalid && masters[p].vif.wready) cover_w_beats[p]++;
      end
    endtask

    function void cover_clear();
      for (int c = 0; c < num_clusters; c++) begin
        cover_snoop_data[c] = 0;
        cover_snoop_resp[c] = 0;
      end
      cover_mem_strb.delete();
    endfunction

    task automatic test_cover_points();
      start_up();
      cover_watching = 1;
      fork
        cover_watch();
      join_none
      cover_victims();
      cover_inv_ack_order();
      cover_clean_unique_lost();
      io_take_port(0);
      cover_partial_write(0);
      cover_fixed_unaligned(0);
      io_give_back(0);
      cover_write_order();
      cover_watching = 0;
      wait_cycles(2);
      final_check();
    endtask

    // VICTIMS BY LINE STATE
    // Eight lines fill a set in one cluster, so the ninth miss must take one of them. It runs first,
    // while no other line is held.
    task automatic cover_victims();
      int holder = 0;
      int reader = 1;
      for (int kind = 0; kind < 3; kind++) begin
        automatic int unsigned set = 12'h0c3 + kind * 12'h111;
        automatic string step = kind == 0 ? "victim of an S line" : kind == 1 ? "victim of a clean U line" :
                                "victim of a dirty U line";
        automatic int held = 0;
        eh_tb_cl_req request;
        for (int tag = 1; tag <= NUM_WAYS; tag++) begin
          op(holder, kind == 0 ? REQ_READ_SHARED : REQ_READ_UNIQUE, line_in_set(set, 'h200 + tag), request);
          if (kind == 2) clusters[holder].store(line_in_set(set, 'h200 + tag), tag % BEATS);
        end
        wait_quiet();
        mark();
        op(reader, REQ_READ_SHARED, line_in_set(set, 'h200 + NUM_WAYS + 1), request);
        expect_grant(step, request, CST_SC, 0, 1);
        expect_step(step, 1, kind == 2, holder, kind == 0 ? SNP_INV : SNP_UNIQUE);
        for (int tag = 1; tag <= NUM_WAYS; tag++)
          held += clusters[holder].state_of(line_in_set(set, 'h200 + tag)) != CST_I;
        expect_value({step, ": lines of the set left in the holder"}, held, NUM_WAYS - 1);
      end
    endtask

    // INVACKS BEFORE AND AFTER THE COMPDATA
    // Memory answers in 24 cycles, so prompt sharers' InvAcks come first. Sharers that hold their
    // snoops for 200 cycles put them after it.
    task automatic cover_inv_ack_order();
      int requester = 0;
      int sharers[2] = '{1, 2};
      for (int late = 0; late < 2; late++) begin
        automatic line_t line = fresh_line();
        automatic string step = late ? "InvAcks after the CompData" : "InvAcks before the CompData";
        eh_tb_cl_req request;
        foreach (sharers[i]) op(sharers[i], REQ_READ_SHARED, line, request);
        wait_quiet();
        mark();
        foreach (sharers[i]) clusters[sharers[i]].snoop_wait = late ? 200 : 0;
        cover_inv_acks[requester].delete();
        op(requester, REQ_READ_UNIQUE, line, request);
        foreach (sharers[i]) clusters[sharers[i]].snoop_wait = 0;
        expect_grant(step, request, CST_UC, 2, 1);
        expect_step(step, 1, 0, sharers[0], SNP_INV, sharers[1], SNP_INV);
        expect_value({step, ": InvAcks relayed"}, cover_inv_acks[requester].size(), 2);
        for (int i = 0; i < cover_inv_acks[requester].size(); i++)
          if (late ? cover_inv_acks[requester][i] <= cover_comp_data[requester] :
                     cover_inv_acks[requester][i] >= cover_comp_data[requester])
            fail($sformatf("%s: InvAck in cycle %0d, last CompData beat in cycle %0d", step,
                           cover_inv_acks[requester][i], cover_comp_data[requester]));
      end
    endtask

    // CLEANUNIQUE WITHOUT A COPY, LINE U ELSEWHERE
    // The other sharer's ReadUnique is sent a cycle or more ahead, so it is allocated first and its
    // SnpInv takes the requester's copy while the CleanUnique waits behind it on the line.
    task automatic cover_clean_unique_lost();
      int requester = 0;
      int owner = 1;
      for (int gap = 1; gap <= 3; gap++) begin
        automatic line_t line = fresh_line();
        automatic string step = $sformatf("CleanUnique losing its copy, gap %0d", gap);
        eh_tb_cl_req request, unique_request;
        op(requester, REQ_READ_SHARED, line, request);
        op(owner, REQ_READ_SHARED, line, request);
        wait_quiet();
        mark();
        @(negedge ctl.clk);
        unique_request = clusters[owner].start(REQ_READ_UNIQUE, line);
        wait_cycles(gap);
        request = clusters[requester].start(REQ_CLEAN_UNIQUE, line);
        wait_done(unique_request, step);
        wait_done(request, step);
        expect_grant({step, ", ReadUnique"}, unique_request, CST_UC, 1, 1);
        expect_grant(step, request, CST_UC, 0, 1);
        expect_step(step, 1, 0, requester, SNP_INV, owner, SNP_FWD_UNIQUE);
        expect_state(step, owner, line, CST_I);
        void'(clusters[requester].load(line));
      end

      // the owner's copy is dirty, so the forward grants UD
      begin
        automatic line_t line = fresh_line();
        automatic string step = "CleanUnique without a copy, line UD elsewhere";
        eh_tb_cl_req request;
        op(owner, REQ_READ_UNIQUE, line, request);
        clusters[owner].store(line, 2);
        wait_quiet();
        mark();
        op(requester, REQ_CLEAN_UNIQUE, line, request);
        expect_grant(step, request, CST_UD, 0, 1);
        expect_step(step, 0, 0, owner, SNP_FWD_UNIQUE);
        expect_state(step, owner, line, CST_I);
        void'(clusters[requester].load(line));
      end
    endtask

    // PARTIAL I/O WRITE BY LINE STATE
    // An owner's SnpRespData makes the home write the merged line whole. Every other case writes only the
    // strobed bytes.
    task automatic cover_partial_write(int p);
      int holder = 2 % num_clusters;
      int other = 3 % num_clusters;
      io_shape_t shape = '{addr: 'h14, len: 3, size: 2, burst: IO_INCR};
      logic [STRB_W-1:0] written[BEATS];
      for (int kind = 0; kind < 4; kind++) begin
        automatic line_t line = fresh_line();
        automatic io_shape_t s = shape;
        automatic string what;
        automatic logic [DATA_W-1:0] data[$];
        automatic logic [STRB_W-1:0] strb[$];
        automatic logic [1:0] resp;
        automatic eh_tb_io_write pending[$];
        eh_tb_cl_req request;
        s.addr += line * 64;
        case (kind)
          0: begin
            what = "partial write, owner returns data";
            op(holder, REQ_READ_UNIQUE, line, request);
            clusters[holder].store(line, 0);
            clusters[holder].store(line, 3);
          end
          1: begin
            what = "partial write, owner returns none";
            op(holder, REQ_READ_UNIQUE, line, request);
          end
          2: begin
            what = "partial write, line S";
            op(holder, REQ_READ_SHARED, line, request);
            op(other, REQ_READ_SHARED, line, request);
          end
          default: what = "partial write, line I";
        endcase

        io_random_beats(s, 0, data, strb);
        foreach (written[b]) written[b] = '0;
        for (int unsigned n = 0; n <= s.len; n++)
          written[io_beat_addr(s, n) % 64 / 16] |= strb[n] & io_beat_lanes(s, n);
        wait_quiet();
        mark();
        cover_clear();
        io_golden_write(s, data, strb, pending);
        io_send_write(p, kind, s, data, strb, resp);
        foreach (pending[k]) golden.io_write_end(pending[k]);
        if (resp != RESP_OKAY) fail($sformatf("%s: BRESP %0d", what, resp));
        case (kind)
          0, 1: expect_step(what, 0, 1, holder, SNP_UNIQUE);
          2: expect_step(what, 0, 1, holder, SNP_INV, other, SNP_INV);
          default: expect_step(what, 0, 1);
        endcase
        expect_value({what, ": SnpRespData beats"}, cover_snoop_data[holder], kind == 0 ? BEATS : 0);
        expect_value({what, ": SnpResp flits"}, cover_snoop_resp[holder], kind == 1);
        expect_value({what, ": memory W beats"}, cover_mem_strb.size(), BEATS);
        foreach (cover_mem_strb[b]) begin
          logic [STRB_W-1:0] expected = kind == 0 ? '1 : written[b];
          if (b < BEATS && cover_mem_strb[b] !== expected)
            fail($sformatf("%s: memory beat %0d WSTRB %h, expected %h", what, b, cover_mem_strb[b], expected));
        end
        expect_state(what, holder, line, CST_I);
        expect_state(what, other, line, CST_I);
        if (memory.line_of_image(line) !== golden.get(line))
          fail($sformatf("%s: memory line 0x%07h does not hold the write", what, line));
      end
    endtask

    // FIXED BURSTS AT AN UNALIGNED ADDRESS
    // Every beat uses the same lanes, from the address up to the next boundary of the beat size, and the
    // last beat wins.
    task automatic cover_fixed_unaligned(int p);
      int holder = 1;
      io_shape_t shapes[3];
      shapes[0] = '{addr: 'h2B, len: 3, size: 2, burst: IO_FIXED};
      shapes[1] = '{addr: 'h07, len: 1, size: 4, burst: IO_FIXED};
      shapes[2] = '{addr: 'h35, len: 5, size: 1, burst: IO_FIXED};
      foreach (shapes[i]) begin
        for (int dirty = 0; dirty < 2; dirty++) begin
          automatic line_t line = fresh_line();
          automatic io_shape_t s = shapes[i];
          automatic string what = $sformatf("FIXED at 0x%02h size %0d, %s", s.addr, s.size,
                                            dirty ? "line dirty in a cluster" : "line not held");
          automatic logic [DATA_W-1:0] data[$];
          automatic logic [STRB_W-1:0] strb[$];
          automatic logic [1:0] resp;
          automatic logic [DATA_W-1:0] rdata[$];
          automatic logic [1:0] rresp[$];
          automatic eh_tb_io_write pending[$];
          eh_tb_cl_req request;
          s.addr += line * 64;
          if (dirty) begin
            op(holder, REQ_READ_UNIQUE, line, request);
            clusters[holder].store(line, 1);
          end
          wait_quiet();
          mark();
          io_send_read(p, i, s, rdata, rresp);
          io_check_read({what, ", read"}, s, rdata, rresp);
          if (dirty) expect_step({what, ", read"}, 0, 1, holder, SNP_SHARED);
          else expect_step({what, ", read"}, 1, 0);

          io_random_beats(s, 0, data, strb);
          io_golden_write(s, data, strb, pending);
          io_send_write(p, i, s, data, strb, resp);
          foreach (pending[k]) golden.io_write_end(pending[k]);
          if (resp != RESP_OKAY) fail($sformatf("%s: BRESP %0d", what, resp));
          if (dirty) expect_step({what, ", write"}, 0, 1, holder, SNP_INV);
          else expect_step({what, ", write"}, 0, 1);
          io_send_read(p, i, s, rdata, rresp);
          io_check_read({what, ", read back"}, s, rdata, rresp);
          expect_step({what, ", read back"}, 1, 0);
        end
      end
    endtask

    // TWO I/O WRITES OF ONE ID, THE FIRST BEHIND AN OPEN CLUSTER REQUEST
    // The reader holds back its CompAck, so the first write waits on its line with both writes' data in
    // the port. The sharer of the second line must see its SnpInv only after the reader's InvAck for the
    // first line has left.
    task automatic cover_write_order();
      int reader = 1;
      int sharer = 2 % num_clusters;
      int hold = 300;
      int ports[$] = '{0, num_io - 1};
      foreach (ports[i]) begin
        automatic int p = ports[i];
        automatic line_t first = fresh_line();
        automatic line_t second = fresh_line();
        automatic string step = $sformatf("two writes of one ID on port %0d", p);
        automatic int unsigned beats_before;
        automatic int unsigned ack_cycle;
        automatic int unsigned first_answer;
        automatic int unsigned second_snoop;
        eh_tb_cl_req request;
        eh_tb_io_txn writes[2];
        op(sharer, REQ_READ_SHARED, second, request);
        clusters[reader].log_snoops = 1;
        clusters[sharer].log_snoops = 1;
        clusters[reader].snoop_log.delete();
        clusters[sharer].snoop_log.delete();
        wait_quiet();
        mark();

        clusters[reader].ack_delay = hold;
        request = clusters[reader].start(REQ_READ_SHARED, first);
        wait_done(request, step);
        clusters[reader].ack_delay = 0;
        cover_w_beats[p] = 0;
        writes[0] = masters[p].start_write(first, 9);
        writes[1] = masters[p].start_write(second, 9);
        while (cover_comp_ack[reader] < request.done_cycle && cycle < request.done_cycle + quiet_limit)
          @(negedge ctl.clk);
        ack_cycle = cover_comp_ack[reader];
        beats_before = cover_w_beats[p];
        wait_io(writes[0], step);
        wait_io(writes[1], step);
        expect_step(step, 1, 2, reader, SNP_INV, sharer, SNP_INV);

        if (beats_before != 2 * BEATS)
          fail($sformatf("%s: %0d of %0d W beats were in before the CompAck in cycle %0d", step,
                         beats_before, 2 * BEATS, ack_cycle));
        foreach (clusters[reader].snoop_log[k])
          if (clusters[reader].snoop_log[k].line == first) first_answer = clusters[reader].answer_sent[first];
        foreach (clusters[sharer].snoop_log[k])
          if (clusters[sharer].snoop_log[k].line == second) second_snoop = clusters[sharer].snoop_log[k].arrival;
        if (first_answer == 0 || second_snoop == 0)
          fail($sformatf("%s: no snoop of the first or of the second line", step));
        else if (second_snoop <= first_answer)
          fail($sformatf("%s: SnpInv of the second line in cycle %0d, before the InvAck of the first in cycle %0d",
                         step, second_snoop, first_answer));
        else
          $display("%s: CompAck %0d, first InvAck %0d, second SnpInv %0d", step, ack_cycle, first_answer,
                   second_snoop);
        clusters[reader].log_snoops = 0;
        clusters[sharer].log_snoops = 0;
      end
    endtask

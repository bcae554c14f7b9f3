    // MERGE ORDERS AND THE ID WAIT OF THE SPLIT UNITS
    // One cluster returns its single SNP, RSP down and DAT down buffer up to 40 cycles late, so flits of
    // both slices queue in its link split while it reads, is snooped and evicts lines of both slices at
    // once. One I/O port holds BREADY and RREADY low while bursts of both slices complete, so both
    // slices wait at the I/O split's merges when they rise. Bursts of one ID that alternate between the
    // slices are taken while the ID is still open at the other slice. Every place must show the turn
    // from slice 0 to slice 1 and back, and the port must take such a burst for writes and for reads.
    localparam int unsigned MERGE_PLACES = 5;
    localparam int unsigned MERGE_LINES = 8;
    localparam int unsigned MERGE_BURSTS = 6;
    localparam int unsigned MERGE_HOLD = 300;  // cycles the port's READY stays low
    localparam int unsigned MERGE_DELAY = 40;
    localparam int unsigned MERGE_SNP = 0;
    localparam int unsigned MERGE_RSPD = 1;
    localparam int unsigned MERGE_DATD = 2;
    localparam int unsigned MERGE_R = 3;
    localparam int unsigned MERGE_B = 4;

    int unsigned merge_turns[MERGE_PLACES][2];  // by place, from slice 0 to 1 and from 1 to 0
    int unsigned merge_id_waits[2];  // writes and reads
    bit          merge_watching;

    function void merge_step(int place, ref int last, input int slice);
      if (last >= 0 && last != slice) merge_turns[place][last]++;
      last = slice;
    endfunction

    // Samples 1 ns after each falling edge, when the handshakes of the next rising edge have settled.
    task automatic merge_watch(int c, int p);
      int last[MERGE_PLACES] = '{default: -1};
      int write_slices[int][$];  // slices of the open bursts of each ID, in order
      int read_slices[int][$];
      bit r_open;
      merge_turns    = '{default: 0};
      merge_id_waits = '{default: 0};
      while (merge_watching) begin
        @(negedge ctl.clk);
        #1ns;
        if (clusters[c].vif.snp_valid === 1'b1)
          merge_step(MERGE_SNP, last[MERGE_SNP], slice_of_htid(int'(clusters[c].vif.snp_htid)));
        if (clusters[c].vif.rspd_valid === 1'b1)
          merge_step(MERGE_RSPD, last[MERGE_RSPD], slice_of_htid(int'(clusters[c].vif.rspd_htid)));
        if (clusters[c].vif.datd_valid === 1'b1 && clusters[c].vif.datd_beat == '0)
          merge_step(MERGE_DATD, last[MERGE_DATD], slice_of_htid(int'(clusters[c].vif.datd_htid)));

        if (masters[p].vif.awvalid === 1'b1 && masters[p].vif.awready === 1'b1) begin
          int id = int'(masters[p].vif.awid);
          int slice = slice_of_line(line_t'(masters[p].vif.awaddr >> OFFSET_W));
          if (write_slices.exists(id) && write_slices[id].size() != 0 && write_slices[id][$] != slice)
            merge_id_waits[0]++;
          write_slices[id].push_back(slice);
        end
        if (masters[p].vif.arvalid === 1'b1 && masters[p].vif.arready === 1'b1) begin
          int id = int'(masters[p].vif.arid);
          int slice = slice_of_line(line_t'(masters[p].vif.araddr >> OFFSET_W));
          if (read_slices.exists(id) && read_slices[id].size() != 0 && read_slices[id][$] != slice)
            merge_id_waits[1]++;
          read_slices[id].push_back(slice);
        end
        if (masters[p].vif.bvalid === 1'b1 && masters[p].vif.bready === 1'b1) begin
          int id = int'(masters[p].vif.bid);
          if (write_slices.exists(id) && write_slices[id].size() != 0)
            merge_step(MERGE_B, last[MERGE_B], write_slices[id].pop_front());
        end
        if (masters[p].vif.rvalid === 1'b1 && masters[p].vif.rready === 1'b1) begin
          int id = int'(masters[p].vif.rid);
          if (read_slices.exists(id) && read_slices[id].size() != 0) begin
            if (!r_open) merge_step(MERGE_R, last[MERGE_R], read_slices[id][0]);
            r_open = masters[p].vif.rlast !== 1'b1;
            if (!r_open) void'(read_slices[id].pop_front());
          end
        end
      end
    endtask

    task automatic test_x2_merge_order();
      string       place[MERGE_PLACES] = '{"SNP", "RSP down", "DAT down", "R", "B"};
      int          target = 2;
      int          p = 0;
      line_t       lines[$];
      eh_tb_cl_req requests[$];
      eh_tb_io_txn bursts[$];

      clusters[target].snp_buffers  = 1;
      clusters[target].rspd_buffers = 1;
      clusters[target].datd_buffers = 1;
      clusters[target].credit_delay = MERGE_DELAY;
      start_up();
      merge_watching = 1;
      fork
        merge_watch(target, p);
      join_none

      // CompData of both slices
      for (int i = 0; i < MERGE_LINES; i++) lines.push_back(fresh_line_at(i % NUM_SLICES));
      foreach (lines[i]) requests.push_back(clusters[target].start(REQ_READ_SHARED, lines[i]));
      foreach (requests[i]) wait_done(requests[i], "read of the slow cluster");
      requests.delete();

      // SnpInv of both slices
      foreach (lines[i]) requests.push_back(clusters[3 + i % 4].start(REQ_READ_UNIQUE, lines[i]));
      foreach (requests[i]) wait_done(requests[i], "ReadUnique of a line the slow cluster shares");
      requests.delete();
      lines.delete();

      // Comp of Evicts in both slices
      for (int i = 0; i < MERGE_LINES; i++) begin
        eh_tb_cl_req request;
        lines.push_back(fresh_line_at(i % NUM_SLICES));
        op(target, REQ_READ_SHARED, lines[i], request);
      end
      foreach (lines[i]) requests.push_back(clusters[target].start(REQ_EVICT, lines[i]));
      foreach (requests[i]) wait_done(requests[i], "Evict of the slow cluster");
      requests.delete();
      wait_quiet();

      // B and R of both slices behind a held port
      for (int direction = 0; direction < 2; direction++) begin
        masters[p].ready_low = 100;
        for (int i = 0; i < MERGE_BURSTS; i++) begin
          line_t line = fresh_line_at(i % NUM_SLICES);
          bursts.push_back(direction == 0 ? masters[p].start_write(line, 1 + i) : masters[p].start_read(line, 1 + i));
        end
        wait_cycles(MERGE_HOLD);
        masters[p].ready_low = 0;
        foreach (bursts[i]) wait_io(bursts[i], $sformatf("burst %0d behind the held port", i));
        bursts.delete();
      end

      // one ID across both slices, its first burst held open
      masters[p].ready_low = 100;
      for (int i = 0; i < 4; i++) begin
        bursts.push_back(masters[p].start_write(fresh_line_at(i % NUM_SLICES), 9));
        bursts.push_back(masters[p].start_read(fresh_line_at(i % NUM_SLICES), 10));
      end
      wait_cycles(MERGE_HOLD);
      masters[p].ready_low = 0;
      foreach (bursts[i]) wait_io(bursts[i], $sformatf("burst %0d of one ID across the slices", i));
      wait_quiet();
      merge_watching = 0;
      wait_cycles(2);

      foreach (place[k]) begin
        $display("x2_merge_order: %s turns from slice 0 to 1 %0d, from 1 to 0 %0d", place[k], merge_turns[k][0],
                 merge_turns[k][1]);
        if (merge_turns[k][0] == 0 || merge_turns[k][1] == 0)
          fail($sformatf("%s never turned from one slice to the other in both directions", place[k]));
      end
      $display("x2_merge_order: bursts taken while their ID was open at the other slice, writes %0d, reads %0d",
               merge_id_waits[0], merge_id_waits[1]);
      if (merge_id_waits[0] == 0 || merge_id_waits[1] == 0)
        fail("no write and read burst was taken while its ID was open at the other slice");
      final_check();
    endtask

    // RE-ADMISSION WITH ERR WAYS STANDING
    // The owner's dirty line is lost with its way, the owner is fenced and then re-admitted before
    // software clears the ERR ways. The lost line is not read until then, so memory still holds its
    // old value. Every miss in the set that no live cluster answers must still be served poisoned,
    // whichever cluster asks, until the clear has run.
    task automatic test_model_readmit_poison();
      eh_tb_cl_req request;
      int unsigned set = 12'h5a3;
      line_t kick_line = line_in_set(set, 1);
      line_t dirty = line_in_set(set, 2);
      line_t fence_line = line_in_set(set, 3);
      line_t owner_reader = line_in_set(set, 5);
      line_t after = line_in_set(set, 6);
      int owner = 1;
      int unsigned seen, swept;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      csr_write(REG_TIMEOUT, 32'd256);
      op(owner, REQ_READ_UNIQUE, dirty, request);
      clusters[owner].store(dirty, 2);
      op(2, REQ_READ_SHARED, kick_line, request);
      flip_every_way(set, kick_line, 2, 3 % num_clusters);
      clusters[owner].hang_at = HANG_NOW;
      wait_cycles(4);

      // the broadcast of this miss finds the owner hung and fences it
      golden.set_line(fence_line, golden.get(fence_line), 4'hF);
      op(0, REQ_READ_SHARED, fence_line, request);
      wait_fenced(owner, 4000, seen);
      if (request.poison != 4'hF) fail("a miss in the ERR set at the fence was not poisoned");

      readmit_cluster(owner, swept);

      // re-admitted, ERR ways not yet cleared
      op(0, REQ_READ_SHARED, dirty, request);
      if (request.poison != 4'hF)
        fail("the lost dirty line read after re-admission and before the clear was not poisoned");
      golden.set_line(owner_reader, golden.get(owner_reader), 4'hF);
      op(owner, REQ_READ_SHARED, owner_reader, request);
      if (request.poison != 4'hF)
        fail("the re-admitted cluster's miss in the ERR set before the clear was not poisoned");

      clear_err_ways();
      op(0, REQ_READ_SHARED, after, request);
      if (request.poison != 0) fail("a miss after the ERR clear was poisoned");
      final_check();
    endtask

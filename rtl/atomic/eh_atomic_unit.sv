// Far-atomics unit: read-modify-write of one beat in a tracker's slot, one operation a cycle.
module eh_atomic_unit
  import eh_pkg::*;
  import eh_pe_pkg::rr_pick;
  import eh_pe_pkg::spread_up;
  import eh_pe_pkg::index_of;
(
    input logic clk,
    input logic rst_n,

          eh_atomic_if.unit               atomic,
    input trk_req_t         [NUM_TRK-1:0] entry,

    // OPERANDS AS THE ROUTER LANES WRITE THEM
    eh_upev_if.sink     up,
    eh_lb_wr_if.monitor lane0,
    eh_lb_wr_if.monitor lane1,

    // SLOT ACCESS
    eh_lb_rd_if.reader lbr,
    eh_lb_wr_if.writer lbw
);

  localparam int unsigned LANES = 2;
  localparam int unsigned BANKS = 2;
  localparam int unsigned SLOT_W = TRK_W - 1;
  localparam int unsigned VALUE_W = 64;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ALU_STAGES = 2;  // ALU input to result

  typedef struct packed {
    logic [TRK_W-1:0]  trk;
    logic [BEAT_W-1:0] beat;
    logic [1:0]        word;
    atomic_op_e        op;
    logic              wide;
  } atomic_job_t;

  typedef struct packed {
    logic [TRK_W-1:0]   trk;
    logic [BEAT_W-1:0]  beat;
    logic [DATA_W-1:0]  data;
    logic               poison;
  } atomic_result_t;

  // ---------------------------------------------------------------------------
  // OPERAND STORE
  // ---------------------------------------------------------------------------
  // The operand is copied from the router lane as it is written into beat 0 of the slot. The line
  // read into the slot later overwrites that beat, so the operation takes its operand from here.
  // Both lanes are registered every cycle and the store is written from the register a cycle later,
  // because the lane's write ready comes late through the line buffer's arbitration and must not
  // enable the wide data flops. The store is read only after the line is in, many cycles after the
  // operand.
  logic [ LANES-1:0][DATA_W-1:0] lane_data;
  logic [ LANES-1:0][DATA_W-1:0] lane_data_q;
  logic [ BANKS-1:0]             store_rd_en;
  logic [SLOT_W-1:0]             store_rd_slot;
  logic [ BANKS-1:0][DATA_W-1:0] store_rd_data;

  assign lane_data[0] = lane0.data;
  assign lane_data[1] = lane1.data;

  always_ff @(posedge clk) begin
    lane_data_q <= lane_data;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_operand
    logic              wr_en;
    logic [SLOT_W-1:0] wr_slot;
    logic              wr_lane;
    logic              wr_en_q;
    logic [SLOT_W-1:0] wr_slot_q;
    logic              wr_lane_q;

    always_comb begin
      wr_en   = 1'b0;
      wr_slot = '0;
      wr_lane = 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (up.dat_valid[l] && (up.dat_hdr[l].opcode == DATU_ATOMIC_DATA) &&
            (up.dat_hdr[l].htid[0] == 1'(b))) begin
          wr_en   = 1'b1;
          wr_slot = up.dat_hdr[l].htid[TRK_W-1:1];
          wr_lane = 1'(l);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_en_q <= 1'b0;
      end else begin
        wr_en_q <= wr_en;
      end
    end

    always_ff @(posedge clk) begin
      wr_slot_q <= wr_slot;
      wr_lane_q <= wr_lane;
    end

    eh_sram_2p #(
        .DEPTH(1 << SLOT_W),
        .WIDTH(DATA_W)
    ) u_store (
        .clk    (clk),
        .wr_en  (wr_en_q),
        .wr_addr(wr_slot_q),
        .wr_data(lane_data_q[wr_lane_q]),
        .rd_en  (store_rd_en[b]),
        .rd_addr(store_rd_slot),
        .rd_data(store_rd_data[b])
    );
  end

  // ---------------------------------------------------------------------------
  // PICK
  // ---------------------------------------------------------------------------
  logic        [ NUM_TRK-1:0] pick_grant;
  logic        [   TRK_W-1:0] pick_index;
  logic                       pick_any;
  logic                       pick_load;
  logic        [OFFSET_W-1:2] pick_offset;

  atomic_job_t                request_q;
  logic                       request_valid_q;
  logic                       rd_fire;
  logic                       room;

  // The pick is a prefix OR and the fields are taken with the one-hot grant, which keeps the path from
  // the trackers' flops to the request register short enough for the slow corner.
  // The pointer moves a cycle after the take, spread from the registered grant, because the load waits
  // on the line buffer's ready. The tracker just taken is left out of that cycle's pick.
  logic        [ NUM_TRK-1:0] after_q;  // requesters past the last one taken
  logic        [ NUM_TRK-1:0] taken_q;
  atomic_op_e                 pick_op;
  logic                       pick_wide;

  assign pick_grant = rr_pick(atomic.req & ~taken_q, after_q);
  assign pick_any   = (atomic.req & ~taken_q) != '0;
  assign pick_index = index_of(pick_grant);
  assign pick_load  = pick_any && (!request_valid_q || rd_fire);

  always_comb begin
    pick_offset = '0;
    pick_op     = atomic_op_e'('0);
    pick_wide   = 1'b0;
    for (int t = 0; t < NUM_TRK; t++) begin
      pick_offset = pick_offset | (pick_grant[t] ? entry[t].addr[OFFSET_W-1:2] : '0);
      pick_op     = atomic_op_e'(pick_op | (pick_grant[t] ? entry[t].atomic_op : atomic_op_e'('0)));
      pick_wide   = pick_wide | (pick_grant[t] && entry[t].atomic_size);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_q <= '0;
      taken_q <= '0;
    end else begin
      taken_q <= atomic.take;
      if (taken_q != '0) begin
        after_q <= spread_up(taken_q << 1);
      end
    end
  end

  assign atomic.take = pick_load ? pick_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (pick_load) begin
      request_valid_q <= 1'b1;
    end else if (rd_fire) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      request_q.trk  <= pick_index;
      request_q.beat <= pick_offset[OFFSET_W-1:4];
      request_q.word <= pick_offset[3:2];
      request_q.op   <= pick_op;
      request_q.wide <= pick_wide;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT READ
  // ---------------------------------------------------------------------------
  // Read data cannot be held back, so a read is asked for only while the result FIFO has room for
  // it and for every read still on its way.
  logic        [LB_RD_LAT-1:0] job_valid_q;
  atomic_job_t [LB_RD_LAT-1:0] job_q;
  logic        [  COUNT_W-1:0] fifo_count;
  logic        [  COUNT_W-1:0] reads_out;
  logic        [ALU_STAGES-1:0] alu_valid_q;

  always_comb begin
    reads_out = '0;
    for (int s = 0; s < LB_RD_LAT; s++) begin
      reads_out = reads_out + COUNT_W'(job_valid_q[s]);
    end
    for (int s = 0; s < ALU_STAGES; s++) begin
      reads_out = reads_out + COUNT_W'(alu_valid_q[s]);
    end
  end

  assign room      = (fifo_count + reads_out) < COUNT_W'(FIFO_DEPTH);
  assign lbr.valid = request_valid_q && room;
  assign lbr.trk   = request_q.trk;
  assign lbr.beat  = request_q.beat;
  assign lbr.nocheck = 1'b0;
  assign rd_fire   = lbr.valid && lbr.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= '0;
    end else begin
      job_valid_q <= {job_valid_q[LB_RD_LAT-2:0], rd_fire};
    end
  end

  always_ff @(posedge clk) begin
    job_q <= {job_q[LB_RD_LAT-2:0], request_q};
  end

  // the operand is read one cycle ahead of the slot data, the store's own latency
  for (genvar b = 0; b < BANKS; b++) begin : g_operand_read
    assign store_rd_en[b] = job_valid_q[LB_RD_LAT-2] && (job_q[LB_RD_LAT-2].trk[0] == 1'(b));
  end
  assign store_rd_slot = job_q[LB_RD_LAT-2].trk[TRK_W-1:1];

  // ---------------------------------------------------------------------------
  // OPERATION
  // ---------------------------------------------------------------------------
  atomic_job_t                  job;
  logic           [ DATA_W-1:0] operand;
  logic           [VALUE_W-1:0] old_value;
  logic           [ DATA_W-1:0] new_beat;
  atomic_result_t               result;
  logic           [ALU_STAGES-1:0][ TRK_W-1:0] alu_trk_q;
  logic           [ALU_STAGES-1:0][BEAT_W-1:0] alu_beat_q;
  logic           [ALU_STAGES-1:0]             alu_poison_q;

  assign job = job_q[LB_RD_LAT-1];
  assign operand = store_rd_data[job.trk[0]];

  eh_atomic_alu u_alu (
      .clk      (clk),
      .op       (job.op),
      .wide     (job.wide),
      .word     (job.word),
      .beat     (lbr.rdata),
      .operand  (operand),
      .old_value(old_value),
      .new_beat (new_beat)
  );

  // a poisoned beat is written back poisoned, whatever the operation made of it
  // job and poison wait beside the ALU's stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_valid_q <= '0;
    end else begin
      alu_valid_q <= {alu_valid_q[ALU_STAGES-2:0], lbr.rvalid};
    end
  end

  always_ff @(posedge clk) begin
    alu_trk_q    <= {alu_trk_q[ALU_STAGES-2:0], job.trk};
    alu_beat_q   <= {alu_beat_q[ALU_STAGES-2:0], job.beat};
    alu_poison_q <= {alu_poison_q[ALU_STAGES-2:0], lbr.rpoison};
  end

  assign result.trk       = alu_trk_q[ALU_STAGES-1];
  assign result.beat      = alu_beat_q[ALU_STAGES-1];
  assign result.data      = new_beat;
  assign result.poison    = alu_poison_q[ALU_STAGES-1];

  // ---------------------------------------------------------------------------
  // SLOT WRITE
  // ---------------------------------------------------------------------------
  atomic_result_t head;
  logic           fifo_empty;
  logic           push_result;
  logic           wr_fire;

  assign push_result = alu_valid_q[ALU_STAGES-1];

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH($bits(atomic_result_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_results (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push_result),
      .wdata(result),
      .pop  (wr_fire),
      .rdata(head),
      .empty(fifo_empty),
      .full (),
      .count(fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign lbw.valid  = !fifo_empty;
  assign lbw.trk    = head.trk;
  assign lbw.beat   = head.beat;
  assign lbw.data   = head.data;
  assign lbw.poison = head.poison;
  assign wr_fire    = lbw.valid && lbw.ready;

  // ---------------------------------------------------------------------------
  // OLD VALUES AND DONE
  // ---------------------------------------------------------------------------
  // The old value is written as the result enters the FIFO, not when the slot write leaves it. The
  // write's ready comes through the line buffer's arbitration from the other writers, and its enable
  // on all trackers' old values did not fit behind it. A tracker has one operation at a time, so its
  // old value is already in place when done rises, and nothing reads it before.
  always_ff @(posedge clk) begin
    if (push_result) begin
      atomic.old_value[result.trk]  <= old_value;
      atomic.old_poison[result.trk] <= result.poison;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      atomic.done <= '0;
    end else begin
      atomic.done <= wr_fire ? (NUM_TRK'(1) << head.trk) : '0;
    end
  end

endmodule

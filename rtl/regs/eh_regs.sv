// APB4 register block of the home node.
module eh_regs
  import eh_pkg::*;
  import eh_csr_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2,
    parameter int unsigned SLICE        = 0,
    parameter int unsigned SCRUB_PERIOD_RESET = 36
) (
    input  logic                           clk,
    input  logic                           rst_n,
           eh_alloc_if.init                init,
           eh_csr_if.regs                  csr,
           eh_walk_if.regs                 walk,
           eh_fence_if.regs                fence,
           eh_inject_if.regs               inject,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic          [APB_ADDR_W-1:0] apb_paddr,
    input  logic          [APB_DATA_W-1:0] apb_pwdata,
    input  logic          [APB_STRB_W-1:0] apb_pstrb,
    input  logic          [APB_PROT_W-1:0] apb_pprot,
    output logic          [APB_DATA_W-1:0] apb_prdata,
    output logic                           apb_pready,
    output logic                           apb_pslverr
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned HIGH_W = COUNTER_W - APB_DATA_W;

  // WORD OFFSETS
  localparam logic [WORD_W-1:0] ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] VERSION = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] BUILD = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] SLICE_ID = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] CTRL = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] STATUS = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] IRQ_STATUS = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] IRQ_ENABLE = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] TIMEOUT = WORD_W'(12'h040 >> 2);
  localparam logic [WORD_W-1:0] SCRUB_CTRL = WORD_W'(12'h044 >> 2);
  localparam logic [WORD_W-1:0] SCRUB_PERIOD = WORD_W'(12'h048 >> 2);
  localparam logic [WORD_W-1:0] SCRUB_STATUS = WORD_W'(12'h04C >> 2);
  localparam logic [WORD_W-1:0] ERR_WAY_CLEAR = WORD_W'(12'h060 >> 2);
  localparam logic [WORD_W-1:0] ERR_WAY_STATUS = WORD_W'(12'h064 >> 2);
  localparam logic [WORD_W-1:0] FENCE_STATUS = WORD_W'(12'h080 >> 2);
  localparam logic [WORD_W-1:0] FENCE_FORCE = WORD_W'(12'h084 >> 2);
  localparam logic [WORD_W-1:0] READMIT = WORD_W'(12'h088 >> 2);
  localparam logic [WORD_W-1:0] ERR_CLEAR = WORD_W'(12'h100 >> 2);
  localparam logic [WORD_W-1:0] ERR_FENCE_LINE = WORD_W'(12'h150 >> 2);
  localparam logic [WORD_W-1:0] INJ_FILT_TARGET = WORD_W'(12'h180 >> 2);
  localparam logic [WORD_W-1:0] INJ_FILT_BITS = WORD_W'(12'h184 >> 2);
  localparam logic [WORD_W-1:0] INJ_LB_TARGET = WORD_W'(12'h188 >> 2);
  localparam logic [WORD_W-1:0] INJ_LB_BITS = WORD_W'(12'h18C >> 2);
  localparam logic [WORD_W-1:0] INJ_CTRL = WORD_W'(12'h190 >> 2);
  localparam logic [WORD_W-1:0] CNT_CTRL = WORD_W'(12'h200 >> 2);
  localparam logic [WORD_W-1:0] CNT_CLEAR = WORD_W'(12'h204 >> 2);
  localparam logic [WORD_W-1:0] CNT_OVERFLOW = WORD_W'(12'h208 >> 2);
  localparam logic [WORD_W-1:0] CNT_SEL_BASE = WORD_W'(12'h220 >> 2);  // one word per counter
  localparam logic [WORD_W-1:0] CNT_VALUE_BASE = WORD_W'(12'h240 >> 2);  // LO and HI per counter

  // error records in map order, COUNT at 8k, FIRST at 8k + 4
  localparam logic [WORD_W-1:0] RECORD_WORD[ERR_KINDS] = '{
      WORD_W'(12'h110 >> 2),
      WORD_W'(12'h118 >> 2),
      WORD_W'(12'h120 >> 2),
      WORD_W'(12'h128 >> 2),
      WORD_W'(12'h130 >> 2),
      WORD_W'(12'h140 >> 2),
      WORD_W'(12'h148 >> 2),
      WORD_W'(12'h154 >> 2)
  };

  // CONSTANTS
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4548_4E00;  // "EHN"
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd2;
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = TIMEOUT_W'(1024);
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_MIN = TIMEOUT_W'(16);
  localparam logic [SCRUB_PERIOD_W-1:0] SCRUB_PERIOD_MIN = SCRUB_PERIOD_W'(8);
  localparam int unsigned PASSES_W = 16;
  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);

  logic [    WORD_W-1:0]                 word;
  logic                                  write;
  logic                                  setup_read;
  logic [APB_DATA_W-1:0]                 byte_mask;
  logic [APB_DATA_W-1:0]                 strobed;  // write data where PSTRB is set
  logic [APB_DATA_W-1:0]                 merged;  // write data over the old value where PSTRB is clear
  logic [APB_DATA_W-1:0]                 ctrl_q;
  logic [     IRQ_W-1:0]                 irq_enable_q;
  logic [ TIMEOUT_W-1:0]                 timeout_q;
  logic                                  scrub_en_q;
  logic [SCRUB_PERIOD_W-1:0]             scrub_period_q;
  logic [  PASSES_W-1:0]                 passes_q;
  logic                                  clear_start_q;
  logic [MAX_CLUSTERS-1:0]               swept_q;
  logic [MAX_CLUSTERS-1:0]               force_q;
  logic [MAX_CLUSTERS-1:0]               readmit_q;
  logic [    SET_W-1:0]                  inj_set_q;
  logic [    WAY_W-1:0]                  inj_way_q;
  logic                                  inj_any_set_q;
  logic [FILTER_BIT_W-1:0]               inj_filt_bit0_q;
  logic [FILTER_BIT_W-1:0]               inj_filt_bit1_q;
  logic                                  inj_filt_two_q;
  logic [    TRK_W-1:0]                  inj_trk_q;
  logic [   BEAT_W-1:0]                  inj_beat_q;
  logic [  LB_BIT_W-1:0]                 inj_lb_bit0_q;
  logic [  LB_BIT_W-1:0]                 inj_lb_bit1_q;
  logic                                  inj_lb_two_q;
  logic                                  filt_arm_q;
  logic                                  lb_arm_q;
  logic [NUM_COUNTERS-1:0]               cnt_enable_q;
  logic                                  cnt_freeze_q;
  logic [NUM_COUNTERS-1:0][EVENT_W-1:0]  cnt_event_q;
  logic [NUM_COUNTERS-1:0][NUM_AGENTS-1:0] cnt_agents_q;
  logic [NUM_COUNTERS-1:0][HIGH_W-1:0]   cnt_high_q;  // HI as it was when LO was read
  logic                                  sel_hit;
  logic [$clog2(NUM_COUNTERS)-1:0]       sel_index;
  logic                                  value_hit;
  logic [$clog2(NUM_COUNTERS)-1:0]       value_index;
  logic                                  value_high;
  logic                                  ready_q;
  logic [APB_DATA_W-1:0]                 read_data;
  logic                                  read_hit;
  logic [APB_DATA_W-1:0]                 rdata_q;
  logic                                  slverr_q;
  logic [ ERR_KINDS-1:0][APB_DATA_W-1:0] count_word;
  logic [ ERR_KINDS-1:0][APB_DATA_W-1:0] first_word;
  logic [APB_DATA_W-1:0]                 fence_status;
  logic                                  unused_apb;

  assign unused_apb = ^{apb_pprot, apb_paddr[1:0]};

  // ACCESS DECODE
  assign word       = apb_paddr[APB_ADDR_W-1:2];
  assign write      = apb_psel && apb_penable && apb_pwrite && apb_pready;
  assign setup_read = apb_psel && !apb_penable && !apb_pwrite;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[b*8+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign strobed = apb_pwdata & byte_mask;

  // counter words: eight SEL words, then LO and HI of each counter
  assign sel_hit     = word[WORD_W-1:3] == CNT_SEL_BASE[WORD_W-1:3];
  assign sel_index   = word[2:0];
  assign value_hit   = word[WORD_W-1:4] == CNT_VALUE_BASE[WORD_W-1:4];
  assign value_index = word[3:1];
  assign value_high  = word[0];

  // WRITABLE REGISTERS
  always_comb begin
    merged = '0;
    unique case (word)
      CTRL:            merged = ctrl_q;
      IRQ_ENABLE:      merged = APB_DATA_W'(irq_enable_q);
      TIMEOUT:         merged = APB_DATA_W'(timeout_q);
      SCRUB_CTRL:      merged = APB_DATA_W'(scrub_en_q);
      SCRUB_PERIOD:    merged = APB_DATA_W'(scrub_period_q);
      INJ_FILT_TARGET: merged = {15'd0, inj_any_set_q, 1'b0, inj_way_q, SET_FIELD_W'(inj_set_q)};
      INJ_FILT_BITS:   merged = {15'd0, inj_filt_two_q, 3'd0, inj_filt_bit1_q, 3'd0, inj_filt_bit0_q};
      INJ_LB_TARGET:   merged = {22'd0, inj_beat_q, 3'd0, inj_trk_q};
      INJ_LB_BITS:     merged = {15'd0, inj_lb_two_q, inj_lb_bit1_q, inj_lb_bit0_q};
      CNT_CTRL:        merged = {23'd0, cnt_freeze_q, cnt_enable_q};
      default:         merged = sel_hit ? {6'd0, cnt_agents_q[sel_index], 11'd0, cnt_event_q[sel_index]} : '0;
    endcase
    merged = (merged & ~byte_mask) | strobed;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q          <= '0;
      irq_enable_q    <= '0;
      timeout_q       <= TIMEOUT_RESET;
      scrub_en_q      <= 1'b1;
      scrub_period_q  <= SCRUB_PERIOD_W'(SCRUB_PERIOD_RESET);
      inj_set_q       <= '0;
      inj_way_q       <= '0;
      inj_any_set_q   <= 1'b0;
      inj_filt_bit0_q <= '0;
      inj_filt_bit1_q <= '0;
      inj_filt_two_q  <= 1'b0;
      inj_trk_q       <= '0;
      inj_beat_q      <= '0;
      inj_lb_bit0_q   <= '0;
      inj_lb_bit1_q   <= '0;
      inj_lb_two_q    <= 1'b0;
      cnt_enable_q    <= '0;
      cnt_freeze_q    <= 1'b0;
      cnt_event_q     <= '0;
      cnt_agents_q    <= '1;
    end else if (write) begin
      unique case (word)
        CTRL:         ctrl_q <= merged;
        IRQ_ENABLE:   irq_enable_q <= merged[IRQ_W-1:0];
        TIMEOUT:      timeout_q <= merged[TIMEOUT_W-1:0];
        SCRUB_CTRL:   scrub_en_q <= merged[0];
        SCRUB_PERIOD: scrub_period_q <= merged[SCRUB_PERIOD_W-1:0];
        INJ_FILT_TARGET: begin
          inj_set_q     <= merged[SET_W-1:0];
          inj_way_q     <= merged[14:12];
          inj_any_set_q <= merged[16];
        end
        INJ_FILT_BITS: begin
          inj_filt_bit0_q <= merged[4:0];
          inj_filt_bit1_q <= merged[12:8];
          inj_filt_two_q  <= merged[16];
        end
        INJ_LB_TARGET: begin
          inj_trk_q  <= merged[TRK_W-1:0];
          inj_beat_q <= merged[9:8];
        end
        INJ_LB_BITS: begin
          inj_lb_bit0_q <= merged[7:0];
          inj_lb_bit1_q <= merged[15:8];
          inj_lb_two_q  <= merged[16];
        end
        CNT_CTRL: begin
          cnt_enable_q <= merged[NUM_COUNTERS-1:0];
          cnt_freeze_q <= merged[8];
        end
        default: begin
          if (sel_hit) begin
            cnt_event_q[sel_index]  <= merged[EVENT_W-1:0];
            cnt_agents_q[sel_index] <= merged[16+:NUM_AGENTS];
          end
        end
      endcase
    end
  end

  // ACTIONS
  // Pulses to other units leave a register, so no APB input path reaches into them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_start_q <= 1'b0;
      force_q       <= '0;
      readmit_q     <= '0;
    end else begin
      clear_start_q <= write && word == ERR_WAY_CLEAR && strobed[0];
      force_q       <= (write && word == FENCE_FORCE) ? strobed[MAX_CLUSTERS-1:0] & CLUSTER_MASK : '0;
      readmit_q     <= (write && word == READMIT) ? strobed[MAX_CLUSTERS-1:0] & swept_q : '0;
    end
  end

  // A new arm written in the cycle the last one is applied stays armed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filt_arm_q <= 1'b0;
      lb_arm_q   <= 1'b0;
    end else begin
      filt_arm_q <= (filt_arm_q && !inject.filt_done) || (write && word == INJ_CTRL && strobed[0]);
      lb_arm_q   <= (lb_arm_q && !inject.lb_done) || (write && word == INJ_CTRL && strobed[1]);
    end
  end

  // STATUS
  // SWEPT is kept only while the cluster is fenced, so re-admission clears it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passes_q <= '0;
      swept_q  <= '0;
    end else begin
      if (walk.scrub_pass && passes_q != '1) begin
        passes_q <= passes_q + 1'b1;
      end
      swept_q  <= fence.fenced & CLUSTER_MASK & (swept_q | walk.sweep_done);
    end
  end

  // HI of a counter is held from the setup phase of its LO read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_high_q <= '0;
    end else if (setup_read && value_hit && !value_high) begin
      cnt_high_q[value_index] <= csr.cnt_value[value_index][COUNTER_W-1:APB_DATA_W];
    end
  end

  // OUTPUTS TO THE UNITS
  assign fence.limit         = (timeout_q < TIMEOUT_MIN) ? TIMEOUT_MIN : timeout_q;
  assign fence.force_fence   = force_q;
  assign fence.readmit_req   = readmit_q;
  assign walk.scrub_en       = scrub_en_q;
  assign walk.scrub_period   = (scrub_period_q < SCRUB_PERIOD_MIN) ? SCRUB_PERIOD_MIN : scrub_period_q;
  assign walk.clear_start    = clear_start_q;
  assign inject.filt_arm     = filt_arm_q;
  assign inject.filt_any_set = inj_any_set_q;
  assign inject.filt_set     = inj_set_q;
  assign inject.filt_way     = inj_way_q;
  assign inject.filt_bit0    = inj_filt_bit0_q;
  assign inject.filt_bit1    = inj_filt_bit1_q;
  assign inject.filt_two     = inj_filt_two_q;
  assign inject.lb_arm       = lb_arm_q;
  assign inject.lb_trk       = inj_trk_q;
  assign inject.lb_beat      = inj_beat_q;
  assign inject.lb_bit0      = inj_lb_bit0_q;
  assign inject.lb_bit1      = inj_lb_bit1_q;
  assign inject.lb_two       = inj_lb_two_q;

  // Clears reach the manager and the counters in the access cycle itself, so a read right after the
  // write sees them.
  assign csr.irq_enable         = irq_enable_q;
  assign csr.irq_clear          = (write && word == IRQ_STATUS) ? strobed[IRQ_W-1:0] : '0;
  assign csr.err_clear          = (write && word == ERR_CLEAR) ? strobed[ERR_KINDS-1:0] : '0;
  assign csr.cnt_enable         = cnt_enable_q;
  assign csr.cnt_freeze         = cnt_freeze_q;
  assign csr.cnt_event          = cnt_event_q;
  assign csr.cnt_agents         = cnt_agents_q;
  assign csr.cnt_clear          = (write && word == CNT_CLEAR) ? strobed[NUM_COUNTERS-1:0] : '0;
  assign csr.cnt_overflow_clear = (write && word == CNT_OVERFLOW) ? strobed[NUM_COUNTERS-1:0] : '0;

  // READ MUX
  for (genvar k = 0; k < ERR_KINDS; k++) begin : g_record
    assign count_word[k] = APB_DATA_W'(csr.record[k].count);
    assign first_word[k] = {
      csr.record[k].valid,
      csr.record[k].overflow,
      (APB_DATA_W - 2 - ERR_INFO_W)'(0),
      csr.record[k].info
    };
  end

  assign fence_status = {
    fence.armed & CLUSTER_MASK, swept_q, 7'd0, walk.sweep_busy, fence.fenced & CLUSTER_MASK
  };

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    unique case (word)
      ID:              read_data = ID_VALUE;
      VERSION:         read_data = APB_DATA_W'({VERSION_MAJOR, VERSION_MINOR});
      BUILD:           read_data = {8'd0, 8'(NUM_TRK), 8'(NUM_IO_PORTS), 8'(NUM_CLUSTERS)};
      SLICE_ID:        read_data = {16'd0, 8'(NUM_SLICES), 8'(SLICE)};
      CTRL:            read_data = ctrl_q;
      STATUS:          read_data = APB_DATA_W'(init.init_done);
      IRQ_STATUS:      read_data = APB_DATA_W'(csr.irq_status);
      IRQ_ENABLE:      read_data = APB_DATA_W'(irq_enable_q);
      TIMEOUT:         read_data = APB_DATA_W'(timeout_q);
      SCRUB_CTRL:      read_data = APB_DATA_W'(scrub_en_q);
      SCRUB_PERIOD:    read_data = APB_DATA_W'(scrub_period_q);
      SCRUB_STATUS:    read_data = APB_DATA_W'(passes_q);
      ERR_WAY_CLEAR:   read_data = '0;
      ERR_WAY_STATUS:  read_data = APB_DATA_W'({walk.err_parked, walk.clear_busy || clear_start_q});
      FENCE_STATUS:    read_data = fence_status;
      FENCE_FORCE:     read_data = '0;
      READMIT:         read_data = '0;
      ERR_CLEAR:       read_data = '0;
      ERR_FENCE_LINE:  read_data = APB_DATA_W'(csr.fence_line);
      INJ_FILT_TARGET: read_data = {15'd0, inj_any_set_q, 1'b0, inj_way_q, SET_FIELD_W'(inj_set_q)};
      INJ_FILT_BITS:   read_data = {15'd0, inj_filt_two_q, 3'd0, inj_filt_bit1_q, 3'd0, inj_filt_bit0_q};
      INJ_LB_TARGET:   read_data = {22'd0, inj_beat_q, 3'd0, inj_trk_q};
      INJ_LB_BITS:     read_data = {15'd0, inj_lb_two_q, inj_lb_bit1_q, inj_lb_bit0_q};
      INJ_CTRL:        read_data = {30'd0, lb_arm_q, filt_arm_q};
      CNT_CTRL:        read_data = {23'd0, cnt_freeze_q, cnt_enable_q};
      CNT_CLEAR:       read_data = '0;
      CNT_OVERFLOW:    read_data = APB_DATA_W'(csr.cnt_overflow);
      default: begin
        read_hit = 1'b0;
        for (int k = 0; k < ERR_KINDS; k++) begin
          if (word == RECORD_WORD[k]) begin
            read_data = count_word[k];
            read_hit  = 1'b1;
          end
          if (word == RECORD_WORD[k] + 1'b1) begin
            read_data = first_word[k];
            read_hit  = 1'b1;
          end
        end
        if (sel_hit) begin
          read_data = {6'd0, cnt_agents_q[sel_index], 11'd0, cnt_event_q[sel_index]};
          read_hit  = 1'b1;
        end
        if (value_hit) begin
          read_data = value_high ? APB_DATA_W'(cnt_high_q[value_index])
                                 : csr.cnt_value[value_index][APB_DATA_W-1:0];
          read_hit  = 1'b1;
        end
      end
    endcase
  end

  // RESPONSE
  // Read data and the error are registered in every selected cycle, so the access phase returns what the
  // setup phase decoded, or after a wait state what the cycle before decoded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q  <= 1'b0;
      slverr_q <= 1'b0;
      rdata_q  <= '0;
    end else begin
      ready_q  <= 1'b1;
      slverr_q <= apb_psel && !read_hit;
      rdata_q  <= apb_psel ? read_data : '0;
    end
  end

  assign apb_pready  = ready_q && rst_n;
  assign apb_prdata  = rdata_q;
  assign apb_pslverr = slverr_q;

endmodule

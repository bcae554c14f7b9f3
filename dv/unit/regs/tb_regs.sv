// Register block, error manager and event counters of both builds, driven through APB and their interfaces.
module tb_regs;
  import eh_pkg::*;

  localparam int unsigned BUILDS = 2;  // instance 0 is the payload build, 1 the data-handling build
  localparam int unsigned KINDS = 8;
  localparam int unsigned COUNTERS = 8;
  localparam int unsigned EVENTS = 32;
  localparam int unsigned SLOTS = 10;
  localparam int unsigned WORDS = 1 << (APB_ADDR_W - 2);
  localparam int unsigned MAX_REGS = 96;
  localparam int unsigned CLUSTERS[BUILDS] = '{8, 4};
  localparam int unsigned PORTS[BUILDS] = '{2, 6};
  localparam longint unsigned COUNT_LIMIT = 64'h1_0000_0000_0000;

  import "DPI-C" function int eh_reg_count();
  import "DPI-C" function string eh_reg_name(input int index);
  import "DPI-C" function int eh_reg_offset(input int index);
  import "DPI-C" function int eh_reg_access(input int index);
  import "DPI-C" function int eh_reg_mask(input int index);
  import "DPI-C" function int eh_reg_reset(
    input int index,
    input int datahandling
  );
  import "DPI-C" function int eh_define(
    input string name,
    output int value
  );

  // CLOCK, RESET AND BUS
  logic                  clk;
  logic                  rst_n;
  logic                  init_done;
  logic                  psel       [BUILDS];
  logic                  penable    [BUILDS];
  logic                  pwrite     [BUILDS];
  logic [APB_ADDR_W-1:0] paddr      [BUILDS];
  logic [APB_DATA_W-1:0] pwdata     [BUILDS];
  logic [           3:0] pstrb      [BUILDS];
  logic [           2:0] pprot      [BUILDS];
  logic [APB_DATA_W-1:0] prdata     [BUILDS];
  logic                  pready     [BUILDS];
  logic                  pslverr    [BUILDS];
  logic [           2:0] irq        [BUILDS];  // fence, ue, ce

  // STIMULUS, one set per instance
  typedef struct packed {
    logic                     filt_ce;
    logic                     scrub_ce;
    logic                     filt_ue;
    logic                     scrub_ue;
    logic                     plru_err;
    logic                     scrub_plru_err;
    logic                     lb_ue;  // bank 0
    logic                     lb_ue1;  // bank 1
    logic                     mem_poison;
    logic                     lb_ce;
    logic                     lb_ce1;
    logic                     fence;
    logic                     lost;
    logic                     broadcast;
    logic [SET_W-1:0]         set0;  // lookup event
    logic [WAY_W-1:0]         way0;
    logic [SET_W-1:0]         set1;  // scrub event
    logic [WAY_W-1:0]         way1;
    logic [TRK_W-1:0]         trk0;
    logic [TRK_W-1:0]         trk1;
    logic [TRK_W-1:0]         trk2;
    logic [2:0]               cluster;
    logic [FENCE_CAUSE_W-1:0] cause;
    logic [LINE_ADDR_W-1:0]   line0;
    logic [LINE_ADDR_W-1:0]   line1;
  } err_stim_t;

  typedef struct packed {
    logic                    alloc_valid;
    logic                    f0_ready;
    trk_op_e                 op;
    logic [AGENT_W-1:0]      agent;
    logic                    victim;
    logic                    reclaim;
    logic                    snp_valid;
    logic [MAX_CLUSTERS-1:0] snp_room;
    logic [MAX_CLUSTERS-1:0] snp_targets;
    snp_op_e                 snp_opcode;
    logic                    retry_valid;
    logic [MAX_CLUSTERS-1:0] retry_room;
    logic [2:0]              retry_cluster;
    dn_kind_e                retry_kind;
    logic [1:0]              dat_valid;
    dat_up_op_e              dat_op0;
    dat_up_op_e              dat_op1;
    logic [BEAT_W-1:0]       beat0;
    logic [BEAT_W-1:0]       beat1;
    logic                    rd_valid;
    logic                    wr_valid;
    logic                    wr_ready;
    logic [MAX_CLUSTERS-1:0] fenced;
    logic [MAX_CLUSTERS-1:0] armed;
    logic [MAX_CLUSTERS-1:0] datd_poison;
    logic [5:0]              io_poison;
    logic                    scrub_row;
    logic                    scrub_pass;
    logic                    clear_busy;
    logic                    err_parked;
    logic                    sweep_busy;
    logic [MAX_CLUSTERS-1:0] sweep_done;
    logic                    filt_done;
    logic                    lb_done;
  } unit_stim_t;

  err_stim_t  es[BUILDS];
  unit_stim_t us[BUILDS];

  // unit outputs, per instance
  logic [TIMEOUT_W-1:0]      out_limit        [BUILDS];
  logic [MAX_CLUSTERS-1:0]   out_force        [BUILDS];
  logic [MAX_CLUSTERS-1:0]   out_readmit      [BUILDS];
  logic                      out_scrub_en     [BUILDS];
  logic [SCRUB_PERIOD_W-1:0] out_scrub_period [BUILDS];
  logic                      out_clear_start  [BUILDS];
  logic [63:0]               out_inject       [BUILDS];  // every injection output, packed

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICES UNDER TEST
  for (genvar b = 0; b < BUILDS; b++) begin : g_dut
    localparam int unsigned N = CLUSTERS[b];
    localparam int unsigned M = PORTS[b];

    eh_err_if err_if ();
    eh_csr_if csr_if ();
    eh_walk_if walk_if ();
    eh_fence_if fence_if ();
    eh_inject_if inject_if ();
    eh_alloc_if alloc_if ();
    eh_trk_ctl_if trk_if ();
    eh_snp_if snp_if ();
    eh_dnmsg_if retry_if ();
    eh_upev_if up_if ();
    eh_memreq_if mem_if ();

    assign err_if.filt_ce            = es[b].filt_ce;
    assign err_if.filt_ce_set        = es[b].set0;
    assign err_if.filt_ce_way        = es[b].way0;
    assign err_if.filt_ue            = es[b].filt_ue;
    assign err_if.filt_ue_set        = es[b].set0;
    assign err_if.filt_ue_way        = es[b].way0;
    assign err_if.plru_err           = es[b].plru_err;
    assign err_if.plru_err_set       = es[b].set0;
    assign err_if.scrub_ce           = es[b].scrub_ce;
    assign err_if.scrub_ce_set       = es[b].set1;
    assign err_if.scrub_ce_way       = es[b].way1;
    assign err_if.scrub_ue           = es[b].scrub_ue;
    assign err_if.scrub_ue_set       = es[b].set1;
    assign err_if.scrub_ue_way       = es[b].way1;
    assign err_if.scrub_plru_err     = es[b].scrub_plru_err;
    assign err_if.scrub_plru_err_set = es[b].set1;
    assign err_if.lb_ue              = {es[b].lb_ue1, es[b].lb_ue};
    assign err_if.lb_ue_trk          = {es[b].trk1, es[b].trk0};
    assign err_if.lb_ce              = {es[b].lb_ce1, es[b].lb_ce};
    assign err_if.lb_ce_trk          = {es[b].trk0, es[b].trk1};
    assign err_if.mem_poison         = es[b].mem_poison;
    assign err_if.mem_poison_trk     = es[b].trk2;
    assign err_if.lost               = es[b].lost;
    assign err_if.lost_line          = es[b].line0;
    assign err_if.broadcast          = es[b].broadcast;
    assign err_if.fence              = es[b].fence;
    assign err_if.fence_cluster      = es[b].cluster;
    assign err_if.fence_cause        = es[b].cause;
    assign err_if.fence_line         = es[b].line1;

    assign alloc_if.valid            = us[b].alloc_valid;
    assign alloc_if.f0_ready         = us[b].f0_ready;
    assign alloc_if.init_done        = init_done;
    assign trk_if.victim_valid       = us[b].victim;
    assign trk_if.reclaim_valid      = us[b].reclaim;
    assign snp_if.valid              = us[b].snp_valid;
    assign snp_if.room               = us[b].snp_room;
    assign snp_if.targets            = us[b].snp_targets;
    assign snp_if.opcode             = us[b].snp_opcode;
    assign retry_if.valid            = us[b].retry_valid;
    assign retry_if.room             = us[b].retry_room;
    assign retry_if.cluster          = us[b].retry_cluster;
    assign up_if.dat_valid           = us[b].dat_valid;

    always_comb begin
      alloc_if.req               = '0;
      alloc_if.req.op            = us[b].op;
      alloc_if.req.agent         = us[b].agent;
      retry_if.msg               = '0;
      retry_if.msg.kind          = us[b].retry_kind;
      up_if.dat_hdr              = '0;
      up_if.dat_hdr[0].opcode    = us[b].dat_op0;
      up_if.dat_hdr[0].beat      = us[b].beat0;
      up_if.dat_hdr[1].opcode    = us[b].dat_op1;
      up_if.dat_hdr[1].beat      = us[b].beat1;
    end

    assign mem_if.rd_valid           = us[b].rd_valid;
    assign mem_if.wr_valid           = us[b].wr_valid;
    assign mem_if.wr_ready           = us[b].wr_ready;
    assign fence_if.fenced           = us[b].fenced;
    assign fence_if.armed            = us[b].armed;
    assign walk_if.scrub_row         = us[b].scrub_row;
    assign walk_if.scrub_pass        = us[b].scrub_pass;
    assign walk_if.clear_busy        = us[b].clear_busy;
    assign walk_if.err_parked        = us[b].err_parked;
    assign walk_if.sweep_busy        = us[b].sweep_busy;
    assign walk_if.sweep_done        = us[b].sweep_done;
    assign inject_if.filt_done       = us[b].filt_done;
    assign inject_if.lb_done         = us[b].lb_done;

    assign out_limit[b]              = fence_if.limit;
    assign out_force[b]              = fence_if.force_fence;
    assign out_readmit[b]            = fence_if.readmit_req;
    assign out_scrub_en[b]           = walk_if.scrub_en;
    assign out_scrub_period[b]       = walk_if.scrub_period;
    assign out_clear_start[b]        = walk_if.clear_start;
    assign out_inject[b] = {
      inject_if.filt_arm,
      inject_if.filt_any_set,
      inject_if.filt_set,
      inject_if.filt_way,
      inject_if.filt_bit0,
      inject_if.filt_bit1,
      inject_if.filt_two,
      inject_if.lb_arm,
      inject_if.lb_trk,
      inject_if.lb_beat,
      inject_if.lb_bit0,
      inject_if.lb_bit1,
      inject_if.lb_two
    };

    eh_err_mgr u_err_mgr (
        .clk       (clk),
        .rst_n     (rst_n),
        .err       (err_if.mgr),
        .csr       (csr_if.mgr),
        .err_parked(walk_if.err_parked),
        .irq_ce    (irq[b][0]),
        .irq_ue    (irq[b][1]),
        .irq_fence (irq[b][2])
    );

    eh_regs #(
        .NUM_CLUSTERS(N),
        .NUM_IO_PORTS(M),
        .SLICE       (b)
    ) u_regs (
        .clk        (clk),
        .rst_n      (rst_n),
        .init       (alloc_if.init),
        .csr        (csr_if.regs),
        .walk       (walk_if.regs),
        .fence      (fence_if.regs),
        .inject     (inject_if.regs),
        .apb_psel   (psel[b]),
        .apb_penable(penable[b]),
        .apb_pwrite (pwrite[b]),
        .apb_paddr  (paddr[b]),
        .apb_pwdata (pwdata[b]),
        .apb_pstrb  (pstrb[b]),
        .apb_pprot  (pprot[b]),
        .apb_prdata (prdata[b]),
        .apb_pready (pready[b]),
        .apb_pslverr(pslverr[b])
    );

    eh_event_counters #(
        .NUM_CLUSTERS(N),
        .NUM_IO_PORTS(M)
    ) u_counters (
        .clk        (clk),
        .rst_n      (rst_n),
        .csr        (csr_if.counters),
        .alloc      (alloc_if.monitor),
        .trk        (trk_if.monitor),
        .snp        (snp_if.monitor),
        .retry      (retry_if.monitor),
        .up         (up_if.sink),
        .mem        (mem_if.monitor),
        .err        (err_if.mgr),
        .walk       (walk_if.monitor),
        .fence      (fence_if.monitor),
        .datd_poison(us[b].datd_poison[N-1:0]),
        .io_poison  (us[b].io_poison[M-1:0])
    );
  end

  // REGISTER MAP FROM THE HEADER
  int          reg_count;
  string       reg_name     [MAX_REGS];
  int unsigned reg_offset   [MAX_REGS];
  int unsigned reg_access   [MAX_REGS];
  int unsigned reg_mask     [MAX_REGS];
  int unsigned reg_reset    [BUILDS][MAX_REGS];
  int          word_reg     [WORDS];  // register index of a word address, or -1
  int unsigned access_ro;
  int unsigned access_rw;
  int unsigned access_w1c;
  int unsigned access_wo;
  int unsigned access_w1s;

  string kind_name[KINDS] = '{"FILT_CE", "FILT_UE", "PLRU", "LB_UE", "POISON", "LB_CE", "FENCE", "LOST"};
  int unsigned kind_irq[KINDS];
  string info_name[6] = '{"SET", "WAY", "TRK", "CLUSTER", "CAUSE", "LINE"};
  int info_shift[KINDS][6];  // -1 where the FIRST register has no such field
  int unsigned irq_ce_mask;
  int unsigned irq_ue_mask;
  int unsigned irq_fence_mask;
  int unsigned clear_mask[KINDS];
  int unsigned count_max[KINDS];
  int unsigned count_shift[KINDS];
  int unsigned overflow_mask[KINDS];
  int unsigned valid_mask[KINDS];
  int unsigned init_done_mask;
  int count_reg[KINDS];
  int first_reg[KINDS];

  // registers the model treats by name
  int ctrl_reg, status_reg, id_reg, irq_status_reg, irq_enable_reg, err_clear_reg, fence_line_reg;
  int timeout_reg, scrub_ctrl_reg, scrub_period_reg, scrub_status_reg, way_clear_reg, way_status_reg;
  int fence_status_reg, fence_force_reg, readmit_reg, inj_filt_target_reg, inj_filt_bits_reg;
  int inj_lb_target_reg, inj_lb_bits_reg, inj_ctrl_reg, cnt_ctrl_reg, cnt_clear_reg, cnt_overflow_reg;
  int sel_reg[COUNTERS], lo_reg[COUNTERS], hi_reg[COUNTERS];
  int event_code[string];
  bit agent_event[EVENTS];

  int checks;
  int failures;
  int unsigned pattern_list[3] = '{32'h0000_0000, 32'hFFFF_FFFF, 32'h5A5A_A5A5};

  int unsigned define_cache[string];

  function automatic int unsigned define_of(string name);
    int value;
    if (define_cache.exists(name)) return define_cache[name];
    if (eh_define(name, value)) begin
      define_cache[name] = value;
    end else begin
      $error("header value %s is not available", name);
      failures++;
      return 0;
    end
    return value;
  endfunction

  // a field the register does not have gives -1
  function automatic int field_shift(string name);
    int value;
    return eh_define(name, value) ? value : -1;
  endfunction

  function automatic int reg_of(string name);
    for (int i = 0; i < reg_count; i++) begin
      if (reg_name[i] == name) return i;
    end
    $error("register %s is not in the header", name);
    failures++;
    return 0;
  endfunction

  // field of a register value, by its header name
  function automatic int unsigned field(string reg_field, int unsigned value);
    return (value & define_of({"EH_", reg_field, "_MASK"})) >> define_of({"EH_", reg_field, "_SHIFT"});
  endfunction

  function automatic int unsigned place(string reg_field, int unsigned value);
    return (value << define_of({"EH_", reg_field, "_SHIFT"})) & define_of({"EH_", reg_field, "_MASK"});
  endfunction

  function automatic void load_map();
    string event_names[EVENTS] = '{
        "CYCLES", "REQ_READ_SHARED", "REQ_READ_UNIQUE", "REQ_CLEAN_UNIQUE", "REQ_WRITE_BACK", "REQ_EVICT",
        "REQ_ATOMIC", "REQ_IO_READ", "REQ_IO_WRITE", "RETRY", "CREDIT_GRANT", "SNP_INV", "SNP_UNIQUE",
        "SNP_SHARED", "SNP_FWD_SHARED", "SNP_FWD_UNIQUE", "BACK_INVALIDATE", "FORWARD", "MEM_READ",
        "MEM_WRITE", "FILT_CE", "FILT_UE", "PLRU_ERR", "SCRUB_ROW", "BROADCAST", "POISON_BEAT",
        "MEM_POISON", "LB_CE", "LB_UE", "FENCE", "LOST", "RECLAIM"
    };
    reg_count = eh_reg_count();
    if (reg_count <= 0 || reg_count > MAX_REGS) begin
      $fatal(1, "header lists %0d registers", reg_count);
    end
    foreach (word_reg[w]) word_reg[w] = -1;
    for (int i = 0; i < reg_count; i++) begin
      reg_name[i]                = eh_reg_name(i);
      reg_offset[i]              = eh_reg_offset(i);
      reg_access[i]              = eh_reg_access(i);
      reg_mask[i]                = eh_reg_mask(i);
      reg_reset[0][i]            = eh_reg_reset(i, 0);
      reg_reset[1][i]            = eh_reg_reset(i, 1);
      word_reg[reg_offset[i]>>2] = i;
    end

    // instance 1 serves as slice 1, so its SLICE_ID.INDEX reads 1
    for (int i = 0; i < reg_count; i++) begin
      if (reg_name[i] == "SLICE_ID") reg_reset[1][i] |= 1 << define_of("EH_SLICE_ID_INDEX_SHIFT");
    end
    access_ro           = define_of("EH_ACCESS_RO");
    access_rw           = define_of("EH_ACCESS_RW");
    access_w1c          = define_of("EH_ACCESS_W1C");
    access_wo           = define_of("EH_ACCESS_WO");
    access_w1s          = define_of("EH_ACCESS_W1S");
    irq_ce_mask         = define_of("EH_IRQ_STATUS_CE_MASK");
    irq_ue_mask         = define_of("EH_IRQ_STATUS_UE_MASK");
    irq_fence_mask      = define_of("EH_IRQ_STATUS_FENCE_MASK");
    init_done_mask      = define_of("EH_STATUS_INIT_DONE_MASK");
    ctrl_reg            = reg_of("CTRL");
    status_reg          = reg_of("STATUS");
    id_reg              = reg_of("ID");
    irq_status_reg      = reg_of("IRQ_STATUS");
    irq_enable_reg      = reg_of("IRQ_ENABLE");
    err_clear_reg       = reg_of("ERR_CLEAR");
    fence_line_reg      = reg_of("ERR_FENCE_LINE");
    timeout_reg         = reg_of("TIMEOUT");
    scrub_ctrl_reg      = reg_of("SCRUB_CTRL");
    scrub_period_reg    = reg_of("SCRUB_PERIOD");
    scrub_status_reg    = reg_of("SCRUB_STATUS");
    way_clear_reg       = reg_of("ERR_WAY_CLEAR");
    way_status_reg      = reg_of("ERR_WAY_STATUS");
    fence_status_reg    = reg_of("FENCE_STATUS");
    fence_force_reg     = reg_of("FENCE_FORCE");
    readmit_reg         = reg_of("READMIT");
    inj_filt_target_reg = reg_of("INJ_FILT_TARGET");
    inj_filt_bits_reg   = reg_of("INJ_FILT_BITS");
    inj_lb_target_reg   = reg_of("INJ_LB_TARGET");
    inj_lb_bits_reg     = reg_of("INJ_LB_BITS");
    inj_ctrl_reg        = reg_of("INJ_CTRL");
    cnt_ctrl_reg        = reg_of("CNT_CTRL");
    cnt_clear_reg       = reg_of("CNT_CLEAR");
    cnt_overflow_reg    = reg_of("CNT_OVERFLOW");
    for (int n = 0; n < COUNTERS; n++) begin
      sel_reg[n] = reg_of($sformatf("CNT%0d_SEL", n));
      lo_reg[n]  = reg_of($sformatf("CNT%0d_LO", n));
      hi_reg[n]  = reg_of($sformatf("CNT%0d_HI", n));
    end
    for (int k = 0; k < KINDS; k++) begin
      string prefix = {"EH_ERR_", kind_name[k]};
      count_reg[k]     = reg_of({"ERR_", kind_name[k], "_COUNT"});
      first_reg[k]     = reg_of({"ERR_", kind_name[k], "_FIRST"});
      clear_mask[k]    = define_of({"EH_ERR_CLEAR_", kind_name[k], "_MASK"});
      count_shift[k]   = define_of({prefix, "_COUNT_COUNT_SHIFT"});
      count_max[k]     = define_of({prefix, "_COUNT_COUNT_MASK"}) >> count_shift[k];
      overflow_mask[k] = define_of({prefix, "_FIRST_OVERFLOW_MASK"});
      valid_mask[k]    = define_of({prefix, "_FIRST_VALID_MASK"});
      foreach (info_name[f]) info_shift[k][f] = field_shift({prefix, "_FIRST_", info_name[f], "_SHIFT"});
    end
    kind_irq = '{irq_ce_mask, irq_ue_mask, irq_ce_mask, irq_ue_mask, irq_ue_mask, irq_ce_mask, irq_fence_mask,
                 irq_ue_mask};
    foreach (event_names[e]) event_code[event_names[e]] = define_of({"EH_EVENT_", event_names[e]});
    foreach (agent_event[e]) agent_event[e] = 1'b0;
    foreach (event_names[e]) begin
      if (e >= 1 && e <= 15 || event_names[e] == "POISON_BEAT" || event_names[e] == "FENCE") begin
        agent_event[event_code[event_names[e]]] = 1'b1;
      end
    end
  endfunction

  // REFERENCE MODEL
  // Written from the register map. Records take an event one cycle after it is reported, together with
  // any clear of that cycle. A counter takes the events of cycle n under the registers as written by the
  // end of cycle n, and a read whose setup phase is in cycle n+4 sees them.
  typedef struct {
    bit          valid;
    bit          overflow;
    int unsigned count;
    int unsigned info[6];
    int unsigned line;  // ERR_FENCE_LINE
  } record_t;

  record_t         model_record  [BUILDS][KINDS];
  int unsigned     model_status  [BUILDS];
  int unsigned     model_rw      [BUILDS][MAX_REGS];  // RW registers as written
  logic [2:0]      model_irq     [BUILDS];
  int unsigned     stage_count   [BUILDS][KINDS];
  record_t         stage_info    [BUILDS][KINDS];
  bit              stage_parked  [BUILDS];
  bit              last_parked   [BUILDS];
  int unsigned     passes        [BUILDS];
  int unsigned     swept         [BUILDS];
  bit              filt_arm      [BUILDS];
  bit              lb_arm        [BUILDS];
  bit              start_pulse   [BUILDS];
  int unsigned     force_pulse   [BUILDS];
  int unsigned     readmit_pulse [BUILDS];
  longint unsigned total         [BUILDS][COUNTERS];
  int unsigned     pending1      [BUILDS][COUNTERS];
  int unsigned     pending2      [BUILDS][COUNTERS];
  int unsigned     pending3      [BUILDS][COUNTERS];
  bit              overflow      [BUILDS][COUNTERS];
  int unsigned     held_high     [BUILDS][COUNTERS];
  int unsigned     expect_rdata  [BUILDS];
  bit              expect_error  [BUILDS];

  function automatic int unsigned cluster_mask(int b);
    return (1 << CLUSTERS[b]) - 1;
  endfunction

  function automatic int unsigned rw_field(int b, int i, string reg_field);
    return field(reg_field, model_rw[b][i]);
  endfunction

  function automatic int unsigned record_first(int b, int k);
    int unsigned value = 0;
    record_t r = model_record[b][k];
    if (r.valid) value |= valid_mask[k];
    if (r.overflow) value |= overflow_mask[k];
    foreach (info_shift[k][f]) begin
      if (info_shift[k][f] >= 0) value |= r.info[f] << info_shift[k][f];
    end
    return value;
  endfunction

  function automatic int unsigned model_read(int b, int unsigned word);
    int i = word_reg[word];
    if (i < 0) return 0;
    if (reg_access[i] == access_rw) return model_rw[b][i] & reg_mask[i];
    if (reg_access[i] == access_wo) return 0;
    if (i == status_reg) return init_done ? init_done_mask : 0;
    if (i == irq_status_reg) return model_status[b];
    if (i == fence_line_reg) return model_record[b][6].line;
    if (i == scrub_status_reg) return passes[b];
    if (i == way_status_reg) begin
      return place("ERR_WAY_STATUS_BUSY", us[b].clear_busy || start_pulse[b]) |
          place("ERR_WAY_STATUS_PARKED", us[b].err_parked);
    end
    if (i == fence_status_reg) begin
      return place("FENCE_STATUS_FENCED", us[b].fenced & cluster_mask(b)) |
          place("FENCE_STATUS_SWEEP_BUSY", us[b].sweep_busy) | place("FENCE_STATUS_SWEPT", swept[b]) |
          place("FENCE_STATUS_ARMED", us[b].armed & cluster_mask(b));
    end
    if (i == inj_ctrl_reg) return place("INJ_CTRL_FILT_ARM", filt_arm[b]) | place("INJ_CTRL_LB_ARM", lb_arm[b]);
    if (i == cnt_overflow_reg) begin
      int unsigned value = 0;
      for (int n = 0; n < COUNTERS; n++) value |= overflow[b][n] << n;
      return place("CNT_OVERFLOW_COUNTER", value);
    end
    for (int n = 0; n < COUNTERS; n++) begin
      if (i == lo_reg[n]) return total[b][n][31:0];
      if (i == hi_reg[n]) return held_high[b][n];
    end
    for (int k = 0; k < KINDS; k++) begin
      if (i == count_reg[k]) return model_record[b][k].count << count_shift[k];
      if (i == first_reg[k]) return record_first(b, k);
    end
    return reg_reset[b][i];
  endfunction

  function automatic int unsigned strobe_mask(logic [3:0] strb);
    int unsigned mask = 0;
    for (int i = 0; i < 4; i++) begin
      if (strb[i]) mask |= 32'hFF << (8 * i);
    end
    return mask;
  endfunction

  function automatic int unsigned agent_bit(int unsigned agent);
    return agent < SLOTS ? 1 << agent : 0;
  endfunction

  // slots of every event in this cycle, from the event table of the register map
  function automatic void event_slots(int b, output int unsigned slots[EVENTS]);
    unit_stim_t u = us[b];
    err_stim_t e = es[b];
    int unsigned clusters = cluster_mask(b);
    foreach (slots[x]) slots[x] = 0;
    slots[event_code["CYCLES"]] = 1;
    if (u.alloc_valid && u.f0_ready) begin
      case (u.op)
        TOP_READ_SHARED:  slots[event_code["REQ_READ_SHARED"]] = agent_bit(u.agent);
        TOP_READ_UNIQUE:  slots[event_code["REQ_READ_UNIQUE"]] = agent_bit(u.agent);
        TOP_CLEAN_UNIQUE: slots[event_code["REQ_CLEAN_UNIQUE"]] = agent_bit(u.agent);
        TOP_WRITE_BACK:   slots[event_code["REQ_WRITE_BACK"]] = agent_bit(u.agent);
        TOP_EVICT:        slots[event_code["REQ_EVICT"]] = agent_bit(u.agent);
        TOP_ATOMIC:       slots[event_code["REQ_ATOMIC"]] = agent_bit(u.agent);
        TOP_IO_READ:      slots[event_code["REQ_IO_READ"]] = agent_bit(u.agent);
        TOP_IO_WRITE:     slots[event_code["REQ_IO_WRITE"]] = agent_bit(u.agent);
        default:          ;
      endcase
    end
    if (u.retry_valid && u.retry_room[u.retry_cluster] && !u.fenced[u.retry_cluster]) begin
      if (u.retry_kind == DN_RETRY_ACK) slots[event_code["RETRY"]] = agent_bit(u.retry_cluster);
      if (u.retry_kind == DN_PCRD_GRANT) slots[event_code["CREDIT_GRANT"]] = agent_bit(u.retry_cluster);
    end
    if (u.snp_valid && (u.snp_targets & ~u.snp_room) == 0) begin
      int unsigned targets = u.snp_targets & ~u.fenced & clusters;
      case (u.snp_opcode)
        SNP_INV:        slots[event_code["SNP_INV"]] = targets;
        SNP_UNIQUE:     slots[event_code["SNP_UNIQUE"]] = targets;
        SNP_SHARED:     slots[event_code["SNP_SHARED"]] = targets;
        SNP_FWD_SHARED: slots[event_code["SNP_FWD_SHARED"]] = targets;
        SNP_FWD_UNIQUE: slots[event_code["SNP_FWD_UNIQUE"]] = targets;
        default:        ;
      endcase
    end
    slots[event_code["BACK_INVALIDATE"]] = u.victim;
    slots[event_code["FORWARD"]] = (u.dat_valid[0] && u.dat_op0 == DATU_FWD_DATA && u.beat0 == 3) +
        (u.dat_valid[1] && u.dat_op1 == DATU_FWD_DATA && u.beat1 == 3);
    slots[event_code["MEM_READ"]] = u.rd_valid;
    slots[event_code["MEM_WRITE"]] = u.wr_valid && u.wr_ready;
    slots[event_code["FILT_CE"]] = e.filt_ce + e.scrub_ce;
    slots[event_code["FILT_UE"]] = e.filt_ue + e.scrub_ue;
    slots[event_code["PLRU_ERR"]] = e.plru_err + e.scrub_plru_err;
    slots[event_code["SCRUB_ROW"]] = u.scrub_row;
    slots[event_code["BROADCAST"]] = e.broadcast;
    slots[event_code["POISON_BEAT"]] = (u.datd_poison & clusters) |
        ((u.io_poison & ((1 << PORTS[b]) - 1)) << CLUSTERS[b]);
    slots[event_code["MEM_POISON"]] = e.mem_poison;
    slots[event_code["LB_CE"]] = e.lb_ce + e.lb_ce1;
    slots[event_code["LB_UE"]] = e.lb_ue + e.lb_ue1;
    slots[event_code["FENCE"]] = e.fence ? agent_bit(e.cluster) : 0;
    slots[event_code["LOST"]] = e.lost;
    slots[event_code["RECLAIM"]] = u.reclaim;
  endfunction

  // occurrence events give a count, agent events a mask of agents
  function automatic int unsigned amount(int unsigned slots, bit agents_apply, int unsigned agents);
    if (!agents_apply) return slots;
    return $countones(slots & agents);
  endfunction

  bit model_running;  // the model has seen a clock edge out of reset

  always @(posedge clk) begin
    model_running = rst_n;
    for (int b = 0; b < BUILDS; b++) begin
      if (!rst_n) begin
        model_status[b]  = 0;
        model_irq[b]     = '0;
        last_parked[b]   = 1'b0;
        stage_parked[b]  = 1'b0;
        passes[b]        = 0;
        swept[b]         = 0;
        filt_arm[b]      = 1'b0;
        lb_arm[b]        = 1'b0;
        start_pulse[b]   = 1'b0;
        force_pulse[b]   = 0;
        readmit_pulse[b] = 0;
        for (int i = 0; i < reg_count; i++) model_rw[b][i] = reg_reset[b][i];
        for (int k = 0; k < KINDS; k++) begin
          model_record[b][k] = '{default: 0};
          stage_count[b][k]  = 0;
        end
        for (int n = 0; n < COUNTERS; n++) begin
          total[b][n]     = 0;
          pending1[b][n]  = 0;
          pending2[b][n]  = 0;
          pending3[b][n]  = 0;
          overflow[b][n]  = 1'b0;
          held_high[b][n] = 0;
        end
      end else begin
        int unsigned clear_irq;
        int unsigned clear_rec;
        int unsigned clear_cnt;
        int unsigned clear_ovf;
        int unsigned set_irq;
        int unsigned arm_set;
        int unsigned slots[EVENTS];
        int          i;
        int unsigned bytes;
        int unsigned data;

        clear_irq = 0;
        clear_rec = 0;
        clear_cnt = 0;
        clear_ovf = 0;
        set_irq   = 0;
        arm_set   = 0;

        // a read returns what the setup phase saw, and a LO read takes a copy of HI
        if (psel[b] && !penable[b]) begin
          expect_rdata[b] = model_read(b, paddr[b] >> 2);
          expect_error[b] = word_reg[paddr[b]>>2] < 0;
          if (!pwrite[b]) begin
            for (int n = 0; n < COUNTERS; n++) begin
              if (word_reg[paddr[b]>>2] == lo_reg[n]) held_high[b][n] = total[b][n] >> 32;
            end
          end
        end

        model_irq[b] = {
          (model_status[b] & model_rw[b][irq_enable_reg] & irq_fence_mask) != 0,
          (model_status[b] & model_rw[b][irq_enable_reg] & irq_ue_mask) != 0,
          (model_status[b] & model_rw[b][irq_enable_reg] & irq_ce_mask) != 0
        };

        // pulses to the units follow the write by one cycle
        start_pulse[b]   = 1'b0;
        force_pulse[b]   = 0;
        readmit_pulse[b] = 0;

        if (psel[b] && penable[b] && pwrite[b] && pready[b] && word_reg[paddr[b]>>2] >= 0) begin
          i     = word_reg[paddr[b]>>2];
          bytes = strobe_mask(pstrb[b]);
          data  = pwdata[b] & bytes & reg_mask[i];
          if (reg_access[i] == access_rw) begin
            model_rw[b][i] = ((model_rw[b][i] & ~bytes) | (pwdata[b] & bytes)) & reg_mask[i];
          end
          if (i == irq_status_reg) clear_irq = data;
          if (i == err_clear_reg) clear_rec = data;
          if (i == cnt_clear_reg) clear_cnt = field("CNT_CLEAR_COUNTER", data);
          if (i == cnt_overflow_reg) clear_ovf = field("CNT_OVERFLOW_COUNTER", data);
          if (i == inj_ctrl_reg) arm_set = data;
          if (i == way_clear_reg) start_pulse[b] = field("ERR_WAY_CLEAR_START", data);
          if (i == fence_force_reg) force_pulse[b] = field("FENCE_FORCE_CLUSTER", data) & cluster_mask(b);
          if (i == readmit_reg) readmit_pulse[b] = field("READMIT_CLUSTER", data) & swept[b];
        end

        // records
        for (int k = 0; k < KINDS; k++) begin
          if (clear_rec & clear_mask[k]) begin
            model_record[b][k] = '{default: 0};
          end
          if (stage_count[b][k] > 0) begin
            if (!model_record[b][k].valid) begin
              model_record[b][k] = stage_info[b][k];
              model_record[b][k].valid = 1'b1;
              model_record[b][k].overflow = stage_count[b][k] > 1;
            end else begin
              model_record[b][k].overflow = 1'b1;
            end
            model_record[b][k].count += stage_count[b][k];
            if (model_record[b][k].count > count_max[k]) model_record[b][k].count = count_max[k];
            set_irq |= kind_irq[k];
          end
        end
        if (stage_parked[b]) set_irq |= irq_ue_mask;
        model_status[b] = (model_status[b] & ~clear_irq) | set_irq;

        // counters
        event_slots(b, slots);
        for (int n = 0; n < COUNTERS; n++) begin
          automatic int unsigned sel = model_rw[b][sel_reg[n]];
          automatic int unsigned code = field("CNT0_SEL_EVENT", sel);
          automatic int unsigned counted = 0;
          if (((field("CNT_CTRL_ENABLE", model_rw[b][cnt_ctrl_reg]) >> n) & 1) != 0 &&
              field("CNT_CTRL_FREEZE", model_rw[b][cnt_ctrl_reg]) == 0) begin
            counted = amount(slots[code], agent_event[code], field("CNT0_SEL_AGENTS", sel));
          end
          if (((clear_cnt >> n) & 1) != 0) begin
            total[b][n]    = 0;
            overflow[b][n] = 1'b0;
            pending1[b][n] = 0;
            pending2[b][n] = 0;
          end else begin
            total[b][n] += pending3[b][n];
            overflow[b][n] = (overflow[b][n] && ((clear_ovf >> n) & 1) == 0) || total[b][n] >= COUNT_LIMIT;
            total[b][n] %= COUNT_LIMIT;
          end
          pending3[b][n] = pending2[b][n];
          pending2[b][n] = pending1[b][n];
          pending1[b][n] = counted;
        end

        // status and arms
        if (us[b].scrub_pass && passes[b] < field("SCRUB_STATUS_PASSES", '1)) passes[b]++;
        swept[b]  = us[b].fenced & cluster_mask(b) & (swept[b] | us[b].sweep_done);
        filt_arm[b] = (filt_arm[b] && !us[b].filt_done) || field("INJ_CTRL_FILT_ARM", arm_set);
        lb_arm[b] = (lb_arm[b] && !us[b].lb_done) || field("INJ_CTRL_LB_ARM", arm_set);

        // events of this cycle reach the records in the next
        for (int k = 0; k < KINDS; k++) begin
          stage_info[b][k] = '{default: 0};
        end
        stage_count[b] = '{
            es[b].filt_ce + es[b].scrub_ce,
            es[b].filt_ue + es[b].scrub_ue,
            es[b].plru_err + es[b].scrub_plru_err,
            es[b].lb_ue + es[b].lb_ue1,
            es[b].mem_poison,
            es[b].lb_ce + es[b].lb_ce1,
            es[b].fence,
            es[b].lost
        };
        stage_info[b][0].info[0] = es[b].filt_ce ? es[b].set0 : es[b].set1;
        stage_info[b][0].info[1] = es[b].filt_ce ? es[b].way0 : es[b].way1;
        stage_info[b][1].info[0] = es[b].filt_ue ? es[b].set0 : es[b].set1;
        stage_info[b][1].info[1] = es[b].filt_ue ? es[b].way0 : es[b].way1;
        stage_info[b][2].info[0] = es[b].plru_err ? es[b].set0 : es[b].set1;
        stage_info[b][3].info[2] = es[b].lb_ue ? es[b].trk0 : es[b].trk1;
        stage_info[b][4].info[2] = es[b].trk2;
        stage_info[b][5].info[2] = es[b].lb_ce ? es[b].trk1 : es[b].trk0;
        stage_info[b][6].info[3] = es[b].cluster;
        stage_info[b][6].info[4] = es[b].cause;
        stage_info[b][6].line = es[b].line1;
        stage_info[b][7].info[5] = es[b].line0;
        stage_parked[b] = us[b].err_parked && !last_parked[b];
        last_parked[b]  = us[b].err_parked;
      end
    end
  end

  // OUTPUTS EVERY CYCLE
  function automatic logic [63:0] model_inject(int b);
    return {
      filt_arm[b] == 1'b1,
      1'(rw_field(b, inj_filt_target_reg, "INJ_FILT_TARGET_ANY_SET")),
      12'(rw_field(b, inj_filt_target_reg, "INJ_FILT_TARGET_SET")),
      3'(rw_field(b, inj_filt_target_reg, "INJ_FILT_TARGET_WAY")),
      5'(rw_field(b, inj_filt_bits_reg, "INJ_FILT_BITS_BIT0")),
      5'(rw_field(b, inj_filt_bits_reg, "INJ_FILT_BITS_BIT1")),
      1'(rw_field(b, inj_filt_bits_reg, "INJ_FILT_BITS_TWO")),
      lb_arm[b] == 1'b1,
      5'(rw_field(b, inj_lb_target_reg, "INJ_LB_TARGET_TRK")),
      2'(rw_field(b, inj_lb_target_reg, "INJ_LB_TARGET_BEAT")),
      8'(rw_field(b, inj_lb_bits_reg, "INJ_LB_BITS_BIT0")),
      8'(rw_field(b, inj_lb_bits_reg, "INJ_LB_BITS_BIT1")),
      1'(rw_field(b, inj_lb_bits_reg, "INJ_LB_BITS_TWO"))
    };
  endfunction

  always @(negedge clk) begin
    if (rst_n && model_running) begin
      for (int b = 0; b < BUILDS; b++) begin
        automatic int unsigned timeout = rw_field(b, timeout_reg, "TIMEOUT_CYCLES");
        automatic int unsigned period = rw_field(b, scrub_period_reg, "SCRUB_PERIOD_CYCLES");
        checks++;
        if (irq[b] !== model_irq[b]) begin
          failures++;
          $error("instance %0d: irq {fence,ue,ce} is %b, expected %b", b, irq[b], model_irq[b]);
        end
        checks++;
        if (out_limit[b] !== TIMEOUT_W'(timeout < 16 ? 16 : timeout) ||
            out_scrub_period[b] !== SCRUB_PERIOD_W'(period < 8 ? 8 : period) ||
            out_scrub_en[b] !== 1'(rw_field(b, scrub_ctrl_reg, "SCRUB_CTRL_EN")) ||
            out_clear_start[b] !== start_pulse[b] || out_force[b] !== MAX_CLUSTERS'(force_pulse[b]) ||
            out_readmit[b] !== MAX_CLUSTERS'(readmit_pulse[b]) || out_inject[b] !== model_inject(b)) begin
          failures++;
          $error("instance %0d: unit outputs limit %0d period %0d en %b start %b force %h readmit %h inject %h, expected timeout %0d period %0d start %b force %h readmit %h inject %h",
                 b, out_limit[b], out_scrub_period[b], out_scrub_en[b], out_clear_start[b], out_force[b],
                 out_readmit[b], out_inject[b], timeout, period, start_pulse[b], force_pulse[b],
                 readmit_pulse[b], model_inject(b));
        end
      end
    end
  end

  // APB MASTER
  // Called at a falling edge; drives the setup phase at once and returns at the falling edge after the
  // access phase, with the bus idle.
  task automatic apb(input int b, input bit write, input int unsigned addr,
                     input int unsigned wdata, input logic [3:0] strb, output int unsigned rdata,
                     output bit slverr);
    psel[b]    = 1'b1;
    penable[b] = 1'b0;
    pwrite[b]  = write;
    paddr[b]   = addr[APB_ADDR_W-1:0];
    pwdata[b]  = write ? wdata : $urandom();
    pstrb[b]   = write ? strb : 4'b0000;
    pprot[b]   = 3'($urandom());
    @(negedge clk);
    penable[b] = 1'b1;
    while (!pready[b]) @(negedge clk);
    rdata  = prdata[b];
    slverr = pslverr[b];
    @(negedge clk);
    psel[b]    = 1'b0;
    penable[b] = 1'b0;
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endtask

  // read compared with the model
  task automatic read_model(input int b, input int unsigned addr);
    int unsigned rdata;
    bit          slverr;
    apb(b, 1'b0, addr, 0, 4'b0000, rdata, slverr);
    check(rdata == expect_rdata[b] && slverr == expect_error[b], $sformatf(
          "instance %0d read 0x%03x: got 0x%08x slverr %0d, model 0x%08x slverr %0d",
          b, addr, rdata, slverr, expect_rdata[b], expect_error[b]));
  endtask

  task automatic write_reg(input int b, input int unsigned addr, input int unsigned wdata,
                           input logic [3:0] strb = 4'b1111);
    int unsigned rdata;
    bit          slverr;
    apb(b, 1'b1, addr, wdata, strb, rdata, slverr);
    check(slverr == (word_reg[addr>>2] < 0), $sformatf(
          "instance %0d write 0x%03x: slverr %0d", b, addr, slverr));
  endtask

  // STIMULUS
  task automatic idle_stimulus();
    for (int b = 0; b < BUILDS; b++) begin
      es[b] = '0;
      us[b] = '0;
    end
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // one cycle of random events; fenced clusters change now and then
  task automatic random_stimulus(input int unsigned percent);
    for (int b = 0; b < BUILDS; b++) begin
      err_stim_t e;
      unit_stim_t u;
      e                = err_stim_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      e.filt_ce        = chance(percent);
      e.scrub_ce       = chance(percent);
      e.filt_ue        = chance(percent);
      e.scrub_ue       = chance(percent);
      e.plru_err       = chance(percent);
      e.scrub_plru_err = chance(percent);
      e.lb_ue          = chance(percent);
      e.lb_ue1         = chance(percent);
      e.mem_poison     = chance(percent);
      e.lb_ce          = chance(percent);
      e.lb_ce1         = chance(percent);
      e.fence          = chance(percent);
      e.lost           = chance(percent);
      e.broadcast      = chance(percent);
      e.cluster        = 3'($urandom_range(CLUSTERS[b] - 1));
      u                = unit_stim_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      u.alloc_valid    = chance(50);
      u.op             = trk_op_e'($urandom_range(9));
      u.agent          = AGENT_W'($urandom_range(SLOTS - 1));
      u.victim         = chance(percent);
      u.reclaim        = chance(percent);
      u.snp_valid      = chance(40);
      u.snp_opcode     = snp_op_e'($urandom_range(4));
      u.snp_targets    = u.snp_targets == 0 ? 8'h01 : u.snp_targets;
      u.retry_cluster  = 3'($urandom_range(CLUSTERS[b] - 1));
      u.retry_kind     = chance(50) ? (chance(50) ? DN_RETRY_ACK : DN_PCRD_GRANT) : dn_kind_e'($urandom_range(6));
      u.scrub_pass     = chance(percent);
      u.sweep_done     = chance(20) ? u.sweep_done : '0;
      u.filt_done      = chance(percent);
      u.lb_done        = chance(percent);
      u.fenced         = chance(5) ? u.fenced : us[b].fenced;
      u.armed          = (chance(5) ? u.armed : us[b].armed) & u.fenced;
      u.err_parked     = chance(10) ? u.err_parked : us[b].err_parked;
      us[b]            = u;
      es[b]            = e;
    end
  endtask

  // REGISTER CHECKS
  task automatic check_reset_values(input int b);
    for (int i = 0; i < reg_count; i++) begin
      int unsigned rdata;
      bit          slverr;
      apb(b, 1'b0, reg_offset[i], 0, 4'b0000, rdata, slverr);
      check(rdata == reg_reset[b][i] && !slverr, $sformatf(
            "instance %0d %s reset: got 0x%08x slverr %0d, map 0x%08x", b, reg_name[i], rdata, slverr,
            reg_reset[b][i]));
    end
  endtask

  // every register written with ones and patterns, then read against the model
  task automatic check_access_types(input int b);
    for (int i = 0; i < reg_count; i++) begin
      int unsigned pattern = $urandom();
      int unsigned rdata;
      bit          slverr;
      if (reg_access[i] == access_rw) begin
        foreach (pattern_list[n]) begin
          int unsigned value = pattern_list[n] ^ pattern;
          write_reg(b, reg_offset[i], value);
          apb(b, 1'b0, reg_offset[i], 0, 4'b0000, rdata, slverr);
          check(rdata == (value & reg_mask[i]), $sformatf(
                "instance %0d %s is RW, wrote 0x%08x, read 0x%08x", b, reg_name[i], value, rdata));
        end
        write_reg(b, reg_offset[i], reg_reset[b][i]);
      end else if (reg_access[i] inside {access_ro, access_w1c, access_wo, access_w1s}) begin
        write_reg(b, reg_offset[i], '1);
        read_model(b, reg_offset[i]);
        if (reg_access[i] == access_wo) check(expect_rdata[b] == 0, $sformatf("%s is WO", reg_name[i]));
      end else begin
        check(1'b0, $sformatf("%s has unknown access code %0d", reg_name[i], reg_access[i]));
      end
    end
  endtask

  // every word: unmapped ones answer PSLVERR and read 0, and writing them changes nothing
  task automatic check_decode(input int b);
    for (int w = 0; w < WORDS; w++) begin
      read_model(b, (w << 2) | ($urandom() & 3));
    end
    for (int w = 0; w < WORDS; w++) begin
      if (word_reg[w] < 0) write_reg(b, w << 2, '1);
    end
    for (int i = 0; i < reg_count; i++) begin
      read_model(b, reg_offset[i]);
    end
  endtask

  // each RW register written with each strobe pattern
  task automatic check_strobes(input int b);
    for (int i = 0; i < reg_count; i++) begin
      if (reg_access[i] == access_rw) begin
        write_reg(b, reg_offset[i], 0);
        write_reg(b, reg_offset[i], '1, 4'b0101);
        read_model(b, reg_offset[i]);
        write_reg(b, reg_offset[i], '1, 4'b1010);
        read_model(b, reg_offset[i]);
        write_reg(b, reg_offset[i], 0, 4'b0000);
        read_model(b, reg_offset[i]);
        write_reg(b, reg_offset[i], reg_reset[b][i]);
      end
    end
  endtask

  task automatic check_all(input int b);
    for (int i = 0; i < reg_count; i++) read_model(b, reg_offset[i]);
  endtask

  // ERROR RECORDS
  // one event of each kind alone, with the register values written out from the map
  task automatic directed_events();
    int unsigned rdata;
    bit          slverr;
    write_reg(0, reg_offset[err_clear_reg], '1);
    write_reg(0, reg_offset[irq_status_reg], '1);
    write_reg(0, reg_offset[irq_enable_reg], irq_ce_mask | irq_ue_mask | irq_fence_mask);
    for (int k = 0; k < KINDS; k++) begin
      int unsigned first;
      idle_stimulus();
      es[0]         = '{set0: 12'h5A0 + k, way0: k, trk0: k + 17, trk1: k + 9, trk2: k + 3, cluster: k % 8,
                        cause: k - 2, line0: 26'h2A5_5A5A + k, line1: 26'h15A_A5A5 + k, default: 0};
      es[0].filt_ce    = k == 0;
      es[0].filt_ue    = k == 1;
      es[0].plru_err   = k == 2;
      es[0].lb_ue      = k == 3;
      es[0].mem_poison = k == 4;
      es[0].lb_ce      = k == 5;
      es[0].fence      = k == 6;
      es[0].lost       = k == 7;
      first = valid_mask[k];
      if (info_shift[k][0] >= 0) first |= (12'h5A0 + k) << info_shift[k][0];
      if (info_shift[k][1] >= 0) first |= k << info_shift[k][1];
      if (info_shift[k][2] >= 0) first |= (k == 3 ? k + 17 : k == 4 ? k + 3 : k + 9) << info_shift[k][2];
      if (info_shift[k][3] >= 0) first |= (k % 8) << info_shift[k][3];
      if (info_shift[k][4] >= 0) first |= (k - 2) << info_shift[k][4];
      if (info_shift[k][5] >= 0) first |= (26'h2A5_5A5A + k) << info_shift[k][5];
      @(negedge clk);
      idle_stimulus();
      repeat (3) @(negedge clk);
      apb(0, 1'b0, reg_offset[first_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == first, $sformatf("%s FIRST 0x%08x, expected 0x%08x", kind_name[k], rdata, first));
      apb(0, 1'b0, reg_offset[count_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == 1 << count_shift[k], $sformatf("%s COUNT 0x%08x after one event", kind_name[k], rdata));
      apb(0, 1'b0, reg_offset[irq_status_reg], 0, 4'b0000, rdata, slverr);
      check(rdata == kind_irq[k], $sformatf("%s IRQ_STATUS 0x%08x", kind_name[k], rdata));
      check(irq[0] == {kind_irq[k] == irq_fence_mask, kind_irq[k] == irq_ue_mask, kind_irq[k] == irq_ce_mask},
            $sformatf("%s irq pins %b", kind_name[k], irq[0]));
      if (k == 6) begin
        apb(0, 1'b0, reg_offset[fence_line_reg], 0, 4'b0000, rdata, slverr);
        check(rdata == 26'h15A_A5A5 + k, $sformatf("ERR_FENCE_LINE 0x%08x", rdata));
      end
      write_reg(0, reg_offset[irq_status_reg], rdata);
      write_reg(0, reg_offset[irq_status_reg], '1);
      apb(0, 1'b0, reg_offset[irq_status_reg], 0, 4'b0000, rdata, slverr);
      check(rdata == 0, $sformatf("%s IRQ_STATUS 0x%08x after write one to clear", kind_name[k], rdata));
      write_reg(0, reg_offset[err_clear_reg], clear_mask[k]);
      apb(0, 1'b0, reg_offset[first_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == 0, $sformatf("%s FIRST 0x%08x after clear", kind_name[k], rdata));
      check_all(0);
    end
  endtask

  // a lookup and a scrub read of the same kind in one cycle count two, the lookup's first
  task automatic lookup_meets_scrub();
    int unsigned rdata;
    bit          slverr;
    write_reg(0, reg_offset[err_clear_reg], '1);
    idle_stimulus();
    es[0] = '{filt_ce: 1, scrub_ce: 1, filt_ue: 1, scrub_ue: 1, plru_err: 1, scrub_plru_err: 1, set0: 12'h123,
              way0: 3, set1: 12'h456, way1: 5, default: 0};
    @(negedge clk);
    idle_stimulus();
    repeat (3) @(negedge clk);
    for (int k = 0; k < 3; k++) begin
      apb(0, 1'b0, reg_offset[count_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == 2 << count_shift[k], $sformatf("%s COUNT 0x%08x after lookup and scrub", kind_name[k], rdata));
      apb(0, 1'b0, reg_offset[first_reg[k]], 0, 4'b0000, rdata, slverr);
      check((rdata & overflow_mask[k]) != 0 && ((rdata >> info_shift[k][0]) & 12'hFFF) == 12'h123,
            $sformatf("%s FIRST 0x%08x after lookup and scrub", kind_name[k], rdata));
    end
    check_all(0);
  endtask

  // Both line buffer banks report in two cycles running, which makes four events of each kind. The
  // first is bank 0's.
  task automatic banks_together();
    int unsigned rdata;
    bit          slverr;
    int          kinds[2] = '{3, 5};
    write_reg(0, reg_offset[err_clear_reg], '1);
    idle_stimulus();
    es[0] = '{lb_ue: 1, lb_ue1: 1, lb_ce: 1, lb_ce1: 1, trk0: 5'd6, trk1: 5'd19, default: 0};
    @(negedge clk);
    es[0] = '{lb_ue: 1, lb_ue1: 1, lb_ce: 1, lb_ce1: 1, trk0: 5'd8, trk1: 5'd21, default: 0};
    @(negedge clk);
    idle_stimulus();
    repeat (3) @(negedge clk);
    foreach (kinds[i]) begin
      int k = kinds[i];
      int unsigned trk = (k == 3) ? 6 : 19;
      apb(0, 1'b0, reg_offset[count_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == 4 << count_shift[k], $sformatf("%s COUNT 0x%08x after both banks twice", kind_name[k], rdata));
      apb(0, 1'b0, reg_offset[first_reg[k]], 0, 4'b0000, rdata, slverr);
      check((rdata & overflow_mask[k]) != 0 && ((rdata >> info_shift[k][2]) & 5'h1F) == trk,
            $sformatf("%s FIRST 0x%08x after both banks", kind_name[k], rdata));
    end
    check_all(0);
  endtask

  // an event whose record update falls in the access cycle of a clear
  task automatic event_meets_clear();
    int unsigned rdata;
    bit          slverr;
    for (int k = 0; k < KINDS; k++) begin
      for (int lead = 0; lead < 3; lead++) begin
        random_stimulus(10);
        @(negedge clk);
        idle_stimulus();
        repeat (3) @(negedge clk);
        fork
          write_reg(0, reg_offset[err_clear_reg], clear_mask[k]);
          begin
            repeat (lead) @(negedge clk);
            random_stimulus(60);
            @(negedge clk);
            idle_stimulus();
          end
        join
        repeat (2) @(negedge clk);
        read_model(0, reg_offset[count_reg[k]]);
        read_model(0, reg_offset[first_reg[k]]);
        read_model(0, reg_offset[irq_status_reg]);
      end
    end
    check_all(0);
  endtask

  task automatic saturate();
    int unsigned rdata;
    bit          slverr;
    write_reg(0, reg_offset[err_clear_reg], clear_mask[0]);
    for (int n = 0; n < count_max[0] + 7; n++) begin
      es[0] = '{filt_ce: 1, scrub_ce: n % 3 == 0, default: 0};
      @(negedge clk);
    end
    idle_stimulus();
    repeat (3) @(negedge clk);
    apb(0, 1'b0, reg_offset[count_reg[0]], 0, 4'b0000, rdata, slverr);
    check(rdata == count_max[0] << count_shift[0], $sformatf("COUNT 0x%08x after saturation", rdata));
    check_all(0);
  endtask

  // the first rise of PARKED sets IRQ_STATUS.UE, a level that stays high does not set it again
  task automatic parked_rise();
    int unsigned rdata;
    bit          slverr;
    idle_stimulus();
    write_reg(0, reg_offset[irq_status_reg], '1);
    us[0].err_parked = 1'b1;
    repeat (3) @(negedge clk);
    apb(0, 1'b0, reg_offset[irq_status_reg], 0, 4'b0000, rdata, slverr);
    check(rdata == irq_ue_mask, $sformatf("IRQ_STATUS 0x%08x after PARKED rose", rdata));
    write_reg(0, reg_offset[irq_status_reg], '1);
    repeat (4) @(negedge clk);
    apb(0, 1'b0, reg_offset[irq_status_reg], 0, 4'b0000, rdata, slverr);
    check(rdata == 0, $sformatf("IRQ_STATUS 0x%08x while PARKED stays high", rdata));
    read_model(0, reg_offset[way_status_reg]);
    us[0].err_parked = 1'b0;
    @(negedge clk);
  endtask

  // UNIT CONTROLS
  task automatic unit_controls(input int b);
    int unsigned rdata;
    bit          slverr;
    idle_stimulus();
    foreach (pattern_list[n]) begin
      write_reg(b, reg_offset[timeout_reg], n == 2 ? $urandom_range(20) : pattern_list[n]);
      write_reg(b, reg_offset[scrub_period_reg], n == 2 ? $urandom_range(10) : pattern_list[n]);
      write_reg(b, reg_offset[scrub_ctrl_reg], pattern_list[n]);
    end
    write_reg(b, reg_offset[timeout_reg], reg_reset[b][timeout_reg]);
    write_reg(b, reg_offset[scrub_period_reg], reg_reset[b][scrub_period_reg]);
    write_reg(b, reg_offset[scrub_ctrl_reg], reg_reset[b][scrub_ctrl_reg]);

    // clear start and BUSY before the filter answers
    write_reg(b, reg_offset[way_clear_reg], '1);
    read_model(b, reg_offset[way_status_reg]);
    us[b].clear_busy = 1'b1;
    read_model(b, reg_offset[way_status_reg]);
    us[b].clear_busy = 1'b0;

    // fences: a READMIT before the sweep is ignored, after it the pulse goes out and SWEPT falls with FENCED
    write_reg(b, reg_offset[fence_force_reg], 32'hFF);
    us[b].fenced = 8'h05 & cluster_mask(b);
    @(negedge clk);
    write_reg(b, reg_offset[readmit_reg], 32'hFF);
    read_model(b, reg_offset[fence_status_reg]);
    us[b].sweep_done = 8'h04;
    us[b].sweep_busy = 1'b1;
    @(negedge clk);
    us[b].sweep_done = 8'h00;
    us[b].sweep_busy = 1'b0;
    read_model(b, reg_offset[fence_status_reg]);
    write_reg(b, reg_offset[readmit_reg], 32'hFF);
    us[b].armed = 8'h04;
    read_model(b, reg_offset[fence_status_reg]);
    us[b].fenced = 8'h01;
    us[b].armed  = 8'h00;
    @(negedge clk);
    read_model(b, reg_offset[fence_status_reg]);
    us[b].fenced = 8'h00;
    @(negedge clk);
    read_model(b, reg_offset[fence_status_reg]);

    // injection arms fall on done, and a new arm in the cycle of done stays
    write_reg(b, reg_offset[inj_filt_target_reg], $urandom());
    write_reg(b, reg_offset[inj_filt_bits_reg], $urandom());
    write_reg(b, reg_offset[inj_lb_target_reg], $urandom());
    write_reg(b, reg_offset[inj_lb_bits_reg], $urandom());
    write_reg(b, reg_offset[inj_ctrl_reg], 32'h1);
    read_model(b, reg_offset[inj_ctrl_reg]);
    write_reg(b, reg_offset[inj_ctrl_reg], 32'h2);
    read_model(b, reg_offset[inj_ctrl_reg]);
    us[b].filt_done = 1'b1;
    @(negedge clk);
    us[b].filt_done = 1'b0;
    read_model(b, reg_offset[inj_ctrl_reg]);
    for (int lead = 0; lead < 3; lead++) begin
      fork
        write_reg(b, reg_offset[inj_ctrl_reg], 32'h3);
        begin
          repeat (lead) @(negedge clk);
          us[b].lb_done   = 1'b1;
          us[b].filt_done = 1'b1;
          @(negedge clk);
          us[b].lb_done   = 1'b0;
          us[b].filt_done = 1'b0;
        end
      join
      read_model(b, reg_offset[inj_ctrl_reg]);
    end
    us[b].lb_done   = 1'b1;
    us[b].filt_done = 1'b1;
    @(negedge clk);
    idle_stimulus();
    check_all(b);
  endtask

  // EVENT COUNTERS
  task automatic select(input int b, input int n, input string name, input int unsigned agents = 10'h3FF);
    write_reg(b, reg_offset[sel_reg[n]], place("CNT0_SEL_EVENT", event_code[name]) |
              place("CNT0_SEL_AGENTS", agents));
  endtask

  task automatic read_counters(input int b);
    for (int n = 0; n < COUNTERS; n++) begin
      read_model(b, reg_offset[lo_reg[n]]);
      read_model(b, reg_offset[hi_reg[n]]);
    end
    read_model(b, reg_offset[cnt_overflow_reg]);
  endtask

  // every event on some counter, under random traffic, then frozen and compared with the model
  task automatic counter_traffic(input int b, input int rounds);
    for (int round = 0; round < rounds; round++) begin
      write_reg(b, reg_offset[cnt_ctrl_reg], 0);
      write_reg(b, reg_offset[cnt_clear_reg], '1);
      for (int n = 0; n < COUNTERS; n++) begin
        write_reg(b, reg_offset[sel_reg[n]], place("CNT0_SEL_EVENT", (round * COUNTERS + n) % EVENTS) |
                  place("CNT0_SEL_AGENTS", round < 4 ? 10'h3FF : $urandom()));
      end
      write_reg(b, reg_offset[cnt_ctrl_reg], place("CNT_CTRL_ENABLE", round < 4 ? 8'hFF : $urandom()));
      repeat ($urandom_range(400, 100)) begin
        random_stimulus(20);
        @(negedge clk);
      end
      idle_stimulus();
      write_reg(b, reg_offset[cnt_ctrl_reg], place("CNT_CTRL_ENABLE", 8'hFF) | place("CNT_CTRL_FREEZE", 1));
      read_counters(b);
    end
  endtask

  // register writes and reads at random while the events run
  task automatic counter_controls(input int b, input int transfers);
    bit running = 1'b1;
    fork
      while (running) begin
        random_stimulus(15);
        @(negedge clk);
      end
      begin
        for (int t = 0; t < transfers; t++) begin
          int n = $urandom_range(COUNTERS - 1);
          case ($urandom_range(7))
            0: write_reg(b, reg_offset[cnt_ctrl_reg], $urandom(), 4'($urandom()));
            1: write_reg(b, reg_offset[cnt_clear_reg], 1 << n);
            2: write_reg(b, reg_offset[cnt_overflow_reg], $urandom());
            3: write_reg(b, reg_offset[sel_reg[n]], $urandom(), 4'($urandom()));
            4: read_model(b, reg_offset[hi_reg[n]]);
            default: begin
              read_model(b, reg_offset[lo_reg[n]]);
              if ($urandom_range(3) != 0) read_model(b, reg_offset[hi_reg[n]]);
            end
          endcase
        end
        running = 1'b0;
      end
    join
    idle_stimulus();
    read_counters(b);
  endtask

  // counter state forced for one clock edge, so a counter can be brought close to 2^48
  task automatic deposit(input int n, input logic [23:0] high, input logic [23:0] low);
    case (n)
      0: begin
        force g_dut[0].u_counters.g_counter[0].high_q = high;
        force g_dut[0].u_counters.g_counter[0].low_q = low;
        force g_dut[0].u_counters.g_counter[0].low_seen_q = low;
      end
      1: begin
        force g_dut[0].u_counters.g_counter[1].high_q = high;
        force g_dut[0].u_counters.g_counter[1].low_q = low;
        force g_dut[0].u_counters.g_counter[1].low_seen_q = low;
      end
      default: begin
        force g_dut[0].u_counters.g_counter[2].high_q = high;
        force g_dut[0].u_counters.g_counter[2].low_q = low;
        force g_dut[0].u_counters.g_counter[2].low_seen_q = low;
      end
    endcase
  endtask

  task automatic release_deposit(input int n);
    case (n)
      0: begin
        release g_dut[0].u_counters.g_counter[0].high_q;
        release g_dut[0].u_counters.g_counter[0].low_q;
        release g_dut[0].u_counters.g_counter[0].low_seen_q;
      end
      1: begin
        release g_dut[0].u_counters.g_counter[1].high_q;
        release g_dut[0].u_counters.g_counter[1].low_q;
        release g_dut[0].u_counters.g_counter[1].low_seen_q;
      end
      default: begin
        release g_dut[0].u_counters.g_counter[2].high_q;
        release g_dut[0].u_counters.g_counter[2].low_q;
        release g_dut[0].u_counters.g_counter[2].low_seen_q;
      end
    endcase
  endtask

  // a counter set close to 2^48 by hand wraps, and the wrap meets a clear of its overflow bit
  task automatic counter_wrap(input int b);
    for (int lead = 0; lead < 9; lead++) begin
      int n = lead % 3;
      write_reg(b, reg_offset[cnt_ctrl_reg], 0);
      write_reg(b, reg_offset[cnt_overflow_reg], '1);
      select(b, n, "CYCLES");
      repeat (3) @(negedge clk);
      // the jump breaks the bounded-step check, which is off for the two edges it spans
      $assertoff(0, g_dut[0].u_counters.u_event_counters_sva);
      deposit(n, '1, '1 - 24'd12);
      @(posedge clk);
      #1;
      release_deposit(n);
      @(negedge clk);
      @(negedge clk);
      $asserton(0, g_dut[0].u_counters.u_event_counters_sva);
      total[b][n] = COUNT_LIMIT - 13;
      write_reg(b, reg_offset[cnt_ctrl_reg], place("CNT_CTRL_ENABLE", 1 << n));
      repeat (10 + lead - 3) @(negedge clk);
      write_reg(b, reg_offset[cnt_overflow_reg], 1 << n);
      repeat (4) @(negedge clk);
      read_model(b, reg_offset[cnt_overflow_reg]);
      read_model(b, reg_offset[lo_reg[n]]);
      read_model(b, reg_offset[hi_reg[n]]);

      // a clear empties both halves
      write_reg(b, reg_offset[cnt_ctrl_reg], 0);
      repeat (4) @(negedge clk);
      $assertoff(0, g_dut[0].u_counters.u_event_counters_sva);
      deposit(n, 24'h5A5A5A + lead, 24'hA5A5A5);
      @(posedge clk);
      #1;
      release_deposit(n);
      @(negedge clk);
      @(negedge clk);
      $asserton(0, g_dut[0].u_counters.u_event_counters_sva);
      total[b][n] = {24'h5A5A5A + 24'(lead), 24'hA5A5A5};
      read_model(b, reg_offset[lo_reg[n]]);
      read_model(b, reg_offset[hi_reg[n]]);
      write_reg(b, reg_offset[cnt_clear_reg], 1 << n);
      read_model(b, reg_offset[lo_reg[n]]);
      read_model(b, reg_offset[hi_reg[n]]);
    end
    write_reg(b, reg_offset[cnt_ctrl_reg], 0);
  endtask

  // a clear and a select change land in every cycle around a burst of events
  task automatic counter_races(input int b);
    for (int lead = 0; lead < 5; lead++) begin
      write_reg(b, reg_offset[cnt_ctrl_reg], place("CNT_CTRL_ENABLE", 8'hFF));
      for (int n = 0; n < COUNTERS; n++) select(b, n, n % 2 ? "MEM_READ" : "CYCLES");
      fork
        begin
          write_reg(b, reg_offset[cnt_clear_reg], 8'h0F);
          select(b, 4, "MEM_WRITE");
          write_reg(b, reg_offset[cnt_ctrl_reg], place("CNT_CTRL_ENABLE", 8'hFF) | place("CNT_CTRL_FREEZE", 1));
        end
        begin
          repeat (lead) @(negedge clk);
          repeat (4) begin
            random_stimulus(50);
            us[b].rd_valid = 1'b1;
            us[b].wr_valid = 1'b1;
            us[b].wr_ready = 1'b1;
            @(negedge clk);
          end
          idle_stimulus();
        end
      join
      repeat (3) @(negedge clk);
      read_counters(b);
      write_reg(b, reg_offset[cnt_ctrl_reg], 0);
    end
  endtask

  // RESET
  task automatic apply_reset(input int cycles);
    rst_n     = 1'b0;
    init_done = 1'b0;
    for (int b = 0; b < BUILDS; b++) begin
      psel[b]    = 1'b0;
      penable[b] = 1'b0;
    end
    idle_stimulus();
    repeat (cycles) @(negedge clk);
  endtask

  // the setup phase falls in the first cycle after reset
  task automatic first_cycle_access();
    int unsigned rdata;
    bit          slverr;
    int unsigned pattern = $urandom();
    rst_n = 1'b1;
    fork
      apb(0, 1'b1, reg_offset[ctrl_reg], pattern, 4'b1111, rdata, slverr);
      apb(1, 1'b0, reg_offset[id_reg], 0, 4'b0000, rdata, slverr);
    join
    check(rdata == reg_reset[1][id_reg] && !slverr, $sformatf(
          "ID read in the first cycle after reset: 0x%08x", rdata));
    apb(0, 1'b0, reg_offset[ctrl_reg], 0, 4'b0000, rdata, slverr);
    check(rdata == (pattern & reg_mask[ctrl_reg]), $sformatf(
          "CTRL written in the first cycle after reset: 0x%08x", rdata));
    write_reg(0, reg_offset[ctrl_reg], reg_reset[0][ctrl_reg]);
  endtask

  bit traffic_on;

  task automatic random_bus(input int b, input int transfers);
    for (int t = 0; t < transfers; t++) begin
      int i = $urandom_range(reg_count - 1);
      if ($urandom_range(2) == 0) write_reg(b, reg_offset[i], $urandom(), 4'($urandom()));
      else read_model(b, reg_offset[i]);
      if ($urandom_range(3) == 0) @(negedge clk);
    end
  endtask

  task automatic random_phase(input int transfers);
    traffic_on = 1'b1;
    fork
      while (traffic_on) begin
        random_stimulus(15);
        @(negedge clk);
      end
      begin
        fork
          random_bus(0, transfers);
          random_bus(1, transfers);
        join
        traffic_on = 1'b0;
      end
    join
    idle_stimulus();
    repeat (3) @(negedge clk);
    for (int b = 0; b < BUILDS; b++) check_all(b);
  endtask

  // MAIN
  initial begin
    int unsigned rdata;
    bit          slverr;
    rst_n      = 1'b0;
    init_done  = 1'b0;
    checks     = 0;
    failures   = 0;
    traffic_on = 1'b0;
    idle_stimulus();
    for (int b = 0; b < BUILDS; b++) begin
      psel[b]    = 1'b0;
      penable[b] = 1'b0;
      paddr[b]   = '0;
      pwrite[b]  = 1'b0;
      pwdata[b]  = '0;
      pstrb[b]   = '0;
      pprot[b]   = '0;
    end
    load_map();

    @(negedge clk);
    apply_reset(5);
    first_cycle_access();

    $display("reset values and access types");
    for (int b = 0; b < BUILDS; b++) begin
      check_reset_values(b);
      check_access_types(b);
      check_strobes(b);
    end

    $display("decode of every word");
    for (int b = 0; b < BUILDS; b++) check_decode(b);

    $display("init done");
    init_done = 1'b1;
    @(negedge clk);
    apb(0, 1'b0, reg_offset[status_reg], 0, 4'b0000, rdata, slverr);
    check(rdata == init_done_mask, $sformatf("STATUS 0x%08x after init", rdata));

    $display("error records and interrupts");
    directed_events();
    lookup_meets_scrub();
    banks_together();
    event_meets_clear();
    saturate();
    parked_rise();

    $display("timeout, scrub, fence and injection registers");
    for (int b = 0; b < BUILDS; b++) unit_controls(b);

    $display("event counters");
    for (int b = 0; b < BUILDS; b++) begin
      counter_traffic(b, 8);
      counter_controls(b, 400);
      counter_races(b);
    end
    counter_wrap(0);

    $display("random registers and events");
    for (int round = 0; round < 10; round++) random_phase(200);

    $display("reset in mid-traffic");
    for (int round = 0; round < 5; round++) begin
      traffic_on = 1'b1;
      fork
        while (traffic_on) begin
          random_stimulus(15);
          @(negedge clk);
        end
        random_bus(0, 1000);
        random_bus(1, 1000);
        begin
          repeat ($urandom_range(300, 40)) @(negedge clk);
        end
      join_any
      disable fork;
      traffic_on = 1'b0;
      apply_reset($urandom_range(4, 1));
      first_cycle_access();
      for (int b = 0; b < BUILDS; b++) check_reset_values(b);
      init_done = 1'b1;
      random_phase(100);
    end

    for (int b = 0; b < BUILDS; b++) check_all(b);

    failures += g_dut[0].u_regs.u_regs_sva.failures + g_dut[0].u_err_mgr.u_err_mgr_sva.failures;
    failures += g_dut[1].u_regs.u_regs_sva.failures + g_dut[1].u_err_mgr.u_err_mgr_sva.failures;
    failures += g_dut[0].u_counters.u_event_counters_sva.failures;
    failures += g_dut[1].u_counters.u_event_counters_sva.failures;
    if (failures == 0) $display("PASS: tb_regs, %0d checks", checks);
    else $display("FAIL: tb_regs, %0d of %0d checks failed", failures, checks);
    $finish;
  end

  initial begin
    #50ms;
    $error("timeout");
    $display("FAIL: tb_regs, timeout");
    $finish;
  end

endmodule

// Register block and error manager of both builds, driven through APB and error events.
module tb_regs;
  import eh_pkg::*;

  localparam int unsigned BUILDS = 2;  // instance 0 is the payload build, 1 the data-handling build
  localparam int unsigned KINDS = 5;
  localparam int unsigned WORDS = 1 << (APB_ADDR_W - 2);
  localparam int unsigned MAX_REGS = 64;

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
  logic                  psel        [BUILDS];
  logic                  penable     [BUILDS];
  logic                  pwrite      [BUILDS];
  logic [APB_ADDR_W-1:0] paddr       [BUILDS];
  logic [APB_DATA_W-1:0] pwdata      [BUILDS];
  logic [           3:0] pstrb       [BUILDS];
  logic [           2:0] pprot       [BUILDS];
  logic [APB_DATA_W-1:0] prdata      [BUILDS];
  logic                  pready      [BUILDS];
  logic                  pslverr     [BUILDS];
  logic [           2:0] irq         [BUILDS];  // fence, ue, ce

  // error events, instance 0 only
  logic [     KINDS-1:0] event_valid;
  logic [     SET_W-1:0] event_set   [ KINDS];
  logic [     WAY_W-1:0] event_way   [ KINDS];
  logic [     TRK_W-1:0] event_trk   [ KINDS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICES UNDER TEST
  for (genvar b = 0; b < BUILDS; b++) begin : g_dut
    eh_err_if err_if ();
    eh_csr_if csr_if ();

    if (b == 0) begin : g_events
      assign err_if.filt_ce        = event_valid[0];
      assign err_if.filt_ce_set    = event_set[0];
      assign err_if.filt_ce_way    = event_way[0];
      assign err_if.filt_ue        = event_valid[1];
      assign err_if.filt_ue_set    = event_set[1];
      assign err_if.filt_ue_way    = event_way[1];
      assign err_if.plru_err       = event_valid[2];
      assign err_if.plru_err_set   = event_set[2];
      assign err_if.lb_ue          = event_valid[3];
      assign err_if.lb_ue_trk      = event_trk[3];
      assign err_if.mem_poison     = event_valid[4];
      assign err_if.mem_poison_trk = event_trk[4];
    end else begin : g_quiet
      assign err_if.filt_ce        = 1'b0;
      assign err_if.filt_ce_set    = '0;
      assign err_if.filt_ce_way    = '0;
      assign err_if.filt_ue        = 1'b0;
      assign err_if.filt_ue_set    = '0;
      assign err_if.filt_ue_way    = '0;
      assign err_if.plru_err       = 1'b0;
      assign err_if.plru_err_set   = '0;
      assign err_if.lb_ue          = 1'b0;
      assign err_if.lb_ue_trk      = '0;
      assign err_if.mem_poison     = 1'b0;
      assign err_if.mem_poison_trk = '0;
    end

    eh_err_mgr u_err_mgr (
        .clk      (clk),
        .rst_n    (rst_n),
        .err      (err_if.mgr),
        .csr      (csr_if.mgr),
        .irq_ce   (irq[b][0]),
        .irq_ue   (irq[b][1]),
        .irq_fence(irq[b][2])
    );

    eh_regs #(
        .NUM_CLUSTERS(b == 0 ? 8 : 4),
        .NUM_IO_PORTS(b == 0 ? 2 : 6)
    ) u_regs (
        .clk        (clk),
        .rst_n      (rst_n),
        .init_done  (init_done),
        .csr        (csr_if.regs),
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
  end

  // REGISTER MAP FROM THE HEADER
  int reg_count;
  string reg_name[MAX_REGS];
  int unsigned reg_offset[MAX_REGS];
  int unsigned reg_access[MAX_REGS];
  int unsigned reg_mask[MAX_REGS];
  int unsigned reg_reset[BUILDS][MAX_REGS];
  int word_reg[WORDS];  // register index of a word address, or -1
  int unsigned access_ro;
  int unsigned access_rw;
  int unsigned access_w1c;
  int unsigned access_wo;

  string kind_name[KINDS] = '{"FILT_CE", "FILT_UE", "PLRU", "LB_UE", "POISON"};
  bit kind_is_ce[KINDS] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b0};
  int unsigned irq_ce_mask;
  int unsigned irq_ue_mask;
  int unsigned irq_fence_mask;
  int unsigned clear_mask[KINDS];
  int unsigned count_max[KINDS];
  int unsigned count_shift[KINDS];
  int set_shift[KINDS];
  int way_shift[KINDS];
  int trk_shift[KINDS];
  int unsigned overflow_mask[KINDS];
  int unsigned valid_mask[KINDS];
  int unsigned init_done_mask;
  int ctrl_reg;
  int irq_status_reg;
  int irq_enable_reg;
  int err_clear_reg;
  int status_reg;
  int id_reg;
  int count_reg[KINDS];
  int first_reg[KINDS];

  int checks;
  int failures;
  int unsigned pattern_list[3] = '{32'h0000_0000, 32'hFFFF_FFFF, 32'h5A5A_A5A5};

  function automatic int unsigned define_of(string name);
    int value;
    if (!eh_define(name, value)) begin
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

  function automatic void load_map();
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
    access_ro      = define_of("EH_ACCESS_RO");
    access_rw      = define_of("EH_ACCESS_RW");
    access_w1c     = define_of("EH_ACCESS_W1C");
    access_wo      = define_of("EH_ACCESS_WO");
    irq_ce_mask    = define_of("EH_IRQ_STATUS_CE_MASK");
    irq_ue_mask    = define_of("EH_IRQ_STATUS_UE_MASK");
    irq_fence_mask = define_of("EH_IRQ_STATUS_FENCE_MASK");
    init_done_mask = define_of("EH_STATUS_INIT_DONE_MASK");
    ctrl_reg       = reg_of("CTRL");
    status_reg     = reg_of("STATUS");
    id_reg         = reg_of("ID");
    irq_status_reg = reg_of("IRQ_STATUS");
    irq_enable_reg = reg_of("IRQ_ENABLE");
    err_clear_reg  = reg_of("ERR_CLEAR");
    for (int k = 0; k < KINDS; k++) begin
      string prefix = {"EH_ERR_", kind_name[k]};
      count_reg[k]     = reg_of({"ERR_", kind_name[k], "_COUNT"});
      first_reg[k]     = reg_of({"ERR_", kind_name[k], "_FIRST"});
      clear_mask[k]    = define_of({"EH_ERR_CLEAR_", kind_name[k], "_MASK"});
      count_shift[k]   = define_of({prefix, "_COUNT_COUNT_SHIFT"});
      count_max[k]     = define_of({prefix, "_COUNT_COUNT_MASK"}) >> count_shift[k];
      overflow_mask[k] = define_of({prefix, "_FIRST_OVERFLOW_MASK"});
      valid_mask[k]    = define_of({prefix, "_FIRST_VALID_MASK"});
      set_shift[k]     = field_shift({prefix, "_FIRST_SET_SHIFT"});
      way_shift[k]     = field_shift({prefix, "_FIRST_WAY_SHIFT"});
      trk_shift[k]     = field_shift({prefix, "_FIRST_TRK_SHIFT"});
    end
  endfunction

  // REFERENCE MODEL
  // Written from the register map: an event is applied to its record one cycle after it is reported,
  // together with any clear written in that cycle, and the interrupt outputs follow IRQ_STATUS and
  // IRQ_ENABLE by one cycle.
  typedef struct {
    bit          valid;
    bit          overflow;
    int unsigned count;
    int unsigned set;
    int unsigned way;
    int unsigned trk;
  } record_t;

  record_t           model_record[BUILDS] [KINDS];
  int unsigned       model_status[BUILDS];
  int unsigned       model_enable[BUILDS];
  int unsigned       model_ctrl  [BUILDS];
  logic        [2:0] model_irq   [BUILDS];
  bit                stage_valid [BUILDS] [KINDS];
  record_t           stage_info  [BUILDS] [KINDS];
  int unsigned       expect_rdata[BUILDS];
  bit                expect_error[BUILDS];

  function automatic int unsigned record_first(int b, int k);
    int unsigned value = 0;
    record_t r = model_record[b][k];
    if (r.valid) value |= valid_mask[k];
    if (r.overflow) value |= overflow_mask[k];
    if (set_shift[k] >= 0) value |= r.set << set_shift[k];
    if (way_shift[k] >= 0) value |= r.way << way_shift[k];
    if (trk_shift[k] >= 0) value |= r.trk << trk_shift[k];
    return value;
  endfunction

  function automatic int unsigned model_read(int b, int unsigned word);
    int i = word_reg[word];
    if (i < 0) return 0;
    if (i == ctrl_reg) return model_ctrl[b] & reg_mask[i];
    if (i == status_reg) return init_done ? init_done_mask : 0;
    if (i == irq_status_reg) return model_status[b];
    if (i == irq_enable_reg) return model_enable[b];
    if (i == err_clear_reg) return 0;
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

  always @(posedge clk) begin
    for (int b = 0; b < BUILDS; b++) begin
      if (!rst_n) begin
        model_status[b] = 0;
        model_enable[b] = 0;
        model_ctrl[b]   = 0;
        model_irq[b]    = '0;
        for (int k = 0; k < KINDS; k++) begin
          model_record[b][k] = '{default: 0};
          stage_valid[b][k]  = 1'b0;
        end
      end else begin
        int unsigned clear_irq;
        int unsigned clear_rec;
        int unsigned set_irq;
        int          i;
        int unsigned bytes;

        clear_irq = 0;
        clear_rec = 0;
        set_irq   = 0;

        // a read returns what the setup phase saw
        if (psel[b] && !penable[b]) begin
          expect_rdata[b] = model_read(b, paddr[b] >> 2);
          expect_error[b] = word_reg[paddr[b]>>2] < 0;
        end

        model_irq[b] = {
          (model_status[b] & model_enable[b] & irq_fence_mask) != 0,
          (model_status[b] & model_enable[b] & irq_ue_mask) != 0,
          (model_status[b] & model_enable[b] & irq_ce_mask) != 0
        };

        if (psel[b] && penable[b] && pwrite[b] && pready[b] && word_reg[paddr[b]>>2] >= 0) begin
          i     = word_reg[paddr[b]>>2];
          bytes = strobe_mask(pstrb[b]);
          if (i == ctrl_reg) model_ctrl[b] = (model_ctrl[b] & ~bytes) | (pwdata[b] & bytes);
          if (i == irq_enable_reg) begin
            model_enable[b] = ((model_enable[b] & ~bytes) | (pwdata[b] & bytes)) & reg_mask[i];
          end
          if (i == irq_status_reg) clear_irq = pwdata[b] & bytes & reg_mask[i];
          if (i == err_clear_reg) clear_rec = pwdata[b] & bytes & reg_mask[i];
        end

        for (int k = 0; k < KINDS; k++) begin
          if (clear_rec & clear_mask[k]) begin
            model_record[b][k] = '{default: 0};
          end
          if (stage_valid[b][k]) begin
            if (!model_record[b][k].valid) begin
              model_record[b][k] = stage_info[b][k];
              model_record[b][k].valid = 1'b1;
            end else begin
              model_record[b][k].overflow = 1'b1;
            end
            if (model_record[b][k].count < count_max[k]) model_record[b][k].count++;
            set_irq |= kind_is_ce[k] ? irq_ce_mask : irq_ue_mask;
          end
        end
        model_status[b] = (model_status[b] & ~clear_irq) | set_irq;

        for (int k = 0; k < KINDS; k++) begin
          stage_valid[b][k] = (b == 0) && event_valid[k];
          stage_info[b][k]  = '{default: 0};
          if (set_shift[k] >= 0) stage_info[b][k].set = event_set[k];
          if (way_shift[k] >= 0) stage_info[b][k].way = event_way[k];
          if (trk_shift[k] >= 0) stage_info[b][k].trk = event_trk[k];
        end
      end
    end
  end

  // interrupt outputs every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < BUILDS; b++) begin
        checks++;
        if (irq[b] !== model_irq[b]) begin
          failures++;
          $error("instance %0d: irq {fence,ue,ce} is %b, expected %b", b, irq[b], model_irq[b]);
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
          b,
          addr,
          rdata,
          slverr,
          expect_rdata[b],
          expect_error[b]
          ));
  endtask

  task automatic write_reg(input int b, input int unsigned addr, input int unsigned wdata,
                           input logic [3:0] strb = 4'b1111);
    int unsigned rdata;
    bit          slverr;
    apb(b, 1'b1, addr, wdata, strb, rdata, slverr);
    check(slverr == (word_reg[addr>>2] < 0), $sformatf(
          "instance %0d write 0x%03x: slverr %0d", b, addr, slverr));
  endtask

  // RESET VALUES AND ACCESS TYPES
  task automatic check_reset_values(input int b);
    for (int i = 0; i < reg_count; i++) begin
      int unsigned rdata;
      bit          slverr;
      apb(b, 1'b0, reg_offset[i], 0, 4'b0000, rdata, slverr);
      check(rdata == reg_reset[b][i] && !slverr, $sformatf(
            "instance %0d %s reset: got 0x%08x slverr %0d, map 0x%08x",
            b,
            reg_name[i],
            rdata,
            slverr,
            reg_reset[b][i]
            ));
    end
  endtask

  task automatic check_access_types(input int b);
    for (int i = 0; i < reg_count; i++) begin
      int unsigned pattern = $urandom();
      int unsigned rdata;
      bit          slverr;
      if (reg_access[i] == access_ro) begin
        write_reg(b, reg_offset[i], ~reg_reset[b][i]);
        apb(b, 1'b0, reg_offset[i], 0, 4'b0000, rdata, slverr);
        check(rdata == reg_reset[b][i], $sformatf(
              "instance %0d %s is RO, write changed it to 0x%08x", b, reg_name[i], rdata));
      end else if (reg_access[i] == access_rw) begin
        foreach (pattern_list[n]) begin
          int unsigned value = pattern_list[n] ^ pattern;
          write_reg(b, reg_offset[i], value);
          apb(b, 1'b0, reg_offset[i], 0, 4'b0000, rdata, slverr);
          check(rdata == (value & reg_mask[i]), $sformatf(
                "instance %0d %s is RW, wrote 0x%08x, read 0x%08x", b, reg_name[i], value, rdata));
        end
        write_reg(b, reg_offset[i], reg_reset[b][i]);
      end else if (reg_access[i] == access_w1c) begin
        write_reg(b, reg_offset[i], '1);
        apb(b, 1'b0, reg_offset[i], 0, 4'b0000, rdata, slverr);
        check(rdata == reg_reset[b][i], $sformatf(
              "instance %0d %s is W1C, writing ones gave 0x%08x", b, reg_name[i], rdata));
      end else if (reg_access[i] == access_wo) begin
        write_reg(b, reg_offset[i], '1);
        apb(b, 1'b0, reg_offset[i], 0, 4'b0000, rdata, slverr);
        check(rdata == 0, $sformatf("instance %0d %s is WO, read 0x%08x", b, reg_name[i], rdata));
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

  task automatic check_strobes(input int b);
    int unsigned rdata;
    bit          slverr;
    write_reg(b, reg_offset[ctrl_reg], 0);
    write_reg(b, reg_offset[ctrl_reg], '1, 4'b0101);
    read_model(b, reg_offset[ctrl_reg]);
    apb(b, 1'b0, reg_offset[ctrl_reg], 0, 4'b0000, rdata, slverr);
    check(rdata == (32'h00FF_00FF & reg_mask[ctrl_reg]), $sformatf(
          "CTRL after strobes 0101: 0x%08x", rdata));
    write_reg(b, reg_offset[ctrl_reg], 0, 4'b0000);
    read_model(b, reg_offset[ctrl_reg]);
    write_reg(b, reg_offset[ctrl_reg], 0);
  endtask

  // ERROR EVENTS
  task automatic drive_event(input int k);
    event_valid[k] = 1'b1;
    event_set[k]   = SET_W'($urandom());
    event_way[k]   = WAY_W'($urandom());
    event_trk[k]   = TRK_W'($urandom());
  endtask

  task automatic idle_events();
    event_valid = '0;
  endtask

  task automatic check_records(input int b);
    for (int k = 0; k < KINDS; k++) begin
      read_model(b, reg_offset[count_reg[k]]);
      read_model(b, reg_offset[first_reg[k]]);
    end
    read_model(b, reg_offset[irq_status_reg]);
    read_model(b, reg_offset[irq_enable_reg]);
  endtask

  // one event of each kind alone, with the register values written out from the map
  task automatic directed_events();
    int unsigned rdata;
    bit          slverr;
    write_reg(0, reg_offset[err_clear_reg], '1);
    write_reg(0, reg_offset[irq_status_reg], '1);
    write_reg(0, reg_offset[irq_enable_reg], irq_ce_mask | irq_ue_mask | irq_fence_mask);
    for (int k = 0; k < KINDS; k++) begin
      int unsigned set = 12'h5A0 + k;
      int unsigned way = k + 2;
      int unsigned trk = k + 17;
      int unsigned first = valid_mask[k];
      event_valid[k] = 1'b1;
      event_set[k]   = SET_W'(set);
      event_way[k]   = WAY_W'(way);
      event_trk[k]   = TRK_W'(trk);
      @(negedge clk);
      idle_events();
      repeat (3) @(negedge clk);
      if (set_shift[k] >= 0) first |= set << set_shift[k];
      if (way_shift[k] >= 0) first |= way << way_shift[k];
      if (trk_shift[k] >= 0) first |= trk << trk_shift[k];
      apb(0, 1'b0, reg_offset[first_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == first, $sformatf("%s FIRST 0x%08x, expected 0x%08x", kind_name[k], rdata, first
            ));
      apb(0, 1'b0, reg_offset[count_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == 1 << count_shift[k], $sformatf(
            "%s COUNT 0x%08x after one event", kind_name[k], rdata));
      apb(0, 1'b0, reg_offset[irq_status_reg], 0, 4'b0000, rdata, slverr);
      check(rdata == (kind_is_ce[k] ? irq_ce_mask : irq_ue_mask), $sformatf(
            "%s IRQ_STATUS 0x%08x", kind_name[k], rdata));
      check(irq[0] == {1'b0, !kind_is_ce[k], kind_is_ce[k]}, $sformatf(
            "%s irq pins %b", kind_name[k], irq[0]));
      write_reg(0, reg_offset[irq_status_reg], rdata);
      apb(0, 1'b0, reg_offset[irq_status_reg], 0, 4'b0000, rdata, slverr);
      check(rdata == 0, $sformatf(
            "%s IRQ_STATUS 0x%08x after write one to clear", kind_name[k], rdata));
      write_reg(0, reg_offset[err_clear_reg], clear_mask[k]);
      apb(0, 1'b0, reg_offset[first_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == 0, $sformatf("%s FIRST 0x%08x after clear", kind_name[k], rdata));
      check_records(0);
    end
  endtask

  // an event whose record update falls in the access cycle of a clear
  task automatic event_meets_clear();
    int unsigned rdata;
    bit          slverr;
    for (int k = 0; k < KINDS; k++) begin
      drive_event(k);
      @(negedge clk);
      idle_events();
      repeat (3) @(negedge clk);
      fork
        write_reg(0, reg_offset[err_clear_reg], clear_mask[k]);
        begin
          drive_event(k);
          @(negedge clk);
          idle_events();
        end
      join
      @(negedge clk);
      apb(0, 1'b0, reg_offset[count_reg[k]], 0, 4'b0000, rdata, slverr);
      check(rdata == 1 << count_shift[k], $sformatf(
            "%s COUNT 0x%08x when the event met the clear", kind_name[k], rdata));
      read_model(0, reg_offset[first_reg[k]]);
    end
    drive_event(0);
    @(negedge clk);
    idle_events();
    fork
      write_reg(0, reg_offset[irq_status_reg], irq_ce_mask);
      begin
        drive_event(2);
        @(negedge clk);
        idle_events();
      end
    join
    @(negedge clk);
    apb(0, 1'b0, reg_offset[irq_status_reg], 0, 4'b0000, rdata, slverr);
    check((rdata & irq_ce_mask) != 0, "IRQ_STATUS.CE cleared while an event set it");
    check_records(0);
  endtask

  task automatic saturate();
    int unsigned rdata;
    bit          slverr;
    write_reg(0, reg_offset[err_clear_reg], clear_mask[0]);
    for (int n = 0; n < count_max[0] + 7; n++) begin
      drive_event(0);
      @(negedge clk);
    end
    idle_events();
    repeat (3) @(negedge clk);
    apb(0, 1'b0, reg_offset[count_reg[0]], 0, 4'b0000, rdata, slverr);
    check(rdata == count_max[0] << count_shift[0], $sformatf("COUNT 0x%08x after saturation", rdata
          ));
    apb(0, 1'b0, reg_offset[first_reg[0]], 0, 4'b0000, rdata, slverr);
    check((rdata & overflow_mask[0]) != 0 && (rdata & valid_mask[0]) != 0, $sformatf(
          "FIRST 0x%08x after saturation", rdata));
    check_records(0);
  endtask

  // events on random kinds while the bus clears, enables and reads at random
  bit traffic_on;

  task automatic random_events();
    while (traffic_on) begin
      for (int k = 0; k < KINDS; k++) begin
        if ($urandom_range(99) < 15) drive_event(k);
        else event_valid[k] = 1'b0;
      end
      @(negedge clk);
    end
    idle_events();
  endtask

  task automatic random_bus(input int transfers);
    for (int n = 0; n < transfers; n++) begin
      int unsigned choice = $urandom_range(9);
      if (choice < 2) write_reg(0, reg_offset[err_clear_reg], $urandom());
      else if (choice < 4) write_reg(0, reg_offset[irq_status_reg], $urandom());
      else if (choice < 5) write_reg(0, reg_offset[irq_enable_reg], $urandom(), 4'($urandom()));
      else read_model(0, reg_offset[$urandom_range(reg_count-1)]);
      if ($urandom_range(3) == 0) @(negedge clk);
    end
  endtask

  task automatic random_phase(input int transfers);
    traffic_on = 1'b1;
    fork
      random_events();
      begin
        random_bus(transfers);
        traffic_on = 1'b0;
      end
    join
    repeat (3) @(negedge clk);
    check_records(0);
  endtask

  // RESET
  task automatic apply_reset(input int cycles);
    rst_n     = 1'b0;
    init_done = 1'b0;
    for (int b = 0; b < BUILDS; b++) begin
      psel[b]    = 1'b0;
      penable[b] = 1'b0;
    end
    idle_events();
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

  // MAIN
  initial begin
    int unsigned rdata;
    bit          slverr;
    rst_n       = 1'b0;
    init_done   = 1'b0;
    checks      = 0;
    failures    = 0;
    traffic_on  = 1'b0;
    event_valid = '0;
    for (int k = 0; k < KINDS; k++) begin
      event_set[k] = '0;
      event_way[k] = '0;
      event_trk[k] = '0;
    end
    for (int b = 0; b < BUILDS; b++) begin
      paddr[b]  = '0;
      pwrite[b] = 1'b0;
      pwdata[b] = '0;
      pstrb[b]  = '0;
      pprot[b]  = '0;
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
    event_meets_clear();
    saturate();
    for (int round = 0; round < 20; round++) random_phase(200);

    $display("reset in mid-traffic");
    for (int round = 0; round < 5; round++) begin
      traffic_on = 1'b1;
      fork
        random_events();
        random_bus(1000);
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

    for (int b = 0; b < BUILDS; b++) check_records(b);

    failures += g_dut[0].u_regs.u_regs_sva.failures + g_dut[0].u_err_mgr.u_err_mgr_sva.failures;
    failures += g_dut[1].u_regs.u_regs_sva.failures + g_dut[1].u_err_mgr.u_err_mgr_sva.failures;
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

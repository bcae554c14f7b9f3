// APB4 register block of the home node.
module eh_regs
  import eh_pkg::*;
  import eh_csr_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           init_done,
           eh_csr_if.regs                  csr,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic          [APB_ADDR_W-1:0] apb_paddr,
    input  logic          [APB_DATA_W-1:0] apb_pwdata,
    input  logic          [           3:0] apb_pstrb,
    input  logic          [           2:0] apb_pprot,
    output logic          [APB_DATA_W-1:0] apb_prdata,
    output logic                           apb_pready,
    output logic                           apb_pslverr
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;

  // WORD OFFSETS
  localparam logic [WORD_W-1:0] ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] VERSION = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] BUILD = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] CTRL = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] STATUS = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] IRQ_STATUS = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] IRQ_ENABLE = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] ERR_CLEAR = WORD_W'(12'h100 >> 2);
  localparam logic [WORD_W-1:0] ERR_FILT_CE_COUNT = WORD_W'(12'h110 >> 2);
  localparam logic [WORD_W-1:0] ERR_FILT_CE_FIRST = WORD_W'(12'h114 >> 2);
  localparam logic [WORD_W-1:0] ERR_FILT_UE_COUNT = WORD_W'(12'h118 >> 2);
  localparam logic [WORD_W-1:0] ERR_FILT_UE_FIRST = WORD_W'(12'h11C >> 2);
  localparam logic [WORD_W-1:0] ERR_PLRU_COUNT = WORD_W'(12'h120 >> 2);
  localparam logic [WORD_W-1:0] ERR_PLRU_FIRST = WORD_W'(12'h124 >> 2);
  localparam logic [WORD_W-1:0] ERR_LB_UE_COUNT = WORD_W'(12'h128 >> 2);
  localparam logic [WORD_W-1:0] ERR_LB_UE_FIRST = WORD_W'(12'h12C >> 2);
  localparam logic [WORD_W-1:0] ERR_POISON_COUNT = WORD_W'(12'h130 >> 2);
  localparam logic [WORD_W-1:0] ERR_POISON_FIRST = WORD_W'(12'h134 >> 2);

  // CONSTANTS
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4548_4E00;  // "EHN"
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;

  logic [    WORD_W-1:0]                 word;
  logic                                  write;
  logic [APB_DATA_W-1:0]                 byte_mask;
  logic [APB_DATA_W-1:0]                 strobed;  // write data where PSTRB is set
  logic [APB_DATA_W-1:0]                 ctrl_q;
  logic [     IRQ_W-1:0]                 irq_enable_q;
  logic                                  ready_q;
  logic [APB_DATA_W-1:0]                 read_data;
  logic                                  read_hit;
  logic [APB_DATA_W-1:0]                 rdata_q;
  logic                                  slverr_q;
  logic [ ERR_KINDS-1:0][APB_DATA_W-1:0] count_word;
  logic [ ERR_KINDS-1:0][APB_DATA_W-1:0] first_word;
  logic                                  unused_apb;

  assign unused_apb = ^{apb_pprot, apb_paddr[1:0]};

  // ACCESS DECODE
  assign word = apb_paddr[APB_ADDR_W-1:2];
  assign write = apb_psel && apb_penable && apb_pwrite && apb_pready;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[b*8+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign strobed = apb_pwdata & byte_mask;

  // WRITABLE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q       <= '0;
      irq_enable_q <= '0;
    end else if (write) begin
      if (word == CTRL) begin
        ctrl_q <= (ctrl_q & ~byte_mask) | strobed;
      end
      if (word == IRQ_ENABLE) begin
        irq_enable_q <= (irq_enable_q & ~byte_mask[IRQ_W-1:0]) | strobed[IRQ_W-1:0];
      end
    end
  end

  // Clears reach the manager in the access cycle itself, so a read right after the write sees them.
  assign csr.irq_enable = irq_enable_q;
  assign csr.irq_clear  = (write && word == IRQ_STATUS) ? strobed[IRQ_W-1:0] : '0;
  assign csr.err_clear  = (write && word == ERR_CLEAR) ? strobed[ERR_KINDS-1:0] : '0;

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

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    unique case (word)
      ID:                read_data = ID_VALUE;
      VERSION:           read_data = APB_DATA_W'({VERSION_MAJOR, VERSION_MINOR});
      BUILD:             read_data = {8'd0, 8'(NUM_TRK), 8'(NUM_IO_PORTS), 8'(NUM_CLUSTERS)};
      CTRL:              read_data = ctrl_q;
      STATUS:            read_data = APB_DATA_W'(init_done);
      IRQ_STATUS:        read_data = APB_DATA_W'(csr.irq_status);
      IRQ_ENABLE:        read_data = APB_DATA_W'(irq_enable_q);
      ERR_CLEAR:         read_data = '0;
      ERR_FILT_CE_COUNT: read_data = count_word[ERR_FILT_CE];
      ERR_FILT_CE_FIRST: read_data = first_word[ERR_FILT_CE];
      ERR_FILT_UE_COUNT: read_data = count_word[ERR_FILT_UE];
      ERR_FILT_UE_FIRST: read_data = first_word[ERR_FILT_UE];
      ERR_PLRU_COUNT:    read_data = count_word[ERR_PLRU];
      ERR_PLRU_FIRST:    read_data = first_word[ERR_PLRU];
      ERR_LB_UE_COUNT:   read_data = count_word[ERR_LB_UE];
      ERR_LB_UE_FIRST:   read_data = first_word[ERR_LB_UE];
      ERR_POISON_COUNT:  read_data = count_word[ERR_POISON];
      ERR_POISON_FIRST:  read_data = first_word[ERR_POISON];
      default:           read_hit = 1'b0;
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

// Status, error records, counter control and counts between the registers, the error manager and the counters.
interface eh_csr_if;
  import eh_pkg::*;
  import eh_csr_pkg::*;

  // manager to registers
  logic        [    IRQ_W-1:0]                  irq_status;
  err_record_t [ERR_KINDS-1:0]                  record;
  logic        [LINE_ADDR_W-1:0]                fence_line;  // line of the first fence in the record

  // registers to manager
  logic        [    IRQ_W-1:0]                  irq_enable;
  logic        [    IRQ_W-1:0]                  irq_clear;  // pulse, write one to clear
  logic        [ERR_KINDS-1:0]                  err_clear;  // pulse, one record each

  // registers to counters
  logic        [NUM_COUNTERS-1:0]               cnt_enable;
  logic                                         cnt_freeze;
  logic        [NUM_COUNTERS-1:0][EVENT_W-1:0]  cnt_event;
  logic        [NUM_COUNTERS-1:0][NUM_AGENTS-1:0] cnt_agents;
  logic        [NUM_COUNTERS-1:0]               cnt_clear;  // pulse, counter and its overflow
  logic        [NUM_COUNTERS-1:0]               cnt_overflow_clear;  // pulse, write one to clear

  // counters to registers
  logic        [NUM_COUNTERS-1:0][COUNTER_W-1:0] cnt_value;
  logic        [NUM_COUNTERS-1:0]               cnt_overflow;

  modport mgr(
      output irq_status,
      output record,
      output fence_line,
      input irq_enable,
      input irq_clear,
      input err_clear
  );
  modport counters(
      input cnt_enable,
      input cnt_freeze,
      input cnt_event,
      input cnt_agents,
      input cnt_clear,
      input cnt_overflow_clear,
      output cnt_value,
      output cnt_overflow
  );
  modport regs(
      input irq_status,
      input record,
      input fence_line,
      output irq_enable,
      output irq_clear,
      output err_clear,
      output cnt_enable,
      output cnt_freeze,
      output cnt_event,
      output cnt_agents,
      output cnt_clear,
      output cnt_overflow_clear,
      input cnt_value,
      input cnt_overflow
  );
  modport monitor(
      input irq_status,
      input record,
      input fence_line,
      input irq_enable,
      input irq_clear,
      input err_clear,
      input cnt_enable,
      input cnt_freeze,
      input cnt_event,
      input cnt_agents,
      input cnt_clear,
      input cnt_overflow_clear,
      input cnt_value,
      input cnt_overflow
  );
endinterface

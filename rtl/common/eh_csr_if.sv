// Status, error records and control between the error manager and the registers.
interface eh_csr_if;
  import eh_csr_pkg::*;

  // manager to registers
  logic        [    IRQ_W-1:0] irq_status;
  err_record_t [ERR_KINDS-1:0] record;

  // registers to manager
  logic        [    IRQ_W-1:0] irq_enable;
  logic        [    IRQ_W-1:0] irq_clear;  // pulse, write one to clear
  logic        [ERR_KINDS-1:0] err_clear;  // pulse, one record each

  modport mgr(output irq_status, output record, input irq_enable, input irq_clear, input err_clear);
  modport regs(
      input irq_status,
      input record,
      output irq_enable,
      output irq_clear,
      output err_clear
  );
  modport monitor(
      input irq_status,
      input record,
      input irq_enable,
      input irq_clear,
      input err_clear
  );
endinterface

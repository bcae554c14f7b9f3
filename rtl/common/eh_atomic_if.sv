// Protocol engine to far-atomics unit: operations to run on tracker slots and their old values.
interface eh_atomic_if;
  import eh_pkg::*;

  localparam int unsigned VALUE_W = 64;

  logic [NUM_TRK-1:0]              req;  // operand held, line in the slot, snoops answered
  logic [NUM_TRK-1:0]              take;  // pulse: the operation was taken
  logic [NUM_TRK-1:0]              done;  // pulse: the new value is in the slot
  logic [NUM_TRK-1:0][VALUE_W-1:0] old_value;  // set by done, kept until the next result of the tracker
  logic [NUM_TRK-1:0]              old_poison;

  modport engine(output req, input take, input done, input old_value, input old_poison);
  modport unit(input req, output take, output done, output old_value, output old_poison);
  modport monitor(input req, input take, input done, input old_value, input old_poison);
endinterface

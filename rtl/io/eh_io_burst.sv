// Decodes an AXI address command and checks it against the AXI4 burst rules.
module eh_io_burst
  import eh_pkg::*;
  import eh_io_pkg::*;
(
    input  logic    [   AXI_ID_W-1:0] id,
    input  logic    [     ADDR_W-1:0] addr,
    input  logic    [  AXI_LEN_W-1:0] len,
    input  logic    [ AXI_SIZE_W-1:0] size,
    input  logic    [AXI_BURST_W-1:0] burst,
    output io_cmd_t                   cmd
);

  logic [PAGE_W:0] incr_end;
  logic            size_ok;
  logic            incr_ok;
  logic            wrap_ok;
  logic            fixed_ok;

  // INCR must stay inside its 4 KiB page
  assign incr_end = {1'b0, addr[PAGE_W-1:0] & ~size_mask(size)} + ((PAGE_W + 1)'(len) + 1'b1 << size);

  assign size_ok  = size <= AXI_SIZE_BEAT;
  assign incr_ok  = incr_end <= (PAGE_W + 1)'(1 << PAGE_W);
  assign wrap_ok  = (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)
                    && (addr[PAGE_W-1:0] & size_mask(size)) == '0;
  assign fixed_ok = len < 8'd16;

  always_comb begin
    cmd       = '0;
    cmd.id    = id;
    cmd.addr  = addr;
    cmd.len   = len;
    cmd.count = COUNT_W'(len) + 1'b1;
    cmd.size  = size;
    cmd.burst = burst;
    cmd.wrap_mask = (PAGE_W'(cmd.count) << size) - 1'b1;
    cmd.one_span  = burst == AXI_BURST_FIXED || (burst == AXI_BURST_WRAP && cmd.wrap_mask < PAGE_W'(1 << OFFSET_W));
    case (burst)
      AXI_BURST_INCR:  cmd.legal = size_ok && incr_ok;
      AXI_BURST_WRAP:  cmd.legal = size_ok && wrap_ok;
      AXI_BURST_FIXED: cmd.legal = size_ok && fixed_ok;
      default:         cmd.legal = 1'b0;
    endcase
  end

endmodule

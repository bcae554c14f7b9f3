// Port monitor that counts events for the counter tests and samples the cover points.
module eh_tb_cover
  import eh_pkg::*;
  import eh_tb_pkg::*;
  import eh_tb_cluster_pkg::*;
  import eh_tb_test_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2
) (
    input logic clk,
    input logic rst_n,

    // CLUSTER LINKS
    input logic [NUM_CLUSTERS-1:0]                  cl_req_valid,
    input logic [NUM_CLUSTERS-1:0][            2:0] cl_req_opcode,
    input logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_req_txn_id,
    input logic [NUM_CLUSTERS-1:0][     ADDR_W-1:0] cl_req_addr,
    input logic [NUM_CLUSTERS-1:0][            2:0] cl_req_atomic_op,
    input logic [NUM_CLUSTERS-1:0]                  cl_req_atomic_size,
    input logic [NUM_CLUSTERS-1:0]                  cl_snp_valid,
    input logic [NUM_CLUSTERS-1:0][            2:0] cl_snp_opcode,
    input logic [NUM_CLUSTERS-1:0][LINE_ADDR_W-1:0] cl_snp_line,
    input logic [NUM_CLUSTERS-1:0]                  cl_rspd_valid,
    input logic [NUM_CLUSTERS-1:0][            2:0] cl_rspd_opcode,
    input logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_rspd_txn_id,
    input logic [NUM_CLUSTERS-1:0]                  cl_datu_valid,
    input logic [NUM_CLUSTERS-1:0][            1:0] cl_datu_opcode,
    input logic [NUM_CLUSTERS-1:0][     BEAT_W-1:0] cl_datu_beat,
    input logic [NUM_CLUSTERS-1:0]                  cl_datd_valid,
    input logic [NUM_CLUSTERS-1:0]                  cl_datd_opcode,
    input logic [NUM_CLUSTERS-1:0]                  cl_datd_err,
    input logic [NUM_CLUSTERS-1:0]                  cl_datd_poison,

    // I/O PORTS
    input logic [NUM_IO_PORTS-1:0][ADDR_W-1:0] io_awaddr,
    input logic [NUM_IO_PORTS-1:0][       7:0] io_awlen,
    input logic [NUM_IO_PORTS-1:0][       2:0] io_awsize,
    input logic [NUM_IO_PORTS-1:0][       1:0] io_awburst,
    input logic [NUM_IO_PORTS-1:0]             io_awlock,
    input logic [NUM_IO_PORTS-1:0]             io_awvalid,
    input logic [NUM_IO_PORTS-1:0]             io_awready,
    input logic [NUM_IO_PORTS-1:0][STRB_W-1:0] io_wstrb,
    input logic [NUM_IO_PORTS-1:0]             io_wvalid,
    input logic [NUM_IO_PORTS-1:0]             io_wready,
    input logic [NUM_IO_PORTS-1:0][ADDR_W-1:0] io_araddr,
    input logic [NUM_IO_PORTS-1:0][       7:0] io_arlen,
    input logic [NUM_IO_PORTS-1:0][       2:0] io_arsize,
    input logic [NUM_IO_PORTS-1:0][       1:0] io_arburst,
    input logic [NUM_IO_PORTS-1:0]             io_arlock,
    input logic [NUM_IO_PORTS-1:0]             io_arvalid,
    input logic [NUM_IO_PORTS-1:0]             io_arready,
    input logic [NUM_IO_PORTS-1:0][       1:0] io_rresp,
    input logic [NUM_IO_PORTS-1:0]             io_rvalid,
    input logic [NUM_IO_PORTS-1:0]             io_rready,

    // MEMORY PORT
    input logic mem_arvalid,
    input logic mem_arready,
    input logic mem_awvalid,
    input logic mem_awready
);

  // LINE STATE SEEN BY THE CLUSTER MODELS
  localparam int unsigned LINE_I = 0;
  localparam int unsigned LINE_S = 1;
  localparam int unsigned LINE_UC = 2;
  localparam int unsigned LINE_UD = 3;

  function automatic int unsigned line_state(line_t line);
    int unsigned result = LINE_I;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (tests.clusters[c] == null) continue;
      case (tests.clusters[c].state_of(line))
        CST_UD:  return LINE_UD;
        CST_UC:  result = LINE_UC;
        CST_SC:  if (result == LINE_I) result = LINE_S;
        default: ;
      endcase
    end
    return result;
  endfunction

  function automatic int unsigned own_state(int c, line_t line);
    if (tests.clusters[c] == null) return LINE_I;
    case (tests.clusters[c].state_of(line))
      CST_SC:  return LINE_S;
      CST_UC:  return LINE_UC;
      CST_UD:  return LINE_UD;
      default: return LINE_I;
    endcase
  endfunction

  // Line requests of a legal burst: one for each run of consecutive beats in one line.
  function automatic int unsigned line_runs(logic [ADDR_W-1:0] addr, int len, int size,
                                            logic [1:0] burst);
    int unsigned bytes = 1 << size;
    int unsigned total = bytes * (len + 1);
    int unsigned runs = 0;
    line_t previous;
    if (size > 4 || burst == 2'b11) return 0;
    if (burst == 2'b10 && !(len inside {1, 3, 7, 15})) return 0;
    if (burst == 2'b10 && addr % bytes != 0) return 0;
    if (burst == 2'b00 && len > 15) return 0;
    if (burst == 2'b01 && (addr % 4096) + total - addr % bytes > 4096) return 0;
    for (int n = 0; n <= len; n++) begin
      logic [ADDR_W-1:0] at;
      if (burst == 2'b00 || n == 0) at = addr;
      else if (burst == 2'b10) at = (addr / total) * total + (addr % total + n * bytes) % total;
      else at = (addr / bytes) * bytes + n * bytes;
      if (n == 0 || at[ADDR_W-1:OFFSET_W] != previous) runs++;
      previous = at[ADDR_W-1:OFFSET_W];
    end
    return runs;
  endfunction

  // COVER POINTS
  int unsigned sample_op;
  int unsigned sample_state;
  int unsigned sample_own;
  int unsigned sample_size;
  int unsigned sample_aligned;
  int unsigned sample_kind;
  int unsigned sample_write;
  int unsigned sample_lines;
  int unsigned sample_partial;

  covergroup cg_request;
    cp_op: coverpoint sample_op {bins op[] = {[0 : 5]};}
    cp_state: coverpoint sample_state {bins state[] = {[0 : 3]};}
    cp_own: coverpoint sample_own {bins own[] = {[0 : 3]};}
    x_op_state: cross cp_op, cp_state {
      ignore_bins not_sent = binsof (cp_op) intersect {3, 4} && binsof (cp_state) intersect {0};
    }
    x_op_own: cross cp_op, cp_own {
      ignore_bins not_sent = binsof (cp_op) intersect {0} && binsof (cp_own) intersect {[1 : 3]} ||
                             binsof (cp_op) intersect {1} && binsof (cp_own) intersect {[2 : 3]} ||
                             binsof (cp_op) intersect {2} && binsof (cp_own) intersect {0, 2, 3} ||
                             binsof (cp_op) intersect {3} && binsof (cp_own) intersect {[0 : 2]} ||
                             binsof (cp_op) intersect {4} && binsof (cp_own) intersect {0, 3};
    }
  endgroup

  covergroup cg_atomic;
    cp_op: coverpoint sample_op {bins op[] = {[0 : 6]};}
    cp_size: coverpoint sample_size {bins size[] = {0, 1};}
    cp_aligned: coverpoint sample_aligned {bins aligned[] = {0, 1};}
    cp_state: coverpoint sample_state {bins state[] = {[0 : 3]};}
    x_op_size: cross cp_op, cp_size;
    x_state_aligned: cross cp_state, cp_aligned;
  endgroup

  covergroup cg_snoop;
    cp_op: coverpoint sample_op {bins op[] = {[0 : 4]};}
    cp_own: coverpoint sample_own {bins own[] = {[0 : 3]};}
    x_op_own: cross cp_op, cp_own;
  endgroup

  covergroup cg_io_burst;
    cp_write: coverpoint sample_write {bins dir[] = {0, 1};}
    cp_kind: coverpoint sample_kind {bins kind[] = {[0 : 2]};}
    cp_size: coverpoint sample_size {bins size[] = {[0 : 4]};}
    cp_aligned: coverpoint sample_aligned {bins aligned[] = {0, 1};}
    cp_lines: coverpoint sample_lines {bins one = {1}; bins few = {[2 : 4]}; bins many = {[5 : 64]};}
    x_kind_size: cross cp_write, cp_kind, cp_size;
    x_kind_aligned: cross cp_kind, cp_aligned;
  endgroup

  covergroup cg_io_state;
    cp_write: coverpoint sample_write {bins dir[] = {0, 1};}
    cp_partial: coverpoint sample_partial {bins whole = {0}; bins part = {1};}
    cp_state: coverpoint sample_state {bins state[] = {[0 : 3]};}
    x_dir_state: cross cp_write, cp_partial, cp_state {
      ignore_bins read_part = binsof (cp_write) intersect {0} && binsof (cp_partial) intersect {1};
    }
  endgroup

  cg_request  request_cover = new();
  cg_atomic   atomic_cover = new();
  cg_snoop    snoop_cover = new();
  cg_io_burst io_cover = new();
  cg_io_state io_state_cover = new();

  // PORT EVENTS
  int unsigned last_op[MAX_CLUSTERS][32];
  bit          write_partial[NUM_AGENTS];  // the W beats of the current burst had a strobe gap

  // Sampled at the falling edge, where the flits of the cycle are stable and the models have
  // finished their own rising-edge step, so the line states read here do not race it.
  always @(negedge clk) begin
    if (rst_n) begin
      port_cycles++;

      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        line_t line;
        if (cl_req_valid[c]) begin
          line = cl_req_addr[c][ADDR_W-1:OFFSET_W];
          port_req[c][cl_req_opcode[c]]++;
          last_op[c][cl_req_txn_id[c]] = cl_req_opcode[c];
          sample_op    = cl_req_opcode[c];
          sample_state = line_state(line);
          sample_own   = own_state(c, line);
          if (cl_req_opcode[c] == REQ_ATOMIC) begin
            sample_op      = cl_req_atomic_op[c];
            sample_size    = cl_req_atomic_size[c];
            sample_aligned = cl_req_addr[c][OFFSET_W-1:0] % (cl_req_atomic_size[c] ? 8 : 4) == 0;
            atomic_cover.sample();
            sample_op = REQ_ATOMIC;
          end
          request_cover.sample();
        end
        if (cl_rspd_valid[c] && cl_rspd_opcode[c] == RSPD_RETRY_ACK) begin
          port_retry[c]++;
          port_retried[c][last_op[c][cl_rspd_txn_id[c]]]++;
        end
        if (cl_rspd_valid[c] && cl_rspd_opcode[c] == RSPD_PCRD_GRANT) port_grant[c]++;
        if (cl_snp_valid[c]) begin
          port_snoop[c][cl_snp_opcode[c]]++;
          sample_op  = cl_snp_opcode[c];
          sample_own = own_state(c, cl_snp_line[c]);
          snoop_cover.sample();
        end
        if (cl_datu_valid[c] && cl_datu_opcode[c] == DATU_FWD_DATA && cl_datu_beat[c] == BEATS - 1)
          port_forwards++;
        if (cl_datd_valid[c] && cl_datd_poison[c]) port_poison_beats[c]++;
      end

      for (int p = 0; p < NUM_IO_PORTS; p++) begin
        if (io_arvalid[p] && io_arready[p]) begin
          sample_write   = 0;
          sample_kind    = io_arburst[p];
          sample_size    = io_arsize[p];
          sample_aligned = io_araddr[p] % (1 << io_arsize[p]) == 0;
          sample_lines   = line_runs(io_araddr[p], io_arlen[p], io_arsize[p], io_arburst[p]);
          port_io_read_lines[p] += sample_lines;
          if (sample_lines > 0 && io_arburst[p] != 2'b11 && io_arsize[p] <= 4) io_cover.sample();
          sample_partial = 0;
          sample_state   = line_state(io_araddr[p][ADDR_W-1:OFFSET_W]);
          io_state_cover.sample();
        end
        if (io_awvalid[p] && io_awready[p]) begin
          sample_write   = 1;
          sample_kind    = io_awburst[p];
          sample_size    = io_awsize[p];
          sample_aligned = io_awaddr[p] % (1 << io_awsize[p]) == 0;
          sample_lines   = line_runs(io_awaddr[p], io_awlen[p], io_awsize[p], io_awburst[p]);
          port_io_write_lines[p] += sample_lines;
          if (sample_lines > 0 && io_awburst[p] != 2'b11 && io_awsize[p] <= 4) io_cover.sample();
          sample_partial = !(io_awsize[p] == 4 && io_awburst[p] == 2'b01 && io_awaddr[p] % 64 == 0 &&
                             (io_awlen[p] + 1) % 4 == 0);
          sample_state   = line_state(io_awaddr[p][ADDR_W-1:OFFSET_W]);
          io_state_cover.sample();
        end
        if (io_rvalid[p] && io_rready[p] && io_rresp[p] == 2'b10) port_poison_beats[NUM_CLUSTERS+p]++;
      end

      if (mem_arvalid && mem_arready) port_mem_reads++;
      if (mem_awvalid && mem_awready) port_mem_writes++;
    end
  end

  // FIGURES OF THE RUN
  final
    $display(
        "COVER request %0.1f %%, atomic %0.1f %%, snoop %0.1f %%, io_burst %0.1f %%, io_state %0.1f %%",
        request_cover.get_coverage(),
        atomic_cover.get_coverage(),
        snoop_cover.get_coverage(),
        io_cover.get_coverage(),
        io_state_cover.get_coverage()
    );

endmodule

// Protocol checkers bound to the ports of every home node instance.

// CLUSTER LINKS, ONE CHECKER A LINK
`define EH_BIND_LINK(INDEX) \
bind eh_home_node eh_link_sva #( \
  .NUM_CLUSTERS(NUM_CLUSTERS), \
  .CLUSTER(INDEX) \
) u_link_sva_``INDEX ( \
  .clk(clk), \
  .rst_n(rst_n), \
  .cl_req_valid(cl_req_valid), \
  .cl_req_opcode(cl_req_opcode), \
  .cl_req_txn_id(cl_req_txn_id), \
  .cl_req_addr(cl_req_addr), \
  .cl_req_credit(cl_req_credit), \
  .cl_snp_valid(cl_snp_valid), \
  .cl_snp_opcode(cl_snp_opcode), \
  .cl_snp_htid(cl_snp_htid), \
  .cl_snp_line(cl_snp_line), \
  .cl_snp_credit(cl_snp_credit), \
  .cl_rspu_valid(cl_rspu_valid), \
  .cl_rspu_opcode(cl_rspu_opcode), \
  .cl_rspu_htid(cl_rspu_htid), \
  .cl_rspu_credit(cl_rspu_credit), \
  .cl_rspd_valid(cl_rspd_valid), \
  .cl_rspd_opcode(cl_rspd_opcode), \
  .cl_rspd_txn_id(cl_rspd_txn_id), \
  .cl_rspd_htid(cl_rspd_htid), \
  .cl_rspd_credit(cl_rspd_credit), \
  .cl_datu_valid(cl_datu_valid), \
  .cl_datu_opcode(cl_datu_opcode), \
  .cl_datu_htid(cl_datu_htid), \
  .cl_datu_beat(cl_datu_beat), \
  .cl_datu_poison(cl_datu_poison), \
  .cl_datu_credit(cl_datu_credit), \
  .cl_datd_valid(cl_datd_valid), \
  .cl_datd_opcode(cl_datd_opcode), \
  .cl_datd_txn_id(cl_datd_txn_id), \
  .cl_datd_htid(cl_datd_htid), \
  .cl_datd_beat(cl_datd_beat), \
  .cl_datd_poison(cl_datd_poison), \
  .cl_datd_credit(cl_datd_credit), \
  .fenced(fence_if.fenced), \
  .readmit(fence_if.readmit) \
);

`EH_BIND_LINK(0)
`EH_BIND_LINK(1)
`EH_BIND_LINK(2)
`EH_BIND_LINK(3)
`EH_BIND_LINK(4)
`EH_BIND_LINK(5)
`EH_BIND_LINK(6)
`EH_BIND_LINK(7)

// I/O PORTS, ONE CHECKER A PORT
`define EH_BIND_IO(INDEX) \
bind eh_home_node eh_axi_sva #( \
  .NUM_PORTS(NUM_IO_PORTS), \
  .PORT(INDEX), \
  .ID_W(eh_pkg::AXI_ID_W), \
  .ADDR_W(eh_pkg::ADDR_W), \
  .DATA_W(eh_pkg::DATA_W) \
) u_io_axi_sva_``INDEX ( \
  .clk(clk), \
  .rst_n(rst_n), \
  .awid(io_awid), \
  .awaddr(io_awaddr), \
  .awlen(io_awlen), \
  .awsize(io_awsize), \
  .awburst(io_awburst), \
  .awvalid(io_awvalid), \
  .awready(io_awready), \
  .wdata(io_wdata), \
  .wstrb(io_wstrb), \
  .wlast(io_wlast), \
  .wvalid(io_wvalid), \
  .wready(io_wready), \
  .bid(io_bid), \
  .bresp(io_bresp), \
  .bvalid(io_bvalid), \
  .bready(io_bready), \
  .arid(io_arid), \
  .araddr(io_araddr), \
  .arlen(io_arlen), \
  .arsize(io_arsize), \
  .arburst(io_arburst), \
  .arvalid(io_arvalid), \
  .arready(io_arready), \
  .rid(io_rid), \
  .rdata(io_rdata), \
  .rresp(io_rresp), \
  .rlast(io_rlast), \
  .rvalid(io_rvalid), \
  .rready(io_rready) \
);

`EH_BIND_IO(0)
`EH_BIND_IO(1)
`EH_BIND_IO(2)
`EH_BIND_IO(3)
`EH_BIND_IO(4)
`EH_BIND_IO(5)

// MEMORY PORT
bind eh_home_node eh_axi_sva #(
    .NUM_PORTS(1),
    .PORT(0),
    .ID_W(eh_pkg::MEM_ID_W),
    .ADDR_W(eh_pkg::ADDR_W),
    .DATA_W(eh_pkg::DATA_W)
) u_mem_axi_sva (
    .clk(clk),
    .rst_n(rst_n),
    .awid(mem_awid),
    .awaddr(mem_awaddr),
    .awlen(mem_awlen),
    .awsize(mem_awsize),
    .awburst(mem_awburst),
    .awvalid(mem_awvalid),
    .awready(mem_awready),
    .wdata(mem_wdata),
    .wstrb(mem_wstrb),
    .wlast(mem_wlast),
    .wvalid(mem_wvalid),
    .wready(mem_wready),
    .bid(mem_bid),
    .bresp(mem_bresp),
    .bvalid(mem_bvalid),
    .bready(mem_bready),
    .arid(mem_arid),
    .araddr(mem_araddr),
    .arlen(mem_arlen),
    .arsize(mem_arsize),
    .arburst(mem_arburst),
    .arvalid(mem_arvalid),
    .arready(mem_arready),
    .rid(mem_rid),
    .rdata(mem_rdata),
    .rresp(mem_rresp),
    .rlast(mem_rlast),
    .rvalid(mem_rvalid),
    .rready(mem_rready)
);

// REGISTERS
bind eh_home_node eh_apb_sva #(
    .ADDR_W(eh_pkg::APB_ADDR_W),
    .DATA_W(eh_pkg::APB_DATA_W)
) u_apb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb_psel),
    .penable(apb_penable),
    .pwrite(apb_pwrite),
    .paddr(apb_paddr),
    .pwdata(apb_pwdata),
    .pstrb(apb_pstrb),
    .pprot(apb_pprot),
    .prdata(apb_prdata),
    .pready(apb_pready),
    .pslverr(apb_pslverr)
);

// SLICE HASH AND FENCE
bind eh_home_node eh_slice_sva #(
    .NUM_CLUSTERS(NUM_CLUSTERS),
    .NUM_IO_PORTS(NUM_IO_PORTS),
    .SLICE(SLICE)
) u_slice_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cl_req_valid(cl_req_valid),
    .cl_req_addr(cl_req_addr),
    .io_arvalid(io_arvalid),
    .io_araddr(io_araddr),
    .io_awvalid(io_awvalid),
    .io_awaddr(io_awaddr),
    .cl_fenced(cl_fenced),
    .peer_fenced(peer_fenced),
    .readmit_armed(readmit_armed),
    .peer_readmit_armed(peer_readmit_armed)
);

`undef EH_BIND_LINK
`undef EH_BIND_IO

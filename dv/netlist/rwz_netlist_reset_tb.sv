// Reset check of the synthesized top: control outputs must be known once reset is released.
module rwz_netlist_reset_tb;
  import rwz_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 600;

  logic clk;
  logic rst_n;
  logic [NUM_CORES-1:0] core_node_req_valid;
  logic [NUM_CORES-1:0] node_core_req_ready;
  core_req_t [NUM_CORES-1:0] core_node_req;
  logic [NUM_CORES-1:0] core_node_rel_valid;
  logic [NUM_CORES-1:0] node_core_rel_ready;
  core_rel_t [NUM_CORES-1:0] core_node_rel;
  logic [NUM_CORES-1:0] core_node_srsp_valid;
  logic [NUM_CORES-1:0] node_core_srsp_ready;
  core_srsp_t [NUM_CORES-1:0] core_node_srsp;
  logic [NUM_CORES-1:0] node_core_snp_valid;
  logic [NUM_CORES-1:0] core_node_snp_ready;
  core_snp_t [NUM_CORES-1:0] node_core_snp;
  logic [NUM_CORES-1:0] node_core_rsp_valid;
  logic [NUM_CORES-1:0] core_node_rsp_ready;
  core_rsp_t [NUM_CORES-1:0] node_core_rsp;
  logic [BYP_ID_W-1:0] byp_awid;
  logic [AXI_ADDR_W-1:0] byp_awaddr;
  logic [7:0] byp_awlen;
  logic [2:0] byp_awsize;
  logic [1:0] byp_awburst;
  logic byp_awvalid;
  logic byp_awready;
  logic [AXI_DATA_W-1:0] byp_wdata;
  logic [AXI_STRB_W-1:0] byp_wstrb;
  logic byp_wlast;
  logic byp_wvalid;
  logic byp_wready;
  logic [BYP_ID_W-1:0] byp_bid;
  logic [1:0] byp_bresp;
  logic byp_bvalid;
  logic byp_bready;
  logic [BYP_ID_W-1:0] byp_arid;
  logic [AXI_ADDR_W-1:0] byp_araddr;
  logic [7:0] byp_arlen;
  logic [2:0] byp_arsize;
  logic [1:0] byp_arburst;
  logic byp_arvalid;
  logic byp_arready;
  logic [BYP_ID_W-1:0] byp_rid;
  logic [AXI_DATA_W-1:0] byp_rdata;
  logic [1:0] byp_rresp;
  logic byp_rlast;
  logic byp_rvalid;
  logic byp_rready;
  logic [MEM_ID_W-1:0] mem0_awid;
  logic [AXI_ADDR_W-1:0] mem0_awaddr;
  logic [7:0] mem0_awlen;
  logic [2:0] mem0_awsize;
  logic [1:0] mem0_awburst;
  logic mem0_awvalid;
  logic mem0_awready;
  logic [AXI_DATA_W-1:0] mem0_wdata;
  logic [AXI_STRB_W-1:0] mem0_wstrb;
  logic mem0_wlast;
  logic mem0_wvalid;
  logic mem0_wready;
  logic [MEM_ID_W-1:0] mem0_bid;
  logic [1:0] mem0_bresp;
  logic mem0_bvalid;
  logic mem0_bready;
  logic [MEM_ID_W-1:0] mem0_arid;
  logic [AXI_ADDR_W-1:0] mem0_araddr;
  logic [7:0] mem0_arlen;
  logic [2:0] mem0_arsize;
  logic [1:0] mem0_arburst;
  logic mem0_arvalid;
  logic mem0_arready;
  logic [MEM_ID_W-1:0] mem0_rid;
  logic [AXI_DATA_W-1:0] mem0_rdata;
  logic [1:0] mem0_rresp;
  logic mem0_rlast;
  logic mem0_rvalid;
  logic mem0_rready;
  logic [MEM_ID_W-1:0] mem1_awid;
  logic [AXI_ADDR_W-1:0] mem1_awaddr;
  logic [7:0] mem1_awlen;
  logic [2:0] mem1_awsize;
  logic [1:0] mem1_awburst;
  logic mem1_awvalid;
  logic mem1_awready;
  logic [AXI_DATA_W-1:0] mem1_wdata;
  logic [AXI_STRB_W-1:0] mem1_wstrb;
  logic mem1_wlast;
  logic mem1_wvalid;
  logic mem1_wready;
  logic [MEM_ID_W-1:0] mem1_bid;
  logic [1:0] mem1_bresp;
  logic mem1_bvalid;
  logic mem1_bready;
  logic [MEM_ID_W-1:0] mem1_arid;
  logic [AXI_ADDR_W-1:0] mem1_araddr;
  logic [7:0] mem1_arlen;
  logic [2:0] mem1_arsize;
  logic [1:0] mem1_arburst;
  logic mem1_arvalid;
  logic mem1_arready;
  logic [MEM_ID_W-1:0] mem1_rid;
  logic [AXI_DATA_W-1:0] mem1_rdata;
  logic [1:0] mem1_rresp;
  logic mem1_rlast;
  logic mem1_rvalid;
  logic mem1_rready;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [2:0] apb_pprot;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  logic apb_pready;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pslverr;
  logic node_irq;
  int unsigned cycle;
  int unsigned unknown_count;

  rwz_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_node_req_valid(core_node_req_valid),
      .node_core_req_ready(node_core_req_ready),
      .core_node_req(core_node_req),
      .core_node_rel_valid(core_node_rel_valid),
      .node_core_rel_ready(node_core_rel_ready),
      .core_node_rel(core_node_rel),
      .core_node_srsp_valid(core_node_srsp_valid),
      .node_core_srsp_ready(node_core_srsp_ready),
      .core_node_srsp(core_node_srsp),
      .node_core_snp_valid(node_core_snp_valid),
      .core_node_snp_ready(core_node_snp_ready),
      .node_core_snp(node_core_snp),
      .node_core_rsp_valid(node_core_rsp_valid),
      .core_node_rsp_ready(core_node_rsp_ready),
      .node_core_rsp(node_core_rsp),
      .byp_awid(byp_awid),
      .byp_awaddr(byp_awaddr),
      .byp_awlen(byp_awlen),
      .byp_awsize(byp_awsize),
      .byp_awburst(byp_awburst),
      .byp_awvalid(byp_awvalid),
      .byp_awready(byp_awready),
      .byp_wdata(byp_wdata),
      .byp_wstrb(byp_wstrb),
      .byp_wlast(byp_wlast),
      .byp_wvalid(byp_wvalid),
      .byp_wready(byp_wready),
      .byp_bid(byp_bid),
      .byp_bresp(byp_bresp),
      .byp_bvalid(byp_bvalid),
      .byp_bready(byp_bready),
      .byp_arid(byp_arid),
      .byp_araddr(byp_araddr),
      .byp_arlen(byp_arlen),
      .byp_arsize(byp_arsize),
      .byp_arburst(byp_arburst),
      .byp_arvalid(byp_arvalid),
      .byp_arready(byp_arready),
      .byp_rid(byp_rid),
      .byp_rdata(byp_rdata),
      .byp_rresp(byp_rresp),
      .byp_rlast(byp_rlast),
      .byp_rvalid(byp_rvalid),
      .byp_rready(byp_rready),
      .mem0_awid(mem0_awid),
      .mem0_awaddr(mem0_awaddr),
      .mem0_awlen(mem0_awlen),
      .mem0_awsize(mem0_awsize),
      .mem0_awburst(mem0_awburst),
      .mem0_awvalid(mem0_awvalid),
      .mem0_awready(mem0_awready),
      .mem0_wdata(mem0_wdata),
      .mem0_wstrb(mem0_wstrb),
      .mem0_wlast(mem0_wlast),
      .mem0_wvalid(mem0_wvalid),
      .mem0_wready(mem0_wready),
      .mem0_bid(mem0_bid),
      .mem0_bresp(mem0_bresp),
      .mem0_bvalid(mem0_bvalid),
      .mem0_bready(mem0_bready),
      .mem0_arid(mem0_arid),
      .mem0_araddr(mem0_araddr),
      .mem0_arlen(mem0_arlen),
      .mem0_arsize(mem0_arsize),
      .mem0_arburst(mem0_arburst),
      .mem0_arvalid(mem0_arvalid),
      .mem0_arready(mem0_arready),
      .mem0_rid(mem0_rid),
      .mem0_rdata(mem0_rdata),
      .mem0_rresp(mem0_rresp),
      .mem0_rlast(mem0_rlast),
      .mem0_rvalid(mem0_rvalid),
      .mem0_rready(mem0_rready),
      .mem1_awid(mem1_awid),
      .mem1_awaddr(mem1_awaddr),
      .mem1_awlen(mem1_awlen),
      .mem1_awsize(mem1_awsize),
      .mem1_awburst(mem1_awburst),
      .mem1_awvalid(mem1_awvalid),
      .mem1_awready(mem1_awready),
      .mem1_wdata(mem1_wdata),
      .mem1_wstrb(mem1_wstrb),
      .mem1_wlast(mem1_wlast),
      .mem1_wvalid(mem1_wvalid),
      .mem1_wready(mem1_wready),
      .mem1_bid(mem1_bid),
      .mem1_bresp(mem1_bresp),
      .mem1_bvalid(mem1_bvalid),
      .mem1_bready(mem1_bready),
      .mem1_arid(mem1_arid),
      .mem1_araddr(mem1_araddr),
      .mem1_arlen(mem1_arlen),
      .mem1_arsize(mem1_arsize),
      .mem1_arburst(mem1_arburst),
      .mem1_arvalid(mem1_arvalid),
      .mem1_arready(mem1_arready),
      .mem1_rid(mem1_rid),
      .mem1_rdata(mem1_rdata),
      .mem1_rresp(mem1_rresp),
      .mem1_rlast(mem1_rlast),
      .mem1_rvalid(mem1_rvalid),
      .mem1_rready(mem1_rready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pprot(apb_pprot),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .node_irq(node_irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Valids are low and every sink is ready. Payloads stay unknown, so a control output that depends on
  // one is caught as well.
  initial begin
    rst_n = 1'b0;
    core_node_req_valid = '0;
    core_node_req = 'x;
    core_node_rel_valid = '0;
    core_node_rel = 'x;
    core_node_srsp_valid = '0;
    core_node_srsp = 'x;
    core_node_snp_ready = '1;
    core_node_rsp_ready = '1;
    {byp_awid, byp_awaddr, byp_awlen, byp_awsize, byp_awburst} = 'x;
    byp_awvalid = 1'b0;
    {byp_wdata, byp_wstrb, byp_wlast} = 'x;
    byp_wvalid = 1'b0;
    byp_bready = 1'b1;
    {byp_arid, byp_araddr, byp_arlen, byp_arsize, byp_arburst} = 'x;
    byp_arvalid = 1'b0;
    byp_rready = 1'b1;
    mem0_awready = 1'b1;
    mem0_wready = 1'b1;
    {mem0_bid, mem0_bresp} = 'x;
    mem0_bvalid = 1'b0;
    mem0_arready = 1'b1;
    {mem0_rid, mem0_rdata, mem0_rresp, mem0_rlast} = 'x;
    mem0_rvalid = 1'b0;
    mem1_awready = 1'b1;
    mem1_wready = 1'b1;
    {mem1_bid, mem1_bresp} = 'x;
    mem1_bvalid = 1'b0;
    mem1_arready = 1'b1;
    {mem1_rid, mem1_rdata, mem1_rresp, mem1_rlast} = 'x;
    mem1_rvalid = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    {apb_pwrite, apb_pprot, apb_paddr, apb_pwdata, apb_pstrb} = 'x;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // CHECKS
  // Outputs are sampled at the falling edge, from the second reset cycle on.
  function automatic void check_known(string name, logic [NUM_CORES-1:0] value);
    if ($isunknown(value)) begin
      unknown_count++;
      $error("%s is unknown at cycle %0d (reset %s): %b", name, cycle,
             rst_n ? "released" : "asserted", value);
    end
  endfunction

  initial begin
    unknown_count = 0;
    @(posedge clk);
    for (cycle = 1; cycle < RESET_CYCLES + CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("node_core_req_ready", node_core_req_ready);
      check_known("node_core_rel_ready", node_core_rel_ready);
      check_known("node_core_srsp_ready", node_core_srsp_ready);
      check_known("node_core_snp_valid", node_core_snp_valid);
      check_known("node_core_rsp_valid", node_core_rsp_valid);
      check_known("byp_awready", byp_awready);
      check_known("byp_wready", byp_wready);
      check_known("byp_bvalid", byp_bvalid);
      check_known("byp_arready", byp_arready);
      check_known("byp_rvalid", byp_rvalid);
      check_known("mem0_awvalid", mem0_awvalid);
      check_known("mem0_wvalid", mem0_wvalid);
      check_known("mem0_bready", mem0_bready);
      check_known("mem0_arvalid", mem0_arvalid);
      check_known("mem0_rready", mem0_rready);
      check_known("mem1_awvalid", mem1_awvalid);
      check_known("mem1_wvalid", mem1_wvalid);
      check_known("mem1_bready", mem1_bready);
      check_known("mem1_arvalid", mem1_arvalid);
      check_known("mem1_rready", mem1_rready);
      check_known("apb_pready", apb_pready);
      check_known("apb_pslverr", apb_pslverr);
      check_known("node_irq", node_irq);
      if (cycle == RESET_CYCLES + CHECK_CYCLES - 1 && unknown_count == 0) begin
        $display("PASS: control outputs known from cycle 1 to %0d, reset released at cycle %0d",
                 cycle, RESET_CYCLES);
      end
    end
    $finish;
  end

endmodule

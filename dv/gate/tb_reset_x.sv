// Reset of the synthesized top from unknown state, with the APB and AXI ports idle.
module tb_reset_x;
  import dgn_pkg::*;

  localparam int PowerUpCycles = 4;
  localparam int ResetCycles = 8;
  localparam int AfterCycles = 64;

  // CLOCK AND RESET
  // The reset input starts inactive, so every flop of the netlist holds X until reset. The
  // clock stands still until then, because the macro models stop the run on an unknown enable
  // at a clock edge, and before reset their enables are unknown.
  logic clk_i;
  logic rst_ni;
  bit clock_on = 1'b0;
  initial clk_i = 1'b0;
  initial rst_ni = 1'b1;
  always #1 clk_i = clock_on ? ~clk_i : 1'b0;

  // DUT PORTS
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic rready;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  dgn_top u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .paddr_i        ('0),
    .psel_i         (1'b0),
    .penable_i      (1'b0),
    .pwrite_i       (1'b0),
    .pwdata_i       ('0),
    .pstrb_i        ('0),
    .pprot_i        ('0),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    .m_axi_awlock_o (awlock),
    .m_axi_awcache_o(awcache),
    .m_axi_awprot_o (awprot),
    .m_axi_awqos_o  (awqos),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(1'b1),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (1'b1),
    .m_axi_bid_i    ('0),
    .m_axi_bresp_i  ('0),
    .m_axi_bvalid_i (1'b0),
    .m_axi_bready_o (bready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    .m_axi_arlock_o (arlock),
    .m_axi_arcache_o(arcache),
    .m_axi_arprot_o (arprot),
    .m_axi_arqos_o  (arqos),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(1'b1),
    .m_axi_rid_i    ('0),
    .m_axi_rdata_i  ('0),
    .m_axi_rresp_i  ('0),
    .m_axi_rlast_i  (1'b0),
    .m_axi_rvalid_i (1'b0),
    .m_axi_rready_o (rready),
    .irq_o          (irq)
  );

  // CONTROL OUTPUTS
  localparam int Controls = 8;
  localparam string Names[Controls] = '{
      "pready_o",
      "pslverr_o",
      "irq_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_arvalid_o",
      "m_axi_rready_o",
      "m_axi_bready_o"
  };
  logic [Controls-1:0] controls;
  assign controls = {bready, rready, arvalid, wvalid, awvalid, irq, pslverr, pready};

  int unsigned errors = 0;
  bit checking = 1'b0;
  int unsigned checks = 0;

  function automatic void control_check(string phase);
    checks++;
    for (int i = 0; i < Controls; i++) begin
      if ($isunknown(controls[i])) begin
        errors++;
        $error("tb: %s is %b %s", Names[i], controls[i], phase);
      end else if (!rst_ni && controls[i]) begin
        errors++;
        $error("tb: %s is high in reset", Names[i]);
      end
    end
  endfunction

  // Each change of an output is checked as well as each clock edge, so a pulse of X between
  // edges is caught too.
  always @(controls) if (checking) control_check("after its change");
  always @(posedge clk_i) if (checking) control_check("at a rising edge");
  always @(negedge clk_i) if (checking) control_check("at a falling edge");

  // SEQUENCE
  int unknown_at_power_up;

  initial begin
    #(2 * PowerUpCycles);
    unknown_at_power_up = 0;
    for (int i = 0; i < Controls; i++) if ($isunknown(controls[i])) unknown_at_power_up++;
    $display("tb: %0d of %0d control outputs unknown before reset", unknown_at_power_up,
             Controls);

    // The asynchronous reset sets the outputs at once, so the check starts a step later.
    rst_ni = 1'b0;
    #0.1;
    checking = 1'b1;
    control_check("just after reset was asserted");
    clock_on = 1'b1;
    repeat (ResetCycles) @(posedge clk_i);

    // Released between edges, as the synchronizer outside the block would do
    @(negedge clk_i);
    rst_ni = 1'b1;
    #0.1;
    control_check("just after reset was released");
    repeat (AfterCycles) @(posedge clk_i);
    @(negedge clk_i);
    checking = 1'b0;

    $display("tb: %0d checks of %0d control outputs in %0d cycles of reset and %0d after", checks,
             Controls, ResetCycles, AfterCycles);
    if (errors == 0) begin
      $display("PASS tb_reset_x");
      $finish;
    end else begin
      $fatal(1, "tb: reset from X failed with %0d errors", errors);
    end
  end

endmodule

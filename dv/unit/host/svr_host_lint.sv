// Lint top that elaborates svr_host for one of the shipped builds.
module svr_host_lint #(
    parameter int unsigned CfgSel = 0
) (
    input logic clk,
    input logic rst_n
);

  localparam svr_pkg::svr_cfg_t Cfg = (CfgSel == 1) ? svr_pkg::SvrCfgSmall :
      (CfgSel == 2) ? svr_pkg::SvrCfgLayout : svr_pkg::SvrCfgDefault;
  localparam int unsigned NumUnits = 6;
  localparam int unsigned NumRings = svr_pkg::NumRings;

  svr_pkg::svr_reg_rsp_t  unit_rsp      [NumUnits];
  logic                   unit_ready    [NumUnits];
  logic                   unit_valid    [NumUnits];
  logic                   rec_valid     [NumRings];
  svr_pkg::svr_rec_beat_t rec_beat      [NumRings];
  logic [svr_pkg::RecDropW-1:0] rec_drop [NumRings];

  // Inputs are tied off and outputs are left open, so only elaboration is checked.
  /* verilator lint_off UNUSEDSIGNAL */
  svr_pkg::svr_reg_req_t  unit_req      [NumUnits];
  logic                   unit_req_valid[NumUnits];
  logic                   unit_rsp_ready[NumUnits];
  logic                   rec_ready     [NumRings];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    assign unit_rsp[unit]   = '0;
    assign unit_ready[unit] = 1'b0;
    assign unit_valid[unit] = 1'b0;
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    assign rec_valid[ring] = 1'b0;
    assign rec_beat[ring]  = '0;
    assign rec_drop[ring]  = '0;
  end

  /* verilator lint_off PINCONNECTEMPTY */  // outputs are not looked at
  svr_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (1'b0),
      .s_axil_awready  (),
      .s_axil_awaddr   ('0),
      .s_axil_awprot   ('0),
      .s_axil_wvalid   (1'b0),
      .s_axil_wready   (),
      .s_axil_wdata    ('0),
      .s_axil_wstrb    ('0),
      .s_axil_bvalid   (),
      .s_axil_bready   (1'b0),
      .s_axil_bresp    (),
      .s_axil_arvalid  (1'b0),
      .s_axil_arready  (),
      .s_axil_araddr   ('0),
      .s_axil_arprot   ('0),
      .s_axil_rvalid   (),
      .s_axil_rready   (1'b0),
      .s_axil_rdata    (),
      .s_axil_rresp    (),
      .m_axi_awvalid   (),
      .m_axi_awready   (1'b0),
      .m_axi_awid      (),
      .m_axi_awaddr    (),
      .m_axi_awlen     (),
      .m_axi_awsize    (),
      .m_axi_awburst   (),
      .m_axi_awcache   (),
      .m_axi_awprot    (),
      .m_axi_wvalid    (),
      .m_axi_wready    (1'b0),
      .m_axi_wdata     (),
      .m_axi_wstrb     (),
      .m_axi_wlast     (),
      .m_axi_bvalid    (1'b0),
      .m_axi_bready    (),
      .m_axi_bid       ('0),
      .m_axi_bresp     ('0),
      .irq_o           (),
      .unit_req_valid_o(unit_req_valid),
      .unit_req_ready_i(unit_ready),
      .unit_req_o      (unit_req),
      .unit_rsp_valid_i(unit_valid),
      .unit_rsp_ready_o(unit_rsp_ready),
      .unit_rsp_i      (unit_rsp),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_beat_i      (rec_beat),
      .rec_drop_i      (rec_drop),
      .event_i         ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule

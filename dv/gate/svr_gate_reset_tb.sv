// Reset check of the small-build netlist from unknown state.
`timescale 1ns / 1ps

module svr_gate_reset_tb;

  localparam int ResetClocks = 16;
  localparam int CheckClocks = 256;

  // PORTS OF THE SMALL BUILD
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        smp_valid_i = 1'b0;
  logic [3:0]  smp_i_i = '0;
  logic [3:0]  smp_q_i = '0;
  logic [5:0]  agc_gain_o;
  logic        s_axil_awvalid = 1'b0;
  logic        s_axil_awready;
  logic [19:0] s_axil_awaddr = '0;
  logic [2:0]  s_axil_awprot = '0;
  logic        s_axil_wvalid = 1'b0;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0]  s_axil_wstrb = '0;
  logic        s_axil_bvalid;
  logic        s_axil_bready = 1'b0;
  logic [1:0]  s_axil_bresp;
  logic        s_axil_arvalid = 1'b0;
  logic        s_axil_arready;
  logic [19:0] s_axil_araddr = '0;
  logic [2:0]  s_axil_arprot = '0;
  logic        s_axil_rvalid;
  logic        s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0]  s_axil_rresp;
  logic        m_axi_awvalid;
  logic        m_axi_awready = 1'b0;
  logic [3:0]  m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0]  m_axi_awlen;
  logic [2:0]  m_axi_awsize;
  logic [1:0]  m_axi_awburst;
  logic [3:0]  m_axi_awcache;
  logic [2:0]  m_axi_awprot;
  logic        m_axi_wvalid;
  logic        m_axi_wready = 1'b0;
  logic [63:0] m_axi_wdata;
  logic [7:0]  m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_bvalid = 1'b0;
  logic        m_axi_bready;
  logic [3:0]  m_axi_bid = '0;
  logic [1:0]  m_axi_bresp = '0;
  logic        irq_o;

  always #5.091 clk = !clk;

  svr_top_build u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .smp_valid_i   (smp_valid_i),
      .smp_i_i       (smp_i_i),
      .smp_q_i       (smp_q_i),
      .agc_gain_o    (agc_gain_o),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq_o         (irq_o)
  );

  // OUTPUT CHECK
  int unknown_clocks = 0;
  int checked_clocks = 0;

  task automatic check_known(input string name, input logic [63:0] value, input int width);
    logic [63:0] mask;
    mask = (width == 64) ? '1 : ((64'd1 << width) - 64'd1);
    if (^(value & mask) === 1'bx) begin
      if (unknown_clocks < 20) $display("unknown %s = %h at %0t", name, value & mask, $time);
      unknown_clocks++;
    end
  endtask

  task automatic check_outputs();
    check_known("agc_gain_o", 64'(agc_gain_o), 6);
    check_known("s_axil_awready", 64'(s_axil_awready), 1);
    check_known("s_axil_wready", 64'(s_axil_wready), 1);
    check_known("s_axil_bvalid", 64'(s_axil_bvalid), 1);
    check_known("s_axil_bresp", 64'(s_axil_bresp), 2);
    check_known("s_axil_arready", 64'(s_axil_arready), 1);
    check_known("s_axil_rvalid", 64'(s_axil_rvalid), 1);
    check_known("s_axil_rdata", 64'(s_axil_rdata), 32);
    check_known("s_axil_rresp", 64'(s_axil_rresp), 2);
    check_known("m_axi_awvalid", 64'(m_axi_awvalid), 1);
    check_known("m_axi_awid", 64'(m_axi_awid), 4);
    check_known("m_axi_awaddr", 64'(m_axi_awaddr), 32);
    check_known("m_axi_awlen", 64'(m_axi_awlen), 8);
    check_known("m_axi_awsize", 64'(m_axi_awsize), 3);
    check_known("m_axi_awburst", 64'(m_axi_awburst), 2);
    check_known("m_axi_awcache", 64'(m_axi_awcache), 4);
    check_known("m_axi_awprot", 64'(m_axi_awprot), 3);
    check_known("m_axi_wvalid", 64'(m_axi_wvalid), 1);
    check_known("m_axi_wdata", m_axi_wdata, 64);
    check_known("m_axi_wstrb", 64'(m_axi_wstrb), 8);
    check_known("m_axi_wlast", 64'(m_axi_wlast), 1);
    check_known("m_axi_bready", 64'(m_axi_bready), 1);
    check_known("irq_o", 64'(irq_o), 1);
  endtask

  // RESET FROM UNKNOWN STATE
  // Every flop and macro output starts unknown. The outputs are checked from the
  // second clock of reset, once the asynchronous reset has reached the flops.
  initial begin
    repeat (2) @(negedge clk);
    repeat (ResetClocks - 2) begin
      check_outputs();
      checked_clocks++;
      @(negedge clk);
    end
    rst_n = 1'b1;
    repeat (CheckClocks) begin
      @(negedge clk);
      check_outputs();
      checked_clocks++;
    end
    if (unknown_clocks == 0) $display("PASS every output known in %0d checked clocks", checked_clocks);
    else $display("FAIL %0d unknown outputs over %0d checked clocks", unknown_clocks, checked_clocks);
    $finish;
  end

endmodule

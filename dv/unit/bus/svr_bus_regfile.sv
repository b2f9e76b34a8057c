module svr_bus_regfile #(
  parameter int unsigned AddrW = 20,
  parameter int unsigned Regs = 16
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             s_axil_awvalid,
  output logic             s_axil_awready,
  input  logic [AddrW-1:0] s_axil_awaddr,
  input  logic [2:0]       s_axil_awprot,
  input  logic             s_axil_wvalid,
  output logic             s_axil_wready,
  input  logic [31:0]      s_axil_wdata,
  input  logic [3:0]       s_axil_wstrb,
  output logic             s_axil_bvalid,
  input  logic             s_axil_bready,
  output logic [1:0]       s_axil_bresp,
  input  logic             s_axil_arvalid,
  output logic             s_axil_arready,
  input  logic [AddrW-1:0] s_axil_araddr,
  input  logic [2:0]       s_axil_arprot,
  output logic             s_axil_rvalid,
  input  logic             s_axil_rready,
  output logic [31:0]      s_axil_rdata,
  output logic [1:0]       s_axil_rresp
);

  int stall_pct = 30;
  string fault = "";

  logic [31:0] regs[Regs];
  logic [AddrW-1:0] aw_addr, ar_addr;
  logic [31:0] w_data, r_data;
  logic [3:0] w_strb;
  logic [1:0] b_resp, r_resp;
  bit aw_held, w_held, ar_held, b_valid, r_valid, aw_ready, w_ready, ar_ready, extra_sent;
  int unsigned writes;
  logic unused_prot;

  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  initial begin
    writes = 0;
    extra_sent = 1'b0;
    {b_resp, r_resp, r_data} = '0;
  end

  function automatic bit go();
    return $urandom_range(99) >= stall_pct;
  endfunction

  function automatic bit mapped(logic [AddrW-1:0] addr);
    return addr[1:0] == 2'b00 && addr < AddrW'(4 * Regs);
  endfunction

  function automatic void clear();
    foreach (regs[i]) regs[i] = '0;
    {aw_held, w_held, ar_held, b_valid, r_valid, aw_ready, w_ready, ar_ready} = '0;
  endfunction

  function automatic void step();
    if (b_valid && s_axil_bready) b_valid = 1'b0;
    if (r_valid && s_axil_rready) r_valid = 1'b0;

    // WRITE
    if (s_axil_awvalid && aw_ready) {aw_held, aw_addr} = {1'b1, s_axil_awaddr};
    if (s_axil_wvalid && w_ready) {w_held, w_data, w_strb} = {1'b1, s_axil_wdata, s_axil_wstrb};
    if (aw_held && w_held && !b_valid && go()) begin
      if (mapped(aw_addr))
        for (int i = 0; i < 4; i++)
          if (w_strb[i]) regs[aw_addr[$clog2(Regs)+1:2]][8*i +: 8] = w_data[8*i +: 8];
      b_resp = mapped(aw_addr) ? 2'b00 : 2'b10;
      {aw_held, w_held, b_valid} = 3'b001;
      writes++;
    end else if (fault == "b_extra" && writes == 3 && !b_valid && !extra_sent)
      {b_valid, extra_sent} = 2'b11;

    // READ
    if (s_axil_arvalid && ar_ready) {ar_held, ar_addr} = {1'b1, s_axil_araddr};
    if (ar_held && !r_valid && go()) begin
      r_data = mapped(ar_addr) ? regs[ar_addr[$clog2(Regs)+1:2]] : '0;
      r_resp = mapped(ar_addr) ? 2'b00 : 2'b10;
      {ar_held, r_valid} = 2'b01;
    end else if (fault == "r_unstable" && r_valid && !s_axil_rready)
      r_data = ~r_data;

    aw_ready = !aw_held && go();
    w_ready  = !w_held && go();
    ar_ready = !ar_held && go();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear();
    else step();
    s_axil_awready <= aw_ready;
    s_axil_wready  <= w_ready;
    s_axil_arready <= ar_ready;
    s_axil_bvalid  <= b_valid;
    s_axil_bresp   <= b_resp;
    s_axil_rvalid  <= r_valid;
    s_axil_rdata   <= r_data;
    s_axil_rresp   <= r_resp;
  end

endmodule

// Register file that stands in for one unit on the internal register bus.
module svr_host_unit_stub #(
    parameter type reg_req_t = svr_pkg::svr_reg_req_t,
    parameter type reg_rsp_t = svr_pkg::svr_reg_rsp_t,
    parameter int Unit = 0,
    parameter int Engines = 1,
    parameter int Bands = 1
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  reg_req_t req_i,
    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    output reg_rsp_t rsp_o
);

  // A word at offset 0xFFC of any page answers an error, so unit errors can be seen.
  localparam logic [11:0] ErrorOffset = 12'hFFC;

  int max_delay = 4;
  int unsigned accesses;
  int unsigned errors;
  logic [31:0] words[logic [19:0]];

  logic busy;
  int wait_clocks;

  function automatic logic [31:0] peek(logic [19:0] addr);
    return words.exists(addr) ? words[addr] : 32'h0;
  endfunction

  initial begin
    accesses = 0;
    errors   = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      rsp_o       <= '0;
      busy        <= 1'b0;
      wait_clocks <= 0;
    end else begin
      if (req_valid_i && req_ready_o) begin
        logic [31:0] old_value;
        logic [31:0] merged;
        accesses++;
        if (svr_host_tb_pkg::owner(req_i.addr, Engines, Bands) != Unit) begin
          errors++;
          $error("unit stub %0d got an access to %h", Unit, req_i.addr);
        end
        old_value = peek(req_i.addr);
        merged = old_value;
        for (int lane = 0; lane < 4; lane++) begin
          if (req_i.strb[lane]) merged[8*lane+:8] = req_i.wdata[8*lane+:8];
        end
        rsp_o.error <= req_i.addr[11:0] == ErrorOffset;
        rsp_o.rdata <= req_i.write ? 32'h0 : old_value;
        if (req_i.write && req_i.addr[11:0] != ErrorOffset) words[req_i.addr] = merged;
        req_ready_o <= 1'b0;
        busy        <= 1'b1;
        wait_clocks <= $urandom_range(max_delay);
      end else if (busy && !rsp_valid_o) begin
        if (wait_clocks == 0) rsp_valid_o <= 1'b1;
        else wait_clocks <= wait_clocks - 1;
      end else if (rsp_valid_o && rsp_ready_i) begin
        rsp_valid_o <= 1'b0;
        busy        <= 1'b0;
      end else if (!busy) begin
        req_ready_o <= $urandom_range(max_delay) == 0;
      end
    end
  end

endmodule

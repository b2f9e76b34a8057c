// Deep one-port RAM built from one-macro banks, each read registered before the bank select.
module svr_acq_ram #(
    parameter  int unsigned Depth     = 65536,
    parameter  int unsigned Width     = 16,
    parameter  int unsigned BankDepth = 4096,          // depth of the largest macro of this width
    localparam int unsigned AddrW     = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o   // two clocks after the read
);

  localparam int unsigned Banks = (Depth > BankDepth) ? Depth / BankDepth : 1;
  localparam int unsigned LocalDepth = Depth / Banks;
  localparam int unsigned LocalW = $clog2(LocalDepth);
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  // BANK SELECT
  logic [BankW-1:0] bank;

  if (Banks > 1) begin : g_bank_select
    assign bank = addr_i[AddrW-1-:BankW];
  end else begin : g_one_bank
    assign bank = '0;
  end

  // BANKS
  // The slow-corner macro read takes nearly the whole clock, so every bank's
  // data goes straight into a register and the select follows a clock later.
  logic [Width-1:0] bank_rdata  [Banks];
  logic [Width-1:0] bank_rdata_q[Banks];

  for (genvar index = 0; index < Banks; index++) begin : g_bank
    svr_ram_1p #(
        .Depth   (LocalDepth),
        .Width   (Width),
        .MaskGran(Width)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_i  (req_i && bank == BankW'(index)),
        .we_i   (we_i),
        .addr_i (addr_i[LocalW-1:0]),
        .wmask_i('1),
        .wdata_i(wdata_i),
        .rdata_o(bank_rdata[index])
    );

    always_ff @(posedge clk) begin
      bank_rdata_q[index] <= bank_rdata[index];
    end
  end

  // READ SELECT
  if (Banks > 1) begin : g_read_select
    logic [BankW-1:0] read_bank_q[2];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bank_q[0] <= '0;
        read_bank_q[1] <= '0;
      end else begin
        if (req_i && !we_i) begin
          read_bank_q[0] <= bank;
        end
        read_bank_q[1] <= read_bank_q[0];
      end
    end

    assign rdata_o = bank_rdata_q[read_bank_q[1]];
  end else begin : g_read_one
    assign rdata_o = bank_rdata_q[0];
  end

  // PARAMETER CHECKS
  if (Depth != Banks * LocalDepth || Depth != (1 << AddrW)) begin : g_bad_depth
    $error("svr_acq_ram needs power-of-two depths");
  end

endmodule

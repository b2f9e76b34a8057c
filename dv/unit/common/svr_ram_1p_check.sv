// Random traffic and a shadow memory for one svr_ram_1p configuration.
module svr_ram_1p_check #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned MaskGran = 8,
    parameter int unsigned ExpectDepth = 1024,  // macro shape the selection rule must pick
    parameter int unsigned ExpectWidth = 32,
    parameter int unsigned ExpectRows = 1,
    parameter int unsigned ExpectColumns = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        finish_i,
    output int unsigned errors_o
);

  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Groups = Width / MaskGran;
  localparam int unsigned HotWords = 8;
  localparam int unsigned HotPeriod = 2000;
`ifdef SVR_SRAM_MACROS
  localparam bit ExpectMacros = Depth * Width > 4096;
`else
  localparam bit ExpectMacros = 1'b0;
`endif

  logic                req = 1'b0;  // no request at the first edge, which is under reset
  logic                we;
  logic [AddrBits-1:0] addr;
  logic [   Width-1:0] wmask;
  logic [   Width-1:0] wdata;
  logic [   Width-1:0] rdata;

  svr_ram_1p #(
      .Depth   (Depth),
      .Width   (Width),
      .MaskGran(MaskGran)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wmask_i(wmask),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic        [   Width-1:0] shadow         [   Depth];
  logic        [   Width-1:0] known          [   Depth];
  logic        [   Width-1:0] expect_data;
  logic        [   Width-1:0] expect_known;
  logic                       pending;
  logic        [   Width-1:0] held;  // word of the last checked read
  bit                         holding = 1'b0;
  logic        [AddrBits-1:0] hot            [HotWords];
  int unsigned                cycle;
  int unsigned                writes;
  int unsigned                reads;
  int unsigned                checked_reads;
  int unsigned                partial_writes;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      word = Width'({word, $urandom});
    end
    return word;
  endfunction

  function automatic logic [AddrBits-1:0] random_address();
    return AddrBits'($urandom_range(Depth - 1));
  endfunction

  function automatic logic [Width-1:0] random_mask();
    logic [Width-1:0] mask = '0;
    int unsigned style = $urandom_range(2);
    for (int unsigned group = 0; group < Groups; group++) begin
      if (style == 0 || (style == 1 && $urandom_range(1) == 1)) begin
        mask[group*MaskGran+:MaskGran] = '1;
      end
    end
    return mask;
  endfunction

  // SHAPE CHECK
  initial begin
    errors_o = 0;
    for (int unsigned word = 0; word < Depth; word++) begin
      known[word] = '0;
    end
    if (u_dut.MacroDepth != ExpectDepth || u_dut.MacroWidth != ExpectWidth ||
        u_dut.Rows != ExpectRows || u_dut.Columns != ExpectColumns ||
        u_dut.UseMacros != ExpectMacros) begin
      errors_o++;
      $error("%m: shape %0dx%0d in %0d rows and %0d columns, macros %0b", u_dut.MacroDepth,
             u_dut.MacroWidth, u_dut.Rows, u_dut.Columns, u_dut.UseMacros);
    end
  end

  // SCOREBOARD AND STIMULUS
  /* verilator lint_off BLKSEQ */  // the model state is updated in place within the clock process
  always @(posedge clk) begin
    // A response that meets a reset is dropped like any other transfer
    if (pending && rst_n) begin
      checked_reads += (expect_known != '0) ? 1 : 0;
      if (((rdata ^ expect_data) & expect_known) != '0) begin
        errors_o++;
        $error("%m: read %h, expected %h under %h", rdata, expect_data, expect_known);
      end
    end

    // Between reads the output keeps its last word, as the SRAM macros do
    if (!rst_n) begin
      holding = 1'b0;
    end else if (pending) begin
      held    = rdata;
      holding = 1'b1;
    end else if (holding && rdata != held) begin
      errors_o++;
      $error("%m: read data changed from %h to %h without a read", held, rdata);
    end
    pending = 1'b0;

    // Writes land even under reset, and reads issued under reset are not checked
    if (req && we) begin
      writes++;
      partial_writes += (wmask != '1 && wmask != '0) ? 1 : 0;
      shadow[addr] = (shadow[addr] & ~wmask) | (wdata & wmask);
      known[addr]  = known[addr] | wmask;
    end else if (req && rst_n) begin
      reads++;
      expect_data  = shadow[addr];
      expect_known = known[addr];
      pending      = 1'b1;
    end

    if (!rst_n) begin
      req <= 1'b0;
    end else begin
      cycle++;
      if (cycle % HotPeriod == 1) begin
        for (int unsigned index = 0; index < HotWords; index++) begin
          hot[index] = random_address();
        end
      end

      req   <= $urandom_range(99) < 80;
      we    <= $urandom_range(1) == 1;
      addr  <= ($urandom_range(99) < 60) ? hot[$urandom_range(HotWords-1)] : random_address();
      wmask <= random_mask();
      wdata <= random_word();
    end

    if (finish_i) begin
      if (checked_reads < 1000 || (Groups > 1 && partial_writes < 100)) begin
        errors_o++;
        $error("%m: thin coverage: %0d checked reads, %0d partial writes", checked_reads,
               partial_writes);
      end
      $display(
          "%m: %0dx%0d/%0d as %0dx%0d x %0d x %0d (macros %0b): %0d writes, %0d reads, %0d checked",
          Depth, Width, MaskGran, u_dut.MacroDepth, u_dut.MacroWidth, u_dut.Rows, u_dut.Columns,
          u_dut.UseMacros, writes, reads, checked_reads);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

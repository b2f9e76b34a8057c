// Behavioral model of an SG13G2 two-port SRAM macro, written from the kit's pin description.
module svr_sram_2p_model #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Bits  = 32
) (
    input  logic                     a_clk,
    input  logic                     a_enable_i,
    input  logic                     a_write_i,
    input  logic                     a_read_i,
    input  logic [$clog2(Words)-1:0] a_addr_i,
    input  logic [         Bits-1:0] a_din_i,
    input  logic [         Bits-1:0] a_bit_mask_i,
    input  logic                     a_delay_i,
    input  logic                     a_bist_enable_i,
    output logic [         Bits-1:0] a_dout_o,
    input  logic                     b_clk,
    input  logic                     b_enable_i,
    input  logic                     b_write_i,
    input  logic                     b_read_i,
    input  logic [$clog2(Words)-1:0] b_addr_i,
    input  logic [         Bits-1:0] b_din_i,
    input  logic [         Bits-1:0] b_bit_mask_i,
    input  logic                     b_delay_i,
    input  logic                     b_bist_enable_i,
    output logic [         Bits-1:0] b_dout_o
);

  logic [Bits-1:0] array     [Words];
  logic [Bits-1:0] a_dout_q;
  logic [Bits-1:0] b_dout_q;
  logic [Bits-1:0] a_merged;
  logic [Bits-1:0] b_merged;
  logic            a_access;
  logic            b_access;
  logic            collision;

  // INITIAL CONTENTS
  initial begin
    bit zero_fill;
    zero_fill = $test$plusargs("svr_ram_zero");
    for (int unsigned word = 0; word < Words; word++) begin
      for (int unsigned chunk = 0; chunk < Bits; chunk += 32) begin
        array[word] = Bits'({array[word], zero_fill ? 32'd0 : $urandom});
      end
    end
    a_dout_q = '0;
    b_dout_q = '0;
  end

  function automatic logic [Bits-1:0] random_word();
    logic [Bits-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < Bits; chunk += 32) begin
      word = Bits'({word, $urandom});
    end
    return word;
  endfunction

  // ACCESS
  // Each port behaves as the one-port macro. The macro does not resolve two
  // accesses to one address on the same edge when either of them writes, so
  // such a collision is an error here and leaves random data behind. Both
  // ports are modeled on one clock, which is how the wrappers connect them.
  assign a_merged  = (array[a_addr_i] & ~a_bit_mask_i) | (a_din_i & a_bit_mask_i);
  assign b_merged  = (array[b_addr_i] & ~b_bit_mask_i) | (b_din_i & b_bit_mask_i);
  assign a_access  = a_enable_i && (a_write_i || a_read_i);
  assign b_access  = b_enable_i && (b_write_i || b_read_i);
  assign collision = a_access && b_access && a_addr_i == b_addr_i && (a_write_i || b_write_i);

  always @(a_clk or b_clk) begin
    if (a_clk !== b_clk) begin
      $error("%m: ports on separate clocks are not modeled");
    end
  end

  always @(posedge a_clk) begin
    if (a_bist_enable_i !== 1'b0 || b_bist_enable_i !== 1'b0) begin
      $error("%m: BIST mode is not modeled");
    end
    if (a_delay_i !== 1'b1 || b_delay_i !== 1'b1) begin
      $error("%m: the delay pins must be tied to one");
    end
    if ($isunknown(
            {a_enable_i, b_enable_i}
        ) || (a_enable_i && $isunknown(
            {a_write_i, a_read_i}
        )) || (b_enable_i && $isunknown(
            {b_write_i, b_read_i}
        ))) begin
      $error("%m: unknown enable");
    end
    if (a_access && ($isunknown(a_addr_i) || 32'(a_addr_i) >= Words)) begin
      $error("%m: bad address %0h on port A", a_addr_i);
    end
    if (b_access && ($isunknown(b_addr_i) || 32'(b_addr_i) >= Words)) begin
      $error("%m: bad address %0h on port B", b_addr_i);
    end

    if (a_access && a_write_i) begin
      array[a_addr_i] <= a_merged;
    end
    if (b_access && b_write_i) begin
      array[b_addr_i] <= b_merged;
    end
    if (a_access && a_read_i) begin
      a_dout_q <= a_write_i ? a_merged : array[a_addr_i];
    end
    if (b_access && b_read_i) begin
      b_dout_q <= b_write_i ? b_merged : array[b_addr_i];
    end

    if (collision) begin
      $error("%m: ports A and B collide at address %0h", a_addr_i);
      array[a_addr_i] <= random_word();
      a_dout_q <= random_word();
      b_dout_q <= random_word();
    end
  end

  assign a_dout_o = a_dout_q;
  assign b_dout_o = b_dout_q;

endmodule

// Fixed delay line of the FFT, in flops or in a one-port RAM holding two samples per word.
module svr_fft_delay #(
    parameter int unsigned Length = 4,  // clocks from data_i to data_o
    parameter int unsigned Width = 32,
    parameter bit Ram = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (Length == 0) begin : g_wire

    logic unused_clock;
    assign unused_clock = clk ^ rst_n;
    assign data_o       = data_i;

  end else if (!Ram) begin : g_flops

    logic [Width-1:0] line_q       [Length];
    logic             unused_reset;

    assign unused_reset = rst_n;

    always_ff @(posedge clk) begin
      line_q[0] <= data_i;
      for (int unsigned tap = 1; tap < Length; tap++) begin
        line_q[tap] <= line_q[tap-1];
      end
    end

    assign data_o = line_q[Length-1];

  end else begin : g_ram

    // The RAM is read on even clocks and written on odd clocks. A word is
    // written with the sample pair just collected and read back one lap later,
    // so Length must be even and every word is read before it is rewritten.
    localparam int unsigned Words = Length / 2;
    localparam int unsigned AddrW = $clog2(Words);
    localparam int unsigned Depth = 1 << AddrW;
    localparam logic [AddrW-1:0] LastWord = AddrW'(Words - 1);

    typedef struct packed {
      logic [Width-1:0] late;
      logic [Width-1:0] early;
    } pair_t;

    logic              write_phase_q;
    logic              early_phase_q;  // inverse of write_phase_q
    logic  [AddrW-1:0] word_q;
    logic  [AddrW-1:0] next_word;
    logic  [Width-1:0] early_q;
    logic  [Width-1:0] late_q;
    pair_t             write_pair;
    pair_t             read_pair;
    pair_t             read_pair_q;

    // PHASE AND ADDRESS
    assign next_word = (word_q == LastWord) ? '0 : word_q + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_phase_q <= 1'b0;
        early_phase_q <= 1'b1;
        word_q        <= '0;
      end else begin
        write_phase_q <= !write_phase_q;
        early_phase_q <= write_phase_q;
        if (write_phase_q) begin
          word_q <= next_word;
        end
      end
    end

    // PAIRING
    // The macro output goes straight into read_pair_q on every clock, because
    // its slow-corner access leaves no room for an enable mux. It holds the
    // pair read on the last even clock while the early sample is sent, and
    // late_q keeps the late sample for the clock after. The output select
    // runs into the butterfly adders and has a phase register of its own,
    // inverted so that synthesis does not merge it with write_phase_q.
    assign write_pair = '{late: data_i, early: early_q};

    always_ff @(posedge clk) begin
      if (!write_phase_q) begin
        early_q <= data_i;
      end
      read_pair_q <= read_pair;
      late_q      <= read_pair_q.late;
    end

    assign data_o = early_phase_q ? read_pair_q.early : late_q;

    // STORAGE
    svr_ram_1p #(
        .Depth   (Depth),
        .Width   (2 * Width),
        .MaskGran(2 * Width)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_i  (1'b1),
        .we_i   (write_phase_q),
        .addr_i (write_phase_q ? word_q : next_word),
        .wmask_i('1),
        .wdata_i(write_pair),
        .rdata_o(read_pair)
    );

    if (Length % 2 != 0 || Words < 2) begin : g_bad_length
      $error("svr_fft_delay needs an even RAM delay of at least four clocks");
    end

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Length != 0 && Ram) begin : g_ram_checks
    /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
    assert property (@(posedge clk) disable iff (!rst_n) g_ram.early_phase_q == !g_ram.write_phase_q)
    else $error("output phase copy disagrees with the write phase");
    /* verilator lint_on SYNCASYNCNET */
  end
`endif

endmodule

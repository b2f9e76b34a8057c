// Random traffic and a scoreboard for one svr_fifo configuration.
module svr_fifo_check #(
    parameter int unsigned Depth = 4,
    parameter bit FallThrough = 1'b0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        finish_i,
    output int unsigned errors_o
);

  typedef struct packed {
    logic [11:0] tag;
    logic [3:0]  lane;
  } item_t;

  localparam int unsigned LevelBits = $clog2(Depth + 1);
  localparam int unsigned RatePeriod = 500;

  logic                  in_valid;
  logic                  in_ready;
  item_t                 in_data;
  logic                  out_valid;
  logic                  out_ready;
  item_t                 out_data;
  logic  [LevelBits-1:0] level;

  svr_fifo #(
      .data_t     (item_t),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .level_o    (level)
  );

  item_t       expected    [$];
  item_t       head;
  int unsigned in_rate;
  int unsigned out_rate;
  int unsigned cycle;
  int unsigned transfers;
  int unsigned full_cycles;
  int unsigned full_swaps;
  int unsigned bypasses;

  function automatic int unsigned pick_rate();
    case ($urandom_range(
        3
    ))
      0: return 10;
      1: return 50;
      2: return 90;
      default: return 100;
    endcase
  endfunction

  // SCOREBOARD AND STIMULUS
  /* verilator lint_off BLKSEQ */  // the model state is updated in place within the clock process
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      cycle++;

      if (32'(level) != expected.size()) begin
        errors_o++;
        $error("%m: level %0d, model holds %0d", level, expected.size());
      end
      if (in_ready != (expected.size() < Depth || out_ready)) begin
        errors_o++;
        $error("%m: in_ready %0b with %0d stored", in_ready, expected.size());
      end
      if (out_valid != (expected.size() > 0 || (FallThrough && in_valid))) begin
        errors_o++;
        $error("%m: out_valid %0b with %0d stored", out_valid, expected.size());
      end

      if (expected.size() == Depth) begin
        full_cycles++;
        if (in_valid && in_ready && out_ready) begin
          full_swaps++;
        end
      end
      if (FallThrough && expected.size() == 0 && in_valid && out_ready) begin
        bypasses++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
      if (out_valid && out_ready) begin
        head = expected.pop_front();
        transfers++;
        if (out_data != head) begin
          errors_o++;
          $error("%m: popped %h, expected %h", out_data, head);
        end
      end

      if (cycle % RatePeriod == 0) begin
        in_rate  = pick_rate();
        out_rate = pick_rate();
      end
      if (!in_valid || in_ready) begin
        in_valid <= $urandom_range(99) < in_rate;
        in_data  <= item_t'($urandom);
      end
      out_ready <= $urandom_range(99) < out_rate;
    end

    if (finish_i) begin
      if (transfers < 1000 || full_swaps < 10 || (FallThrough && bypasses < 10)) begin
        errors_o++;
        $error("%m: thin coverage: %0d transfers, %0d pushes while full, %0d bypasses", transfers,
               full_swaps, bypasses);
      end
      $display(
          "%m: Depth %0d FallThrough %0b: %0d transfers, %0d full cycles, %0d pushes while full, %0d bypasses",
          Depth, FallThrough, transfers, full_cycles, full_swaps, bypasses);
    end
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    errors_o = 0;
    in_rate  = 50;
    out_rate = 50;
  end

endmodule

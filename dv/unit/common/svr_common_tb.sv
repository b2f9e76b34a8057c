// Self-checking unit testbench for the common library.
module svr_common_tb;

  localparam int unsigned Checkers = 28;

  logic        clk;
  logic        raw_rst_n = 1'b1;
  logic        rst_n;
  logic        finish = 1'b0;
  int unsigned cycles;
  int unsigned errors           [Checkers];
  int unsigned total;
  int unsigned reset_errors = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RESET
  // The input reset starts high and falls at 1, ahead of the first clock edge, because a
  // reset that is low from time zero has no falling edge and would leave the synchronizer
  // at its random start until the first clock.
  initial #1 raw_rst_n = 1'b0;

  svr_sync_rst #(
      .Stages(2)
  ) u_sync_rst (
      .clk    (clk),
      .rst_n  (raw_rst_n),
      .rst_n_o(rst_n)
  );

  // FIFOS
  svr_fifo_check #(
      .Depth      (1),
      .FallThrough(1'b0)
  ) u_fifo_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[0])
  );

  svr_fifo_check #(
      .Depth      (1),
      .FallThrough(1'b1)
  ) u_fifo_1_ft (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[1])
  );

  svr_fifo_check #(
      .Depth      (3),
      .FallThrough(1'b0)
  ) u_fifo_3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[2])
  );

  svr_fifo_check #(
      .Depth      (5),
      .FallThrough(1'b1)
  ) u_fifo_5_ft (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[3])
  );

  svr_fifo_check #(
      .Depth      (8),
      .FallThrough(1'b0)
  ) u_fifo_8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[4])
  );

  svr_fifo_check #(
      .Depth      (2),
      .FallThrough(1'b1)
  ) u_fifo_2_ft (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[5])
  );

  // ARBITERS
  svr_rr_arb_check #(
      .N(1)
  ) u_arb_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[6])
  );

  svr_rr_arb_check #(
      .N(2)
  ) u_arb_2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[7])
  );

  svr_rr_arb_check #(
      .N(5)
  ) u_arb_5 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[8])
  );

  svr_rr_arb_check #(
      .N(16)
  ) u_arb_16 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[9])
  );

  // ONE-PORT RAMS
  svr_ram_1p_check #(
      .Depth        (3000),
      .Width        (24),
      .MaskGran     (8),
      .ExpectDepth  (1024),
      .ExpectWidth  (32),
      .ExpectRows   (3),
      .ExpectColumns(1)
  ) u_ram_1p_3000x24 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[10])
  );

  svr_ram_1p_check #(
      .Depth        (16384),
      .Width        (32),
      .MaskGran     (32),
      .ExpectDepth  (8192),
      .ExpectWidth  (32),
      .ExpectRows   (2),
      .ExpectColumns(1)
  ) u_ram_1p_16384x32 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[11])
  );

  svr_ram_1p_check #(
      .Depth        (5000),
      .Width        (40),
      .MaskGran     (1),
      .ExpectDepth  (4096),
      .ExpectWidth  (16),
      .ExpectRows   (2),
      .ExpectColumns(3)
  ) u_ram_1p_5000x40 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[12])
  );

  svr_ram_1p_check #(
      .Depth        (2048),
      .Width        (64),
      .MaskGran     (8),
      .ExpectDepth  (2048),
      .ExpectWidth  (64),
      .ExpectRows   (1),
      .ExpectColumns(1)
  ) u_ram_1p_2048x64 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[13])
  );

  svr_ram_1p_check #(
      .Depth        (48),
      .Width        (512),
      .MaskGran     (64),
      .ExpectDepth  (64),
      .ExpectWidth  (64),
      .ExpectRows   (1),
      .ExpectColumns(8)
  ) u_ram_1p_48x512 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[14])
  );

  svr_ram_1p_check #(
      .Depth        (700),
      .Width        (12),
      .MaskGran     (4),
      .ExpectDepth  (512),
      .ExpectWidth  (16),
      .ExpectRows   (2),
      .ExpectColumns(1)
  ) u_ram_1p_700x12 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[15])
  );

  svr_ram_1p_check #(
      .Depth        (300),
      .Width        (20),
      .MaskGran     (4),
      .ExpectDepth  (256),
      .ExpectWidth  (32),
      .ExpectRows   (2),
      .ExpectColumns(1)
  ) u_ram_1p_300x20 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[16])
  );

  svr_ram_1p_check #(
      .Depth        (64),
      .Width        (16),
      .MaskGran     (1),
      .ExpectDepth  (256),
      .ExpectWidth  (16),
      .ExpectRows   (1),
      .ExpectColumns(1)
  ) u_ram_1p_64x16 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[17])
  );

  svr_ram_1p_check #(
      .Depth        (300),
      .Width        (8),
      .MaskGran     (8),
      .ExpectDepth  (256),
      .ExpectWidth  (8),
      .ExpectRows   (2),
      .ExpectColumns(1)
  ) u_ram_1p_300x8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[18])
  );

  // TWO-PORT RAMS
  svr_ram_2p_check #(
      .Depth        (1024),
      .Width        (64),
      .MaskGran     (8),
      .ExpectDepth  (1024),
      .ExpectWidth  (32),
      .ExpectRows   (1),
      .ExpectColumns(2)
  ) u_ram_2p_1024x64 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[19])
  );

  svr_ram_2p_check #(
      .Depth        (3000),
      .Width        (20),
      .MaskGran     (4),
      .ExpectDepth  (1024),
      .ExpectWidth  (32),
      .ExpectRows   (3),
      .ExpectColumns(1)
  ) u_ram_2p_3000x20 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[20])
  );

  svr_ram_2p_check #(
      .Depth        (64),
      .Width        (512),
      .MaskGran     (512),
      .ExpectDepth  (64),
      .ExpectWidth  (32),
      .ExpectRows   (1),
      .ExpectColumns(16)
  ) u_ram_2p_64x512 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[21])
  );

  svr_ram_2p_check #(
      .Depth        (100),
      .Width        (8),
      .MaskGran     (8),
      .ExpectDepth  (256),
      .ExpectWidth  (8),
      .ExpectRows   (1),
      .ExpectColumns(1)
  ) u_ram_2p_100x8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[22])
  );

  svr_ram_2p_check #(
      .Depth        (700),
      .Width        (12),
      .MaskGran     (1),
      .ExpectDepth  (512),
      .ExpectWidth  (16),
      .ExpectRows   (2),
      .ExpectColumns(1)
  ) u_ram_2p_700x12 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[23])
  );

  svr_ram_2p_check #(
      .Depth        (300),
      .Width        (24),
      .MaskGran     (24),
      .ExpectDepth  (256),
      .ExpectWidth  (32),
      .ExpectRows   (2),
      .ExpectColumns(1)
  ) u_ram_2p_300x24 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[24])
  );

  svr_ram_2p_check #(
      .Depth        (48),
      .Width        (128),
      .MaskGran     (32),
      .ExpectDepth  (256),
      .ExpectWidth  (32),
      .ExpectRows   (1),
      .ExpectColumns(4)
  ) u_ram_2p_48x128 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[25])
  );

  svr_ram_2p_check #(
      .Depth        (2048),
      .Width        (16),
      .MaskGran     (8),
      .ExpectDepth  (1024),
      .ExpectWidth  (16),
      .ExpectRows   (2),
      .ExpectColumns(1)
  ) u_ram_2p_2048x16 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[26])
  );

  svr_ram_2p_check #(
      .Depth        (256),
      .Width        (40),
      .MaskGran     (8),
      .ExpectDepth  (256),
      .ExpectWidth  (32),
      .ExpectRows   (1),
      .ExpectColumns(2)
  ) u_ram_2p_256x40 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finish_i(finish),
      .errors_o(errors[27])
  );

  // SEQUENCE
  // The input reset is released between edges, once at the start and once
  // after an asynchronous reset in mid-run.
  task automatic release_reset();
    #2 raw_rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n) begin
      reset_errors++;
      $error("synchronized reset released after one edge");
    end
    @(posedge clk);
    #1;
    if (!rst_n) begin
      reset_errors++;
      $error("synchronized reset still asserted after two edges");
    end
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 100000;
    end
    repeat (5) @(posedge clk);
    release_reset();
    repeat (cycles / 2) @(posedge clk);

    #3 raw_rst_n = 1'b0;
    #1;
    if (rst_n) begin
      reset_errors++;
      $error("synchronized reset did not assert at once");
    end
    repeat (3) @(posedge clk);
    release_reset();
    repeat (cycles / 2) @(posedge clk);

    #1 finish = 1'b1;
    @(posedge clk);
    #1 finish = 1'b0;
    @(posedge clk);

    total = reset_errors;
    foreach (errors[index]) begin
      total += errors[index];
    end
    if (total != 0) begin
      $fatal(1, "svr_common_tb FAILED with %0d errors", total);
    end
    $display("svr_common_tb PASSED after %0d cycles", cycles);
    $finish;
  end

endmodule

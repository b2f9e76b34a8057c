// Unit testbench of svr_fft that replays input frames from a file and records every output sample.
module svr_fft_tb #(
    parameter int unsigned Log2Max = 15
);

  import svr_pkg::*;

  localparam svr_cfg_t Cfg = '{
      Engines: 1,
      Bands: 1,
      FftLog2Max: Log2Max,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };
  localparam longint unsigned CycleLimit = 64'd50_000_000;
  localparam int unsigned PowerUpReset = 3;

  logic         clk;
  logic         rst_n;
  logic         in_valid;
  logic         in_ready;
  svr_fft_in_t  in_data;
  logic         out_valid;
  svr_fft_out_t out_data;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  svr_fft #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_o      (out_data)
  );

  // First output clock of a frame, counted from the clock its first sample is accepted.
  function automatic int unsigned latency(int unsigned size_log2);
    int unsigned total = 3;  // input register and two output registers
    for (int unsigned span_log2 = 0; span_log2 < size_log2; span_log2++) begin
      total += (1 << span_log2) + 2;
      if (span_log2 >= 2 && span_log2 % 2 == 0) begin
        total += 3;
      end
    end
    return total;
  endfunction

  // STATE
  int                     fd_in;
  int                     fd_out;
  longint unsigned        cycle;
  int unsigned            errors;
  int unsigned            stalls;  // clocks with in_valid high and in_ready low
  int unsigned            samples_left;
  int unsigned            frame_sent;
  int unsigned            idle_left;
  int unsigned            reset_left;
  logic                   ending;
  logic                   after_reset;
  logic            [ 3:0] frame_log2;
  logic                   frame_inverse;
  logic            [14:0] frame_scale;
  int unsigned            frame_id;
  int unsigned            mode_log2;  // mode the DUT holds after the last accepted frame
  logic                   mode_inverse;
  int unsigned            expected_first                                                 [$];
  int unsigned            expected_size                                                  [$];
  int unsigned            out_count;
  int unsigned            out_size;
  logic                   held;  // a first sample of another mode was taken and is held
  int unsigned            held_cycle;
  int unsigned            held_frame;
  int unsigned            held_log2;
  longint unsigned        last_out_cycle;  // clock of the last output sample of a frame

  // INPUT RECORDS
  // F log2 inverse scale count, then count lines of re im; G clocks of idle
  // input; R clocks of reset; E for the end.
  task automatic fetch();
    string tag;
    logic signed [15:0] re;
    logic signed [15:0] im;
    int count;
    if (samples_left > 0) begin
      void'($fscanf(fd_in, "%d %d", re, im));
      in_valid          <= 1'b1;
      in_data.first     <= frame_sent == 0;
      in_data.inverse   <= frame_inverse;
      in_data.log2_size <= frame_log2;
      in_data.scale     <= frame_scale;
      in_data.re        <= re;
      in_data.im        <= im;
      samples_left--;
      frame_sent++;
      return;
    end
    in_valid <= 1'b0;
    if ($fscanf(fd_in, "%s", tag) != 1) begin
      ending = 1'b1;
      return;
    end
    case (tag)
      "F": begin
        void'($fscanf(fd_in, "%d %d %h %d", frame_log2, frame_inverse, frame_scale, count));
        frame_sent   = 0;
        samples_left = count;
        frame_id++;
        fetch();
      end
      "G": begin
        void'($fscanf(fd_in, "%d", count));
        idle_left = count;
      end
      "R": begin
        void'($fscanf(fd_in, "%d", count));
        reset_left = count;
        rst_n <= 1'b0;
      end
      "E": ending = 1'b1;
      default: $fatal(1, "unknown record %s in the frame file", tag);
    endcase
  endtask

  // OUTPUT CHECKS
  task automatic record_output();
    logic signed [FftSampleW-1:0] re;
    logic signed [FftSampleW-1:0] im;
    re = out_data.re;
    im = out_data.im;
    if (out_data.first) begin
      if (out_count != 0) begin
        $error("output frame started after %0d of %0d samples", out_count, 1 << out_size);
        errors++;
      end
      if (expected_first.size() == 0) begin
        $error("output frame at clock %0d without an input frame", cycle);
        errors++;
      end else begin
        if (int'(cycle) != expected_first[0]) begin
          $error("output frame at clock %0d, expected at %0d", cycle, expected_first[0]);
          errors++;
        end
        out_size = expected_size[0];
        void'(expected_first.pop_front());
        void'(expected_size.pop_front());
      end
      out_count = 0;
    end
    $fwrite(fd_out, "O %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, out_data.first, out_data.last,
            out_data.index, re, im, out_data.exponent, out_data.saturations);
    out_count++;
    if (out_data.last) begin
      last_out_cycle = cycle;
      if (out_count != 1 << out_size) begin
        $error("output frame of %0d samples, expected %0d", out_count, 1 << out_size);
        errors++;
      end
      out_count = 0;
    end
  endtask

  // STIMULUS AND MONITOR
  // One process drives and samples at each rising edge. Inputs change
  // through nonblocking assignments, so the DUT samples the values of the
  // previous clock.
  /* verilator lint_off SYNCASYNCNET */  // the testbench drives rst_n and samples it in the same process
  initial begin
    string in_name;
    string out_name;
    if (!$value$plusargs("frames=%s", in_name) || !$value$plusargs("out=%s", out_name)) begin
      $fatal(1, "usage: +frames=<input file> +out=<output file>");
    end
    fd_in  = $fopen(in_name, "r");
    fd_out = $fopen(out_name, "w");
    if (fd_in == 0 || fd_out == 0) begin
      $fatal(1, "cannot open %s or %s", in_name, out_name);
    end

    rst_n          = 1'b0;
    in_valid       = 1'b0;
    in_data        = '0;
    cycle          = 0;
    errors         = 0;
    stalls         = 0;
    samples_left   = 0;
    frame_sent     = 0;
    idle_left      = 0;
    reset_left     = PowerUpReset;
    ending         = 1'b0;
    after_reset    = 1'b0;
    frame_log2     = '0;
    frame_inverse  = 1'b0;
    frame_scale    = '0;
    frame_id       = 0;
    mode_log2      = Log2Max;
    mode_inverse   = 1'b0;
    out_count      = 0;
    out_size       = 0;
    held           = 1'b0;
    held_cycle     = 0;
    held_frame     = 0;
    held_log2      = 0;
    last_out_cycle = 0;

    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > CycleLimit) begin
        $fatal(1, "time-out after %0d clocks", cycle);
      end

      // acceptance and stalls
      if (!rst_n && in_ready) begin
        $error("in_ready high during reset");
        errors++;
      end
      // A frame of another mode enters the pipeline the clock before its
      // second sample is taken, so its latency counts from there.
      if (rst_n && in_valid && in_ready && in_data.first) begin
        if (32'(in_data.log2_size) != mode_log2 || in_data.inverse != mode_inverse) begin
          held       = 1'b1;
          held_cycle = 32'(cycle);
          held_frame = frame_id;
          held_log2  = 32'(in_data.log2_size);
        end else begin
          $fwrite(fd_out, "I %0d %0d\n", cycle, frame_id);
          expected_first.push_back(int'(cycle) + latency(32'(in_data.log2_size)));
          expected_size.push_back(32'(in_data.log2_size));
        end
        mode_log2    = 32'(in_data.log2_size);
        mode_inverse = in_data.inverse;
      end else if (rst_n && in_valid && in_ready && held) begin
        held = 1'b0;
        if (cycle - 1 != ((longint'(held_cycle) + 2 > last_out_cycle + 1) ?
                          longint'(held_cycle) + 2 : last_out_cycle + 1)) begin
          $error("held frame entered at clock %0d, first sample taken at %0d, last output at %0d",
                 cycle - 1, held_cycle, last_out_cycle);
          errors++;
        end
        $fwrite(fd_out, "I %0d %0d\n", cycle - 1, held_frame);
        expected_first.push_back(int'(cycle) - 1 + latency(held_log2));
        expected_size.push_back(held_log2);
      end
      if (rst_n && in_valid && !in_ready) begin
        if (!after_reset && !held) begin
          $error("input stalled at clock %0d without a held mode change", cycle);
          errors++;
        end
        stalls++;
      end
      if (rst_n) begin
        after_reset = 1'b0;
      end

      // output
      if (!rst_n && held) begin
        held = 1'b0;
        $fwrite(fd_out, "I %0d %0d\n", held_cycle, held_frame);
      end
      if (!rst_n) begin
        if (expected_first.size() != 0 || out_count != 0) begin
          $fwrite(fd_out, "R %0d\n", cycle);
        end
        expected_first.delete();
        expected_size.delete();
        out_count = 0;
      end else if (out_valid) begin
        record_output();
      end else if (out_count != 0) begin
        $error("gap in an output frame at clock %0d", cycle);
        errors++;
      end

      // next input
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          rst_n <= 1'b1;
          after_reset  = 1'b1;
          mode_log2    = Log2Max;
          mode_inverse = 1'b0;
          samples_left = 0;
          fetch();
        end
      end else if (idle_left > 0) begin
        idle_left--;
        in_valid <= 1'b0;
      end else if (!ending && (!in_valid || (rst_n && in_ready))) begin
        fetch();
      end else if (ending && rst_n && in_ready) begin
        in_valid <= 1'b0;
      end

      // end of test
      if (ending && !in_valid && expected_first.size() == 0 && out_count == 0 && !out_valid) begin
        $fwrite(fd_out, "D %0d %0d %0d\n", cycle, errors, stalls);
        $fclose(fd_out);
        if (errors != 0) begin
          $fatal(1, "%0d testbench errors", errors);
        end
        $display("svr_fft_tb: %0d clocks, %0d stall clocks, no testbench errors", cycle, stalls);
        $finish;
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Doppler interpolation from the five rows of the aligned block.
module svr_acq_interp
  import svr_pkg::*;
  import svr_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     start_i,
    input logic        [ValueW-1:0] five_i     [5],
    input logic signed [ DoppW-1:0] peak_dopp_i,
    input logic                     peak_pass_i,

    output logic                    done_o,
    output logic        [      2:0] row_o,   // best of rows 1 to 3, 0 is one bin below
    output logic signed [FreqW-1:0] freq_o   // 2^-12 bin
);

  localparam int unsigned RootW = ValueW / 2;
  localparam int unsigned RestW = RootW + 4;
  localparam int unsigned DivW = RootW + FreqFracW + 1;
  localparam logic signed [FreqW-1:0] HalfBin = FreqW'(1) <<< (FreqFracW - 1);

  typedef enum logic [2:0] {
    InterpIdle,
    InterpSearch,
    InterpRoot,
    InterpDivide,
    InterpWait,
    InterpDone
  } interp_state_e;

  interp_state_e              state_q;
  logic          [ValueW-1:0] five_q       [5];
  logic          [       2:0] index_q;
  logic          [       2:0] best_q;
  logic          [ValueW-1:0] best_value_q;
  logic          [ValueW-1:0] radicand_q   [2];
  logic          [ RootW-1:0] root_q       [2];
  logic          [ RestW-1:0] rest_q       [2];
  logic          [       3:0] step_q;

  // SQUARE ROOTS
  // Restoring square root, two radicand bits per clock, floor of the root.
  // Lane 0 takes the row below the best, lane 1 the row above.
  logic          [ RestW-1:0] rest_next    [2];
  logic          [ RootW-1:0] root_next    [2];

  for (genvar lane = 0; lane < 2; lane++) begin : g_root
    logic [RestW-1:0] shifted;
    logic [RestW-1:0] trial;

    assign shifted = {rest_q[lane][RestW-3:0], radicand_q[lane][ValueW-1-:2]};
    assign trial   = RestW'({root_q[lane], 2'b01});
    always_comb begin
      if (shifted >= trial) begin
        rest_next[lane] = shifted - trial;
        root_next[lane] = {root_q[lane][RootW-2:0], 1'b1};
      end else begin
        rest_next[lane] = shifted;
        root_next[lane] = {root_q[lane][RootW-2:0], 1'b0};
      end
    end
  end

  // FRACTION
  logic            divide_start;
  logic            divide_done;
  logic [DivW-1:0] quotient;
  logic [ RootW:0] denominator;

  assign denominator = {1'b0, root_q[0]} + {1'b0, root_q[1]};

  /* verilator lint_off PINCONNECTEMPTY */  // the remainder of the fraction is not used
  svr_acq_divide #(
      .DW(DivW),
      .VW(RootW + 1)
  ) u_divide (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (divide_start),
      .dividend_i (DivW'(root_q[1]) << FreqFracW),
      .divisor_i  (denominator),
      .busy_o     (),
      .done_o     (divide_done),
      .quotient_o (quotient),
      .remainder_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign divide_start = state_q == InterpDivide && denominator != '0;

  // ESTIMATE
  // f = d + pass / 2 + (row - 3) / 2 + fraction, in units of 2^-12 bin. The
  // fraction is measured from the row below the best, one bin under the row above.
  logic signed [FreqW-1:0] centre;
  logic signed [FreqW-1:0] centre_q;
  logic signed [FreqW-1:0] fraction;

  assign centre = (FreqW'(peak_dopp_i) <<< FreqFracW) + (FreqW'(peak_pass_i) <<< (FreqFracW - 1))
      + ((FreqW'(best_q) - FreqW'(3)) <<< (FreqFracW - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= InterpIdle;
      index_q      <= '0;
      best_q       <= '0;
      best_value_q <= '0;
      step_q       <= '0;
      centre_q     <= '0;
      fraction     <= '0;
      done_o       <= 1'b0;
      freq_o       <= '0;
      for (int row = 0; row < 5; row++) begin
        five_q[row] <= '0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        radicand_q[lane] <= '0;
        root_q[lane]     <= '0;
        rest_q[lane]     <= '0;
      end
    end else begin
      done_o <= 1'b0;
      unique case (state_q)
        InterpIdle: begin
          if (start_i) begin
            for (int row = 0; row < 5; row++) begin
              five_q[row] <= five_i[row];
            end
            best_value_q <= five_i[1];
            index_q      <= 3'd2;
            best_q       <= 3'd1;
            step_q       <= '0;
            state_q      <= InterpSearch;
          end
        end
        InterpSearch: begin
          if (five_q[index_q] > best_value_q) begin
            best_q       <= index_q;
            best_value_q <= five_q[index_q];
          end
          index_q <= index_q + 1'b1;
          if (index_q == 3'd3) begin
            state_q <= InterpRoot;
          end
        end
        InterpRoot: begin
          if (step_q == '0) begin
            centre_q      <= centre;
            radicand_q[0] <= five_q[best_q-1'b1];
            radicand_q[1] <= five_q[best_q+1'b1];
            root_q[0]     <= '0;
            root_q[1]     <= '0;
            rest_q[0]     <= '0;
            rest_q[1]     <= '0;
            step_q        <= 4'd1;
          end else begin
            for (int lane = 0; lane < 2; lane++) begin
              root_q[lane]     <= root_next[lane];
              rest_q[lane]     <= rest_next[lane];
              radicand_q[lane] <= radicand_q[lane] << 2;
            end
            step_q <= step_q + 1'b1;
            if (step_q == 4'(RootW)) begin
              state_q <= InterpDivide;
            end
          end
        end
        InterpDivide: begin
          fraction <= HalfBin;
          state_q  <= (denominator == '0) ? InterpDone : InterpWait;
        end
        InterpWait: begin
          if (divide_done) begin
            fraction <= FreqW'(quotient);
            state_q  <= InterpDone;
          end
        end
        InterpDone: begin
          freq_o  <= centre_q + fraction;
          done_o  <= 1'b1;
          state_q <= InterpIdle;
        end
        default: state_q <= InterpIdle;
      endcase
    end
  end

  assign row_o = best_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) divide_done |-> quotient <= DivW'(1 << FreqFracW))
  else $error("interpolated fraction beyond one bin");
  assert property (@(posedge clk) disable iff (!rst_n) done_o |-> row_o inside {3'd1, 3'd2, 3'd3})
  else $error("best row outside the middle three");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

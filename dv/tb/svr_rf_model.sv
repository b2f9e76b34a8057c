module svr_rf_model
  import svr_rf_pkg::*;
#(
  parameter int          Bands = 2,
  parameter int unsigned Seed  = 1
) (
  input  logic                  clk,
  input  logic                  rst_n,
  output logic [Bands-1:0]      smp_valid_o,
  output logic [Bands-1:0][3:0] smp_i_o,
  output logic [Bands-1:0][3:0] smp_q_o,
  input  logic [Bands-1:0][5:0] agc_gain_i
);

  svr_rf_band bands[Bands];
  longint     cycle;              // clocks since reset release

  // Tests read the sample number of what is on the port through the hierarchy.
  /* verilator lint_off UNUSEDSIGNAL */
  longint     smp_index[Bands];
  /* verilator lint_on UNUSEDSIGNAL */

  // Bands are built on first use, so a test may configure them at time zero.
  function automatic svr_rf_band band(int index);
    if (bands[index] == null) bands[index] = new(mix64({32'(Seed), 32'(index)}));
    return bands[index];
  endfunction

  function automatic void inject_slip(int index, svr_rf_slip_e kind);
    band(index).arm_slip(kind);
  endfunction

  // Reset restarts the scene at sample 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle       <= 0;
      smp_valid_o <= '0;
      smp_i_o     <= '0;
      smp_q_o     <= '0;
      for (int b = 0; b < Bands; b++) begin
        band(b).restart();
        smp_index[b] <= -1;
      end
    end else begin
      for (int b = 0; b < Bands; b++) begin
        if (band(b).tick(cycle, agc_gain_i[b])) begin
          smp_valid_o[b] <= 1'b1;
          smp_i_o[b]     <= bands[b].port_i;
          smp_q_o[b]     <= bands[b].port_q;
          smp_index[b]   <= bands[b].port_index;
        end else begin
          smp_valid_o[b] <= 1'b0;
        end
      end
      cycle <= cycle + 1;
    end
  end

endmodule

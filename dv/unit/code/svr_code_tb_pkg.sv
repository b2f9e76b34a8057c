// Reference codes for the code unit testbench.
package svr_code_tb_pkg;

  // Gold pair as specified: stage k is bit k-1, the output of a register is
  // its highest tapped stage, and a register reloads after its short cycle.
  function automatic void lfsr_code(input int unsigned taps_a, input int unsigned init_a,
                                    input int unsigned cycle_a, input int unsigned taps_b,
                                    input int unsigned init_b, input int unsigned cycle_b,
                                    input int unsigned length, ref bit chips[]);
    int unsigned a = init_a;
    int unsigned b = init_b;
    int unsigned count_a = 0;
    int unsigned count_b = 0;
    int top_a = -1;
    int top_b = -1;

    for (int stage = 0; stage < 14; stage++) begin
      if (taps_a[stage]) top_a = stage;
      if (taps_b[stage]) top_b = stage;
    end

    chips = new[length];
    for (int unsigned chip = 0; chip < length; chip++) begin
      bit out_a;
      bit out_b;
      if (cycle_a != 0 && count_a == cycle_a) begin
        a = init_a;
        count_a = 0;
      end
      if (cycle_b != 0 && count_b == cycle_b) begin
        b = init_b;
        count_b = 0;
      end
      out_a = (top_a >= 0) ? a[top_a] : 1'b0;
      out_b = (top_b >= 0) ? b[top_b] : 1'b0;
      chips[chip] = out_a ^ out_b;
      a = ((a << 1) | 32'($countones(a & taps_a) % 2)) & 32'h3FFF;
      b = ((b << 1) | 32'($countones(b & taps_b) % 2)) & 32'h3FFF;
      count_a++;
      count_b++;
    end
  endfunction

  // C/A code in the phase-selector form of the GPS interface specification:
  // G1 = 1 + x^3 + x^10, G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10, both
  // starting from all ones, chip = G1 cell 10 xor G2 cells s1 and s2.
  function automatic void ca_code(input int unsigned s1, input int unsigned s2, ref bit chips[]);
    bit [10:1] g1 = '1;
    bit [10:1] g2 = '1;
    chips = new[1023];
    for (int chip = 0; chip < 1023; chip++) begin
      bit f1;
      bit f2;
      chips[chip] = g1[10] ^ g2[s1] ^ g2[s2];
      f1 = g1[3] ^ g1[10];
      f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      g1 = {g1[9:1], f1};
      g2 = {g2[9:1], f2};
    end
  endfunction

endpackage

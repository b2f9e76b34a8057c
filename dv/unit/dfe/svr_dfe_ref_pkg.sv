package svr_dfe_ref_pkg;

  localparam int Notches = 2;
  localparam real SampleRate = 32.736e6;

  typedef struct {
    bit blank;
    int i;  // code, level 2i+1
    int q;
  } ref_smp_t;

  function automatic longint saturate(longint value, int width);
    longint high = (longint'(1) << (width - 1)) - 1;
    longint low = -(longint'(1) << (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint sign_of(longint value);
    return value < 0 ? -1 : 1;
  endfunction

  function automatic int magnitude(longint value);
    return int'(value < 0 ? -value : value);
  endfunction

  // One band of the front end, one sample per call of finish_period()
  // The used and driven checks cannot follow class members through handles.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  class svr_dfe_ref;

    // REGISTERS
    bit [31:0] words[int];  // read-write registers by offset
    int unsigned blank_count;
    int unsigned missing_count;
    int unsigned dropped_count;

    // RETIMING
    bit started;
    int strobes;
    int take_i;
    int take_q;

    // STATE
    longint acc[2];
    int hold;
    longint zero_re[Notches];  // accumulator, 29 fraction bits
    longint zero_im[Notches];
    longint zero_used_re[Notches];  // zero of the last sample, 14 fraction bits
    longint zero_used_im[Notches];
    longint pole_re[Notches];
    longint pole_im[Notches];
    longint grad_re[Notches][2];  // gradients of the last two samples, newest first
    longint grad_im[Notches][2];
    bit regress_re[Notches];  // sign of the pole state the last sample met
    bit regress_im[Notches];
    bit adapt[Notches];
    int step_used[Notches];
    bit enable_used[Notches][2];  // enables of the last two samples, newest first
    longint residue[2];  // requantization error carried to the next product
    int agc_count;
    int agc_samples;
    int last_count;
    int gain;
    int gain_before;  // code after the sample before the last

    // Tests read these after each sample
    longint notch_in_re;
    longint notch_in_im;
    bit last_blank;

    function new();
      reset();
    endfunction

    function void reset();
      words.delete();
      words[32'h00] = 32'h0000_0C01;
      words[32'h08] = 32'h0;
      words[32'h0C] = 32'd192;
      words[32'h20] = 32'h0007_0600;
      words[32'h28] = 32'h0007_0600;
      words[32'h30] = 32'd384;
      words[32'h40] = 32'h0003_2000;
      words[32'h44] = 32'd4096;
      words[32'h48] = 32'd512;
      words[32'h4C] = 32'd768;
      blank_count   = 0;
      missing_count = 0;
      dropped_count = 0;
      started       = 1'b0;
      strobes       = 0;
      acc           = '{0, 0};
      hold          = 0;
      for (int k = 0; k < Notches; k++) begin
        zero_re[k]      = 0;
        zero_im[k]      = 0;
        zero_used_re[k] = 0;
        zero_used_im[k] = 0;
        pole_re[k]      = 0;
        pole_im[k]      = 0;
        grad_re[k]      = '{0, 0};
        grad_im[k]      = '{0, 0};
        enable_used[k]  = '{0, 0};
      end
      residue     = '{0, 0};
      agc_count   = 0;
      agc_samples = 0;
      last_count  = 0;
      gain        = 32;
      gain_before = 32;
    endfunction

    // FIELDS
    function int field(int offset, int lsb, int width);
      return int'((words[offset] >> lsb) & ((64'd1 << width) - 1));
    endfunction

    static function bit [31:0] mask_of(int offset);
      case (offset)
        32'h00:                 return 32'h0000_0F01;
        32'h08:                 return 32'hFFFF_0001;
        32'h0C:                 return 32'h0000_03FF;
        32'h20, 32'h28:         return 32'h0007_0F01;
        32'h30:                 return 32'h0000_03FF;
        32'h40:                 return 32'h000F_3F01;
        32'h44, 32'h48, 32'h4C: return 32'h00FF_FFFF;
        default:                return 32'h0;
      endcase
    endfunction

    static function bit is_counter(int offset);
      return offset == 32'h10 || offset == 32'h14;
    endfunction

    static function bit is_status(int offset);
      return offset == 32'h04 || offset == 32'h24 || offset == 32'h2C || offset == 32'h50;
    endfunction

    // Returns the SLVERR flag of the access
    function bit write(int offset, bit [31:0] data, bit [3:0] strb);
      bit [31:0] bytes;
      if (is_counter(offset)) begin
        if (offset == 32'h10) blank_count = 0;
        else begin
          missing_count = 0;
          dropped_count = 0;
        end
        return 1'b0;
      end
      if (!words.exists(offset)) return 1'b1;
      for (int lane = 0; lane < 4; lane++) bytes[lane*8+:8] = {8{strb[lane]}};
      words[offset] = ((data & bytes) | (words[offset] & ~bytes)) & mask_of(offset);
      return 1'b0;
    endfunction

    function bit [31:0] read(int offset, output bit error);
      error = 1'b0;
      if (words.exists(offset)) return words[offset];
      case (offset)
        32'h04: return {16'(acc[1] >>> 12), 16'(acc[0] >>> 12)};
        32'h10: return blank_count;
        32'h14: return {16'(dropped_count), 16'(missing_count)};
        32'h24: return {16'(zero_im[0] >>> 15), 16'(zero_re[0] >>> 15)};
        32'h2C: return {16'(zero_used_im[1]), 16'(zero_used_re[1])};
        32'h50: return {24'(last_count), 2'b00, 6'(gain_before)};
        default: begin
          error = 1'b1;
          return 32'h0;
        end
      endcase
    endfunction

    // RETIMING
    function void strobe(bit [3:0] i, bit [3:0] q);
      if (strobes == 0) begin
        take_i = int'($signed(i));
        take_q = int'($signed(q));
      end
      strobes += 1;
      started = 1'b1;
    endfunction

    // NOTCH
    function void notch(int index, bit blank, longint in_re, longint in_im, output longint out_re,
                        output longint out_im);
      int     ctrl = offset_ctrl(index);
      bit     enable = field(ctrl, 0, 1) != 0;
      int     pole = field(ctrl, 16, 3);
      longint used_re = zero_re[index] >>> 15;
      longint used_im = zero_im[index] >>> 15;
      longint prod_re = used_re * pole_re[index] - used_im * pole_im[index];
      longint prod_im = used_re * pole_im[index] + used_im * pole_re[index];
      longint near_re = (prod_re + (longint'(1) << 13)) >>> 14;
      longint near_im = (prod_im + (longint'(1) << 13)) >>> 14;
      longint far_re = (prod_re + (longint'(1) << (13 + pole))) >>> (14 + pole);
      longint far_im = (prod_im + (longint'(1) << (13 + pole))) >>> (14 + pole);

      regress_re[index]     = pole_re[index] < 0;
      regress_im[index]     = pole_im[index] < 0;
      adapt[index]          = enable && !blank;
      step_used[index]      = field(ctrl, 8, 4);
      enable_used[index][1] = enable_used[index][0];
      enable_used[index][0] = enable;
      zero_used_re[index]   = used_re;
      zero_used_im[index]   = used_im;
      if (enable) begin
        out_re         = saturate(in_re - far_re, 12);
        out_im         = saturate(in_im - far_im, 12);
        pole_re[index] = saturate(in_re - far_re + near_re, 18);
        pole_im[index] = saturate(in_im - far_im + near_im, 18);
      end else begin
        out_re         = in_re;
        out_im         = in_im;
        pole_re[index] = 0;
        pole_im[index] = 0;
      end
    endfunction

    // Sign-regressor gradient on the cascade output. The first notch's zero
    // takes a gradient two samples late, the second notch's one sample late.
    function void adapt_zero(int index, longint error_re, longint error_im);
      int     late = index == 0 ? 1 : 0;
      longint sign_re = regress_re[index] ? -1 : 1;
      longint sign_im = regress_im[index] ? -1 : 1;
      longint g_re = 0;
      longint g_im = 0;

      if (adapt[index]) begin
        g_re = (sign_re * error_re + sign_im * error_im) <<< (15 - step_used[index]);
        g_im = (sign_re * error_im - sign_im * error_re) <<< (15 - step_used[index]);
      end
      if (enable_used[index][late]) begin
        zero_re[index] = saturate(zero_re[index] + grad_re[index][late], 31);
        zero_im[index] = saturate(zero_im[index] + grad_im[index][late], 31);
      end else begin
        zero_re[index] = 0;
        zero_im[index] = 0;
      end
      grad_re[index][1] = grad_re[index][0];
      grad_im[index][1] = grad_im[index][0];
      grad_re[index][0] = g_re;
      grad_im[index][0] = g_im;
    endfunction

    static function int offset_ctrl(int index);
      return index == 0 ? 32'h20 : 32'h28;
    endfunction

    // The error of the sample feeds the next product, and a clipped sample clears it
    function int code_of(int rail, longint value, int scale);
      longint sum = value * scale + residue[rail];
      longint level = sum >>> 13;
      if (level > 3 || level < -4) begin
        residue[rail] = 0;
        return level > 3 ? 3 : -4;
      end
      residue[rail] = sum - (2 * level + 1) * 4096;
      return int'(level);
    endfunction

    // One sample at the end of its period
    function void finish_period(output ref_smp_t out, output bit slip);
      bit     absent = strobes == 0;
      bit     missing = absent && started;
      int     dropped = strobes > 1 ? strobes - 1 : 0;
      longint x                                       [2];
      longint d                                       [2];
      longint e                                       [2];
      longint estimate;
      bit     over;
      bit     pulse;
      bit     blank;
      int     peak;
      longint u_re;
      longint u_im;
      longint y_re;
      longint y_im;

      x[0] = absent ? 0 : take_i;
      x[1] = absent ? 0 : take_q;
      strobes = 0;
      slip = missing || dropped > 0;
      if (missing && missing_count < 65535) missing_count += 1;
      dropped_count = dropped_count + dropped > 65535 ? 65535 : dropped_count + dropped;

      // Level statistics and gain code
      begin
        int level = magnitude(x[0]) > magnitude(x[1]) ? magnitude(x[0]) : magnitude(x[1]);
        bit high = !absent && level > field(32'h40, 16, 4);
        int count_next = agc_count + int'(high);
        int samples_next = agc_samples + 1;
        bit window_end = samples_next >= field(32'h44, 0, 24);
        gain_before = gain;
        if (window_end) begin
          last_count  = count_next;
          agc_count   = 0;
          agc_samples = 0;
        end else begin
          agc_count   = count_next;
          agc_samples = samples_next;
        end
        if (field(32'h40, 0, 1) != 0) begin
          gain = field(32'h40, 8, 6);
        end else if (window_end) begin
          if (count_next > field(32'h4C, 0, 24) && gain > 0) gain -= 1;
          else if (count_next < field(32'h48, 0, 24) && gain < 63) gain += 1;
        end
      end

      // DC removal
      for (int rail = 0; rail < 2; rail++) begin
        estimate = (acc[rail] + (longint'(1) << 15)) >>> 16;
        d[rail]  = 16 * x[rail] - estimate;
        e[rail]  = (x[rail] << 20) - acc[rail];
      end

      // Pulse blanking
      peak  = magnitude(d[0]) > magnitude(d[1]) ? magnitude(d[0]) : magnitude(d[1]);
      over  = !absent && peak > field(32'h0C, 0, 10);
      pulse = field(32'h08, 0, 1) != 0 && (over || hold > 0);
      blank = absent || pulse;
      if (field(32'h08, 0, 1) == 0) hold = 0;
      else if (over) hold = field(32'h08, 16, 16);
      else if (hold > 0) hold -= 1;
      if (pulse && blank_count != 32'hFFFF_FFFF) blank_count += 1;

      for (int rail = 0; rail < 2; rail++) begin
        if (field(32'h00, 0, 1) == 0) acc[rail] = 0;
        else if (!blank) acc[rail] = acc[rail] + (e[rail] >>> field(32'h00, 8, 4));
      end

      // Notches
      u_re = blank ? 0 : d[0];
      u_im = blank ? 0 : d[1];
      notch_in_re = u_re;
      notch_in_im = u_im;
      notch(0, blank, u_re, u_im, y_re, y_im);
      u_re = y_re;
      u_im = y_im;
      notch(1, blank, u_re, u_im, y_re, y_im);
      for (int k = 0; k < Notches; k++) adapt_zero(k, y_re, y_im);

      // Requantization
      out.blank  = blank;
      out.i      = blank ? 0 : code_of(0, y_re, field(32'h30, 0, 10));
      out.q      = blank ? 0 : code_of(1, y_im, field(32'h30, 0, 10));
      last_blank = blank;
    endfunction

  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

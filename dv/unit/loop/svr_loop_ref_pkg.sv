// Reference model of the loop unit's arithmetic, written from the unit note.
package svr_loop_ref_pkg;

  import svr_pkg::*;

  localparam longint Mask60 = (64'sd1 <<< 60) - 1;
  localparam longint Mask32 = 64'h0000_0000_FFFF_FFFF;

  // Arctangent table of the CORDIC, 2^-20 cycle
  localparam int Atan[16] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  typedef struct {
    bit     emlp;
    bit     four_quadrant;
    int     sync_set;
    longint k[8];           // PLL K1 K2 K3, FLL K1 K2, DLL K1 K2, aiding
  } coef_set_t;

  typedef struct {
    int mode;   // 0 none, 1 bit sync, 2 secondary sync
    int block;
  } lock_cfg_t;

  coef_set_t coef_sets[4];
  lock_cfg_t lock_cfg[64];

  function automatic longint sext(longint value, int width);
    longint shifted;
    shifted = value <<< (64 - width);
    return shifted >>> (64 - width);
  endfunction

  function automatic longint wrap60(longint value);
    return sext(value & Mask60, 60);
  endfunction

  function automatic int unsigned hash(int unsigned a, int unsigned b);
    int unsigned h;
    h = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15) * 32'h85EB_CA6B;
    h = h ^ (h >> 15);
    h = h * 32'hC2B2_AE35;
    return h ^ (h >> 13);
  endfunction

  // CANNED LOCK RESULTS
  function automatic svr_lock_out_t canned_lock(svr_lock_in_t lock_in);
    svr_lock_out_t result;
    int unsigned   number;
    int unsigned   h;
    int            block;
    number = int'(lock_in.sample >> 16);
    h = hash(32'(lock_in.channel), number);
    block = (lock_cfg[lock_in.channel].block > 0) ? lock_cfg[lock_in.channel].block : 1;
    result = '0;
    result.channel = lock_in.channel;
    result.phase_lock = h[0];
    result.code_lock = h[1];
    result.bit_sync = lock_cfg[lock_in.channel].mode == 1;
    result.sec_sync = lock_cfg[lock_in.channel].mode == 2;
    result.cn0 = h[31:16];
    result.epoch_index = 8'(number % block);
    result.sec_chip = (lock_cfg[lock_in.channel].mode == 2) ? h[8] : 1'b0;
    result.block_end = lock_cfg[lock_in.channel].mode != 0 && number % block == block - 1;
    result.jumped = h[7:2] == 0;
    return result;
  endfunction

  // DISCRIMINATORS
  function automatic int bit_length(longint magnitude);
    int width;
    width = 0;
    for (int index = 0; index < 63; index++) begin
      if ((magnitude >> index) & 1) begin
        width = index + 1;
      end
    end
    return width;
  endfunction

  function automatic int shift_for(longint values[], int count);
    longint ored;
    int     width;
    ored = 0;
    for (int index = 0; index < count; index++) begin
      ored |= (values[index] < 0) ? ~values[index] : values[index];
    end
    width = bit_length(ored);
    return (width > 17) ? width - 17 : 0;
  endfunction

  function automatic int cordic(longint x, longint y, bit four);
    longint      xv;
    longint      yv;
    longint      xs;
    longint      ys;
    int unsigned z;
    bit          negative;
    if (x == 0 && y == 0) begin
      return 0;
    end
    negative = x < 0;
    xv = (negative ? -x : x) * 8;
    yv = (negative ? -y : y) * 8;
    z = (four && negative) ? 32'h8_0000 : 0;
    for (int i = 0; i < 16; i++) begin
      xs = xv >>> i;
      ys = yv >>> i;
      if (yv >= 0) begin
        xv = xv + ys;
        yv = yv - xs;
        z  = z + Atan[i];
      end else begin
        xv = xv - ys;
        yv = yv + xs;
        z  = z - Atan[i];
      end
    end
    z = ((z & 32'hF_FFFF) + 8) & 32'hF_FFFF;
    return int'(sext(longint'(z >> 4), 16));
  endfunction

  function automatic int divide(longint num, longint den);
    longint magnitude;
    longint quotient;
    if (den == 0) begin
      return 0;
    end
    magnitude = (num < 0) ? -num : num;
    quotient  = (magnitude * 4096) / den;
    if (quotient > 32767) begin
      quotient = 32767;
    end
    return int'((num < 0) ? -quotient : quotient);
  endfunction

  // PER-CHANNEL STATE
  typedef struct {
    int gen;
    bit hardware;
    bit stopped;
    int coef_set;
    int lock_set;
    bit fresh;
    bit prev_valid;
    bit sum_open;
    int sum_count;
    int dump_count;
  } ctl_t;

  typedef struct {
    ctl_t   ctl;
    int     gen_now;
    longint coherent[6];
    longint prev_i;
    longint prev_q;
    longint rate;
    longint freq;
    longint code;
    longint base;
    longint busy_until;   // last clock of the dump in flight
  } chan_state_t;

  // ONE SERVED DUMP
  typedef struct {
    int            channel;
    longint        issue;
    svr_dump_t     dump;
    svr_dump_info_t info;
    ctl_t          ctl;
    bit            clear;        // no reseed of the channel waited at the issue
    bit            has_slot;     // a record slot was free at the issue
    svr_lock_out_t lock;
    bit            extend;
    bit            run;
    int            set_use;
    bit            four;
    int            epochs;
    longint        coherent[6];
    int            shift;
    longint        norm[6];
    int            pll;
    int            fll;
    int            dll;
    bit            filter;
    longint        rate;
    longint        freq;
    longint        code;
    longint        base;
    longint        carr_word;
    longint        code_word;
    bit            live;
    bit            keep;         // no reseed issued between issue and write-back
    bit            sent;
    bit            written;
    longint        upd_sample;
  } entry_t;

  // Everything that depends only on the dump, the lock result, the
  // coefficients and the state read at issue.
  function automatic void evaluate(ref entry_t e, input chan_state_t st);
    longint    acc_vals[6];
    longint    vals    [6];
    longint    pair    [2];
    longint    dot;
    longint    crossed;
    longint    num;
    longint    den;
    int        fshift;
    coef_set_t cs;
    longint    ep;
    longint    ef;
    longint    ed;
    longint    delta;
    longint    aid;
    longint    word;
    for (int v = 0; v < 6; v++) begin
      acc_vals[v] = sext(longint'(e.dump.acc[2+v]), 26);
    end
    e.extend = e.lock.bit_sync || e.lock.sec_sync;
    e.run = !e.extend || e.lock.block_end;
    e.set_use = e.extend ? coef_sets[e.ctl.coef_set].sync_set : e.ctl.coef_set;
    cs = coef_sets[e.set_use];
    e.four = cs.four_quadrant && e.lock.sec_sync;
    if (!e.extend) begin
      e.epochs = 1;
      for (int v = 0; v < 6; v++) e.coherent[v] = acc_vals[v];
    end else begin
      e.epochs = (e.ctl.sum_open ? e.ctl.sum_count : 0) + 1;
      if (e.epochs > 255) e.epochs = 255;
      for (int v = 0; v < 6; v++) begin
        longint total;
        total = e.lock.sec_chip ? -acc_vals[v] : acc_vals[v];
        if (e.ctl.sum_open) total += st.coherent[v];
        if (total > 64'sd2147483647) total = 64'sd2147483647;
        if (total < -64'sd2147483648) total = -64'sd2147483648;
        e.coherent[v] = total;
      end
    end
    e.shift = shift_for(e.coherent, 6);
    for (int v = 0; v < 6; v++) e.norm[v] = e.coherent[v] >>> e.shift;

    // PLL
    e.pll = cordic(e.norm[2], e.norm[3], e.four);

    // FLL
    dot = st.prev_i * e.norm[2] + st.prev_q * e.norm[3];
    crossed = st.prev_i * e.norm[3] - st.prev_q * e.norm[2];
    pair[0] = dot;
    pair[1] = crossed;
    fshift = shift_for(pair, 2);
    e.fll = e.ctl.prev_valid ? cordic(dot >>> fshift, crossed >>> fshift, e.four) : 0;

    // DLL
    if (cs.emlp) begin
      longint early;
      longint late;
      early = e.norm[0] * e.norm[0] + e.norm[1] * e.norm[1];
      late  = e.norm[4] * e.norm[4] + e.norm[5] * e.norm[5];
      num   = early - late;
      den   = early + late;
    end else begin
      num = (e.norm[0] - e.norm[4]) * e.norm[2] + (e.norm[1] - e.norm[5]) * e.norm[3];
      den = e.norm[2] * e.norm[2] + e.norm[3] * e.norm[3];
    end
    e.dll = divide(num, den);

    // FILTERS
    e.filter = e.run && e.ctl.hardware && !e.ctl.stopped;
    if (e.ctl.fresh) begin
      e.rate = 0;
      e.freq = wrap60(longint'(e.dump.carr_inc) <<< 28);
      e.code = wrap60(longint'(e.dump.code_inc) <<< 28);
      e.base = longint'(e.dump.carr_inc);
    end else begin
      e.rate = st.rate;
      e.freq = st.freq;
      e.code = st.code;
      e.base = st.base;
    end
    ep = e.pll;
    ef = e.fll;
    ed = e.dll;
    e.rate = wrap60(e.rate + cs.k[2] * ep + cs.k[4] * ef);
    e.freq = wrap60(e.freq + e.rate + cs.k[1] * ep + cs.k[3] * ef);
    word = wrap60(e.freq + cs.k[0] * ep);
    e.carr_word = (word >> 28) & Mask32;
    delta = sext((e.carr_word - e.base) & Mask32, 32);
    aid = wrap60(cs.k[7] * delta);
    e.code = wrap60(e.code + cs.k[6] * ed);
    word = wrap60(e.code + cs.k[5] * ed + aid);
    e.code_word = (word >> 28) & Mask32;
  endfunction

  // State writes of a live dump, in its write-back clock
  function automatic void write_back(input entry_t e, ref chan_state_t st);
    st.ctl.dump_count = (st.ctl.dump_count + 1) & 16'hFFFF;
    st.ctl.sum_open   = e.extend && !e.run;
    st.ctl.sum_count  = st.ctl.sum_open ? e.epochs : 0;
    for (int v = 0; v < 6; v++) st.coherent[v] = e.coherent[v];
    if (e.run) begin
      st.ctl.prev_valid = 1;
      st.prev_i = e.norm[2];
      st.prev_q = e.norm[3];
    end
    if (e.filter) begin
      st.ctl.fresh = 0;
      st.rate = e.rate;
      st.freq = e.freq;
      st.code = e.code;
      st.base = e.base;
    end
  endfunction

  // RECORD
  function automatic void record(input entry_t e, output logic [31:0][31:0] words);
    for (int w = 0; w < 32; w++) words[w] = '0;
    words[0][3:0]   = 4'd1;
    words[0][11:4]  = 8'(e.channel);
    words[0][19:12] = e.dump.gen;
    words[0][20]    = !e.written;
    words[0][21]    = e.dump.saturated;
    words[0][22]    = e.dump.overrun;
    words[0][23]    = !e.ctl.hardware;
    words[0][24]    = e.lock.phase_lock;
    words[0][25]    = e.lock.code_lock;
    words[0][26]    = e.lock.bit_sync;
    words[0][27]    = e.lock.sec_sync;
    words[0][28]    = e.info.stale_write;
    words[0][29]    = e.live && e.filter;
    words[1][31:16] = 16'(e.live ? e.ctl.dump_count + 1 : e.ctl.dump_count);
    words[2]        = e.dump.sample[31:0];
    words[3][15:0]  = e.dump.sample[47:32];
    words[3][23:16] = e.info.primary;
    words[3][31:24] = e.info.secondary;
    words[4]        = 32'(e.dump.blanked);
    for (int a = 0; a < 14; a++) words[5+a] = 32'(sext(longint'(e.dump.acc[a]), 26));
    words[19]        = e.dump.carr_inc;
    words[20]        = e.dump.code_inc;
    words[21]        = {16'(e.fll), 16'(e.pll)};
    words[22][15:0]  = 16'(e.dll);
    words[22][20:16] = 5'(e.shift);
    words[22][21]    = e.four;
    words[22][22]    = e.ctl.prev_valid;
    words[22][23]    = e.extend;
    words[22][24]    = e.lock.block_end;
    words[22][25]    = e.lock.sec_chip;
    words[22][26]    = e.lock.jumped;
    words[22][27]    = !e.live;
    words[22][29:28] = 2'(e.set_use);
    words[22][30]    = e.ctl.stopped;
    words[23]        = e.filter ? 32'(e.carr_word) : '0;
    words[24]        = e.filter ? 32'(e.code_word) : '0;
    words[25]        = e.written ? 32'(e.upd_sample) : '0;
    words[26][15:0]  = e.written ? 16'(e.upd_sample >> 32) : '0;
    words[26][31:16] = e.lock.cn0;
    words[27][7:0]   = e.lock.epoch_index;
    words[27][15:8]  = 8'(e.epochs);
    words[28]        = 32'(e.coherent[2]);
    words[29]        = 32'(e.coherent[3]);
    words[30]        = e.filter ? 32'(e.freq >> 28) : '0;
    words[31]        = e.filter ? 32'(e.code >> 28) : '0;
  endfunction

endpackage

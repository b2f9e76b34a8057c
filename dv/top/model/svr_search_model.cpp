#include "svr_search_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace svr {

namespace {

// RESAMPLER PROTOTYPES
// h_r[0] to h_r[256] of the capture section, the other half by symmetry
const int kTaps[3][257] = {
    {
        0, -4, -5, -5, -5, -6, -6, -6, -7, -7, -7, -8,
        -8, -9, -9, -9, -10, -10, -11, -11, -12, -12, -12, -13,
        -13, -14, -14, -15, -15, -16, -16, -17, -17, -18, -18, -19,
        -19, -20, -20, -21, -21, -22, -22, -23, -23, -24, -24, -25,
        -25, -26, -26, -27, -27, -28, -28, -28, -29, -29, -30, -30,
        -30, -31, -31, -31, -31, -32, -32, -32, -32, -32, -32, -33,
        -33, -33, -33, -33, -33, -33, -32, -32, -32, -32, -32, -31,
        -31, -31, -30, -30, -29, -29, -28, -28, -27, -26, -25, -25,
        -24, -23, -22, -21, -20, -19, -18, -17, -15, -14, -13, -11,
        -10, -8, -7, -5, -3, -2, 0, 2, 4, 6, 8, 10,
        12, 14, 17, 19, 21, 24, 26, 29, 31, 34, 37, 40,
        42, 45, 48, 51, 54, 57, 61, 64, 67, 71, 74, 77,
        81, 84, 88, 92, 95, 99, 103, 107, 111, 114, 118, 122,
        126, 131, 135, 139, 143, 147, 151, 156, 160, 164, 169, 173,
        178, 182, 187, 191, 196, 200, 205, 209, 214, 218, 223, 227,
        232, 237, 241, 246, 250, 255, 259, 264, 269, 273, 278, 282,
        287, 291, 295, 300, 304, 309, 313, 317, 322, 326, 330, 334,
        338, 342, 346, 350, 354, 358, 362, 366, 370, 373, 377, 380,
        384, 387, 391, 394, 397, 400, 403, 406, 409, 412, 415, 418,
        420, 423, 425, 428, 430, 432, 434, 437, 438, 440, 442, 444,
        445, 447, 448, 450, 451, 452, 453, 454, 455, 455, 456, 457,
        457, 457, 458, 458, 458,
    },
    {
        0, -5, -5, -6, -6, -6, -6, -6, -7, -7, -7, -7,
        -7, -7, -8, -8, -8, -8, -8, -8, -8, -8, -8, -8,
        -8, -8, -7, -7, -7, -7, -7, -6, -6, -5, -5, -5,
        -4, -4, -3, -3, -2, -1, -1, 0, 1, 2, 2, 3,
        4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15,
        16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27,
        28, 29, 29, 30, 31, 32, 32, 33, 33, 34, 34, 35,
        35, 35, 35, 35, 35, 35, 35, 34, 34, 33, 33, 32,
        31, 30, 29, 28, 27, 26, 24, 23, 21, 20, 18, 16,
        14, 12, 9, 7, 5, 2, 0, -3, -6, -8, -11, -14,
        -17, -20, -23, -26, -30, -33, -36, -39, -42, -46, -49, -52,
        -56, -59, -62, -65, -68, -71, -74, -77, -80, -83, -85, -88,
        -90, -93, -95, -97, -99, -101, -102, -103, -105, -106, -106, -107,
        -107, -108, -107, -107, -107, -106, -105, -103, -102, -100, -98, -95,
        -92, -89, -86, -82, -79, -74, -70, -65, -60, -54, -49, -42,
        -36, -29, -22, -15, -8, 0, 8, 17, 26, 35, 44, 53,
        63, 73, 83, 94, 105, 115, 126, 138, 149, 161, 173, 184,
        196, 209, 221, 233, 246, 258, 271, 283, 296, 308, 321, 333,
        346, 358, 370, 383, 395, 407, 419, 431, 442, 454, 465, 476,
        487, 497, 507, 517, 527, 537, 546, 555, 563, 571, 579, 587,
        594, 600, 607, 613, 618, 623, 628, 632, 636, 640, 643, 645,
        647, 649, 650, 651, 651,
    },
    {
        0, -2, -2, -1, -1, -1, -1, 0, 0, 1, 1, 2,
        2, 3, 3, 4, 4, 5, 5, 6, 6, 6, 7, 7,
        7, 8, 8, 8, 8, 8, 8, 8, 7, 7, 7, 6,
        6, 5, 4, 4, 3, 2, 1, 0, -1, -2, -3, -4,
        -6, -7, -8, -9, -10, -11, -12, -13, -14, -15, -15, -16,
        -16, -17, -17, -17, -17, -17, -16, -16, -15, -14, -13, -12,
        -11, -10, -8, -6, -5, -3, -1, 1, 3, 5, 8, 10,
        12, 14, 16, 18, 20, 22, 24, 26, 27, 28, 29, 30,
        31, 31, 32, 32, 31, 31, 30, 29, 27, 25, 24, 21,
        19, 16, 13, 10, 7, 3, 0, -4, -8, -12, -16, -19,
        -23, -27, -31, -34, -38, -41, -44, -46, -49, -51, -53, -54,
        -55, -55, -55, -55, -54, -53, -51, -49, -46, -43, -39, -35,
        -30, -26, -20, -15, -9, -3, 4, 10, 17, 23, 30, 37,
        43, 50, 56, 62, 68, 73, 78, 82, 86, 90, 92, 94,
        96, 96, 96, 95, 93, 91, 87, 83, 78, 72, 65, 58,
        50, 41, 31, 21, 11, 0, -12, -24, -36, -48, -61, -73,
        -85, -97, -109, -120, -131, -141, -150, -158, -166, -173, -178, -182,
        -185, -187, -187, -185, -182, -177, -171, -163, -153, -142, -128, -113,
        -96, -78, -57, -35, -12, 13, 40, 68, 97, 127, 159, 191,
        225, 259, 293, 328, 364, 399, 434, 470, 505, 539, 573, 606,
        638, 669, 699, 727, 754, 779, 803, 824, 844, 861, 877, 890,
        901, 909, 915, 919, 920,
    },
};

const uint32_t kRatio[3] = {1074791425u, 2149582850u, 4198404u};
const int kQuarter[17] = {2048, 2038, 2009, 1960, 1892, 1806, 1703, 1583, 1448,
                          1299, 1138, 965,  784,  595,  400,  201,  0};

int tap(int rate, int l) { return l <= 256 ? kTaps[rate][l] : kTaps[rate][512 - l]; }

uint32_t merge(uint32_t old_value, uint32_t value, uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  return (old_value & ~mask) | (value & mask);
}

int clip_rail(int64_t value, int& count_flag) {
  if (value > 32767) {
    count_flag = 1;
    return 32767;
  }
  if (value < -32767) {
    count_flag = 1;
    return -32767;
  }
  return int(value);
}

int log2_exact(int value) {
  switch (value) {
    case 1: return 0;
    case 2: return 1;
    case 4: return 2;
    default: return -1;
  }
}

int64_t positive_mod(int64_t value, int64_t modulus) {
  const int64_t r = value % modulus;
  return r < 0 ? r + modulus : r;
}

struct Twiddles {
  int64_t wr[32768], wi[32768];
  Twiddles() {
    for (int x = 0; x < 32768; x++) {
      const int q = (x >> 13) & 3, c = (x >> 6) & 127, f = x & 63;
      const double pi = 3.14159265358979323846;
      const int64_t cc = int64_t(std::floor(65536.0 * std::cos(2 * pi * c / 512) + 0.5));
      const int64_t sc = int64_t(std::floor(65536.0 * std::sin(2 * pi * c / 512) + 0.5));
      const int64_t cf = int64_t(std::floor(65536.0 * std::cos(2 * pi * f / 32768) + 0.5));
      const int64_t sf = int64_t(std::floor(65536.0 * std::sin(2 * pi * f / 32768) + 0.5));
      const int64_t cos_part = (cc * cf - sc * sf + 32768) >> 16;
      const int64_t sin_part = (sc * cf + cc * sf + 32768) >> 16;
      // C - jS turned by (-j)^q
      switch (q) {
        case 0: wr[x] = cos_part; wi[x] = -sin_part; break;
        case 1: wr[x] = -sin_part; wi[x] = -cos_part; break;
        case 2: wr[x] = -cos_part; wi[x] = sin_part; break;
        default: wr[x] = sin_part; wi[x] = cos_part; break;
      }
    }
  }
};

const Twiddles& twiddles() {
  static const Twiddles table;
  return table;
}

}  // namespace

// TRANSFORM
void twiddle(int x, int64_t& wr, int64_t& wi) {
  wr = twiddles().wr[x & 32767];
  wi = twiddles().wi[x & 32767];
}

uint32_t bitrev(uint32_t value, int bits) {
  uint32_t out = 0;
  for (int b = 0; b < bits; b++) out |= ((value >> b) & 1u) << (bits - 1 - b);
  return out;
}

uint32_t isqrt(uint64_t value) {
  uint64_t root = uint64_t(std::sqrt(double(value)));
  while (root * root > value) root--;
  while ((root + 1) * (root + 1) <= value) root++;
  return uint32_t(root);
}

int fft_exponent(int m, uint32_t mask) { return __builtin_popcount(mask & ((1u << m) - 1)); }

int fft_frame(std::vector<Rail>& x, int m, uint32_t mask, bool inverse) {
  const int size = 1 << m;
  int saturations = 0;
  if (inverse)
    for (Rail& v : x) std::swap(v.re, v.im);
  for (int k = 0; k < m; k++) {
    const int b = m - 1 - k;
    const int half = 1 << b;
    const bool shift = (mask >> k) & 1;
    const bool headless = b % 2 == 0 && b == m - 1;
    const bool second = b % 2 == 0 && !headless;
    for (int block = 0; block < size; block += 2 * half)
      for (int j = 0; j < half; j++) {
        const int pu = block + j, pv = pu + half;
        int64_t ur = x[pu].re, ui = x[pu].im, vr = x[pv].re, vi = x[pv].im;
        if (second && ((pv >> (b + 1)) & 1)) {
          const int64_t t = vr;
          vr = vi;
          vi = -t;
        }
        int64_t sr = ur + vr, si = ui + vi, dr = ur - vr, di = ui - vi;
        if (shift) {
          sr = (sr + 1) >> 1;
          si = (si + 1) >> 1;
          dr = (dr + 1) >> 1;
          di = (di + 1) >> 1;
        }
        int clip_s = 0, clip_d = 0;
        x[pu].re = clip_rail(sr, clip_s);
        x[pu].im = clip_rail(si, clip_s);
        x[pv].re = clip_rail(dr, clip_d);
        x[pv].im = clip_rail(di, clip_d);
        saturations += clip_s + clip_d;
      }
    if (b % 2 == 0 && b >= 2)
      for (int p = 0; p < size; p++) {
        const int s = p & (half - 1);
        const int h2 = (p >> b) & 1;
        const int h1 = headless ? 0 : (p >> (b + 1)) & 1;
        const int e = s * (2 * h2 + h1);
        const int index = b == 14 ? e / 2 : e << (13 - b);
        int64_t wr, wi;
        twiddle(index, wr, wi);
        const int64_t vr = x[p].re, vi = x[p].im;
        int clip = 0;
        x[p].re = clip_rail((vr * wr - vi * wi + 32768) >> 16, clip);
        x[p].im = clip_rail((vr * wi + vi * wr + 32768) >> 16, clip);
        saturations += clip;
      }
  }
  if (inverse)
    for (Rail& v : x) std::swap(v.re, v.im);
  return saturations;
}

int store_rail(int64_t x, int shift, bool& clipped) {
  int64_t value = shift == 0 ? x : (x + (int64_t(1) << (shift - 1))) >> shift;
  if (value > 127) {
    clipped = true;
    value = 127;
  } else if (value < -127) {
    clipped = true;
    value = -127;
  }
  return int(value);
}

// MODEL
SearchModel::SearchModel(int channels, int bands, int fft_log2_max)
    : channels_(channels), bands_(bands), fft_log2_max_(fft_log2_max) {
  reset();
}

void SearchModel::reset() {
  next_sample_ = 0;
  history_base_ = 0;
  for (int b = 0; b < kMaxBands; b++) {
    dfe_[b] = Dfe();
    latency_[b].assign(kDfeLatency, BusSample());
    history_[b].clear();
  }
  writes_.clear();
  regs_ = SearchRegs();
  jobs_.clear();
  next_tag_ = 0;
  records_ = 0;
  refused_legal_ = refused_full_ = reason_ = 0;
}

int SearchModel::fail(const std::string& text) {
  errors++;
  if (errors <= 40) std::printf("SEARCH MODEL: %s\n", text.c_str());
  return 1;
}

int64_t SearchModel::sample_of(int64_t cycle) const {
  const int64_t offset = cycle - origin_;
  return offset >= 0 ? offset / 3 : -((2 - offset) / 3);
}

void SearchModel::write(uint32_t addr, uint32_t data, uint32_t strb, int resp, int64_t lo_cycle,
                        int64_t hi_cycle) {
  Timed write{addr & 0xFFFFF, data, strb, resp, std::max<int64_t>(sample_of(lo_cycle), 0),
              std::max<int64_t>(sample_of(hi_cycle), 0)};
  auto place = writes_.end();
  while (place != writes_.begin() && std::prev(place)->hi > write.hi) --place;
  writes_.insert(place, write);
}

uint32_t SearchModel::legal(const SearchRegs& regs) const {
  const int band = (regs.code >> 12) & 1;
  const int modulation = (regs.code >> 8) & 3;
  const int rate = (regs.code >> 16) & 3;
  const int period = (regs.code >> 20) & 7;
  const int coh = regs.coh & 7;
  const int ncoh = (regs.coh >> 8) & 15;
  const bool half = (regs.coh >> 16) & 1;
  const int q = log2_exact(period), c = log2_exact(coh);
  uint32_t broken = 0;
  if (band >= bands_) broken |= 1u << 0;
  if (rate > 2) broken |= 1u << 1;
  if (q < 0) broken |= 1u << 2;
  if (c < 0 || coh < period) broken |= 1u << 3;
  if (ncoh < 1 || coh * ncoh > 8) broken |= 1u << 4;
  // Rules 5 to 7 need the block size, so they are judged only with a legal coh_ms and rate.
  if (c >= 0 && rate <= 2) {
    const int m = 13 + c + rate;
    if (m > fft_log2_max_) broken |= 1u << 5;
    if ((int64_t(ncoh) << m) * (half ? 2 : 1) > (int64_t(1) << (fft_log2_max_ + 1))) broken |= 1u << 6;
    const int start = int16_t(regs.start & 0xFFFF), stop = int16_t(regs.stop & 0xFFFF);
    if ((regs.step & 0xFFFF) == 0 || start > stop || start < -(1 << (m - 1)) || stop >= (1 << (m - 1)))
      broken |= 1u << 7;
  }
  if (((regs.handoff >> 8) & 1) && int(regs.handoff & 0x3F) >= channels_) broken |= 1u << 8;
  if (modulation == 1 && rate == 0) broken |= 1u << 9;
  return broken;
}

void SearchModel::apply(const Timed& write) {
  const uint32_t addr = write.addr;
  const bool okay = write.resp == 0;
  if (addr >= 0x10000 && addr < 0x20000) {
    if (okay) code_.memory[(addr - 0x10000) >> 2] = merge(code_.memory[(addr - 0x10000) >> 2], write.data, write.strb);
  } else if (addr >= 0x05000 && addr < 0x06000) {
    uint32_t& word = code_.slots[(addr - 0x05000) >> 6][(addr & 0x3F) >> 2];
    if (okay) word = merge(word, write.data, write.strb);
  } else if (addr >= 0x02000 && addr < 0x02000 + 0x100 * uint32_t(bands_)) {
    DfeRegs& regs = dfe_[(addr - 0x02000) >> 8].regs;
    uint32_t* reg = regs.field(addr & 0xFF);
    if (reg && okay) *reg = merge(*reg, write.data, write.strb);
  } else if (addr >= 0x03000 && addr < 0x04000) {
    uint32_t* reg = nullptr;
    switch (addr & 0xFFF) {
      case 0x000: reg = &regs_.code; break;
      case 0x004: reg = &regs_.coh; break;
      case 0x008: reg = &regs_.start; break;
      case 0x00C: reg = &regs_.stop; break;
      case 0x010: reg = &regs_.step; break;
      case 0x014: reg = &regs_.sig; break;
      case 0x018: reg = &regs_.inv; break;
      case 0x01C: reg = &regs_.test; break;
      case 0x020: reg = &regs_.handoff; break;
      case 0x024: reg = &regs_.arms; break;
      case 0x028: reg = &regs_.carr; break;
      case 0x02C: reg = &regs_.rate; break;
      case 0x030: reg = &regs_.aid; break;
      case 0x034: reg = &regs_.margin; break;
      case 0x040: {
        const uint32_t broken = legal(regs_);
        if (broken != 0) {
          if (okay) fail("a submit breaking rules " + std::to_string(broken) + " answered OKAY");
          refused_legal_ = std::min<uint32_t>(refused_legal_ + 1, 0xFFFF);
          reason_ = broken;
        } else if (!okay) {
          refused_full_ = std::min<uint32_t>(refused_full_ + 1, 0xFFFF);
          reason_ = 1u << 15;
        } else {
          SearchJob job;
          job.regs = regs_;
          job.tag = next_tag_ & 0xFF;
          job.lo = write.lo;
          job.hi = write.hi;
          job.code = code_.image(regs_.code & 0x3F);
          jobs_.push_back(job);
          next_tag_++;
        }
        return;
      }
      default: return;
    }
    if (okay) *reg = merge(*reg, write.data, write.strb);
  }
}

void SearchModel::step() {
  const int64_t n = next_sample_;
  while (!writes_.empty() && writes_.front().hi < n) {
    apply(writes_.front());
    writes_.pop_front();
  }
  for (int b = 0; b < bands_; b++) {
    latency_[b].push_back(dfe_[b].step(port_[b].strobes, port_[b].xi, port_[b].xq));
    history_[b].push_back(latency_[b].front());
    latency_[b].pop_front();
  }
  // Samples older than every search still to be checked are dropped.
  int64_t keep = n - 64;
  for (const SearchJob& job : jobs_) keep = std::min(keep, job.lo - 64);
  while (history_base_ < keep && !history_[0].empty()) {
    for (int b = 0; b < bands_; b++) history_[b].pop_front();
    history_base_++;
  }
  next_sample_++;
}

BusSample SearchModel::bus(int band, int64_t n) const {
  if (n < history_base_ || n >= history_base_ + int64_t(history_[band].size())) return BusSample();
  return history_[band][size_t(n - history_base_)];
}

// SEARCH
void SearchModel::run(const SearchJob& job, int64_t t_cap, int64_t ts, SearchResult& r) {
  const SearchRegs& regs = job.regs;
  const int band = bands_ > 1 ? int((regs.code >> 12) & 1) : 0;
  const int modulation = (regs.code >> 8) & 3;
  const bool sinboc = (regs.code >> 13) & 1;
  const bool data = (regs.code >> 14) & 1;
  const int rate = (regs.code >> 16) & 3;
  const int q_log = log2_exact((regs.code >> 20) & 7);
  const int c_log = log2_exact(regs.coh & 7);
  const int ncoh = (regs.coh >> 8) & 15;
  const int passes = ((regs.coh >> 16) & 1) ? 2 : 1;
  const int m = 13 + c_log + rate, n = 13 + q_log + rate;
  const int64_t size = int64_t(1) << m, row = int64_t(1) << n;
  const int k = int(size / row);
  const int e = ncoh <= 1 ? 0 : 32 - __builtin_clz(uint32_t(ncoh - 1));
  const int64_t buffer = int64_t(2) << fft_log2_max_;
  const uint32_t sig_mask = regs.sig & 0x7FFF, inv_mask = regs.inv & 0x7FFF;
  const int store_shift = (regs.sig >> 16) & 15;

  r = SearchResult();
  r.m = m;
  r.n = n;
  r.ncoh = ncoh;
  r.passes = passes;
  r.e = e;
  r.t_cap = t_cap;
  r.ts = ts;

  // Capture
  const int64_t count = std::min<int64_t>(std::max<int64_t>(ncoh * size, size + row), buffer);
  r.count = int(count);
  {
    const uint64_t rho = rate >= 2 ? uint64_t(kRatio[rate]) + (uint64_t(1) << 32) : kRatio[rate];
    const uint64_t rho_clamped = std::max<uint64_t>(rho, uint64_t(1) << 30);
    const uint64_t step = uint64_t(((unsigned __int128)1 << 64) / rho_clamped);
    r.step = step;
    const int64_t n0 = t_cap + 8;
    r.stored_i.assign(size_t(buffer), 0);
    r.stored_q.assign(size_t(buffer), 0);
    for (int64_t out = 0; out < count; out++) {
      const uint64_t u = (uint64_t(1) << 26) + uint64_t(out) * step;
      const int64_t newest = n0 + int64_t(u >> 32);
      const int branch = int((u >> 27) & 31);
      int64_t yi = 0, yq = 0;
      for (int t = 0; t < 16; t++) {
        const BusSample s = bus(band, newest - t);
        if (s.blank) continue;
        const int h = tap(rate, 32 * t + branch);
        yi += int64_t(h) * (2 * s.i + 1);
        yq += int64_t(h) * (2 * s.q + 1);
      }
      auto level = [](int64_t y) {
        const int64_t v = (y + 512) >> 10;
        return int8_t(std::clamp<int64_t>(v, -7, 7));
      };
      r.stored_i[size_t(out)] = level(yi);
      r.stored_q[size_t(out)] = level(yq);
    }
    if (bus(band, n0 - 15).blank && history_base_ > n0 - 15)
      fail("capture at T_cap " + std::to_string(t_cap) + " starts before the samples the model kept");
  }

  // Replica
  const CodeImage& code = *job.code;
  const int length = code.length;
  r.length = length;
  if (length > row) {
    r.abandoned = true;
    return;
  }
  const std::vector<uint8_t>& chips = data ? code.data : code.pilot;
  std::vector<Rail> replica(static_cast<size_t>(row));
  for (int64_t t = 0; t < row; t++) {
    const int64_t u = t * length;
    const int chip = chips[size_t(u / row)] ? -1 : 1;
    const int64_t f = u % row;
    const int s1 = f >= row / 2 ? -1 : 1;
    const int s6 = ((12 * f) / row) % 2 ? -1 : 1;
    int value;
    if (modulation <= 1) value = chip * 4096;
    else if (modulation == 2 || sinboc) value = chip * s1 * 4096;
    else if (data) value = chip * (19 * s1 + 6 * s6) * 256;
    else value = chip * (19 * s1 - 6 * s6) * 256;
    replica[size_t(t)] = {value, 0};
    r.replica_rail.push_back(value);
  }
  const uint32_t replica_mask = (1u << (n / 2 + 2)) - 1;
  r.replica_exponent = fft_exponent(n, replica_mask);
  if (fft_frame(replica, n, replica_mask, false) != 0) r.sat_replica = true;
  std::vector<int> rr(static_cast<size_t>(row)), ri(static_cast<size_t>(row));
  for (int64_t p = 0; p < row; p++) {
    const uint32_t bin = bitrev(uint32_t(p), n);
    rr[bin] = store_rail(replica[size_t(p)].re, 7, r.clipped);
    ri[bin] = -store_rail(replica[size_t(p)].im, 7, r.clipped);
  }
  r.replica_rr = rr;
  r.replica_ri = ri;

  // Signal blocks and the aligned block
  auto play = [&](int64_t first, int pass, std::vector<int>& sr, std::vector<int>& si) {
    std::vector<Rail> frame(static_cast<size_t>(size));
    const uint32_t offset_inc = uint32_t(pass) << (31 - m);
    for (int64_t t = 0; t < size; t++) {
      const int64_t a = positive_mod(first + t, buffer);
      const uint32_t phi = uint32_t(uint64_t(t) * offset_inc);
      const int turn = int(((uint64_t(phi) + (1u << 25)) >> 26) & 63);
      const int quadrant = turn >> 4, i = turn & 15;
      int cosine, sine;
      switch (quadrant) {
        case 0: cosine = kQuarter[i]; sine = kQuarter[16 - i]; break;
        case 1: cosine = -kQuarter[16 - i]; sine = kQuarter[i]; break;
        case 2: cosine = -kQuarter[i]; sine = -kQuarter[16 - i]; break;
        default: cosine = kQuarter[16 - i]; sine = -kQuarter[i]; break;
      }
      const int vi = r.stored_i[size_t(a)], vq = r.stored_q[size_t(a)];
      frame[size_t(t)] = {vi * cosine + vq * sine, vq * cosine - vi * sine};
    }
    if (fft_frame(frame, m, sig_mask, false) != 0) r.sat_signal = true;
    sr.assign(size_t(size), 0);
    si.assign(size_t(size), 0);
    for (int64_t p = 0; p < size; p++) {
      const uint32_t bin = bitrev(uint32_t(p), m);
      sr[bin] = store_rail(frame[size_t(p)].re, store_shift, r.clipped);
      si[bin] = store_rail(frame[size_t(p)].im, store_shift, r.clipped);
    }
  };
  std::vector<std::vector<int>> spec_r(size_t(passes * ncoh)), spec_i(size_t(passes * ncoh));
  for (int pass = 0; pass < passes; pass++)
    for (int b = 0; b < ncoh; b++) play(b * size, pass, spec_r[size_t(pass * ncoh + b)], spec_i[size_t(pass * ncoh + b)]);
  r.spectrum_r = spec_r[0];
  r.spectrum_i = spec_i[0];

  // One row: values by lag, summed over the blocks given
  auto correlate = [&](int64_t d, const std::vector<int>& sr, const std::vector<int>& si, int power_shift,
                       std::vector<uint32_t>& value_by_lag, std::vector<Rail>* raw) {
    std::vector<Rail> frame(static_cast<size_t>(row));
    for (int64_t q = 0; q < row; q++) {
      const int64_t i = positive_mod(k * q + d, size);
      const int64_t s_re = sr[size_t(i)], s_im = si[size_t(i)];
      frame[size_t(q)] = {int32_t(s_re * rr[size_t(q)] - s_im * ri[size_t(q)]),
                          int32_t(s_re * ri[size_t(q)] + s_im * rr[size_t(q)])};
    }
    if (fft_frame(frame, n, inv_mask, true) != 0) r.sat_row = true;
    if (raw) raw->assign(size_t(row), Rail());
    for (int64_t x = 0; x < row; x++) {
      const uint32_t lag = bitrev(uint32_t(x), n);
      const int64_t re = frame[size_t(x)].re, im = frame[size_t(x)].im;
      value_by_lag[lag] += uint32_t((re * re + im * im) >> power_shift);
      if (raw) (*raw)[lag] = frame[size_t(x)];
    }
  };
  auto sweep_row = [&](int64_t d, int pass, std::vector<uint32_t>& values) {
    values.assign(size_t(row), 0);
    for (int b = 0; b < ncoh; b++)
      correlate(d, spec_r[size_t(pass * ncoh + b)], spec_i[size_t(pass * ncoh + b)], 7 + e, values, nullptr);
  };

  // Sweep
  const int start = int16_t(regs.start & 0xFFFF), stop = int16_t(regs.stop & 0xFFFF);
  const int row_step = int(regs.step & 0xFFFF);
  bool any = false;
  std::vector<uint32_t> values;
  for (int d = start; d <= stop; d += row_step)
    for (int pass = 0; pass < passes; pass++) {
      sweep_row(d, pass, values);
      for (int64_t x = 0; x < row; x++) {
        const uint32_t lag = bitrev(uint32_t(x), n);
        if (!any || values[lag] > r.vp) {
          any = true;
          r.vp = values[lag];
          r.tau = int(lag);
          r.dp = d;
          r.pp = pass;
        }
      }
    }

  // Revisit
  r.side = int((row + length) / (2 * int64_t(length)));
  r.zone = 3 * r.side;
  // Rows r = 0 .. 4 sit at dp + pp / 2 + (r - 2) / 2 bins. Even rows rotate the block
  // played with the peak's pass, odd rows the block played with the other pass.
  std::vector<int> aligned_r[2], aligned_i[2];
  play(r.tau, r.pp, aligned_r[0], aligned_i[0]);
  play(r.tau, 1 - r.pp, aligned_r[1], aligned_i[1]);
  std::vector<std::vector<uint32_t>> five(5, std::vector<uint32_t>(size_t(row), 0));
  for (int i = 0; i < 5; i++) {
    const int odd = i & 1;
    const int d = odd ? r.dp + r.pp + (i - 3) / 2 : r.dp + i / 2 - 1;
    correlate(d, aligned_r[odd], aligned_i[odd], 7, five[size_t(i)], nullptr);
    r.a[i] = five[size_t(i)][0];
  }
  r.r_star = 1;
  for (int i = 2; i < 4; i++)
    if (r.a[i] > r.a[r.r_star]) r.r_star = i;
  int centre = 0;
  if (ncoh == 1) {
    r.row = five[size_t(r.r_star)];
  } else {
    sweep_row(r.dp, r.pp, r.row);
    centre = r.tau;
  }
  sweep_row(r.dp, r.pp, r.peak_row);

  // Statistics
  uint64_t sum = 0;
  for (int64_t lag = 0; lag < row; lag++) {
    const int64_t o = positive_mod(lag - centre, row);
    const int64_t mirror = positive_mod(row - o, row);
    sum += r.row[size_t(lag)];
    if (o > r.zone && mirror > r.zone) r.runner = std::max(r.runner, r.row[size_t(lag)]);
  }
  r.pk = r.row[size_t(centre)];
  r.mean = uint32_t(sum / uint64_t(row));
  r.left = r.row[size_t(positive_mod(centre - r.side, row))];
  r.right = r.row[size_t(positive_mod(centre + r.side, row))];
  r.below = r.row[size_t(positive_mod(centre - 1, row))];
  r.above = r.row[size_t(positive_mod(centre + 1, row))];

  // Code phase fraction from the peak and its two neighbours
  const int64_t lowest = std::min(r.below, r.above);
  const int64_t diff = std::abs(int64_t(r.above) - int64_t(r.below));
  const int64_t span = int64_t(r.pk) - lowest;
  int64_t lag_frac = 0;
  if (diff != 0) lag_frac = span <= diff ? 64 : (64 * diff) / span;
  r.lag_frac = int(r.above > r.below ? lag_frac : -lag_frac);

  // Doppler from the two rows one bin apart that bracket the best row
  const int64_t lower = isqrt(r.a[r.r_star - 1]), upper = isqrt(r.a[r.r_star + 1]);
  const int64_t delta = lower + upper == 0 ? 2048 : (upper * 4096) / (lower + upper);
  const int64_t f = 4096 * int64_t(r.dp) + 2048 * r.pp + 2048 * int64_t(r.r_star - 3) + delta;
  r.f = int32_t(f);

  // Verdict
  const uint32_t ratio = regs.test & 0xFF, fraction = (regs.test >> 8) & 0xFF;
  const bool require_clean = (regs.test >> 16) & 1;
  r.ratio_ok = r.pk > 0 && 16 * uint64_t(r.pk) >= uint64_t(ratio) * r.runner;
  r.clean = 256 * uint64_t(std::max(r.left, r.right)) < uint64_t(fraction) * r.pk;
  r.attempted = ((regs.handoff >> 8) & 1) && r.ratio_ok && (r.clean || !require_clean);

  // Handoff words
  const int64_t carr_wide = (f * 33587232 + (int64_t(1) << (19 + c_log))) >> (20 + c_log);
  r.carr = int32_t(uint32_t(carr_wide));
  r.rate = uint32_t(regs.rate + uint32_t((int64_t(r.carr) * int64_t(regs.aid)) >> 32));
  const int64_t elapsed = int64_t(uint32_t(ts + 1 - t_cap)) << 16;
  const __int128 x = (((__int128)elapsed * r.rate) >> 16) +
                     (__int128)(128 * (row - r.tau) - r.lag_frac) * length * (int64_t(1) << (25 - n));
  r.start_chip = int(int64_t(x >> 32) % length);
  r.start_frac = uint32_t(uint64_t(x));
  r.carr_inc = regs.carr + uint32_t(r.carr);
  r.code_inc = r.rate;
}

int SearchModel::lose_oldest() {
  if (jobs_.empty()) return fail("search record counted lost with no search accepted");
  jobs_.pop_front();
  records_++;
  return 0;
}

int SearchModel::check(const uint32_t words[16], int64_t read_at, int gen_after_start, bool& started,
                       SearchJob& job, SearchResult& r) {
  const int before = errors;
  started = false;
  const int tag = (words[0] >> 4) & 0xFF;
  if ((words[0] & 0xF) != 3) return fail("search ring record of type " + std::to_string(words[0] & 0xF));
  if (jobs_.empty()) return fail("search record of tag " + std::to_string(tag) + " with no search accepted");
  job = jobs_.front();
  jobs_.pop_front();
  if (tag != job.tag)
    fail("search record of tag " + std::to_string(tag) + ", expected the oldest search, tag " +
         std::to_string(job.tag));

  // Times the block chose, checked against their windows and then taken
  const int64_t t_cap = job.lo + int64_t(uint32_t(words[15] - uint32_t(job.lo + 12))) + 12;
  const int64_t ts = int64_t(words[10]) | (int64_t(words[11] & 0xFFFF) << 32);
  if (t_cap > read_at)
    fail("T_cap " + std::to_string(t_cap) + " is not between the submit (sample " + std::to_string(job.lo) +
         ") plus 12 and the record read at " + std::to_string(read_at));
  run(job, t_cap, ts, r);
  const bool abandoned = r.abandoned;
  const int64_t capture_end = t_cap + 8 + int64_t((uint64_t(r.count) * r.step) >> 32);
  const int64_t now = ts - int64_t(job.regs.margin & 0xFFFF);
  if (!abandoned && (now < capture_end || now > read_at))
    fail("handoff time Ts " + std::to_string(ts) + " minus the margin is not between the end of the capture " +
         std::to_string(capture_end) + " and the record read at " + std::to_string(read_at));

  // A margin under StartLead makes every start late, because svr_ctx takes the handoff no
  // earlier than its now. The search then retries three times and gives up.
  const bool late = !abandoned && r.attempted && int64_t(job.regs.margin & 0xFFFF) < kStartLead;
  const bool accepted = !abandoned && r.attempted && !late;
  uint32_t expect[16] = {};
  expect[0] = 3u | uint32_t(job.tag) << 4;
  if (abandoned) {
    expect[0] |= 1u << 30;
  } else {
    expect[0] |= uint32_t(accepted ? gen_after_start & 0xFF : 0) << 12;
    expect[0] |= uint32_t(r.ratio_ok) << 20 | uint32_t(r.clean) << 21 | uint32_t(r.attempted) << 22 |
                 uint32_t(accepted) << 23 | uint32_t(late) << 24 | uint32_t(r.sat_signal) << 25 |
                 uint32_t(r.sat_row) << 26 |
                 uint32_t(r.sat_replica) << 27 | uint32_t(r.clipped) << 28;
    expect[2] = (r.vp & 0xFFFFFF) | uint32_t(r.pp) << 24 | uint32_t(r.r_star) << 25 | uint32_t(late ? 3 : 0) << 30;
    expect[3] = uint32_t(r.tau & 0xFFFF) | uint32_t(r.dp & 0xFFFF) << 16;
    expect[4] = r.pk & 0xFFFFFF;
    expect[5] = r.runner & 0xFFFFFF;
    expect[6] = r.mean & 0xFFFFFF;
    expect[7] = (r.left & 0xFFFFFF) | uint32_t(r.side & 0xFF) << 24;
    expect[8] = (r.right & 0xFFFFFF) | uint32_t(r.lag_frac & 0xFF) << 24;
    expect[9] = uint32_t(r.f);
    expect[10] = uint32_t(ts);
    expect[11] = uint32_t(ts >> 32) & 0xFFFF;
    expect[11] |= uint32_t(r.start_chip & 0x3FFF) << 16;
    expect[12] = r.start_frac;
    expect[13] = r.carr_inc;
    expect[14] = r.code_inc;
  }
  expect[1] = uint32_t(records_ & 0xFFFF) << 16;
  expect[15] = uint32_t(t_cap);
  records_++;

  static const char* names[16] = {"header", "lost and sequence", "Vp, pp, r* and retries", "tau and dp",
                                  "Pk", "U", "mean", "left and S", "right and lag fraction", "f", "Ts low",
                                  "Ts high and start chip", "start fraction", "carrier increment",
                                  "code increment", "T_cap"};
  for (int w = 0; w < 16; w++) {
    const uint32_t mask = w == 1 ? 0xFFFF0000u : 0xFFFFFFFFu;
    if (((words[w] ^ expect[w]) & mask) == 0) continue;
    char text[200];
    std::snprintf(text, sizeof text, "search tag %d word %d (%s): seen %08x, expected %08x", job.tag, w, names[w],
                  words[w], expect[w]);
    fail(text);
  }
  started = accepted && ((words[0] >> 23) & 1);
  last_ = r;
  return errors - before;
}

bool SearchModel::dump(const std::string& path) const {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) return false;
  const SearchResult& r = last_;
  auto list = [&](const char* name, auto values, size_t count) {
    std::fprintf(file, "%s", name);
    for (size_t i = 0; i < count; i++) std::fprintf(file, " %lld", (long long)values[i]);
    std::fprintf(file, "\n");
  };
  std::fprintf(file, "params %d %d %d %d %d %d %d %d %d %d %d\n", r.m, r.n, r.ncoh, r.passes, r.e, r.length,
               r.tau, r.dp, r.pp, r.r_star, r.count);
  list("a", r.a, 5);
  list("stored_i", r.stored_i.data(), size_t(r.count));
  list("stored_q", r.stored_q.data(), size_t(r.count));
  list("replica_rail", r.replica_rail.data(), r.replica_rail.size());
  list("replica_rr", r.replica_rr.data(), r.replica_rr.size());
  list("replica_ri", r.replica_ri.data(), r.replica_ri.size());
  list("spectrum_r", r.spectrum_r.data(), r.spectrum_r.size());
  list("spectrum_i", r.spectrum_i.data(), r.spectrum_i.size());
  list("peak_row", r.peak_row.data(), r.peak_row.size());
  std::fprintf(file, "record %u %u %u %u %u %u %d\n", r.vp, r.pk, r.runner, r.mean, r.left, r.right, r.f);
  std::fclose(file);
  return true;
}

}  // namespace svr

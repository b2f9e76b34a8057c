#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "svr_model.h"

namespace svr {

struct SearchRegs {
  uint32_t code = 0x0010'0000;
  uint32_t coh = 0x0000'0101;
  uint32_t start = 0;
  uint32_t stop = 0;
  uint32_t step = 1;
  uint32_t sig = 0x0006'03FF;
  uint32_t inv = 0x0000'7F80;
  uint32_t test = 0x0000'8020;
  uint32_t handoff = 0;
  uint32_t arms = 0;
  uint32_t carr = 0;
  uint32_t rate = 0x0800'0000;
  uint32_t aid = 0x002A'8E4C;
  uint32_t margin = 0x0000'0400;
};

struct SearchJob {
  SearchRegs regs;
  int tag = 0;
  int64_t lo = 0, hi = 0;  // samples of the submit write window
  std::shared_ptr<const CodeImage> code;
};

// Values of one search, kept for the record check and the NumPy dump
struct SearchResult {
  bool abandoned = false;
  int m = 13, n = 13, ncoh = 1, passes = 1, e = 0, length = 0;
  int side = 0, zone = 0;
  uint32_t vp = 0;
  int tau = 0, dp = 0, pp = 0;
  uint32_t a[5] = {};
  int r_star = 0;
  uint32_t pk = 0, runner = 0, mean = 0, left = 0, right = 0;
  uint32_t below = 0, above = 0;  // values one sample either side of the centre
  int lag_frac = 0;               // 2^-7 sample
  int32_t f = 0;
  bool ratio_ok = false, clean = false, attempted = false;
  bool sat_signal = false, sat_row = false, sat_replica = false, clipped = false;
  int32_t carr = 0;
  uint32_t rate = 0;
  int64_t ts = 0;
  int start_chip = 0;
  uint32_t start_frac = 0;
  uint32_t carr_inc = 0, code_inc = 0;
  int64_t t_cap = 0;
  int count = 0;
  uint64_t step = 0;  // input samples per output, 2^-32
  std::vector<int8_t> stored_i, stored_q;  // capture buffer
  std::vector<uint32_t> row;               // statistics row, by lag
  std::vector<uint32_t> peak_row;          // sweep row of the peak, by lag
  std::vector<int> replica_rr, replica_ri;
  std::vector<int> replica_rail;  // real rail of the replica frame input
  std::vector<int> spectrum_r, spectrum_i;  // pass 0, block 0
  int replica_exponent = 0;
};

class SearchModel {
 public:
  SearchModel(int channels, int bands, int fft_log2_max);

  void reset();
  void set_origin(int64_t cycle) { origin_ = cycle; }
  void set_fft_log2_max(int value) { fft_log2_max_ = value; }
  void port(int band, int strobes, int xi, int xq) { port_[band] = {strobes, xi, xq}; }
  void step();
  void write(uint32_t addr, uint32_t data, uint32_t strb, int resp, int64_t lo_cycle, int64_t hi_cycle);

  // Checks a search record read at sample read_at. Fills the start that the handoff should
  // have made, for the tracking model, and returns the number of differences.
  int check(const uint32_t words[16], int64_t read_at, int gen_after_start, bool& started, SearchJob& job,
            SearchResult& result);

  // The oldest search's record was dropped by the record writer. It keeps its sequence number.
  int lose_oldest();

  uint32_t refusals() const { return (refused_full_ << 16) | refused_legal_; }
  uint32_t reason() const { return reason_; }
  int accepted() const { return next_tag_; }
  int64_t now() const { return next_sample_; }
  int front_channel() const { return jobs_.empty() ? -1 : int(jobs_.front().regs.handoff & 0x3F); }
  bool dump(const std::string& path) const;

  int errors = 0;

 private:
  struct PortPeriod {
    int strobes = 0, xi = 0, xq = 0;
  };
  struct Timed {
    uint32_t addr, data, strb;
    int resp;
    int64_t lo, hi;
  };

  int channels_;
  int bands_;
  int fft_log2_max_;
  int64_t origin_ = 0;
  int64_t next_sample_ = 0;
  PortPeriod port_[kMaxBands];
  Dfe dfe_[kMaxBands];
  std::deque<BusSample> latency_[kMaxBands];
  std::deque<BusSample> history_[kMaxBands];
  int64_t history_base_ = 0;  // sample of history_[b][0]
  std::deque<Timed> writes_;
  CodeStore code_;
  SearchRegs regs_;
  std::deque<SearchJob> jobs_;
  int next_tag_ = 0;
  int records_ = 0;
  uint32_t refused_legal_ = 0, refused_full_ = 0, reason_ = 0;
  SearchResult last_;

  int64_t sample_of(int64_t cycle) const;
  void apply(const Timed& write);
  uint32_t legal(const SearchRegs& regs) const;
  int fail(const std::string& text);
  void run(const SearchJob& job, int64_t t_cap, int64_t ts, SearchResult& result);
  BusSample bus(int band, int64_t n) const;
};

// SEARCH ARITHMETIC
struct Rail {
  int32_t re = 0, im = 0;
};
int fft_frame(std::vector<Rail>& x, int m, uint32_t mask, bool inverse);
int fft_exponent(int m, uint32_t mask);
void twiddle(int x, int64_t& wr, int64_t& wi);
int store_rail(int64_t x, int shift, bool& clipped);
uint32_t bitrev(uint32_t value, int bits);
uint32_t isqrt(uint64_t value);

}  // namespace svr

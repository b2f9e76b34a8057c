#include <cmath>
#include <complex>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "svr_loop_model.h"

namespace {

typedef std::complex<double> cplx;

const double SampleRate = 32.736e6;
const double Epoch = 1e-3;
const double FilterScale = 17592186044416.0 / SampleRate;  // 2^44 / fs
const uint64_t EpochClocks = 240;
const int64_t Half = int64_t(1) << 31;

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
    std::printf("PASS %s%s%s\n", name.c_str(), detail.empty() ? "" : " ", detail.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

uint32_t field26(double value) {
  long long v = llround(value);
  v = std::max<long long>(std::min<long long>(v, (1 << 25) - 1), -(1 << 25));
  return uint32_t(v) & 0x3FFFFFF;
}

uint32_t loop_reg(int set, int offset) { return 0x04000 + 0x40 * set + offset; }
uint32_t lock_reg(int set, int offset) { return 0x04800 + 0x40 * set + offset; }

uint32_t word_of_hz(double hz) { return uint32_t(int64_t(llround(hz * 4294967296.0 / SampleRate))); }
double hz_of_word(uint32_t word) { return double(int32_t(word)) * SampleRate / 4294967296.0; }

// Arms in the order VE, E, P, L, VL, DP, N.
svr_loop_dump make_dump(int channel, uint8_t gen, const cplx arms[7], uint32_t carr, uint32_t code) {
  svr_loop_dump d;
  d.channel = channel;
  d.gen = gen;
  for (int a = 0; a < 7; ++a) {
    d.acc[2 * a] = field26(arms[a].real());
    d.acc[2 * a + 1] = field26(arms[a].imag());
  }
  d.carr_inc = carr;
  d.code_inc = code;
  return d;
}

// Drives the model clock by clock and answers every update in the slot
// clock of its channel, three clocks after it is taken.
struct bench {
  svr_loop_model model;
  uint64_t clock = 0;
  bool written = true;
  std::map<uint64_t, std::vector<svr_loop_update>> answers;
  std::vector<svr_loop_service> services;
  std::vector<svr_loop_update> updates;
  std::vector<uint64_t> accepted;
  std::vector<svr_lock_result> locks;
  std::vector<svr_lock_slew> slews;
  std::vector<svr_lock_sync> syncs;
  std::vector<svr_loop_record> records;
  std::vector<std::string> errors;
  std::vector<uint32_t> last_carr, last_code;

  explicit bench(int channels) : model(channels), last_carr(channels), last_code(channels) {}

  void step() {
    ++clock;
    auto due = answers.find(clock);
    if (due != answers.end()) {
      for (const svr_loop_update& u : due->second) {
        model.update_response(clock, u.channel, written, clock / 3 + 1);
        if (written) {
          last_carr[u.channel] = u.carr_inc;
          last_code[u.channel] = u.code_inc;
        }
      }
      answers.erase(due);
    }
    model.tick(clock);
    svr_loop_service s;
    while (model.next_service(s)) services.push_back(s);
    svr_loop_update u;
    while (model.next_update(u)) {
      uint64_t take = u.clock;
      while (take % 3 != uint64_t(u.channel % 3)) ++take;
      accepted.push_back(take);
      answers[take + 3].push_back(u);
      updates.push_back(u);
    }
    svr_lock_result l;
    while (model.next_lock(l)) locks.push_back(l);
    svr_lock_slew w;
    while (model.next_slew(w)) slews.push_back(w);
    svr_lock_sync y;
    while (model.next_sync(y)) syncs.push_back(y);
    svr_loop_record r;
    while (model.next_record(r)) records.push_back(r);
    std::string e;
    while (model.next_error(e)) errors.push_back(e);
  }

  void run_to(uint64_t target) {
    while (clock < target) step();
  }

  void dump(const svr_loop_dump& d) { model.dump(clock + 1, d); }
  void reseed(const svr_loop_reseed& r) { model.reseed(clock + 1, r); }
  void write(uint32_t address, uint32_t data) { model.write_register(clock + 1, address, data); }

  void start(int channel, uint8_t gen, bool hardware, int coef_set, int lock_set, bool stop = false) {
    svr_loop_reseed r;
    r.channel = channel;
    r.gen = gen;
    r.hardware = hardware;
    r.coef_set = coef_set;
    r.lock_set = lock_set;
    r.stop = stop;
    reseed(r);
    run_to(clock + 40);
  }

  const svr_loop_record* record_of(int channel, size_t nth) const {
    size_t seen = 0;
    for (const svr_loop_record& r : records)
      if (r.channel == channel && seen++ == nth) return &r;
    return nullptr;
  }
};

void set_pll(bench& b, int set, double bandwidth) {
  double w0 = bandwidth / 0.7845;
  b.write(loop_reg(set, 0x04), uint32_t(int32_t(llround(2.4 * w0 * FilterScale))));
  b.write(loop_reg(set, 0x08), uint32_t(int32_t(llround(1.1 * w0 * w0 * Epoch * FilterScale))));
  b.write(loop_reg(set, 0x0C), uint32_t(int32_t(llround(w0 * w0 * w0 * Epoch * Epoch * FilterScale))));
  b.run_to(b.clock + 1);
}

void set_fll(bench& b, int set, double bandwidth) {
  double w0 = bandwidth / 0.53;
  b.write(loop_reg(set, 0x10), uint32_t(int32_t(llround(1.414 * w0 * FilterScale))));
  b.write(loop_reg(set, 0x14), uint32_t(int32_t(llround(w0 * w0 * Epoch * FilterScale))));
  b.run_to(b.clock + 1);
}

// ARITHMETIC PROPERTIES

void test_arithmetic() {
  std::mt19937_64 random(11);
  std::uniform_int_distribution<int> value(-(1 << 17), (1 << 17) - 1);
  int worst = 0;
  int four_worst = 0;
  for (int k = 0; k < 20000; ++k) {
    int x = value(random), y = value(random);
    if (std::abs(x) + std::abs(y) < 64) continue;
    double cycles = std::atan2(double(y), double(x)) / (2 * M_PI);
    double two = cycles;
    if (x < 0) two = std::atan2(double(-y), double(-x)) / (2 * M_PI);
    int expect_two = int(llround(two * 65536));
    int expect_four = int(llround(cycles * 65536));
    int got_two = svr_loop_model::svr_atan2q(x, y, false);
    int got_four = svr_loop_model::svr_atan2q(x, y, true);
    worst = std::max(worst, std::abs(got_two - expect_two));
    int diff = (got_four - expect_four) & 0xFFFF;
    if (diff > 0x8000) diff = 0x10000 - diff;
    four_worst = std::max(four_worst, diff);
  }
  check(worst <= 3, "cordic two-quadrant within 3 LSB of atan(Q/I)", std::to_string(worst));
  check(four_worst <= 3, "cordic four-quadrant within 3 LSB of atan2", std::to_string(four_worst));
  check(svr_loop_model::svr_atan2q(0, 0, true) == 0, "cordic of zero is zero");

  int worst_lg = 0;
  for (int64_t x = 1; x < (int64_t(1) << 40); x = x * 3 / 2 + 1) {
    int exact = int(std::floor(std::log2(double(x)) * 1024));
    worst_lg = std::max(worst_lg, std::abs(svr_loop_model::svr_lg(x) - exact));
  }
  check(worst_lg <= 23, "lg within one mantissa step of log2", std::to_string(worst_lg));

  check(svr_loop_model::svr_dll_error(1000, 4096) == 1000, "divider scales by 2^12");
  check(svr_loop_model::svr_dll_error(-5, 3) == -6826, "divider truncates toward zero");
  check(svr_loop_model::svr_dll_error(int64_t(1) << 40, 1) == 32767, "divider saturates");
  check(svr_loop_model::svr_dll_error(77, 0) == 0, "divider returns zero on zero denominator");
}

// NCO WORDS STAY AT THE SEED WITHOUT DISCRIMINATOR INPUT

void test_zero_input() {
  bench b(3);
  set_pll(b, 0, 15);
  set_fll(b, 0, 5);
  b.write(loop_reg(0, 0x18), 400000);
  b.write(loop_reg(0, 0x1C), 3000);
  b.write(loop_reg(0, 0x20), 174000);
  b.start(1, 4, true, 0, 0);
  uint32_t carr = 0x00A3D70A, code = 0x0800A3D7;
  bool ok = true;
  int count = 0;
  for (int k = 0; k < 60; ++k) {
    cplx arms[7];
    if (k >= 30) {
      arms[2] = cplx(400000, 0);
      arms[1] = arms[3] = cplx(200000, 0);
      arms[0] = arms[4] = cplx(50000, 0);
    }
    b.run_to(b.clock + EpochClocks);
    b.dump(make_dump(1, 4, arms, carr, code));
  }
  b.run_to(b.clock + EpochClocks);
  for (const svr_loop_update& u : b.updates) {
    ++count;
    if (u.carr_inc != carr || u.code_inc != code || u.gen != 4) ok = false;
  }
  check(ok && count == 60, "zero discriminators keep the NCO words at the seed", std::to_string(count));
  check(b.errors.empty(), "zero input run has no model errors");
}

// PHASE AND FREQUENCY PULL-IN ON A SYNTHETIC CARRIER

double run_carrier(bool use_pll, bool use_fll, double offset, int epochs, double& phase_error) {
  bench b(3);
  if (use_pll) set_pll(b, 0, 10);
  if (use_fll) set_fll(b, 0, 4);
  b.start(0, 1, true, 0, 0);
  const double truth = 1250.0;
  uint32_t carr = word_of_hz(truth - offset);
  uint32_t code = 0x08000000;
  b.last_carr[0] = carr;
  b.last_code[0] = code;
  double phase = 0.1;
  double amplitude = 300000;
  for (int k = 0; k < epochs; ++k) {
    carr = b.last_carr[0];
    double error_hz = truth - hz_of_word(carr);
    double x = M_PI * error_hz * Epoch;
    double gain = std::fabs(x) < 1e-9 ? 1.0 : std::sin(x) / x;
    double mean = phase + error_hz * Epoch / 2;
    cplx prompt = std::polar(amplitude * gain, 2 * M_PI * mean);
    cplx arms[7] = {prompt * 0.2, prompt * 0.5, prompt, prompt * 0.5, prompt * 0.2, prompt, cplx(0, 0)};
    phase += error_hz * Epoch;
    phase -= std::floor(phase + 0.5);
    b.run_to(b.clock + EpochClocks);
    b.dump(make_dump(0, 1, arms, carr, code));
  }
  b.run_to(b.clock + EpochClocks);
  phase_error = phase - std::floor(phase + 0.5);
  if (use_fll && !use_pll) phase_error = 0;
  return truth - hz_of_word(b.last_carr[0]);
}

void test_carrier_loops() {
  double phase_error = 0;
  double residual = run_carrier(true, false, 4.0, 3000, phase_error);
  check(std::fabs(residual) < 0.02 && std::fabs(phase_error) < 0.003,
        "3rd-order PLL converges on a constant phase ramp",
        std::to_string(residual) + " Hz, " + std::to_string(phase_error) + " cycle");
  residual = run_carrier(false, true, 60.0, 1500, phase_error);
  check(std::fabs(residual) < 0.5, "2nd-order FLL pulls in a 60 Hz offset", std::to_string(residual) + " Hz");
  residual = run_carrier(true, true, 40.0, 3000, phase_error);
  check(std::fabs(residual) < 0.02 && std::fabs(phase_error) < 0.003, "FLL-assisted PLL pulls in a 40 Hz offset",
        std::to_string(residual) + " Hz, " + std::to_string(phase_error) + " cycle");
}

// CODE DISCRIMINATOR SIGNS

void test_code_loop() {
  for (int emlp = 0; emlp < 2; ++emlp) {
    bench b(3);
    b.write(loop_reg(0, 0x00), uint32_t(emlp));
    b.write(loop_reg(0, 0x18), 1 << 20);
    b.start(2, 1, true, 0, 0);
    uint32_t code = 0x08000000;
    cplx early_heavy[7] = {cplx(0, 0), cplx(700000, 0), cplx(900000, 0), cplx(500000, 0), cplx(0, 0), cplx(0, 0), cplx(0, 0)};
    cplx late_heavy[7] = {cplx(0, 0), cplx(500000, 0), cplx(900000, 0), cplx(700000, 0), cplx(0, 0), cplx(0, 0), cplx(0, 0)};
    b.run_to(b.clock + EpochClocks);
    b.dump(make_dump(2, 1, early_heavy, 0, code));
    b.run_to(b.clock + EpochClocks);
    b.dump(make_dump(2, 1, late_heavy, 0, code));
    b.run_to(b.clock + EpochClocks);
    bool ok = b.updates.size() == 2 && int32_t(b.updates[0].code_inc - code) > 0 &&
              int32_t(b.updates[1].code_inc - code) < 0;
    const svr_loop_record* r = b.record_of(2, 0);
    int e_d = r ? int(int16_t(r->word[22] & 0xFFFF)) : 0;
    check(ok && e_d > 0, std::string(emlp ? "EMLP" : "dot-product") + " DLL advances the code when early is stronger",
          std::to_string(e_d));
  }
}

// SERVICE SCHEDULE AND LATENCY

void test_latency() {
  bench b(48);
  for (int c = 0; c < 48; ++c) {
    svr_loop_reseed r;
    r.channel = c;
    r.gen = 1;
    r.hardware = true;
    while (!b.model.reseed_ready()) b.run_to(b.clock + 1);
    b.reseed(r);
    b.run_to(b.clock + 1);
  }
  b.run_to(b.clock + 600);

  // Lone dump
  cplx arms[7] = {cplx(0, 0), cplx(1000, 0), cplx(2000, 10), cplx(1000, 0), cplx(0, 0), cplx(0, 0), cplx(0, 0)};
  uint64_t announce = b.clock + 1;
  b.dump(make_dump(7, 1, arms, 0x100000, 0x8000000));
  size_t first_update = b.updates.size();
  b.run_to(b.clock + 200);
  bool lone_ok = b.updates.size() == first_update + 1;
  uint64_t lone_take = lone_ok ? b.accepted[first_update] : 0;
  lone_ok = lone_ok && b.services.back().issue == announce + 3 && b.updates.back().clock == announce + 3 + svr_loop_update_offer;
  check(lone_ok && lone_take - announce <= 64, "lone dump update taken within 64 clocks",
        std::to_string(lone_take - announce) + " clocks");

  // 48 dumps in one sample period, engine e dumping its slot s in clock s
  auto burst = [&](int reseeds) {
    size_t before = b.updates.size();
    for (int k = 0; k < reseeds; ++k) {
      svr_loop_reseed r;
      r.channel = 40 + k;
      r.gen = 1;
      r.hardware = true;
      b.reseed(r);
      b.run_to(b.clock + 1);
    }
    uint64_t first = b.clock + 1;
    for (int slot = 0; slot < 3; ++slot) {
      for (int engine = 0; engine < 16; ++engine) b.dump(make_dump(3 * engine + slot, 1, arms, 0x100000, 0x8000000));
      b.run_to(b.clock + 1);
    }
    b.run_to(b.clock + 900);
    uint64_t worst = 0;
    for (size_t k = before; k < b.updates.size(); ++k) worst = std::max(worst, b.accepted[k] - first);
    return std::make_pair(b.updates.size() - before, worst);
  };
  auto plain = burst(0);
  check(plain.first == 48 && plain.second <= 512, "48-dump burst, every update taken within 512 clocks",
        std::to_string(plain.second) + " clocks");
  bool spaced = true;
  for (size_t k = 1; k < b.services.size(); ++k)
    if (b.services[k].issue < b.services[k - 1].issue + 8) spaced = false;
  check(spaced, "entries issued at least 8 clocks apart");
  auto mixed = burst(8);
  check(mixed.first == 48 && mixed.second <= 512, "48 dumps behind 8 reseeds, every update taken within 512 clocks",
        std::to_string(mixed.second) + " clocks");

  bool lock_timing = true;
  std::map<std::pair<int, uint64_t>, uint64_t> issue_of;
  for (const svr_loop_service& s : b.services) issue_of[{s.channel, s.issue + 19}] = s.issue;
  for (const svr_lock_result& l : b.locks)
    if (!issue_of.count({l.channel, l.clock})) lock_timing = false;
  check(lock_timing && b.locks.size() == b.services.size(), "every entry gets its lock result 16 clocks after lock_o");
  bool record_timing = true;
  for (const svr_loop_record& r : b.records)
    if (r.clock != r.issue + svr_loop_record_ready) record_timing = false;
  check(record_timing && b.records.size() == 97, "every dump gives one record, readable at issue + " + std::to_string(svr_loop_record_ready),
        std::to_string(b.records.size()));
  check(b.errors.empty(), "latency run has no model errors", b.errors.empty() ? "" : b.errors.front());
}

// QUEUE ORDER

void test_queue_order() {
  bench b(12);
  cplx arms[7] = {cplx(0, 0), cplx(1000, 300), cplx(2000, 700), cplx(900, 300), cplx(0, 0), cplx(0, 0), cplx(0, 0)};
  b.start(3, 1, true, 0, 0);
  b.start(4, 1, true, 0, 0);
  b.run_to(b.clock + 100);

  auto service_of = [&](int channel, bool reseed, uint8_t gen) -> const svr_loop_service* {
    for (const svr_loop_service& s : b.services)
      if (s.channel == channel && s.reseed == reseed && s.gen == gen) return &s;
    return nullptr;
  };

  // Dump of another channel overtakes a waiting reseed
  uint64_t t = b.clock + 1;
  svr_loop_reseed other;
  other.channel = 4;
  other.gen = 2;
  other.hardware = true;
  b.reseed(other);
  b.run_to(b.clock + 1);
  b.dump(make_dump(3, 1, arms, 0x1000, 0x2000));
  b.run_to(b.clock + EpochClocks);
  const svr_loop_service* dump = service_of(3, false, 1);
  const svr_loop_service* seed = service_of(4, true, 2);
  bool ok = dump && seed && dump->issue == t + 4 && seed->issue == t + 12;
  check(ok, "dump goes ahead of another channel's waiting reseed",
        dump && seed ? std::to_string(dump->issue - t) + " and " + std::to_string(seed->issue - t) : "missing");

  // A reseed issued before the dump is old enough to go
  t = b.clock + 1;
  other.gen = 3;
  b.reseed(other);
  b.run_to(b.clock + 3);
  b.dump(make_dump(3, 1, arms, 0x1000, 0x2000));
  b.run_to(b.clock + EpochClocks);
  seed = service_of(4, true, 3);
  dump = nullptr;
  for (const svr_loop_service& s : b.services)
    if (s.channel == 3 && !s.reseed && s.arrival == t + 3) dump = &s;
  ok = dump && seed && seed->issue == t + 3 && dump->issue == t + 11;
  check(ok, "reseed issued before the dump is waiting keeps its place",
        dump && seed ? std::to_string(seed->issue - t) + " and " + std::to_string(dump->issue - t) : "missing");

  // Dump behind its own channel's reseed
  t = b.clock + 1;
  svr_loop_reseed own;
  own.channel = 3;
  own.gen = 2;
  own.hardware = true;
  b.reseed(own);
  b.run_to(b.clock + 1);
  b.dump(make_dump(3, 2, arms, 0x1000, 0x2000));
  b.run_to(b.clock + EpochClocks);
  seed = service_of(3, true, 2);
  dump = service_of(3, false, 2);
  const svr_loop_record* record = nullptr;
  for (const svr_loop_record& r : b.records)
    if (dump && r.channel == 3 && r.issue == dump->issue) record = &r;
  ok = dump && seed && seed->issue == t + 4 && dump->issue == t + 12 && record && !(record->word[0] >> 20 & 1) &&
       (record->word[1] >> 16) == 1;
  check(ok, "dump waits for its own channel's earlier reseed and is live",
        dump && seed ? std::to_string(seed->issue - t) + " and " + std::to_string(dump->issue - t) : "missing");

  // A reseed of the dump's clock counts as later
  t = b.clock + 1;
  own.gen = 3;
  b.reseed(own);
  b.dump(make_dump(3, 2, arms, 0x1000, 0x2000));
  b.run_to(b.clock + EpochClocks);
  seed = service_of(3, true, 3);
  dump = nullptr;
  for (const svr_loop_service& s : b.services)
    if (s.channel == 3 && !s.reseed && s.arrival == t) dump = &s;
  record = nullptr;
  for (const svr_loop_record& r : b.records)
    if (dump && r.channel == 3 && r.issue == dump->issue) record = &r;
  ok = dump && seed && dump->issue == t + 3 && seed->issue == t + 11 && record && (record->word[0] >> 20 & 1);
  check(ok, "reseed of the dump's own clock goes after it and leaves it stale",
        dump && seed ? std::to_string(dump->issue - t) + " and " + std::to_string(seed->issue - t) : "missing");

  // Reseeds wait out a stream of dumps
  t = b.clock + 1;
  own.gen = 4;
  other.gen = 4;
  b.reseed(other);
  b.run_to(b.clock + 1);
  for (int k = 0; k < 4; ++k) {
    b.dump(make_dump(6 + k, 0, arms, 0x1000, 0x2000));
    b.run_to(b.clock + 6);
  }
  b.run_to(b.clock + EpochClocks);
  seed = service_of(4, true, 4);
  uint64_t last_dump = 0;
  for (const svr_loop_service& s : b.services)
    if (!s.reseed && s.channel >= 6 && s.channel < 10) last_dump = std::max(last_dump, s.issue);
  ok = seed && last_dump && seed->issue == last_dump + 8;
  check(ok, "reseed waits until no dump is waiting", seed ? std::to_string(seed->issue - t) : "missing");
  check(b.errors.empty(), "queue order run has no model errors", b.errors.empty() ? "" : b.errors.front());
}

// SECONDARY SLOT HOLD

void test_secondary_hold() {
  bench b(6);
  b.write(0x04840, 0x20);
  b.write(0x0485C, 5);
  b.run_to(b.clock + 10);

  uint64_t t = b.clock + 1;
  b.start(2, 1, true, 0, 1);
  b.run_to(b.clock + 40);
  const svr_loop_service& seed = b.services.back();
  uint64_t shown = seed.issue + 3 + 6;
  bool ok = seed.reseed && b.model.secondary_held(5, t, shown - 1) == 0 &&
            b.model.secondary_held(5, shown, b.clock - 20) == 1 && b.model.secondary_held(4, t, b.clock - 20) == 0;
  check(ok, "reseed into a secondary-mode set holds its slot from accept + 6");

  b.start(2, 2, true, 0, 0);
  b.run_to(b.clock + 40);
  uint64_t released = b.services.back().issue + 3 + 6;
  ok = b.model.secondary_held(5, shown, released - 1) == 1 && b.model.secondary_held(5, released, b.clock - 20) == 0;
  check(ok, "next reseed releases the slot");

  b.start(3, 1, true, 0, 1, true);
  b.run_to(b.clock + 40);
  check(b.model.secondary_held(5, released, b.clock - 20) == 0, "stopped channel holds no slot");
}

// GENERATIONS, MODES AND COUNTS

void test_generations() {
  bench b(12);
  cplx arms[7] = {cplx(0, 0), cplx(1000, 300), cplx(2000, 700), cplx(900, 300), cplx(0, 0), cplx(0, 0), cplx(0, 0)};

  b.start(3, 1, true, 0, 0);
  b.run_to(b.clock + 40);
  for (int k = 0; k < 3; ++k) {
    b.dump(make_dump(3, 1, arms, 0x1000, 0x2000));
    b.run_to(b.clock + EpochClocks);
  }
  bool counts = true;
  for (int k = 0; k < 3; ++k) {
    const svr_loop_record* r = b.record_of(3, k);
    if (!r || (r->word[1] >> 16) != uint32_t(k + 1) || (r->word[0] & (1u << 29)) == 0) counts = false;
  }
  check(counts, "live dumps count from 1 after a reseed");

  // Dump in flight when a reseed is issued
  size_t updates = b.updates.size();
  b.dump(make_dump(3, 1, arms, 0x1000, 0x2000));
  b.run_to(b.clock + 5);
  svr_loop_reseed newer;
  newer.channel = 3;
  newer.gen = 2;
  newer.hardware = true;
  b.reseed(newer);
  b.run_to(b.clock + EpochClocks);
  const svr_loop_record* flying = b.record_of(3, 3);
  bool ok = flying && b.updates.size() == updates + 1 && !(flying->word[22] >> 27 & 1) &&
            !(flying->word[0] >> 20 & 1) && (flying->word[1] >> 16) == 4;
  check(ok, "dump in flight when a reseed is issued stays live and sends its update");

  // Old-generation dump issued while the next reseed waits
  b.dump(make_dump(3, 2, arms, 0x1000, 0x2000));
  b.run_to(b.clock + 1);
  newer.gen = 3;
  b.reseed(newer);
  b.run_to(b.clock + EpochClocks);
  const svr_loop_record* stale = b.record_of(3, 4);
  ok = stale && b.updates.size() == updates + 1 && (stale->word[22] >> 27 & 1) && (stale->word[0] >> 20 & 1) &&
       (stale->word[1] >> 16) == 0 && stale->word[23] != 0;
  check(ok, "dump issued while its channel's reseed waits is stale, and the cancelled write-back left the count at 0");

  // New-generation dump queued ahead of its own reseed
  b.dump(make_dump(3, 4, arms, 0x1000, 0x2000));
  newer.gen = 4;
  b.reseed(newer);
  b.run_to(b.clock + EpochClocks);
  const svr_loop_record* ahead = b.record_of(3, 5);
  const svr_lock_result* quiet = nullptr;
  for (const svr_lock_result& l : b.locks)
    if (l.channel == 3 && !l.entry.reseed && l.entry.gen == 4) quiet = &l;
  ok = ahead && b.updates.size() == updates + 1 && (ahead->word[22] >> 27 & 1) && quiet && !quiet->live &&
       !quiet->entry.live && quiet->block_end && quiet->cn0 == 0;
  check(ok, "dump that overtook its reseed is stale and quiet in the lock");

  b.dump(make_dump(3, 4, arms, 0x1000, 0x2000));
  b.run_to(b.clock + EpochClocks);
  const svr_loop_record* after = b.record_of(3, 6);
  check(after && b.updates.size() == updates + 2 && (after->word[1] >> 16) == 1,
        "first live dump after the reseed counts 1 and updates");
  updates++;

  // Software loop mode
  b.start(4, 1, false, 0, 0);
  b.dump(make_dump(4, 1, arms, 0x1000, 0x2000));
  b.run_to(b.clock + EpochClocks);
  const svr_loop_record* soft = b.record_of(4, 0);
  ok = soft && b.updates.size() == updates + 1 && (soft->word[0] >> 23 & 1) && (soft->word[0] >> 20 & 1) &&
       !(soft->word[0] >> 29 & 1) && soft->word[23] == 0 && soft->word[24] == 0 && (soft->word[21] & 0xFFFF) != 0;
  check(ok, "software-loop dump gets discriminators and a record but no update");

  // Stopped channel
  b.start(5, 1, true, 0, 0, true);
  b.dump(make_dump(5, 1, arms, 0x1000, 0x2000));
  b.run_to(b.clock + EpochClocks);
  const svr_loop_record* stopped = b.record_of(5, 0);
  ok = stopped && b.updates.size() == updates + 1 && (stopped->word[22] >> 30 & 1) && stopped->word[23] == 0;
  check(ok, "stopped channel runs no filters");

  // Refused update
  b.written = false;
  b.dump(make_dump(3, 4, arms, 0x1000, 0x2000));
  b.run_to(b.clock + EpochClocks);
  const svr_loop_record* refused = b.record_of(3, 7);
  ok = refused && (refused->word[0] >> 20 & 1) && (refused->word[0] >> 29 & 1) && refused->word[25] == 0;
  check(ok, "update answered with written = 0 is flagged in the record");
  check(b.errors.empty(), "generation run has no model errors", b.errors.empty() ? "" : b.errors.front());
}

// BUMP-JUMPING

void test_bump_jump() {
  bench b(3);
  b.write(lock_reg(0, 0x00), 1);
  b.start(0, 1, true, 0, 0);
  b.start(1, 1, true, 0, 0);
  cplx toward_ve[7] = {cplx(150000, 0), cplx(120000, 0), cplx(100000, 0), cplx(60000, 0), cplx(50000, 0), cplx(0, 0), cplx(0, 0)};
  cplx toward_vl[7] = {cplx(50000, 0), cplx(60000, 0), cplx(100000, 0), cplx(120000, 0), cplx(140000, 0), cplx(0, 0), cplx(0, 0)};
  for (int k = 0; k < 20; ++k) {
    b.dump(make_dump(0, 1, toward_ve, 0, 0));
    b.run_to(b.clock + 30);
    b.dump(make_dump(1, 1, toward_vl, 0, 0));
    b.run_to(b.clock + EpochClocks);
  }
  std::vector<int> jumps_ve, jumps_vl;
  int n0 = 0, n1 = 0;
  for (const svr_lock_result& l : b.locks) {
    if (l.entry.reseed) continue;
    if (l.channel == 0) {
      ++n0;
      if (l.jumped) jumps_ve.push_back(n0);
    } else {
      ++n1;
      if (l.jumped) jumps_vl.push_back(n1);
    }
  }
  bool slews_ok = b.slews.size() == 4;
  for (const svr_lock_slew& s : b.slews)
    if ((s.channel == 0 && s.slew != Half) || (s.channel == 1 && s.slew != -Half) || s.gen != 1) slews_ok = false;
  check(jumps_ve == std::vector<int>({8, 18}), "bump-jump toward VE on the 8th live dump, again after the hold-off");
  check(jumps_vl == std::vector<int>({8, 18}), "bump-jump toward VL on the 8th live dump");
  check(slews_ok, "jump slews are plus and minus half a chip with the dump's generation");
  const svr_loop_record* r = b.record_of(0, 7);
  check(r && (r->word[22] >> 26 & 1), "record shows the jump");
}

// C/N0

void test_cn0() {
  for (double target : {45.0, 35.0}) {
    bench b(3);
    b.start(2, 1, false, 0, 0);
    std::mt19937_64 random(static_cast<uint64_t>(target));
    std::normal_distribution<double> noise(0.0, 3000.0);
    double amplitude = std::sqrt(std::pow(10.0, target / 10) * Epoch * 2 * 3000.0 * 3000.0);
    for (int k = 0; k < 3000; ++k) {
      cplx arms[7];
      arms[2] = cplx(amplitude + noise(random), noise(random));
      arms[6] = cplx(noise(random), noise(random));
      b.dump(make_dump(2, 1, arms, 0, 0));
      b.run_to(b.clock + 60);
    }
    double sum = 0;
    int count = 0, seen = 0;
    for (const svr_lock_result& l : b.locks) {
      if (l.entry.reseed) continue;
      if (++seen > 1000) {
        sum += l.cn0 / 256.0;
        ++count;
      }
    }
    double mean = count ? sum / count : 0;
    check(std::fabs(mean - target) < 1.0, "C/N0 at " + std::to_string(int(target)) + " dB-Hz within 1 dB",
          std::to_string(mean));
  }
}

// BIT SYNC AND EXTENDED BLOCKS

void test_bit_sync() {
  bench b(9);
  b.write(lock_reg(1, 0x00), 0x10);
  b.write(lock_reg(1, 0x10), 0x1408);
  b.write(loop_reg(1, 0x00), 0x20);
  b.start(6, 1, true, 1, 1);
  std::mt19937_64 random(5);
  const double amplitude = 40000;
  const int boundary = 7;
  int bit = 1;
  std::vector<int> bits;
  for (int k = 0; k < 700; ++k) {
    if (k % 20 == boundary) bit = (random() & 1) ? 1 : -1;
    bits.push_back(bit);
    cplx arms[7] = {cplx(0, 0), cplx(amplitude * bit / 2, 0), cplx(amplitude * bit, 300), cplx(amplitude * bit / 2, 0), cplx(0, 0), cplx(0, 0), cplx(0, 0)};
    b.dump(make_dump(6, 1, arms, 0x1000, 0x2000));
    b.run_to(b.clock + 60);
  }
  b.run_to(b.clock + 200);
  int sync_at = -1, k = 0;
  bool index_ok = true, block_ok = true, sum_ok = true, set_ok = true, block_update_ok = true;
  for (const svr_lock_result& l : b.locks) {
    if (l.entry.reseed) continue;
    if (l.bit_sync && sync_at < 0) sync_at = k;
    if (sync_at >= 0) {
      int expect = ((k - boundary) % 20 + 20) % 20;
      if (l.epoch_index != expect) index_ok = false;
      if (l.block_end != (expect == 19)) block_ok = false;
    }
    ++k;
  }
  for (size_t n = 0; n < 700 && sync_at >= 0; ++n) {
    const svr_loop_record* r = b.record_of(6, n);
    if (!r) {
      sum_ok = false;
      break;
    }
    int index = r->word[27] & 0xFF;
    int epochs = (r->word[27] >> 8) & 0xFF;
    if (int(n) >= sync_at && (r->word[22] >> 28 & 3) != 2) set_ok = false;
    if (int(n) >= sync_at && (epochs != index + 1 || !(r->word[22] >> 23 & 1))) sum_ok = false;
    if (int(n) >= sync_at && index == 19 && int32_t(r->word[28]) != int32_t(20 * amplitude * bits[n])) sum_ok = false;
    if (int(n) >= sync_at && index != 19 && r->word[23] != 0) sum_ok = false;
    int sent = 0;
    for (const svr_loop_update& u : b.updates) {
      if (u.channel != 6 || u.issue != r->issue) continue;
      ++sent;
      if (int(n) >= sync_at && index != 19 && (u.carr_inc != r->word[19] || u.code_inc != r->word[20]))
        block_update_ok = false;
    }
    if (sent != 1 || (r->word[0] >> 20 & 1)) block_update_ok = false;
  }
  check(sync_at >= 0 && (sync_at - boundary) % 20 == 0, "bit sync declared on a bit edge", std::to_string(sync_at));
  check(b.syncs.size() == 1 && b.syncs[0].primary == 1 && b.syncs[0].bit_sync && !b.syncs[0].sec_sync,
        "one sync message with the next epoch index");
  check(index_ok, "epoch index follows the bit after sync");
  check(block_ok, "blocks of 20 epochs end on the last epoch of the bit");
  check(sum_ok && set_ok, "coherent sums span the block and the filters run once per block on the sync set");
  check(block_update_ok, "one update per live dump, with the dump's own words inside a block");
}

// SECONDARY SYNC

void test_secondary_sync() {
  bench b(12);
  std::mt19937_64 random(9);
  const int length = 25;
  uint8_t chips[length];
  for (int k = 0; k < length; ++k) chips[k] = random() & 1;
  b.model.set_secondary_code(5, 0, length, chips);
  b.write(lock_reg(2, 0x00), 0x20);
  b.write(lock_reg(2, 0x10), 0x0408);
  b.write(lock_reg(2, 0x1C), 0x00140005);
  b.write(loop_reg(3, 0x00), 0x32);
  b.run_to(b.clock + 40);
  b.start(9, 1, true, 3, 2);
  b.start(10, 1, true, 3, 2);
  const int offset = 11;
  const double amplitude = 30000;
  for (int k = 0; k < 120; ++k) {
    for (int c = 9; c <= 10; ++c) {
      int chip = chips[(offset + k) % length] ^ (c == 10 ? 1 : 0);
      double sign = chip ? -1.0 : 1.0;
      cplx arms[7] = {cplx(0, 0), cplx(amplitude * sign / 2, 0), cplx(amplitude * sign, 100 * sign), cplx(amplitude * sign / 2, 0), cplx(0, 0), cplx(0, 0), cplx(0, 0)};
      b.dump(make_dump(c, 1, arms, 0x1000, 0x2000));
      b.run_to(b.clock + 40);
    }
    b.run_to(b.clock + 40);
  }
  b.run_to(b.clock + 200);
  for (int c = 9; c <= 10; ++c) {
    int k = 0, sync_at = -1;
    bool chip_ok = true, index_ok = true;
    for (const svr_lock_result& l : b.locks) {
      if (l.entry.reseed || l.channel != c) continue;
      if (l.sec_sync && sync_at < 0) sync_at = k;
      if (sync_at >= 0) {
        int sign = int((l.entry.acc[4] >> 25) & 1);
        if (int(l.sec_chip) != sign) chip_ok = false;
        if (l.epoch_index != (offset + k) % length) index_ok = false;
      }
      ++k;
    }
    std::string which = c == 10 ? " with inverted polarity" : "";
    check(sync_at == length, "secondary sync on the 26th live dump" + which, std::to_string(sync_at));
    check(chip_ok && index_ok, "secondary chip and epoch index match the code" + which);
    bool sums_positive = true, four_ok = true;
    for (size_t n = 0; n < 120; ++n) {
      const svr_loop_record* r = b.record_of(c, n);
      if (!r) {
        sums_positive = false;
        break;
      }
      bool ext = r->word[22] >> 23 & 1;
      int epochs = (r->word[27] >> 8) & 0xFF;
      if (ext && int32_t(r->word[28]) != int32_t(epochs * amplitude)) sums_positive = false;
      if (bool(r->word[22] >> 21 & 1) != ext) four_ok = false;
    }
    check(sums_positive, "secondary chips wipe the pilot prompt positive in every block" + which);
    check(four_ok, "four-quadrant discriminators exactly while secondary-synchronized" + which);
  }
  bool sync_ok = b.syncs.size() == 2;
  for (const svr_lock_sync& s : b.syncs)
    if (!s.sec_sync || !s.bit_sync || s.primary != (offset + length + 1) % length) sync_ok = false;
  check(sync_ok, "secondary sync messages carry the next epoch index");
  check(b.errors.empty(), "sync runs have no model errors", b.errors.empty() ? "" : b.errors.front());
}

}  // namespace

int main() {
  test_arithmetic();
  test_zero_input();
  test_carrier_loops();
  test_code_loop();
  test_latency();
  test_queue_order();
  test_secondary_hold();
  test_generations();
  test_bump_jump();
  test_cn0();
  test_bit_sync();
  test_secondary_sync();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

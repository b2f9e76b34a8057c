#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

#include "svr_model.h"

using svr::BusSample;
using svr::Dfe;

namespace {

constexpr double kSampleRate = 32.736e6;
constexpr int64_t kSceneSamples = 113536;
constexpr int64_t kWindowFirst = 48000;

struct Tone {
  double amplitude;  // LSB
  double hz;         // at sample 0
  double rate;       // Hz/s
  double phase;      // cycles at sample 0
  double cycles(int64_t n) const {
    const double t = double(n) / kSampleRate;
    return phase + hz * t + rate * t * t / 2.0;
  }
  double frequency(int64_t n) const { return hz + rate * double(n) / kSampleRate; }
};

struct Scene {
  const char* name;
  double sigma;  // LSB rms per rail
  std::vector<Tone> tones;
  int notches;
  int64_t settled_by;
};

struct Probe {
  double sum[4][2] = {};
  double energy[4] = {};
};

int failures = 0;

double decibels(double value) { return 10.0 * std::log10(value); }

int port_level(double value) { return int(std::clamp(std::floor(value + 0.5), -8.0, 7.0)); }

double zero_hz(uint32_t zero) {
  const double re = int16_t(zero & 0xFFFF), im = int16_t(zero >> 16);
  return std::atan2(im, re) * kSampleRate / (2.0 * M_PI);
}

double zero_magnitude(uint32_t zero) {
  const double re = int16_t(zero & 0xFFFF), im = int16_t(zero >> 16);
  return std::hypot(re, im) / 16384.0;
}

double wrapped_hz(double hz) { return hz - kSampleRate * std::floor(hz / kSampleRate + 0.5); }

// One run of a scene, checked against the settling, suppression and tone-to-noise bounds
void run_scene(const Scene& scene, uint64_t seed, bool verbose) {
  std::mt19937_64 random(seed);
  std::normal_distribution<double> gauss(0.0, scene.sigma);
  Dfe dfe;
  for (int k = 0; k < scene.notches; k++) dfe.regs.notch_ctrl[k] |= 1;
  dfe.regs.agc_ctrl |= 1;

  // Last sample of every notch and tone that misses the settled test
  int64_t last_miss[2][2] = {{0, 0}, {0, 0}};
  std::vector<Probe> probes(scene.tones.size());
  for (int64_t n = 0; n < kSceneSamples; n++) {
    double analog[2] = {gauss(random), gauss(random)};
    for (const Tone& tone : scene.tones) {
      const double angle = 2.0 * M_PI * tone.cycles(n);
      analog[0] += tone.amplitude * std::cos(angle);
      analog[1] += tone.amplitude * std::sin(angle);
    }
    const int port[2] = {port_level(analog[0]), port_level(analog[1])};

    for (int k = 0; k < scene.notches; k++) {
      const uint32_t zero = dfe.notch[k].zero();
      for (size_t j = 0; j < scene.tones.size(); j++)
        if (zero_magnitude(zero) < 0.9 ||
            std::fabs(wrapped_hz(zero_hz(zero) - scene.tones[j].frequency(n))) > 20.0e3)
          last_miss[k][j] = n + 1;
    }
    const BusSample out = dfe.step(1, port[0], port[1]);

    if (n < kWindowFirst) continue;
    const double signal[4][2] = {{double(port[0]), double(port[1])},
                                 {double(dfe.notch_in[0]), double(dfe.notch_in[1])},
                                 {double(dfe.notch_out[0]), double(dfe.notch_out[1])},
                                 {out.blank ? 0.0 : 2.0 * out.i + 1.0, out.blank ? 0.0 : 2.0 * out.q + 1.0}};
    for (size_t j = 0; j < scene.tones.size(); j++) {
      const double angle = -2.0 * M_PI * scene.tones[j].cycles(n);
      const double c = std::cos(angle), s = std::sin(angle);
      for (int k = 0; k < 4; k++) {
        probes[j].sum[k][0] += signal[k][0] * c - signal[k][1] * s;
        probes[j].sum[k][1] += signal[k][0] * s + signal[k][1] * c;
        probes[j].energy[k] += signal[k][0] * signal[k][0] + signal[k][1] * signal[k][1];
      }
    }
  }

  // Settling
  // With two tones, each notch is held to the tone it sits on at the end, which must differ.
  int chosen[2] = {0, 0};
  const int held = scene.tones.size() == 1 ? 1 : scene.notches;
  for (int k = 0; k < held; k++) {
    for (size_t j = 1; j < scene.tones.size(); j++)
      if (last_miss[k][j] < last_miss[k][chosen[k]]) chosen[k] = int(j);
    const int64_t settled = last_miss[k][chosen[k]];
    const bool ok = settled <= scene.settled_by;
    if (!ok) failures++;
    if (!ok || verbose)
      std::printf("%s seed %llu: notch %d on tone %d settled at sample %lld, bound %lld%s\n", scene.name,
                  (unsigned long long)seed, k, chosen[k], (long long)settled, (long long)scene.settled_by,
                  ok ? "" : " FAIL");
  }
  if (held == 2 && chosen[0] == chosen[1]) {
    failures++;
    std::printf("%s seed %llu: both notches on tone %d FAIL\n", scene.name, (unsigned long long)seed, chosen[0]);
  }

  // Suppression and tone-to-noise
  const double count = double(kSceneSamples - kWindowFirst);
  for (size_t j = 0; j < scene.tones.size(); j++) {
    double power[4], rest[4];
    for (int k = 0; k < 4; k++) {
      const double re = probes[j].sum[k][0] / count, im = probes[j].sum[k][1] / count;
      power[k] = re * re + im * im;
      rest[k] = probes[j].energy[k] / count - power[k];
    }
    const double removed = decibels(power[1] / power[2]);
    const double port_ratio = decibels(power[0] / rest[0]);
    const double bus_ratio = decibels(power[3] / rest[3]);
    const bool ok = removed >= 30.0 && port_ratio - bus_ratio >= 20.0;
    if (!ok) failures++;
    if (!ok || verbose)
      std::printf("%s seed %llu: tone %zu %.1f dB weaker in w than in v, tone-to-noise %.1f dB at the port and "
                  "%.1f dB on the bus%s\n",
                  scene.name, (unsigned long long)seed, j, removed, port_ratio, bus_ratio, ok ? "" : " FAIL");
  }
}

}  // namespace

int main(int argc, char** argv) {
  const bool verbose = argc > 1;
  const double one_sigma = 2.0 * std::pow(10.0, -16.0 / 20.0);
  const double two_sigma = 2.0 * std::pow(10.0, -21.0 / 20.0);
  const double jammer = std::sqrt(2.0 * 100.0);
  std::mt19937_64 picker(7);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  for (uint64_t seed = 1; seed <= 8; seed++) {
    const double side = uniform(picker) < 0.5 ? -1.0 : 1.0;
    const Tone weak{4.0, side * (0.5e6 + 11.5e6 * uniform(picker)), 0.0, uniform(picker)};
    run_scene({"one tone at +3 dB", 2.0, {weak}, 2, 20000}, seed, verbose);
    const Tone single{jammer * one_sigma, 310.0e3, 0.0, uniform(picker)};
    run_scene({"one tone at 20 dB", one_sigma, {single}, 1, 16000}, seed, verbose);
    const Tone rising{jammer * two_sigma, 770.0e3, 250.0e3, uniform(picker)};
    const Tone fixed{jammer * two_sigma, -420.0e3, 0.0, uniform(picker)};
    run_scene({"two tones at 20 dB", two_sigma, {rising, fixed}, 2, 40000}, seed, verbose);
  }
  std::printf("notch selftest: %d failures\n", failures);
  return failures == 0 ? 0 : 1;
}

#include <algorithm>
#include <cstdint>
#include <memory>

#include "svr_model.h"
#include "svr_search_model.h"

namespace {
std::unique_ptr<svr::Model> model;
std::unique_ptr<svr::SearchModel> search;
int64_t search_origin = 0;
}  // namespace

extern "C" {

void svr_model_init(int engines, int bands) {
  model = std::make_unique<svr::Model>(engines, bands);
  search = std::make_unique<svr::SearchModel>(3 * engines, bands, 13);
}

void svr_model_reset() {
  model->reset();
  search->reset();
}

void svr_model_origin(long long cycle) {
  model->set_origin(cycle);
  search->set_origin(cycle);
  search_origin = cycle;
}

void svr_model_port(int band, int strobes, int xi, int xq) {
  model->port(band, strobes, xi, xq);
  search->port(band, strobes, xi, xq);
}

void svr_model_step(int agc0, int agc1) {
  const int seen[svr::kMaxBands] = {agc0, agc1};
  model->step(seen);
  search->step();
}

long long svr_model_now() { return model->now(); }

void svr_model_write(int addr, int data, int strb, int resp, long long lo, long long hi) {
  model->write(uint32_t(addr), uint32_t(data), uint32_t(strb), resp, lo, hi);
  search->write(uint32_t(addr), uint32_t(data), uint32_t(strb), resp, lo, hi);
}

int svr_model_check(int ring, int index, const int* words) {
  uint32_t copy[svr::kRecordWords];
  for (int i = 0; i < svr::kRecordWords; i++) copy[i] = uint32_t(words[i]);
  return model->check_record(ring, uint32_t(index), copy) ? 1 : 0;
}

int svr_model_next(int* ring, int* words, long long* sample, int* channel, double* prompt, int* stale) {
  svr::Record record;
  if (!model->next_expected(record)) return 0;
  *ring = record.ring;
  for (int i = 0; i < svr::kRecordWords; i++) words[i] = int(record.words[i]);
  *sample = record.sample;
  *channel = record.channel;
  *prompt = record.prompt_chips;
  *stale = record.stale;
  return 1;
}

int svr_model_errors() { return model->errors + search->errors; }

int svr_model_final(int ring, int published, int lost, long long cutoff) {
  return model->final_check(ring, uint32_t(published), uint32_t(lost), cutoff);
}

long long svr_model_next_epoch(int channel, long long after) { return model->next_epoch(channel, after); }

int svr_model_gen(int channel) { return model->generation(channel); }

int svr_model_slew_drops() { return int(model->slew_drops()); }
int svr_model_slew_drops_either() { return int(model->slew_drops_either()); }

long long svr_model_corner(int which) {
  return model && which >= 0 && which < svr::Model::kCorners ? model->corners[which] : 0;
}

void svr_model_mask(int ring, int word, int bits) { model->mask_word(ring, word, uint32_t(bits)); }

int svr_model_counter(int band, int which) { return int(model->dfe_counter(band, which)); }

int svr_model_notch_zero(int band, int notch, long long sample) {
  return int(model->notch_zero(band, notch, sample));
}

void svr_model_probe_tone(int band, int tone, long long first, long long last, double hz, double rate) {
  model->probe_tone(band, tone, first, last, hz, rate);
}

double svr_model_tone_power(int band, int tone, int signal) { return model->tone_power(band, tone, signal); }

double svr_model_mean_power(int band, int tone, int signal) { return model->mean_power(band, tone, signal); }

int svr_model_checked() { return model->records_checked; }

int svr_model_dumps() { return model->dumps_made; }

void svr_model_reseed(long long cycle, int channel, int gen, int hardware, int coef_set, int lock_set, int stop) {
  svr_loop_reseed seed;
  seed.channel = channel;
  seed.gen = uint8_t(gen);
  seed.hardware = hardware != 0;
  seed.coef_set = coef_set;
  seed.lock_set = lock_set;
  seed.stop = stop != 0;
  model->reseed_seen(cycle, seed);
}

void svr_model_update(long long cycle, int channel, int gen, int carr_inc, int code_inc) {
  model->update_seen(cycle, channel, gen, uint32_t(carr_inc), uint32_t(code_inc));
}

void svr_model_command(long long cycle, int channel, int carrier) { model->command_seen(cycle, channel, carrier != 0); }
void svr_model_exact_control(int on) { model->exact_control(on != 0); }
void svr_model_control_taken(long long cycle, int channel, int data) {
  model->control_taken(cycle, channel, uint32_t(data));
}

// SEARCH
void svr_search_init(int fft_log2_max) { search->set_fft_log2_max(fft_log2_max); }

// Checks a search record read in the given clock. An accepted handoff is passed to the
// tracking model as the start it stands for, taken in the clock of the handoff or, if the
// model has already run past it, in the next sample it runs.
int svr_search_check(const int* words, long long read_cycle, int* started) {
  uint32_t copy[16];
  for (int i = 0; i < 16; i++) copy[i] = uint32_t(words[i]);
  const int64_t read_at = (read_cycle - search_origin) / 3;
  svr::SearchJob job;
  svr::SearchResult result;
  bool accepted = false;
  const int channel = search->front_channel();
  const int gen_after = channel >= 0 ? model->generation(channel) + 1 : 0;
  const int differences = search->check(copy, read_at, gen_after, accepted, job, result);
  *started = accepted ? 1 : 0;
  if (accepted) {
    const uint32_t coh_ms = job.regs.coh & 7;
    const uint32_t blocks = std::max<uint32_t>((job.regs.coh >> 8) & 0xF, 1);
    if (coh_ms * blocks > ((job.regs.code >> 20) & 7)) model->corners[svr::Model::kHandoffAfterPeriods]++;
    const uint32_t handoff = job.regs.handoff;
    const int64_t begun = result.ts - int64_t(job.regs.margin & 0xFFFF);
    // The handoff sample is not in the record. It comes before the record is read and at
    // least StartLead samples before the start, which bounds the window from above.
    const int64_t lo = begun;
    const int64_t hi = std::max({begun + 2, model->now(), std::min(read_at, result.ts - svr::kStartLead)});
    const long long lo_cycle = search_origin + 3 * lo, hi_cycle = search_origin + 3 * hi;
    svr::StageRegs stage;
    stage.code = job.regs.code & 0x333F;
    stage.carr = result.carr_inc;
    stage.rate = result.code_inc;
    stage.arms = job.regs.arms;
    stage.loop = ((handoff >> 12) & 1) | (((handoff >> 16) & 3) << 4) | (((handoff >> 20) & 3) << 8);
    stage.start_lo = uint32_t(result.ts);
    stage.start_hi = uint32_t(result.ts >> 32) & 0xFFFF;
    stage.start_chip = uint32_t(result.start_chip);
    stage.start_frac = result.start_frac;
    model->handoff(int(handoff & 0x3F), stage, lo_cycle, hi_cycle);
  }
  return differences;
}

int svr_search_refusals() { return int(search->refusals()); }

int svr_search_reason() { return int(search->reason()); }

int svr_search_accepted() { return search->accepted(); }

int svr_search_dump(const char* path) { return search->dump(path) ? 1 : 0; }

int svr_search_lost() { return search->lose_oldest(); }
}

#include <cstdint>
#include <memory>

#include "svr_model.h"

namespace {
std::unique_ptr<svr::Model> model;
}  // namespace

extern "C" {

void svr_model_init(int engines, int bands) {
  model = std::make_unique<svr::Model>(engines, bands);
}

void svr_model_reset() { model->reset(); }

void svr_model_origin(long long cycle) { model->set_origin(cycle); }

void svr_model_port(int band, int strobes, int xi, int xq) { model->port(band, strobes, xi, xq); }

void svr_model_step(int agc0, int agc1) {
  const int seen[svr::kMaxBands] = {agc0, agc1};
  model->step(seen);
}

long long svr_model_now() { return model->now(); }

void svr_model_write(int addr, int data, int strb, int resp, long long lo, long long hi) {
  model->write(uint32_t(addr), uint32_t(data), uint32_t(strb), resp, lo, hi);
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

int svr_model_errors() { return model->errors; }

int svr_model_final(int ring, int published, int lost, long long cutoff) {
  return model->final_check(ring, uint32_t(published), uint32_t(lost), cutoff);
}

long long svr_model_next_epoch(int channel, long long after) { return model->next_epoch(channel, after); }

int svr_model_gen(int channel) { return model->generation(channel); }

void svr_model_mask(int ring, int word, int bits) { model->mask_word(ring, word, uint32_t(bits)); }

int svr_model_counter(int band, int which) { return int(model->dfe_counter(band, which)); }

int svr_model_notch_zero(int band, int notch, long long sample) {
  return int(model->notch_zero(band, notch, sample));
}

int svr_model_checked() { return model->records_checked; }

int svr_model_dumps() { return model->dumps_made; }
}

// Range FFT testbench

#include <cstdio>
#include <deque>
#include <memory>
#include <vector>

#include "Vtb.h"
#include "hr_model_arith.h"
#include "hr_unit.h"
#include "ingest_lanes.h"

namespace {

constexpr uint64_t kCycleLimit = 3'000'000;
constexpr uint64_t kQuietLimit = 40'000;
constexpr int kLanes = 2;
constexpr int kContexts = 2;
// Cycles from the flush rising until the paths report idle
constexpr int kFlushIdleCycles = 2;

struct Phase {
  const char *label;
  int log2n[2];
  uint32_t scale[2];
  int channels;
  double gap;
  double stall;
  double marker;
};

// Outputs one item must produce on its lane
struct Expected {
  ingest::Item item;
  hr::FftResult fft;
  size_t received = 0;
};

class Bench {
 public:
  Bench()
      : top_(std::make_unique<Vtb>()),
        checker_("range_fft", kCycleLimit),
        random_(ingest::stimulus_seed(0x52414e47)) {}

  ~Bench() { top_->final(); }

  int run() {
    reset();
    const Phase phases[] = {
        {"N=16 unscaled and fully scaled", {4, 4}, {0x000, 0x00F}, 48, 0.3, 0.3, 0.15},
        {"N=64 and N=16 alternating", {6, 4}, {0x02A, 0x005}, 40, 0.2, 0.2, 0.1},
        {"N=256 scaled and unscaled", {8, 8}, {0x0FF, 0x000}, 12, 0.1, 0.3, 0.1},
        {"N=512 two schedules", {9, 9}, {0x1FF, 0x0AA}, 8, 0.1, 0.2, 0.1},
        {"N=1024 two schedules", {10, 10}, {0x3FF, 0x155}, 5, 0.05, 0.2, 0.1},
        {"N=1024 and N=64 alternating", {10, 6}, {0x2DB, 0x03C}, 5, 0.2, 0.5, 0.2},
        {"N=512 and N=256 unscaled", {9, 8}, {0x000, 0x0F0}, 12, 0.0, 0.1, 0.1},
        {"N=1024 unscaled and N=32", {10, 5}, {0x000, 0x00A}, 8, 0.1, 0.3, 0.1},
        {"N=128 and N=256 random schedules", {7, 8}, {0, 0}, 24, 0.3, 0.3, 0.2},
        {"N=16 and N=1024 random schedules", {4, 10}, {0, 0}, 12, 0.2, 0.4, 0.2},
        {"N=16 in both contexts, markers between transforms", {4, 4}, {0x00A, 0x00A}, 64, 0.0, 0.6, 0.5},
        {"N=64 in both contexts, markers between transforms", {6, 6}, {0x015, 0x015}, 32, 0.0, 0.5, 0.5},
    };
    for (Phase phase : phases) {
      if (phase.scale[0] == 0 && phase.scale[1] == 0 && phase.log2n[0] != phase.log2n[1]) {
        phase.scale[0] = static_cast<uint32_t>(random_.bits(10));
        phase.scale[1] = static_cast<uint32_t>(random_.bits(10));
      }
      run_phase(phase);
    }
    check_saturation();
    frame_boundary(10);
    frame_boundary(9);
    reset_mid_traffic(phases[7]);
    flush_mid_traffic(phases[5]);
    flush_mid_traffic(phases[10]);
    flush_mid_traffic(phases[3], 1);
    measure_rate();
    check_quiet();
    check_saturation();
    coverage_.report(checker_);
    return checker_.finish();
  }

 private:
  // Assert reset with a falling edge so the asynchronous reset acts before the first clock
  void reset() {
    top_->flush = 0;
    top_->in_valid = 0;
    top_->out_ready = 0;
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int cycle = 0; cycle < 5; ++cycle) tick();
    top_->rst_n = 1;
    for (int cycle = 0; cycle < 3; ++cycle) tick();
  }

  // Compare the event totals of each context with the model and start counting again
  void check_saturation() {
    for (int lane = 0; lane < kLanes; ++lane) {
      for (int ctx = 0; ctx < kContexts; ++ctx) {
        checker_.check(sat_seen_[lane][ctx] == sat_expected_[lane][ctx],
                       "lane %d context %d saturation events %llu, model %llu", lane, ctx,
                       static_cast<unsigned long long>(sat_seen_[lane][ctx]),
                       static_cast<unsigned long long>(sat_expected_[lane][ctx]));
        checker_.progress("lane %d context %d: %llu saturation events, model %llu", lane, ctx,
                          static_cast<unsigned long long>(sat_seen_[lane][ctx]),
                          static_cast<unsigned long long>(sat_expected_[lane][ctx]));
      }
    }
    clear_saturation();
  }

  void clear_saturation() {
    for (int lane = 0; lane < kLanes; ++lane) {
      for (int ctx = 0; ctx < kContexts; ++ctx) sat_seen_[lane][ctx] = sat_expected_[lane][ctx] = 0;
    }
  }

  // Send a saturating chirp as the last of one frame and another as the first of the next, back to back
  // Both contexts share length and schedule, so the core takes the second transform without draining and the
  // two are in the pipeline together. A constant near full scale saturates the DC bin in the last stages, and
  // the DC bin leaves first, so the first chirp's events fall next to the last outputs of the previous frame.
  void frame_boundary(int log2n) {
    constexpr int kConstantStyle = 3;
    constexpr int kNoiseStyle = 1;
    checker_.progress("phase frame boundary at N=%d, unscaled, saturating chirps on both sides", 1 << log2n);
    for (int ctx = 0; ctx < kContexts; ++ctx) scale_[ctx] = 0;
    top_->ctx_log2_samples = static_cast<uint32_t>(log2n | log2n << 4);
    top_->ctx_range_scale = 0;
    stall_ = 0.0;
    for (int lane = 0; lane < kLanes; ++lane) {
      drivers_[lane].set_gap(0.0);
      const int last_ctx = lane;
      const int first_ctx = 1 - lane;
      uint64_t expected[kContexts] = {0, 0};
      for (int channel = 0; channel < 4; ++channel) {
        ingest::Item item = random_item(lane, last_ctx, channel, log2n);
        item.samples = ingest::make_samples(random_, 1 << log2n, channel == 3 ? kConstantStyle : kNoiseStyle);
        expected[last_ctx] += queue_item(lane, item);
      }
      ingest::Item end_frame;
      end_frame.kind = ingest::kEndFrame;
      end_frame.ctx = last_ctx;
      end_frame.chirp = 3;
      queue_item(lane, end_frame);
      for (int channel = 0; channel < 4; ++channel) {
        ingest::Item item = random_item(lane, first_ctx, channel, log2n);
        item.samples = ingest::make_samples(random_, 1 << log2n, channel == 0 ? kConstantStyle : kNoiseStyle);
        expected[first_ctx] += queue_item(lane, item);
      }
      checker_.check(expected[0] > 0 && expected[1] > 0,
                     "lane %d: model gives %llu and %llu events, the stimulus must saturate both contexts",
                     lane, static_cast<unsigned long long>(expected[0]),
                     static_cast<unsigned long long>(expected[1]));
    }
    drain();
    check_saturation();
  }

  // Reset with transforms and markers in flight, then offer new input from the first cycle after it
  void reset_mid_traffic(const Phase &phase) {
    queue_phase(phase);
    for (int cycle = 0; cycle < 3000; ++cycle) tick();
    checker_.progress("reset in mid-traffic with %zu and %zu beats left", drivers_[0].pending(),
                      drivers_[1].pending());
    top_->rst_n = 0;
    top_->eval();
    for (int lane = 0; lane < kLanes; ++lane) {
      drivers_[lane].clear();
      expected_[lane].clear();
    }
    clear_saturation();
    queue_phase(phase);
    for (int cycle = 0; cycle < 4; ++cycle) tick();
    for (int lane = 0; lane < kLanes; ++lane) drivers_[lane].offer_now();
    top_->rst_n = 1;
    drain();
    check_saturation();
  }

  // Flush with transforms and markers in flight and beats still offered, then run the phase again
  // The lanes must take and drop every beat, pass nothing on, go idle and leave no trace in the
  // transforms that follow. A flush of one cycle must clear the paths at its single clock edge.
  void flush_mid_traffic(const Phase &phase, int flush_cycles = 40) {
    queue_phase(phase);
    for (int cycle = 0; cycle < 1500; ++cycle) tick();
    checker_.progress("flush of %d cycles in mid-traffic with %zu and %zu beats left", flush_cycles,
                      drivers_[0].pending(), drivers_[1].pending());
    // The unit registers its flush input, so the flush starts one cycle after the input rises
    top_->flush = 1;
    tick();
    flushing_ = true;
    int idle_after = -1;
    for (int cycle = 0; cycle < flush_cycles; ++cycle) {
      if (cycle + 1 == flush_cycles) top_->flush = 0;
      tick();
      if (idle_after < 0 && top_->idle) idle_after = cycle + 1;
    }
    checker_.check(idle_after >= 0 && idle_after <= kFlushIdleCycles, "paths idle %d cycles after the flush",
                   idle_after);
    for (int lane = 0; lane < kLanes; ++lane) {
      drivers_[lane].clear();
      expected_[lane].clear();
    }
    clear_saturation();
    top_->flush = 0;
    flushing_ = false;
    tick();
    checker_.check(top_->idle && top_->out_valid == 0, "paths busy after the flush");
    run_phase(phase);
    check_saturation();
  }

  void tick() {
    ingest::drive_lanes(top_.get(), drivers_, random_);
    uint32_t ready = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!random_.chance(stall_)) ready |= 1u << lane;
    }
    top_->out_ready = ready;
    top_->clk = 0;
    top_->eval();
    coverage_.sample(top_->cover_events);

    uint32_t taken = top_->in_valid & top_->in_ready;
    if (flushing_) {
      checker_.check(top_->in_ready == 3 && top_->out_valid == 0, "a beat refused or passed on during the flush");
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      if ((top_->out_valid & top_->out_ready) >> lane & 1) receive(lane);
      for (int ctx = 0; ctx < kContexts; ++ctx) {
        sat_seen_[lane][ctx] += ingest::field(top_->sat_event_count, kContexts * lane + ctx, 4);
      }
    }
    accepted_ += __builtin_popcount(taken);

    top_->clk = 1;
    top_->eval();
    for (int lane = 0; lane < kLanes; ++lane) {
      if (taken >> lane & 1) drivers_[lane].taken();
    }
    checker_.count_cycle();
    quiet_ = taken || (top_->out_valid & top_->out_ready) ? 0 : quiet_ + 1;
  }

  // Queue one item on a lane with its expected outputs, and return the events the model gives it
  uint64_t queue_item(int lane, const ingest::Item &item) {
    Expected expected;
    expected.item = item;
    uint64_t events = 0;
    if (item.kind == ingest::kSample) {
      expected.fft = hr::fft(item.samples, item.log2n, scale_[item.ctx]);
      events = expected.fft.sat_events;
      sat_expected_[lane][item.ctx] += events;
    }
    expected_[lane].push_back(std::move(expected));
    drivers_[lane].push(item);
    return events;
  }

  ingest::Item random_item(int lane, int ctx, int sequence, int log2n) {
    ingest::Item item;
    item.ctx = ctx;
    item.chirp = sequence & 0x3FF;
    item.slot_pos = static_cast<int>(random_.below(12));
    item.doppler_index = static_cast<int>(random_.below(256));
    item.rx = 8 * lane + static_cast<int>(random_.below(8));
    item.log2n = log2n;
    item.samples = ingest::make_samples(random_, 1 << log2n, static_cast<int>(random_.below(5)));
    return item;
  }

  void run_phase(const Phase &phase) {
    queue_phase(phase);
    drain();
  }

  void queue_phase(const Phase &phase) {
    checker_.progress("phase %s, schedules 0x%03x and 0x%03x", phase.label, phase.scale[0], phase.scale[1]);
    for (int ctx = 0; ctx < 2; ++ctx) scale_[ctx] = phase.scale[ctx];
    top_->ctx_log2_samples = static_cast<uint32_t>(phase.log2n[0] | phase.log2n[1] << 4);
    top_->ctx_range_scale = phase.scale[0] | phase.scale[1] << 10;
    stall_ = phase.stall;
    for (int lane = 0; lane < kLanes; ++lane) {
      drivers_[lane].set_gap(phase.gap);
      for (int channel = 0; channel < 4 * phase.channels; ++channel) {
        // Send markers now and then, sometimes more than their queue holds
        const uint64_t burst = random_.chance(0.2) ? 8 : 2;
        const int markers = random_.chance(phase.marker) ? 1 + static_cast<int>(random_.below(burst)) : 0;
        for (int count = 0; count < markers; ++count) {
          ingest::Item marker;
          marker.kind = random_.chance(0.5) ? ingest::kEmpty : ingest::kEndFrame;
          marker.ctx = static_cast<int>(random_.below(2));
          marker.chirp = channel;
          marker.slot_pos = static_cast<int>(random_.below(12));
          marker.doppler_index = static_cast<int>(random_.below(256));
          queue_item(lane, marker);
        }
        const int ctx = static_cast<int>(random_.below(2));
        queue_item(lane, random_item(lane, ctx, channel, phase.log2n[ctx]));
      }
    }
  }

  // Stream one context back to back with no stalls and report the input rate
  void measure_rate() {
    const int log2n = 9;
    checker_.progress("phase throughput at N=512 without gaps or stalls");
    scale_[0] = scale_[1] = 0x155;
    top_->ctx_log2_samples = static_cast<uint32_t>(log2n | log2n << 4);
    top_->ctx_range_scale = 0x155 | 0x155 << 10;
    stall_ = 0.0;
    for (int lane = 0; lane < kLanes; ++lane) {
      drivers_[lane].set_gap(0.0);
      for (int channel = 0; channel < 8; ++channel) queue_item(lane, random_item(lane, lane, channel, log2n));
    }
    const uint64_t start_cycle = checker_.cycles();
    const uint64_t start_accepted = accepted_;
    while (!drivers_[0].idle() || !drivers_[1].idle()) tick();
    const uint64_t cycles = checker_.cycles() - start_cycle;
    const double rate = static_cast<double>(accepted_ - start_accepted) / static_cast<double>(cycles);
    checker_.progress("accepted %.3f samples per cycle over %llu cycles", rate,
                      static_cast<unsigned long long>(cycles));
    checker_.check(rate > 1.95, "input rate %.3f samples per cycle, two expected", rate);
    drain();
  }

  void drain() {
    quiet_ = 0;
    while (!expected_[0].empty() || !expected_[1].empty() || !drivers_[0].idle() || !drivers_[1].idle()) {
      tick();
      if (quiet_ > kQuietLimit) {
        checker_.check(false, "no progress for %llu cycles with %zu and %zu items outstanding",
                       static_cast<unsigned long long>(kQuietLimit), expected_[0].size(), expected_[1].size());
        std::printf("FAIL range_fft: stalled\n");
        std::exit(1);
      }
    }
  }

  // Nothing may come out once every item has been seen
  void check_quiet() {
    stall_ = 0.0;
    bool extra = false;
    for (int cycle = 0; cycle < 2000; ++cycle) {
      tick();
      extra = extra || top_->out_valid != 0;
    }
    checker_.check(!extra, "output after the last expected item");
  }

  void receive(int lane) {
    if (!checker_.check(!expected_[lane].empty(), "lane %d: unexpected output", lane)) return;
    Expected &expected = expected_[lane].front();
    const ingest::Item &item = expected.item;
    const int kind = static_cast<int>(ingest::field(top_->out_kind, lane, 2));
    const int ctx = static_cast<int>(ingest::field(top_->out_ctx, lane, 1));
    const int chirp = static_cast<int>(ingest::field(top_->out_chirp, lane, 10));
    const int slot = static_cast<int>(ingest::field(top_->out_slot_pos, lane, 4));
    const int doppler = static_cast<int>(ingest::field(top_->out_doppler_index, lane, 8));
    const int rx = static_cast<int>(ingest::field(top_->out_rx, lane, 4));
    checker_.check(kind == item.kind && ctx == item.ctx && chirp == item.chirp && slot == item.slot_pos &&
                       doppler == item.doppler_index,
                   "lane %d: item kind %d ctx %d chirp %d slot %d doppler %d, expected %d %d %d %d %d", lane, kind,
                   ctx, chirp, slot, doppler, item.kind, item.ctx, item.chirp, item.slot_pos, item.doppler_index);
    if (item.kind != ingest::kSample) {
      expected_[lane].pop_front();
      return;
    }
    checker_.check(rx == item.rx, "lane %d: rx %d, expected %d", lane, rx, item.rx);
    const size_t position = expected.received;
    const size_t length = size_t{1} << item.log2n;
    const uint32_t bin = ingest::field(top_->out_bin, lane, 10);
    const bool first = ingest::field(top_->out_first, lane, 1);
    const bool last = ingest::field(top_->out_last, lane, 1);
    const int64_t re = hr_unit::sign_extend(ingest::field(top_->out_re, lane, 24), 24);
    const int64_t im = hr_unit::sign_extend(ingest::field(top_->out_im, lane, 24), 24);
    const hr::Cplx &model = expected.fft.out[position];
    checker_.check(bin == hr::bitrev(static_cast<uint32_t>(position), item.log2n),
                   "lane %d chirp %d: position %zu carries bin %u", lane, item.chirp, position, bin);
    checker_.check(first == (position == 0) && last == (position == length - 1),
                   "lane %d chirp %d: position %zu first %d last %d", lane, item.chirp, position, first, last);
    checker_.check(re == model.re && im == model.im,
                   "lane %d chirp %d N=%zu: bin %u is (%lld, %lld), model (%lld, %lld)", lane, item.chirp, length,
                   bin, static_cast<long long>(re), static_cast<long long>(im), static_cast<long long>(model.re),
                   static_cast<long long>(model.im));
    if (++expected.received == length) expected_[lane].pop_front();
  }

  std::unique_ptr<Vtb> top_;
  hr_unit::Checker checker_;
  hr_unit::Random random_;
  ingest::LaneDriver drivers_[kLanes];
  std::deque<Expected> expected_[kLanes];
  uint32_t scale_[2] = {0, 0};
  double stall_ = 0.0;
  uint64_t sat_seen_[kLanes][kContexts] = {};
  uint64_t sat_expected_[kLanes][kContexts] = {};
  uint64_t accepted_ = 0;
  uint64_t quiet_ = 0;
  bool flushing_ = false;
  ingest::Coverage coverage_{{"marker waiting for room in the marker queue", "core held for a due marker",
                              "first sample held while the core drains for a new length"}};
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}

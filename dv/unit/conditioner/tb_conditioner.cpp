// Conditioner testbench

#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <vector>

#include "Vtb.h"
#include "hr_model.h"
#include "hr_unit.h"
#include "ingest_lanes.h"

namespace {

constexpr uint64_t kCycleLimit = 4'000'000;
constexpr uint64_t kQuietLimit = 20'000;
constexpr int kLanes = 2;

// Detector settings of one context
struct Detector {
  bool enable = false;
  uint32_t ratio = 0;
  uint32_t tc = 0;
  uint32_t level = 32768;
  uint32_t est_init = 0;
};

struct Traffic {
  const char *label;
  int log2n[2];
  int window_bank[2];
  int cal_bank[2];
  int chirps;
  double gap;
  double stall;
  double table_reads;
  Detector detector[2] = {};
  bool bursts = false;
};

// Burst patterns of a channel
enum Burst : int { kBurstFirst, kBurstLast, kBurstPair, kBurstRandom, kBurstLevel, kBurstNone, kBurstPatterns };

// Fill a channel with low noise and interference bursts of one pattern
std::vector<hr::Cplx> make_burst_samples(hr_unit::Random &random, int count, int pattern, uint32_t level) {
  std::vector<hr::Cplx> samples(count);
  for (hr::Cplx &x : samples) {
    x.re = hr_unit::sign_extend(random.bits(7), 7);
    x.im = hr_unit::sign_extend(random.bits(7), 7);
  }
  auto burst = [&](int start, int length) {
    for (int n = std::max(start, 0); n < std::min(start + length, count); ++n) {
      samples[n].re = hr_unit::sign_extend(random.bits(16), 16);
      samples[n].im = (random.chance(0.5) ? 1 : -1) * static_cast<int64_t>(4000 + random.below(28000));
    }
  };
  switch (pattern) {
    case kBurstFirst:
      burst(0, 1 + static_cast<int>(random.below(3)));
      break;
    case kBurstLast:
      burst(count - 1 - static_cast<int>(random.below(3)), 3);
      break;
    case kBurstPair: {
      // Two bursts close enough for their tapers to overlap
      const int start = 1 + static_cast<int>(random.below(static_cast<uint64_t>(std::max(count - 16, 1))));
      burst(start, 1 + static_cast<int>(random.below(2)));
      burst(start + 3 + static_cast<int>(random.below(11)), 1 + static_cast<int>(random.below(2)));
      break;
    }
    case kBurstRandom: {
      const int bursts = 1 + static_cast<int>(random.below(4));
      for (int b = 0; b < bursts; ++b) {
        burst(static_cast<int>(random.below(static_cast<uint64_t>(count))), 1 + static_cast<int>(random.below(6)));
      }
      break;
    }
    case kBurstLevel: {
      // Values at and just below the ADC level in either part and either sign
      const int64_t at = std::min<int64_t>(level, 32767);
      const int64_t values[] = {at, at - 1, -static_cast<int64_t>(level), -static_cast<int64_t>(level) + 1, 0};
      for (int hit = 0; hit < 6; ++hit) {
        hr::Cplx &x = samples[random.below(static_cast<uint64_t>(count))];
        (random.chance(0.5) ? x.re : x.im) = values[random.below(5)];
      }
      break;
    }
    default:
      break;
  }
  return samples;
}

struct Expected {
  ingest::Item item;
  std::vector<hr::Cplx> samples;
  size_t received = 0;
};

class Bench {
 public:
  Bench()
      : top_(std::make_unique<Vtb>()),
        checker_("conditioner", kCycleLimit),
        random_(ingest::stimulus_seed(0x434f4e44)) {}

  ~Bench() { top_->final(); }

  int run() {
    reset();

    checker_.progress("write both banks of both tables");
    for (int bank = 0; bank < 2; ++bank) fill_tables(bank);
    settle();
    checker_.progress("read back both banks of both tables");
    for (int bank = 0; bank < 2; ++bank) read_back(bank);
    settle();

    const Traffic alternating[] = {
        {"two contexts alternating, N=64 and N=16", {6, 4}, {1, 0}, {0, 1}, 24, 0.2, 0.2, 0.02},
        {"two contexts alternating, N=1024 and N=256", {10, 8}, {0, 1}, {1, 0}, 6, 0.1, 0.3, 0.002},
        {"two contexts alternating, N=32 and N=512, no gaps", {5, 9}, {1, 1}, {0, 1}, 8, 0.0, 0.0, 0.01},
    };
    for (const Traffic &traffic : alternating) run_traffic(traffic, -1);

    // Rewrite bank 1 of both tables while traffic runs on bank 0, then use it
    const Traffic rewrite = {"bank 0 in use while bank 1 is rewritten", {7, 6}, {0, 0}, {0, 0}, 16, 0.3, 0.3, 0.01};
    run_traffic(rewrite, 1);
    checker_.progress("read back the rewritten bank");
    read_back(1);
    settle();
    const Traffic rewritten = {"rewritten bank in use, N=256 and N=128", {8, 7}, {1, 0}, {1, 1}, 8, 0.2, 0.2, 0.01};
    run_traffic(rewritten, -1);
    check_saturation();
    run_detector_cases();
    measure_rate();
    check_saturation();
    reset_mid_traffic();
    flush_mid_traffic();
    check_quiet();

    check_saturation();
    coverage_.report(checker_);
    checker_.progress("%llu table reads checked", static_cast<unsigned long long>(table_.reads_checked()));
    return checker_.finish();
  }

 private:
  // Assert reset with a falling edge so the asynchronous reset acts before the first clock
  void reset() {
    top_->flush = 0;
    top_->in_valid = 0;
    top_->out_ready = 0;
    top_->table_req_valid = 0;
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int cycle = 0; cycle < 5; ++cycle) tick();
    top_->rst_n = 1;
    for (int cycle = 0; cycle < 3; ++cycle) tick();
  }

  void tick() {
    ingest::drive_lanes(top_.get(), drivers_, random_);
    table_.drive(top_.get(), random_);
    uint32_t ready = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!random_.chance(stall_)) ready |= 1u << lane;
    }
    top_->out_ready = ready;
    top_->clk = 0;
    top_->eval();
    coverage_.sample(top_->cover_events);

    const uint32_t taken = top_->in_valid & top_->in_ready;
    const uint32_t delivered = top_->out_valid & top_->out_ready;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (delivered >> lane & 1) receive(lane);
      sat_seen_[lane] += top_->cal_saturation >> lane & 1;
      flag_seen_[lane] += top_->flag_event >> lane & 1;
      adc_seen_[lane] += top_->flag_adc_event >> lane & 1;
      checker_.check(!(top_->flag_adc_event >> lane & 1) || (top_->flag_event >> lane & 1),
                     "lane %d: ADC event without a flag event", lane);
    }
    const bool table_moved = top_->table_rsp_valid || (top_->table_req_valid && top_->table_req_ready);
    table_.sample(top_.get(), checker_);

    top_->clk = 1;
    top_->eval();
    for (int lane = 0; lane < kLanes; ++lane) {
      if (taken >> lane & 1) drivers_[lane].taken();
    }
    checker_.count_cycle();
    quiet_ = (taken || delivered || table_moved) ? 0 : quiet_ + 1;
    if (quiet_ > kQuietLimit) {
      std::printf("FAIL conditioner: no progress for %llu cycles\n", static_cast<unsigned long long>(kQuietLimit));
      std::exit(1);
    }
  }

  void settle() {
    quiet_ = 0;
    while (!table_.idle() || !drivers_[0].idle() || !drivers_[1].idle() || !expected_[0].empty() ||
           !expected_[1].empty()) {
      tick();
    }
  }

  static int16_t random_window(hr_unit::Random &random) {
    switch (random.below(8)) {
      case 0: return -32768;
      case 1: return 32767;
      default: return static_cast<int16_t>(random.bits(16));
    }
  }

  void write_entry(int table, int bank, int index, uint32_t data) {
    ingest::TableRequest request;
    request.table = table;
    request.bank = bank;
    request.write = true;
    request.index = index;
    request.data = data;
    table_.push(request, 0);
  }

  void fill_tables(int bank) {
    for (int n = 0; n < 1024; ++n) {
      const int16_t weight = random_window(random_);
      tables_.range_window[bank][n] = weight;
      // Set the upper half too, which a window entry must ignore
      write_entry(ingest::kTableRangeWindow, bank, n, static_cast<uint32_t>(random_.bits(16)) << 16 |
                                                          static_cast<uint16_t>(weight));
    }
    for (int rx = 0; rx < 16; ++rx) {
      hr::Cplx cal;
      cal.re = hr_unit::sign_extend(random_.bits(16), 16);
      cal.im = hr_unit::sign_extend(random_.bits(16), 16);
      if (rx % 4 == 0) cal = {16384, 0};
      tables_.rx_cal[bank][rx] = cal;
      write_entry(ingest::kTableRxCal, bank, rx, ingest::pack_iq(cal));
    }
  }

  void read_entry(int table, int bank, int index) {
    ingest::TableRequest request;
    request.table = table;
    request.bank = bank;
    request.index = index;
    const uint32_t expected = table == ingest::kTableRangeWindow
                                  ? static_cast<uint16_t>(tables_.range_window[bank][index])
                                  : ingest::pack_iq(tables_.rx_cal[bank][index]);
    table_.push(request, expected);
  }

  void read_back(int bank) {
    for (int n = 0; n < 1024; ++n) read_entry(ingest::kTableRangeWindow, bank, n);
    for (int rx = 0; rx < 16; ++rx) read_entry(ingest::kTableRxCal, bank, rx);
  }

  void queue_item(int lane, const ingest::Item &item) {
    Expected expected;
    expected.item = item;
    if (item.kind == ingest::kSample) {
      hr::Descriptor desc;
      desc.log2_samples = static_cast<uint32_t>(item.log2n);
      desc.bank_range_window = window_bank_[item.ctx];
      desc.bank_rx_cal = cal_bank_[item.ctx];
      const Detector &detector = detector_[item.ctx];
      desc.intf_enable = detector.enable;
      desc.intf_ratio = detector.ratio;
      desc.intf_tc = detector.tc;
      desc.adc_level = detector.level;
      desc.est_init = detector.est_init;
      hr::ChainCounts counts;
      expected.samples = hr::condition_channel(item.samples, static_cast<uint32_t>(item.rx), desc, tables_, &counts);
      sat_expected_[lane] += counts.cal_saturation;
      flag_expected_[lane] += counts.intf_flagged;
      adc_expected_[lane] += counts.adc_saturated;
    }
    expected_[lane].push_back(std::move(expected));
    drivers_[lane].push(item);
  }

  // Compare the event totals with the model and start counting again
  void check_saturation() {
    for (int lane = 0; lane < kLanes; ++lane) {
      checker_.check(sat_seen_[lane] == sat_expected_[lane], "lane %d calibration events %llu, model %llu", lane,
                     static_cast<unsigned long long>(sat_seen_[lane]),
                     static_cast<unsigned long long>(sat_expected_[lane]));
      checker_.progress("lane %d: %llu calibration saturation events, model %llu", lane,
                        static_cast<unsigned long long>(sat_seen_[lane]),
                        static_cast<unsigned long long>(sat_expected_[lane]));
      sat_seen_[lane] = sat_expected_[lane] = 0;
      checker_.check(flag_seen_[lane] == flag_expected_[lane] && adc_seen_[lane] == adc_expected_[lane],
                     "lane %d flagged samples %llu (ADC %llu), model %llu (ADC %llu)", lane,
                     static_cast<unsigned long long>(flag_seen_[lane]), static_cast<unsigned long long>(adc_seen_[lane]),
                     static_cast<unsigned long long>(flag_expected_[lane]),
                     static_cast<unsigned long long>(adc_expected_[lane]));
      checker_.progress("lane %d: %llu flagged samples (%llu at the ADC level), model %llu (%llu)", lane,
                        static_cast<unsigned long long>(flag_seen_[lane]), static_cast<unsigned long long>(adc_seen_[lane]),
                        static_cast<unsigned long long>(flag_expected_[lane]),
                        static_cast<unsigned long long>(adc_expected_[lane]));
      flag_seen_[lane] = flag_expected_[lane] = adc_seen_[lane] = adc_expected_[lane] = 0;
    }
  }

  // Set the banks of both contexts and queue the chirps of a traffic phase
  void queue_traffic(const Traffic &traffic) {
    checker_.progress("traffic: %s", traffic.label);
    uint32_t window_banks = 0, cal_banks = 0;
    for (int ctx = 0; ctx < 2; ++ctx) {
      window_bank_[ctx] = traffic.window_bank[ctx] != 0;
      cal_bank_[ctx] = traffic.cal_bank[ctx] != 0;
      window_banks |= static_cast<uint32_t>(traffic.window_bank[ctx]) << ctx;
      cal_banks |= static_cast<uint32_t>(traffic.cal_bank[ctx]) << ctx;
    }
    top_->ctx_window_bank = window_banks;
    top_->ctx_log2_samples = static_cast<uint32_t>(traffic.log2n[0] | traffic.log2n[1] << 4);
    top_->ctx_cal_bank = cal_banks;
    uint32_t detect_enable = 0, ratio = 0, tc = 0, level = 0, est_init = 0;
    for (int ctx = 0; ctx < 2; ++ctx) {
      const Detector &detector = traffic.detector[ctx];
      detector_[ctx] = detector;
      detect_enable |= static_cast<uint32_t>(detector.enable) << ctx;
      ratio |= detector.ratio << (8 * ctx);
      tc |= detector.tc << (4 * ctx);
      level |= (detector.level & 0xFFFF) << (16 * ctx);
      est_init |= detector.est_init << (16 * ctx);
    }
    top_->ctx_intf_enable = detect_enable;
    top_->ctx_intf_ratio = ratio;
    top_->ctx_intf_tc = tc;
    top_->ctx_adc_level = level;
    top_->ctx_est_init = est_init;
    stall_ = traffic.stall;
    for (int lane = 0; lane < kLanes; ++lane) drivers_[lane].set_gap(traffic.gap);

    for (int chirp = 0; chirp < traffic.chirps; ++chirp) {
      ingest::Item header;
      header.ctx = chirp & 1;
      header.chirp = chirp;
      header.slot_pos = chirp % 3;
      header.doppler_index = chirp / 3;
      header.log2n = traffic.log2n[header.ctx];
      unsigned good = random_.chance(0.85) ? 0xF : static_cast<unsigned>(random_.bits(4));
      std::vector<ingest::Item> lanes[kLanes];
      ingest::chirp_items(random_, header, good, lanes);
      for (int lane = 0; lane < kLanes; ++lane) {
        if (traffic.bursts) {
          for (ingest::Item &item : lanes[lane]) {
            if (item.kind != ingest::kSample) continue;
            item.samples = make_burst_samples(random_, 1 << item.log2n,
                                              static_cast<int>(random_.below(kBurstPatterns)),
                                              detector_[item.ctx].level);
          }
        }
        for (const ingest::Item &item : lanes[lane]) queue_item(lane, item);
        if (chirp % 5 == 4) {
          ingest::Item marker = header;
          marker.kind = ingest::kEndFrame;
          queue_item(lane, marker);
        }
      }
    }
  }

  // Stream chirps of both contexts, optionally rewriting one bank of both tables meanwhile
  void run_traffic(const Traffic &traffic, int rewrite_bank) {
    queue_traffic(traffic);

    // Sprinkle table reads and bank rewrites over the traffic
    if (rewrite_bank >= 0) fill_tables(rewrite_bank);
    while (!drivers_[0].idle() || !drivers_[1].idle()) {
      if (table_.idle() && random_.chance(traffic.table_reads * 20)) {
        const bool window = random_.chance(0.5);
        const int bank = static_cast<int>(random_.below(2));
        if (bank != rewrite_bank) {
          read_entry(window ? ingest::kTableRangeWindow : ingest::kTableRxCal, bank,
                     static_cast<int>(random_.below(window ? 1024 : 16)));
        }
      }
      tick();
    }
    settle();
  }

  // Run the detector at the edges of its settings, then random bursts on fixed seeds
  void run_detector_cases() {
    struct Case {
      const char *label;
      int log2n[2];
      Detector detector[2];
    };
    const Case cases[] = {
        {"detector: ratio 3.0 tc 4 and ratio 2.5 tc 2", {6, 4}, {{true, 48, 4, 32768, 600}, {true, 40, 2, 30000, 400}}},
        {"detector: ratio 0 and ratio 255", {5, 6}, {{true, 0, 3, 32768, 500}, {true, 255, 6, 32768, 500}}},
        {"detector: ratio 1 tc 0 and ratio 2.0 tc 15", {4, 7}, {{true, 1, 0, 32768, 700}, {true, 32, 15, 32768, 300}}},
        {"detector: ADC level 1 and 32768", {5, 4}, {{true, 255, 5, 1, 60000}, {true, 255, 5, 32768, 60000}}},
        {"detector: disabled in one context only", {6, 5}, {{false, 48, 4, 100, 600}, {true, 48, 4, 100, 600}}},
        {"detector: estimate starting at 0 and 65535", {4, 5}, {{true, 16, 1, 32768, 0}, {true, 16, 8, 32768, 65535}}},
    };
    for (const Case &detector_case : cases) {
      Traffic traffic = {detector_case.label, {detector_case.log2n[0], detector_case.log2n[1]}, {0, 1}, {1, 0},
                         16, 0.2, 0.2, 0.0};
      traffic.detector[0] = detector_case.detector[0];
      traffic.detector[1] = detector_case.detector[1];
      traffic.bursts = true;
      run_traffic(traffic, -1);
      check_saturation();
    }

    // Random settings and bursts, each seed fixed by the stimulus seed
    for (int round = 0; round < 6; ++round) {
      Traffic traffic = {"detector: random settings and bursts", {4 + static_cast<int>(random_.below(7)), 4 + static_cast<int>(random_.below(7))},
                         {0, 1}, {1, 0}, 10, 0.15, 0.15, 0.0};
      for (Detector &detector : traffic.detector) {
        detector.enable = !random_.chance(0.1);
        detector.ratio = static_cast<uint32_t>(random_.bits(8));
        detector.tc = static_cast<uint32_t>(random_.bits(4));
        detector.level = 1 + static_cast<uint32_t>(random_.below(32768));
        detector.est_init = static_cast<uint32_t>(random_.bits(16));
      }
      run_traffic(traffic, -1);
      check_saturation();
    }
  }

  // Stream both lanes without gaps or stalls and check two samples per cycle
  void measure_rate() {
    Traffic traffic = {"rate without gaps or stalls, detector on, N=512", {9, 9}, {0, 1}, {1, 0}, 8, 0.0, 0.0, 0.0};
    traffic.detector[0] = {true, 48, 4, 30000, 600};
    traffic.detector[1] = {true, 64, 2, 32768, 800};
    traffic.bursts = true;
    queue_traffic(traffic);
    uint64_t cycles = 0, taken = 0;
    while (!drivers_[0].idle() && !drivers_[1].idle()) {
      const uint32_t before = static_cast<uint32_t>(drivers_[0].pending() + drivers_[1].pending());
      tick();
      taken += before - static_cast<uint32_t>(drivers_[0].pending() + drivers_[1].pending());
      ++cycles;
    }
    const double rate = static_cast<double>(taken) / static_cast<double>(cycles);
    checker_.progress("took %.3f samples per cycle over %llu cycles", rate, static_cast<unsigned long long>(cycles));
    checker_.check(rate > 1.99, "input rate %.3f samples per cycle, two expected", rate);
    settle();
  }

  // Reset with samples and a table access in flight, then offer both in the first cycle after it
  void reset_mid_traffic() {
    const Traffic before = {"cut short by a reset", {6, 5}, {0, 1}, {1, 0}, 12, 0.1, 0.3, 0.0};
    queue_traffic(before);
    for (int cycle = 0; cycle < 1500; ++cycle) tick();
    read_entry(ingest::kTableRangeWindow, 0, 5);
    tick();
    checker_.progress("reset in mid-traffic with %zu and %zu beats left", drivers_[0].pending(),
                      drivers_[1].pending());
    top_->rst_n = 0;
    top_->eval();
    for (int lane = 0; lane < kLanes; ++lane) {
      drivers_[lane].clear();
      expected_[lane].clear();
    }
    table_.clear();
    for (int lane = 0; lane < kLanes; ++lane) {
      sat_seen_[lane] = sat_expected_[lane] = 0;
      flag_seen_[lane] = flag_expected_[lane] = adc_seen_[lane] = adc_expected_[lane] = 0;
    }

    // Table contents are undefined after a reset, so write them again with the values the model has
    for (int bank = 0; bank < 2; ++bank) {
      for (int n = 0; n < 1024; ++n) {
        write_entry(ingest::kTableRangeWindow, bank, n, static_cast<uint16_t>(tables_.range_window[bank][n]));
      }
      for (int rx = 0; rx < 16; ++rx) {
        write_entry(ingest::kTableRxCal, bank, rx, ingest::pack_iq(tables_.rx_cal[bank][rx]));
      }
    }
    const Traffic after = {"first cycle after the reset", {7, 4}, {1, 0}, {0, 0}, 10, 0.2, 0.2, 0.0};
    queue_traffic(after);
    for (int cycle = 0; cycle < 4; ++cycle) tick();
    table_.offer_now();
    for (int lane = 0; lane < kLanes; ++lane) drivers_[lane].offer_now();
    top_->rst_n = 1;
    settle();
    read_back(0);
    settle();
  }

  // Flush in mid-channel, as an abort does: items offered during it are dropped, at most the two items
  // of the output skid still leave, and the traffic after it is bit-exact
  void flush_mid_traffic() {
    check_saturation();
    const Traffic before = {"cut short by a flush", {6, 8}, {0, 1}, {1, 0}, 12, 0.1, 0.2, 0.0};
    queue_traffic(before);
    for (int cycle = 0; cycle < 900; ++cycle) tick();
    for (int lane = 0; lane < kLanes; ++lane) {
      drivers_[lane].clear();
      expected_[lane].clear();
      ingest::Item junk;
      junk.kind = ingest::kEmpty;
      drivers_[lane].push(junk);
    }
    checker_.progress("flush with the lanes in mid-channel");
    top_->flush = 1;
    flushing_ = true;
    for (int cycle = 0; cycle < 40; ++cycle) tick();
    checker_.check(drivers_[0].idle() && drivers_[1].idle(), "items offered during the flush were not taken");
    top_->flush = 0;
    for (int cycle = 0; cycle < 100; ++cycle) tick();
    flushing_ = false;
    for (int lane = 0; lane < kLanes; ++lane) {
      checker_.check(stale_[lane] <= 2, "lane %d: %d items left the lane after the flush", lane, stale_[lane]);
      checker_.progress("lane %d: %d items left the skid after the flush", lane, stale_[lane]);
      sat_seen_[lane] = sat_expected_[lane] = 0;
      flag_seen_[lane] = flag_expected_[lane] = adc_seen_[lane] = adc_expected_[lane] = 0;
    }
    const Traffic after = {"after the flush", {5, 7}, {1, 0}, {0, 1}, 8, 0.1, 0.2, 0.0};
    run_traffic(after, -1);
    check_saturation();
  }

  // Nothing may come out once every item has been seen
  void check_quiet() {
    stall_ = 0.0;
    bool extra = false;
    for (int cycle = 0; cycle < 200; ++cycle) {
      tick();
      extra = extra || top_->out_valid != 0;
    }
    checker_.check(!extra, "output after the last expected item");
  }

  void receive(int lane) {
    if (flushing_) {
      ++stale_[lane];
      return;
    }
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
    const size_t n = expected.received;
    const size_t length = expected.samples.size();
    const uint32_t index = ingest::field(top_->out_index, lane, 10);
    const bool first = ingest::field(top_->out_first, lane, 1);
    const bool last = ingest::field(top_->out_last, lane, 1);
    const uint32_t word = ingest::field(top_->out_sample, lane, 32);
    const int64_t re = hr_unit::sign_extend(word & 0xFFFF, 16);
    const int64_t im = hr_unit::sign_extend(word >> 16, 16);
    const hr::Cplx &model = expected.samples[n];
    checker_.check(rx == item.rx && index == n && first == (n == 0) && last == (n == length - 1),
                   "lane %d chirp %d: sample %zu of rx %d has index %u rx %d first %d last %d", lane, item.chirp, n,
                   item.rx, index, rx, first, last);
    checker_.check(re == model.re && im == model.im,
                   "lane %d chirp %d rx %d sample %zu: (%lld, %lld), model (%lld, %lld)",
                   lane, item.chirp, item.rx, n, static_cast<long long>(re), static_cast<long long>(im),
                   static_cast<long long>(model.re), static_cast<long long>(model.im));
    if (++expected.received == length) expected_[lane].pop_front();
  }

  std::unique_ptr<Vtb> top_;
  hr_unit::Checker checker_;
  hr_unit::Random random_;
  ingest::LaneDriver drivers_[kLanes];
  ingest::TablePort table_;
  std::deque<Expected> expected_[kLanes];
  hr::Tables tables_;
  bool window_bank_[2] = {false, false};
  bool cal_bank_[2] = {false, false};
  double stall_ = 0.0;
  bool flushing_ = false;
  int stale_[kLanes] = {0, 0};
  uint64_t sat_seen_[kLanes] = {0, 0};
  uint64_t sat_expected_[kLanes] = {0, 0};
  uint64_t flag_seen_[kLanes] = {0, 0};
  uint64_t flag_expected_[kLanes] = {0, 0};
  uint64_t adc_seen_[kLanes] = {0, 0};
  uint64_t adc_expected_[kLanes] = {0, 0};
  Detector detector_[2];
  uint64_t quiet_ = 0;
  ingest::Coverage coverage_{{"table read waiting behind a stalled sample",
                              "table write while the lane is stalled",
                              "table read in a stalled lane with no sample waiting",
                              "sample pushed into a full taper queue",
                              "channel end flushing a partly filled taper queue"}};
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}

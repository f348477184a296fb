// Conditioner testbench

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

struct Traffic {
  const char *label;
  int log2n[2];
  int window_bank[2];
  int cal_bank[2];
  int chirps;
  double gap;
  double stall;
  double table_reads;
};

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
    measure_rate();
    check_saturation();
    reset_mid_traffic();
    check_quiet();

    check_saturation();
    coverage_.report(checker_);
    checker_.progress("%llu table reads checked", static_cast<unsigned long long>(table_.reads_checked()));
    return checker_.finish();
  }

 private:
  // Assert reset with a falling edge so the asynchronous reset acts before the first clock
  void reset() {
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
      desc.intf_enable = false;
      hr::ChainCounts counts;
      expected.samples = hr::condition_channel(item.samples, static_cast<uint32_t>(item.rx), desc, tables_, &counts);
      sat_expected_[lane] += counts.cal_saturation;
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
    top_->ctx_cal_bank = cal_banks;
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

  // Stream both lanes without gaps or stalls and check two samples per cycle
  void measure_rate() {
    const Traffic traffic = {"rate without gaps or stalls, N=512", {9, 9}, {0, 1}, {1, 0}, 8, 0.0, 0.0, 0.0};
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
    sat_seen_[0] = sat_seen_[1] = 0;
    sat_expected_[0] = sat_expected_[1] = 0;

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
  uint64_t sat_seen_[kLanes] = {0, 0};
  uint64_t sat_expected_[kLanes] = {0, 0};
  uint64_t quiet_ = 0;
  ingest::Coverage coverage_{{"table read waiting behind a stalled sample",
                              "table write while the lane is stalled",
                              "table read in a stalled lane with no sample waiting"}};
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}

// Ingest chain testbench

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <type_traits>
#include <vector>

#include "Vtb.h"
#include "hr_model.h"
#include "hr_unit.h"
#include "ingest_lanes.h"

namespace {

constexpr uint64_t kCycleLimit = 6'000'000;
constexpr uint64_t kQuietLimit = 50'000;
constexpr int kLanes = 2;
constexpr int kRowWords = 16;

enum class Ready { kRandom, kPeriodic };

struct FrameSetup {
  const char *label;
  int ctx;
  int log2n;
  int kept;
  int tx;
  int log2d;
  uint32_t scale;
  int shift;
  int window_bank;
  int cal_bank;
  uint64_t base;
  int tag;
  double missing;
  double gap;
  double cmd_ready;
  double beat_ready;
  Ready ready;
  bool measure;
  uint64_t reset_after;
  unsigned mmic_mask;
  bool hold_at_end;
};

struct Frame {
  FrameSetup setup;
  hr::Descriptor desc;
  std::vector<ingest::Item> lanes[kLanes];
  std::map<uint64_t, std::array<uint32_t, kRowWords>> rows;
  uint64_t cal_saturation = 0;
  uint64_t range_saturation = 0;
  uint64_t size = 0;
  size_t commands = 0;
  size_t skipped_channels = 0;
  bool pushed = false;
  bool closed = false;
  bool aborted = false;
};

struct Command {
  uint64_t address;
  int frame;
};

class Bench {
 public:
  Bench()
      : top_(std::make_unique<Vtb>()),
        checker_("ingest_chain", kCycleLimit),
        random_(ingest::stimulus_seed(0x494e4743)) {}

  ~Bench() { top_->final(); }

  int run() {
    reset();
    checker_.progress("load both banks of both tables");
    for (int bank = 0; bank < 2; ++bank) fill_tables(bank);
    while (!table_.idle()) tick();

    // Frames follow each other on the lanes, and a context is reused only after its tag closes
    const FrameSetup setups[] = {
        {"A: N=64 K=32 T=2 D=16", 0, 6, 32, 2, 4, 0x02A, 2, 0, 1, 0x1000'0000, 0, 0.15, 0.2, 0.5, 0.4,
         Ready::kRandom, false, 0, 0xF, false},
        {"B: N=128 K=64 T=3 D=16", 1, 7, 64, 3, 4, 0x055, 4, 1, 0, 0x2340'0000, 1, 0.2, 0.3, 0.3, 0.3,
         Ready::kRandom, false, 0, 0xF, false},
        {"C: N=256 K=256 T=1 D=16", 0, 8, 256, 1, 4, 0x0F0, 1, 1, 1, 0x0080'1000, 0, 0.1, 0.1, 0.7, 0.25,
         Ready::kRandom, false, 0, 0xF, false},
        {"D: N=16 K=16 T=4 D=32, nothing on lane 0", 1, 4, 16, 4, 5, 0x000, 0, 0, 0, 0x7F'FFF0'0000, 1, 0.3, 0.3,
         0.2, 0.6, Ready::kRandom, false, 0, 0xC, true},
        {"E: N=1024 K=512 T=1 D=16", 0, 10, 512, 1, 4, 0x3FF, 0, 0, 1, 0x0400'0000, 0, 0.1, 0.1, 0.08, 0.9,
         Ready::kRandom, false, 0, 0xF, false},
        {"F: N=32 K=16 T=12 D=16", 1, 5, 16, 12, 4, 0x015, 3, 1, 0, 0x0500'0000, 1, 0.2, 0.2, 0.9, 0.9,
         Ready::kRandom, false, 0, 0xF, false},
        {"G: N=16 K=16 T=4 D=256", 0, 4, 16, 4, 8, 0x005, 0, 1, 1, 0x00'1234'5000, 0, 0.2, 0.1, 0.9, 0.9,
         Ready::kRandom, false, 0, 0xF, false},
        {"H: cut short by a reset", 0, 7, 48, 2, 4, 0x011, 2, 1, 1, 0x0580'0000, 0, 0.1, 0.1, 0.5, 0.5,
         Ready::kRandom, false, 20'000, 0xF, false},
        {"I: first frame after the reset", 1, 6, 64, 3, 4, 0x02A, 1, 0, 1, 0x05C0'0000, 1, 0.1, 0.1, 0.5, 0.5,
         Ready::kRandom, false, 0, 0xF, false},
        {"J: rate at K=N=256, memory ready every fourth cycle", 0, 8, 256, 1, 4, 0x0FF, 0, 0, 0, 0x0600'0000, 0,
         0.0, 0.0, 0.25, 0.25, Ready::kPeriodic, true, 0, 0xF, false},
        {"K: rate at K=N=256, memory ready on 25 % of cycles at random", 1, 8, 256, 1, 4, 0x0FF, 0, 0, 0,
         0x0700'0000, 1, 0.0, 0.0, 0.25, 0.25, Ready::kRandom, true, 0, 0xF, false},
    };
    for (const FrameSetup &setup : setups) frames_.push_back(build_frame(setup));

    for (size_t index = 0; index < frames_.size(); ++index) {
      const FrameSetup &setup = frames_[index].setup;
      if (setup.reset_after != 0) wait_for_all();
      wait_for_context(setup.ctx);
      push_frame(static_cast<int>(index));
      if (setup.reset_after != 0) reset_mid_traffic(setup.reset_after);
    }
    wait_for_all();
    check_quiet();
    check_image();
    coverage_.report(checker_);
    return checker_.finish();
  }

 private:
  // Assert reset with a falling edge so the asynchronous reset acts before the first clock
  void reset() {
    top_->in_valid = 0;
    top_->wr_cmd_ready = 0;
    top_->wr_beat_ready = 0;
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

  // Reset with a frame in flight, then load the tables again from the first cycle after it,
  // because their contents are undefined after a reset
  void reset_mid_traffic(uint64_t cycles) {
    const uint64_t cal_before = cal_seen_;
    const uint64_t range_before = range_seen_;
    for (uint64_t cycle = 0; cycle < cycles; ++cycle) tick();
    checker_.progress("reset in mid-traffic with %zu and %zu beats left", drivers_[0].pending(),
                      drivers_[1].pending());
    top_->rst_n = 0;
    top_->eval();
    for (int ctx = 0; ctx < 2; ++ctx) {
      if (context_frame_[ctx] < 0) continue;
      Frame &frame = frames_[context_frame_[ctx]];
      frame.aborted = true;
      const auto low = image_.lower_bound(frame.setup.base);
      image_.erase(low, image_.lower_bound(frame.setup.base + frame.size));
      context_frame_[ctx] = -1;
    }
    for (int lane = 0; lane < kLanes; ++lane) drivers_[lane].clear();
    commands_.clear();
    beats_.clear();
    beat_index_ = 0;
    table_.clear();
    for (int bank = 0; bank < 2; ++bank) {
      for (int n = 0; n < 1024; ++n) {
        ingest::TableRequest request{ingest::kTableRangeWindow, bank, true, n,
                                     static_cast<uint16_t>(tables_.range_window[bank][n])};
        table_.push(request, 0);
      }
      for (int rx = 0; rx < 16; ++rx) {
        ingest::TableRequest request{ingest::kTableRxCal, bank, true, rx, ingest::pack_iq(tables_.rx_cal[bank][rx])};
        table_.push(request, 0);
      }
    }
    for (int cycle = 0; cycle < 4; ++cycle) tick();
    cal_seen_ = cal_before;
    range_seen_ = range_before;
    table_.offer_now();
    top_->rst_n = 1;
    while (!table_.idle()) tick();
  }

  bool ready(double probability) {
    if (ready_ == Ready::kPeriodic) return checker_.cycles() % 4 == 0;
    return random_.chance(probability);
  }

  void tick() {
    ingest::drive_lanes(top_.get(), drivers_, random_);
    table_.drive(top_.get(), random_);

    // Hold the commands off once lane 1 has taken the last beat of a marked frame, so that the
    // frame closes while lane 0 has row commands of the next frame queued
    if (hold_after_ != 0 && drivers_[1].taken_total() >= hold_after_) {
      command_hold_ = 3000;
      hold_after_ = 0;
    }
    const bool command_hold = command_hold_ > 0;
    if (command_hold) --command_hold_;

    // Hold the memory side off now and then for a long stretch
    if (hold_ == 0 && !measuring_ && ready_ == Ready::kRandom && random_.chance(0.0005)) {
      hold_ = 200 + random_.below(1500);
    }
    const bool hold = hold_ > 0;
    if (hold) --hold_;
    top_->wr_cmd_ready = !hold && !command_hold && ready(cmd_ready_);
    top_->wr_beat_ready = !hold && ready(beat_ready_);
    top_->clk = 0;
    top_->eval();
    coverage_.sample(top_->cover_events);

    const uint32_t taken = top_->in_valid & top_->in_ready;
    if (top_->wr_cmd_valid && top_->wr_cmd_ready) on_command();
    if (top_->wr_beat_valid && top_->wr_beat_ready) on_beat();
    if (top_->tag_close_valid) on_close();
    for (int lane = 0; lane < kLanes; ++lane) {
      cal_seen_ += top_->cal_saturation >> lane & 1;
      // Both contexts of the lane count toward the total
      range_seen_ += ingest::field(top_->fft_saturation, 2 * lane, 4) +
                     ingest::field(top_->fft_saturation, 2 * lane + 1, 4) + (top_->cube_saturation >> lane & 1);
      if (taken >> lane & 1) {
        if (first_accept_[lane] == 0) first_accept_[lane] = checker_.cycles();
        last_accept_[lane] = checker_.cycles();
        ++accepted_[lane];
      }
      if (!(top_->fft_enable >> lane & 1)) ++fft_stalls_[lane];
    }
    const bool moved = taken || (top_->wr_beat_valid && top_->wr_beat_ready) || top_->tag_close_valid;
    table_.sample(top_.get(), checker_);

    top_->clk = 1;
    top_->eval();
    for (int lane = 0; lane < kLanes; ++lane) {
      if (taken >> lane & 1) drivers_[lane].taken();
    }
    checker_.count_cycle();
    quiet_ = moved || hold || command_hold ? 0 : quiet_ + 1;
    if (quiet_ > kQuietLimit) {
      std::printf("FAIL ingest_chain: no progress for %llu cycles\n", static_cast<unsigned long long>(kQuietLimit));
      std::exit(1);
    }
  }

  void fill_tables(int bank) {
    for (int n = 0; n < 1024; ++n) {
      // Keep most weights near unity so that the spectra stay meaningful
      const int16_t weight = random_.chance(0.1) ? static_cast<int16_t>(random_.bits(16))
                                                 : static_cast<int16_t>(24000 + random_.below(8767));
      tables_.range_window[bank][n] = weight;
      ingest::TableRequest request{ingest::kTableRangeWindow, bank, true, n, static_cast<uint16_t>(weight)};
      table_.push(request, 0);
    }
    for (int rx = 0; rx < 16; ++rx) {
      hr::Cplx cal{static_cast<int64_t>(random_.below(32768)) - 16384,
                   static_cast<int64_t>(random_.below(32768)) - 16384};
      if (rx % 5 == 0) cal = {32767, -32768};
      tables_.rx_cal[bank][rx] = cal;
      ingest::TableRequest request{ingest::kTableRxCal, bank, true, rx, ingest::pack_iq(cal)};
      table_.push(request, 0);
    }
  }

  // Generate the chirps of a frame and the rows they must leave in its buffer
  Frame build_frame(const FrameSetup &setup) {
    Frame frame;
    frame.setup = setup;
    hr::Descriptor &desc = frame.desc;
    desc.log2_samples = static_cast<uint32_t>(setup.log2n);
    desc.kept_bins = static_cast<uint32_t>(setup.kept);
    desc.tx_count = static_cast<uint32_t>(setup.tx);
    desc.log2_doppler = static_cast<uint32_t>(setup.log2d);
    desc.range_scale = setup.scale;
    desc.range_shift = static_cast<uint32_t>(setup.shift);
    desc.bank_range_window = setup.window_bank != 0;
    desc.bank_rx_cal = setup.cal_bank != 0;
    desc.intf_enable = false;
    const uint32_t channels = desc.channels();
    const uint32_t doppler = desc.doppler();
    frame.size = uint64_t{desc.kept_bins} * channels * doppler * 4;

    for (uint32_t chirp = 0; chirp < desc.chirps(); ++chirp) {
      ingest::Item header;
      header.ctx = setup.ctx;
      header.chirp = static_cast<int>(chirp);
      header.slot_pos = static_cast<int>(chirp % desc.tx_count);
      header.doppler_index = static_cast<int>(chirp / desc.tx_count);
      header.log2n = setup.log2n;
      unsigned good = setup.mmic_mask;
      if (random_.chance(setup.missing)) good &= random_.chance(0.3) ? 0 : static_cast<unsigned>(random_.bits(4));
      std::vector<ingest::Item> lanes[kLanes];
      ingest::chirp_items(random_, header, good, lanes);
      for (int mmic = 0; mmic < 4; ++mmic) frame.skipped_channels += (good >> mmic & 1) ? 0 : 4;

      for (int lane = 0; lane < kLanes; ++lane) {
        for (const ingest::Item &item : lanes[lane]) {
          frame.lanes[lane].push_back(item);
          if (item.kind != ingest::kSample) continue;
          hr::ChainCounts counts;
          const std::vector<hr::Cplx> conditioned =
              hr::condition_channel(item.samples, static_cast<uint32_t>(item.rx), desc, tables_, &counts);
          const std::vector<hr::Cplx> kept = hr::range_channel(conditioned, desc, &counts);
          frame.cal_saturation += counts.cal_saturation;
          frame.range_saturation += counts.range_saturation;
          const uint64_t v = 16 * static_cast<uint64_t>(item.slot_pos) + static_cast<uint64_t>(item.rx);
          for (uint32_t group = 0; group < desc.groups(); ++group) {
            const uint64_t d = static_cast<uint64_t>(item.doppler_index);
            const uint64_t address = setup.base + ((uint64_t{group} * channels + v) * doppler + d) * 64;
            std::array<uint32_t, kRowWords> row{};
            for (int bin = 0; bin < kRowWords; ++bin) row[bin] = ingest::pack_iq(kept[16 * group + bin]);
            checker_.check(frame.rows.emplace(address, row).second, "frame %s: two rows at 0x%llx", setup.label,
                           static_cast<unsigned long long>(address));
          }
        }
      }
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      ingest::Item marker;
      marker.kind = ingest::kEndFrame;
      marker.ctx = setup.ctx;
      marker.chirp = static_cast<int>(desc.chirps() - 1);
      frame.lanes[lane].push_back(marker);
    }
    return frame;
  }

  void wait_for_context(int ctx) {
    while (context_frame_[ctx] >= 0) tick();
  }

  void wait_for_all() {
    while (context_frame_[0] >= 0 || context_frame_[1] >= 0) tick();
  }

  // Program the context and start the frame on both lanes
  void push_frame(int index) {
    Frame &frame = frames_[index];
    const FrameSetup &setup = frame.setup;
    const int ctx = setup.ctx;
    checker_.progress("frame %s in context %d, %zu rows, %zu channels skipped", setup.label, ctx, frame.rows.size(),
                      frame.skipped_channels);
    auto put = [ctx](auto &port, uint64_t value, int width) {
      const uint64_t mask = ((uint64_t{1} << width) - 1) << (ctx * width);
      port = static_cast<std::remove_reference_t<decltype(port)>>((port & ~mask) | (value << (ctx * width) & mask));
    };
    put(top_->ctx_log2_samples, static_cast<uint64_t>(setup.log2n), 4);
    put(top_->ctx_kept_bins, static_cast<uint64_t>(setup.kept), 10);
    put(top_->ctx_tx_count, static_cast<uint64_t>(setup.tx), 4);
    put(top_->ctx_log2_doppler, static_cast<uint64_t>(setup.log2d), 4);
    put(top_->ctx_range_scale, setup.scale, 10);
    put(top_->ctx_range_shift, static_cast<uint64_t>(setup.shift), 4);
    put(top_->ctx_window_bank, static_cast<uint64_t>(setup.window_bank), 1);
    put(top_->ctx_cal_bank, static_cast<uint64_t>(setup.cal_bank), 1);
    put(top_->ctx_cube_base, setup.base >> 12, 28);
    put(top_->ctx_cube_tag, static_cast<uint64_t>(setup.tag), 6);
    context_frame_[ctx] = index;
    tag_frame_[setup.tag] = index;
    frame.pushed = true;

    // Run a measured frame alone, with full lanes
    if (setup.measure) wait_for_all_other(ctx);
    cmd_ready_ = setup.cmd_ready;
    beat_ready_ = setup.beat_ready;
    ready_ = setup.ready;
    for (int lane = 0; lane < kLanes; ++lane) {
      drivers_[lane].set_gap(setup.gap);
      for (const ingest::Item &item : frame.lanes[lane]) drivers_[lane].push(item);
    }
    if (setup.hold_at_end) hold_after_ = drivers_[1].taken_total() + drivers_[1].pending();
    if (setup.measure) measure_rate(frame);
  }

  // Report the rate at which the lanes are taken while the frame streams in
  void measure_rate(const Frame &frame) {
    const FrameSetup &setup = frame.setup;
    for (int lane = 0; lane < kLanes; ++lane) {
      first_accept_[lane] = 0;
      accepted_[lane] = 0;
      fft_stalls_[lane] = 0;
    }
    measuring_ = true;
    while (!drivers_[0].idle() || !drivers_[1].idle()) tick();
    measuring_ = false;
    double slowest = 2.0;
    for (int lane = 0; lane < kLanes; ++lane) {
      const uint64_t span = last_accept_[lane] - first_accept_[lane] + 1;
      const double rate = static_cast<double>(accepted_[lane]) / static_cast<double>(span);
      slowest = std::min(slowest, rate);
      size_t beats = 0;
      for (const ingest::Item &item : frame.lanes[lane]) beats += std::max<size_t>(item.samples.size(), 1);
      checker_.check(accepted_[lane] == beats, "lane %d took %llu items of a measured frame, %zu sent", lane,
                     static_cast<unsigned long long>(accepted_[lane]), beats);
      checker_.progress("lane %d took %llu items in %llu cycles (%.3f per cycle), FFT enable low in %llu cycles", lane,
                        static_cast<unsigned long long>(accepted_[lane]), static_cast<unsigned long long>(span), rate,
                        static_cast<unsigned long long>(fft_stalls_[lane]));
    }
    if (setup.ready == Ready::kPeriodic) {
      checker_.check(slowest > 0.97, "lane rate %.3f with the memory ready every fourth cycle", slowest);
    }
  }

  void wait_for_all_other(int ctx) {
    while (context_frame_[1 - ctx] >= 0 || !drivers_[0].idle() || !drivers_[1].idle()) tick();
  }

  void on_command() {
    const uint64_t address = top_->wr_cmd_address;
    const int tag = static_cast<int>(top_->wr_cmd_tag);
    checker_.check(top_->wr_cmd_beats_minus_one == 1, "command at 0x%llx has %u beats",
                   static_cast<unsigned long long>(address),
                   static_cast<unsigned>(top_->wr_cmd_beats_minus_one) + 1);
    const auto found = tag_frame_.find(tag);
    int index = -1;
    if (found != tag_frame_.end() && !frames_[found->second].closed) index = found->second;
    if (checker_.check(index >= 0, "command at 0x%llx with tag %d of no open frame",
                       static_cast<unsigned long long>(address),
                       tag)) {
      Frame &frame = frames_[index];
      checker_.check(address >= frame.setup.base && address + 64 <= frame.setup.base + frame.size && address % 64 == 0,
                     "frame %s: command at 0x%llx outside its buffer", frame.setup.label,
                     static_cast<unsigned long long>(address));
      ++frame.commands;
    }
    commands_.push_back({address, index});
    pair_beats();
  }

  void on_beat() {
    std::array<uint32_t, 8> data{};
    for (int word = 0; word < 8; ++word) data[word] = top_->wr_beat_data[word];
    beats_.push_back({data, top_->wr_beat_last != 0});
    pair_beats();
  }

  // Write beats into the image in command order
  void pair_beats() {
    while (!commands_.empty() && !beats_.empty()) {
      const Command &command = commands_.front();
      const auto &[data, last] = beats_.front();
      checker_.check(last == (beat_index_ == 1), "beat %d of the burst at 0x%llx has last %d", beat_index_,
                     static_cast<unsigned long long>(command.address), last);
      for (int word = 0; word < 8; ++word) {
        const uint64_t address =
            command.address + 32 * static_cast<uint64_t>(beat_index_) + 4 * static_cast<uint64_t>(word);
        checker_.check(image_.emplace(address, data[word]).second, "word at 0x%llx written twice",
                       static_cast<unsigned long long>(address));
      }
      beats_.pop_front();
      if (++beat_index_ == 2) {
        beat_index_ = 0;
        commands_.pop_front();
      }
    }
  }

  void on_close() {
    const int tag = static_cast<int>(top_->tag_close_tag);
    const int ctx = static_cast<int>(top_->tag_close_ctx);
    const int index = context_frame_[ctx];
    if (!checker_.check(index >= 0, "tag %d closed for context %d with no frame", tag, ctx)) return;
    Frame &frame = frames_[index];
    checker_.check(tag == frame.setup.tag, "frame %s closed with tag %d", frame.setup.label, tag);
    checker_.check(frame.commands == frame.rows.size() && !frame.closed,
                   "frame %s closed after %zu of %zu commands", frame.setup.label, frame.commands, frame.rows.size());
    frame.closed = true;
    context_frame_[ctx] = -1;
    checker_.progress("frame %s closed at cycle %llu", frame.setup.label,
                      static_cast<unsigned long long>(checker_.cycles()));
  }

  // Nothing may come out once every frame is closed
  void check_quiet() {
    while (!commands_.empty() || !beats_.empty()) tick();
    bool extra = false;
    for (int cycle = 0; cycle < 500; ++cycle) {
      tick();
      extra = extra || top_->wr_cmd_valid || top_->wr_beat_valid || top_->tag_close_valid;
    }
    checker_.check(!extra, "write or close after the last frame");
  }

  // Compare every buffer with the model, word by word
  void check_image() {
    uint64_t cal_expected = 0, range_expected = 0;
    size_t words_expected = 0;
    for (const Frame &frame : frames_) {
      if (frame.aborted) continue;
      checker_.check(frame.closed, "frame %s never closed", frame.setup.label);
      size_t mismatches = 0;
      for (const auto &[address, row] : frame.rows) {
        for (int bin = 0; bin < kRowWords; ++bin) {
          const auto found = image_.find(address + 4 * static_cast<uint64_t>(bin));
          const bool present = found != image_.end();
          const bool good = present && found->second == row[bin];
          if (!good && ++mismatches > 8) continue;
          checker_.check(good, "frame %s: bin %d of the row at 0x%llx is %s0x%08x, model 0x%08x", frame.setup.label,
                         bin, static_cast<unsigned long long>(address), present ? "" : "missing ",
                         present ? found->second : 0, row[bin]);
        }
      }
      words_expected += kRowWords * frame.rows.size();
      cal_expected += frame.cal_saturation;
      range_expected += frame.range_saturation;
    }
    checker_.check(image_.size() == words_expected, "%zu words written, %zu expected", image_.size(), words_expected);
    checker_.check(cal_seen_ == cal_expected, "calibration events %llu, model %llu",
                   static_cast<unsigned long long>(cal_seen_), static_cast<unsigned long long>(cal_expected));
    checker_.check(range_seen_ == range_expected, "range events %llu, model %llu",
                   static_cast<unsigned long long>(range_seen_), static_cast<unsigned long long>(range_expected));
    checker_.progress("%zu words in the image, saturation events %llu calibration and %llu range",
                      image_.size(), static_cast<unsigned long long>(cal_seen_),
                      static_cast<unsigned long long>(range_seen_));
  }

  std::unique_ptr<Vtb> top_;
  hr_unit::Checker checker_;
  hr_unit::Random random_;
  ingest::LaneDriver drivers_[kLanes];
  ingest::TablePort table_;
  hr::Tables tables_;
  std::vector<Frame> frames_;
  int context_frame_[2] = {-1, -1};
  std::map<int, int> tag_frame_;
  std::deque<Command> commands_;
  std::deque<std::pair<std::array<uint32_t, 8>, bool>> beats_;
  int beat_index_ = 0;
  std::map<uint64_t, uint32_t> image_;
  double cmd_ready_ = 1.0;
  double beat_ready_ = 1.0;
  Ready ready_ = Ready::kRandom;
  uint64_t hold_ = 0;
  uint64_t hold_after_ = 0;
  uint64_t command_hold_ = 0;
  bool measuring_ = false;
  uint64_t quiet_ = 0;
  uint64_t cal_seen_ = 0;
  uint64_t range_seen_ = 0;
  uint64_t first_accept_[kLanes] = {0, 0};
  uint64_t last_accept_[kLanes] = {0, 0};
  uint64_t accepted_[kLanes] = {0, 0};
  uint64_t fft_stalls_[kLanes] = {0, 0};
  ingest::Coverage coverage_{{"range FFT output held by the cube writer",
                              "one lane past an end of frame before the other",
                              "row command waiting for the issue queue", "tag close beside a waiting row command"}};
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}

// Raw capture testbench

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"
#include "ingest_lanes.h"

namespace {

constexpr uint64_t kCycleLimit = 3'000'000;
constexpr uint64_t kQuietLimit = 60'000;
constexpr int kLanes = 2;
constexpr int kTagRaw = 2;
constexpr int kTagCubeB = 1;
constexpr int kBurstBeats = 8;
constexpr uint64_t kRegionSpacing = uint64_t{1} << 20;

// One item on a readout lane, as the aligner sends it
struct TapBeat {
  ingest::Beat beat;
  bool capture = false;
  uint64_t step = 0;  // chirp in sequence order, which both lanes start together
};

struct FrameSetup {
  int ctx;
  int log2n;
  int chirps;
  int raw_first;
  int raw_count;
  double all_good;
};

// A frame in flight and the raw image it must leave
struct Frame {
  FrameSetup setup;
  int number = 0;
  uint64_t raw_address = 0;
  int buffer = 0;
  std::vector<uint32_t> image;  // expected words, capture-major as in DRAM
  std::vector<bool> written;
};

struct Burst {
  uint64_t address = 0;
  bool drop = false;
};

// Range FFT output item on a lane
struct RangeItem {
  int kind = ingest::kSample;
  int ctx = 0;
  int rx = 0;
  int bin = 0;
  bool last = false;
};

class Bench {
 public:
  Bench() : top_(std::make_unique<Vtb>()), checker_("cube_writer", kCycleLimit), random_(ingest::stimulus_seed(0x52415743)) {}

  ~Bench() { top_->final(); }

  int run() {
    reset();

    checker_.progress("layout: sizes N=16 to 1024, memory always ready, lanes without gaps");
    ready_ = 1.0;
    gap_ = 0.0;
    latency_ = 20;
    const FrameSetup layout[] = {
        {0, 4, 24, 2, 16, 0.6}, {1, 5, 10, 0, 10, 0.5}, {0, 6, 8, 3, 5, 0.5},
        {1, 8, 6, 1, 4, 0.6},   {0, 10, 3, 0, 3, 0.3},  {1, 4, 16, 0, 0, 0.5},
    };
    for (const FrameSetup &setup : layout) run_frame(setup, true);

    checker_.progress("keep-up: N=1024, 16 captures on both lanes back to back, memory always ready");
    run_frame({0, 10, 16, 0, 16, 1.0}, true);
    checker_.check(!truncated_seen_, "a capture ended early although the memory was always ready");

    checker_.progress("random: gaps, memory stalls and response latency, two frames overlapping");
    ready_ = 0.7;
    gap_ = 0.2;
    latency_ = 60;
    for (int round = 0; round < 4; ++round) {
      const int log2n = 4 + static_cast<int>(random_.below(5));
      const int chirps = 4 + static_cast<int>(random_.below(8));
      const int first = static_cast<int>(random_.below(static_cast<uint64_t>(chirps)));
      const int count = static_cast<int>(random_.below(static_cast<uint64_t>(std::min(chirps - first, 16) + 1)));
      const int log2n_next = 4 + static_cast<int>(random_.below(5));
      queue_frame({0, log2n, chirps, first, count, 0.5});
      queue_frame({1, log2n_next, chirps, 0, std::min(chirps, 16), 0.5});
      finish_frames(false);
    }

    checker_.progress("truncation: the memory holds the raw writes back for long stretches");
    truncated_seen_ = false;
    ready_ = 1.0;
    gap_ = 0.0;
    latency_ = 20;
    stall_every_ = 3000;
    stall_length_ = 2500;
    run_frame({0, 8, 16, 0, 16, 0.5}, true);
    run_frame({1, 10, 4, 0, 4, 0.5}, true);
    checker_.check(truncated_seen_, "no capture ended early under memory stalls");
    stall_every_ = 0;

    checker_.progress("abort in mid-capture, then a clean frame");
    abort_frame({0, 9, 8, 0, 8, 0.7});
    run_frame({1, 6, 6, 0, 6, 0.6}, true);

    checker_.progress("cube rows around a flush");
    flush_cube_rows();

    checker_.progress("%llu raw words checked, %llu bursts, %llu cycles", static_cast<unsigned long long>(words_checked_),
                      static_cast<unsigned long long>(bursts_), static_cast<unsigned long long>(checker_.cycles()));
    coverage_.report(checker_);
    return checker_.finish();
  }

 private:
  void reset() {
    top_->in_valid = 0;
    top_->flush = 0;
    top_->raw_cmd_ready = 0;
    top_->raw_beat_ready = 0;
    top_->raw_tag_readable = 0;
    top_->range_valid = 0;
    top_->cube_cmd_ready = 1;
    top_->cube_beat_ready = 1;
    top_->ctx_cube_base = uint64_t{0x10000} | uint64_t{0x20000} << 28;
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int cycle = 0; cycle < 5; ++cycle) tick();
    top_->rst_n = 1;
    for (int cycle = 0; cycle < 3; ++cycle) tick();
    tag_closed_ = false;
  }

  // Build the items of a frame as the readout sends them: each lane reads the RX of its good MMICs
  // and sends an empty marker when it has none
  void queue_frame(const FrameSetup &setup) {
    Frame frame;
    frame.setup = setup;
    frame.number = frames_started_++;
    frame.raw_address = (uint64_t{0x4000} << 12) + kRegionSpacing * static_cast<uint64_t>(frame.number);
    frame.buffer = setup.ctx;
    const int length = 1 << setup.log2n;
    frame.image.assign(static_cast<size_t>(setup.raw_count) * 16 * length, 0);
    frame.written.assign(frame.image.size(), false);

    top_->ctx_log2_samples = set_field(top_->ctx_log2_samples, setup.ctx, 4, setup.log2n);
    top_->ctx_raw_first = set_field(top_->ctx_raw_first, setup.ctx, 10, setup.raw_first);
    top_->ctx_cube_tag = set_field(top_->ctx_cube_tag, setup.ctx, 6, frame.buffer == 1 ? kTagCubeB : 0);
    set_raw_address(setup.ctx, frame.raw_address >> 12);

    for (int chirp = 0; chirp < setup.chirps; ++chirp) {
      ++step_;
      const bool capture = chirp >= setup.raw_first && chirp < setup.raw_first + setup.raw_count;
      const unsigned good = random_.chance(setup.all_good) ? 0xF : static_cast<unsigned>(random_.bits(4));
      for (int lane = 0; lane < kLanes; ++lane) {
        ingest::Item item;
        item.ctx = setup.ctx;
        item.chirp = chirp;
        item.log2n = setup.log2n;
        if ((good >> (2 * lane) & 3) == 0) {
          item.kind = ingest::kEmpty;
          push_item(lane, item, capture);
          continue;
        }
        for (int rx = 8 * lane; rx < 8 * lane + 8; ++rx) {
          if (!(good >> (rx / 4) & 1)) continue;
          item.kind = ingest::kSample;
          item.rx = rx;
          item.samples = ingest::make_samples(random_, length, static_cast<int>(random_.below(5)));
          push_item(lane, item, capture);
          if (!capture) continue;
          const size_t base = (static_cast<size_t>(chirp - setup.raw_first) * 16 + rx) * length;
          for (int n = 0; n < length; ++n) frame.image[base + n] = ingest::pack_iq(item.samples[n]);
        }
      }
    }
    ++step_;
    for (int lane = 0; lane < kLanes; ++lane) {
      ingest::Item marker;
      marker.kind = ingest::kEndFrame;
      marker.ctx = setup.ctx;
      marker.chirp = setup.chirps - 1;
      push_item(lane, marker, false);
    }
    frames_.push_back(std::move(frame));
  }

  void push_item(int lane, const ingest::Item &item, bool capture) {
    std::deque<ingest::Beat> beats;
    ingest::append_beats(item, beats);
    for (const ingest::Beat &beat : beats) {
      lanes_[lane].push_back({beat, capture && item.kind != ingest::kEndFrame, step_});
    }
  }

  void run_frame(const FrameSetup &setup, bool check_status) {
    queue_frame(setup);
    finish_frames(check_status);
  }

  // Run until every queued frame has reported its raw writes complete
  void finish_frames(bool check_status) {
    quiet_ = 0;
    while (!frames_.empty()) {
      tick();
      if (done_frame_ >= 0) {
        check_frame(frames_.front(), check_status);
        frames_.pop_front();
        done_frame_ = -1;
      }
    }
    settle();
  }

  // Let the memory answer what is left
  void settle() {
    for (int cycle = 0; cycle < 200; ++cycle) tick();
  }

  // Cut a frame short with an abort and check that nothing is written after it
  void abort_frame(const FrameSetup &setup) {
    queue_frame(setup);
    const size_t total = lanes_[0].size();
    while (lanes_[0].size() > total / 2) tick();
    checker_.progress("abort with %zu and %zu items left on the lanes", lanes_[0].size(), lanes_[1].size());
    top_->flush = 1;
    aborting_ = true;
    const uint64_t abort_cycle = checker_.cycles();
    for (auto &lane : lanes_) lane.clear();
    frames_.clear();
    for (int cycle = 0; cycle < 40; ++cycle) tick();
    while (!pending_.empty() || !commands_.empty() || !top_->lanes_idle) tick();
    checker_.progress("lanes idle %llu cycles after the abort began", static_cast<unsigned long long>(checker_.cycles() - abort_cycle));
    top_->flush = 0;
    aborting_ = false;
    tick();
  }

  void tick() {
    drive_lanes();
    drive_range();
    const bool stalled = stall_every_ != 0 && (checker_.cycles() % stall_every_) < stall_length_;
    top_->raw_cmd_ready = !stalled && random_.chance(ready_);
    top_->raw_beat_ready = !stalled && random_.chance(ready_);
    top_->raw_tag_readable = tag_readable_q_;
    top_->clk = 0;
    top_->eval();
    coverage_.sample(top_->cover_events);

    const uint32_t buffer_done = top_->raw_buffer_done;
    if (top_->raw_tag_open) tag_closed_ = false;
    if (top_->raw_cmd_valid && top_->raw_cmd_ready) on_command();
    if (top_->raw_beat_valid && top_->raw_beat_ready) on_beat();
    if (top_->raw_tag_close) {
      checker_.check(commands_.empty(), "raw tag closed with a command still waiting for beats");
      tag_closed_ = true;
    }
    if (top_->raw_incomplete_event) truncated_seen_ = true;
    if (top_->cube_cmd_valid && top_->cube_cmd_ready) cube_commands_.push_back(top_->cube_cmd_address);
    cube_closes_ += top_->cube_close_valid;
    respond();
    const bool moved = top_->in_valid || (top_->raw_beat_valid && top_->raw_beat_ready);
    const uint32_t range_taken = top_->range_valid & top_->range_ready;

    top_->clk = 1;
    top_->eval();
    for (int lane = 0; lane < kLanes; ++lane) {
      if (top_->in_valid >> lane & 1) lanes_[lane].pop_front();
      if (range_taken >> lane & 1) range_[lane].pop_front();
    }
    tag_readable_q_ = tag_closed_ && outstanding_ == 0;

    // A buffer's raw writes are complete once its done bit rises
    top_->eval();
    const uint32_t rising = top_->raw_buffer_done & ~buffer_done;
    for (int buffer = 0; buffer < 2; ++buffer) {
      if (!(rising >> buffer & 1) || aborting_) continue;
      if (checker_.check(!frames_.empty() && frames_.front().buffer == buffer && done_frame_ < 0,
                         "raw writes of buffer %d complete out of frame order", buffer)) {
        done_frame_ = buffer;
        checker_.check(outstanding_ == 0, "buffer %d reported complete with %d raw writes outstanding", buffer,
                       outstanding_);
      }
    }

    checker_.count_cycle();
    quiet_ = moved ? 0 : quiet_ + 1;
    if (quiet_ > kQuietLimit) {
      std::printf("FAIL cube_writer: no progress for %llu cycles\n", static_cast<unsigned long long>(kQuietLimit));
      std::exit(1);
    }
  }

  void drive_range() {
    uint32_t valid = 0, kind = 0, ctx = 0, rx = 0, bin = 0, last = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (range_[lane].empty()) continue;
      const RangeItem &item = range_[lane].front();
      valid |= 1u << lane;
      kind |= static_cast<uint32_t>(item.kind) << (2 * lane);
      ctx |= static_cast<uint32_t>(item.ctx) << lane;
      rx |= static_cast<uint32_t>(item.rx) << (4 * lane);
      bin |= static_cast<uint32_t>(item.bin) << (10 * lane);
      last |= static_cast<uint32_t>(item.last) << lane;
    }
    top_->range_valid = valid;
    top_->range_kind = kind;
    top_->range_ctx = ctx;
    top_->range_rx = rx;
    top_->range_bin = bin;
    top_->range_last = last;
    top_->range_re = 0;
  }

  void push_channel(int lane, int rx, int bins, bool whole) {
    for (int bin = 0; bin < bins; ++bin) {
      RangeItem item;
      item.rx = rx;
      item.bin = bin;
      item.last = whole && bin == bins - 1;
      range_[lane].push_back(item);
    }
  }

  // Hold whole rows and cut channels in the cube writer with the memory stalled, flush, then check that
  // only the two rows already in the issue queue may leave, that the lanes report idle, and that the
  // next frame writes its rows
  void flush_cube_rows() {
    constexpr uint64_t kCubeBase = uint64_t{0x10000} << 12;
    top_->cube_cmd_ready = 0;
    top_->cube_beat_ready = 0;
    push_channel(0, 0, 16, true);
    push_channel(0, 1, 16, true);
    push_channel(0, 2, 8, false);
    push_channel(1, 8, 16, true);
    push_channel(1, 9, 5, false);
    for (int cycle = 0; cycle < 80; ++cycle) tick();
    checker_.progress("%zu and %zu range items wait before the flush", range_[0].size(), range_[1].size());
    checker_.check(top_->cube_cmd_valid, "no row command waits before the flush");

    top_->flush = 1;
    aborting_ = true;
    top_->cube_cmd_ready = 1;
    top_->cube_beat_ready = 1;
    uint64_t cycles = 0;
    do {
      tick();
      ++cycles;
    } while (!top_->lanes_idle && cycles < 1000);
    checker_.check(top_->lanes_idle, "lanes not idle %llu cycles into the flush", static_cast<unsigned long long>(cycles));
    checker_.check(range_[0].empty() && range_[1].empty(), "range items offered during the flush were not taken");
    checker_.check(cube_commands_.size() <= 2 && cube_closes_ == 0, "%zu row commands and %d tag closes during the flush",
                   cube_commands_.size(), cube_closes_);
    checker_.progress("lanes idle %llu cycles into the flush, %zu row commands left before it", static_cast<unsigned long long>(cycles),
                      cube_commands_.size());
    top_->flush = 0;
    aborting_ = false;
    for (int cycle = 0; cycle < 20; ++cycle) tick();
    cube_commands_.clear();

    push_channel(0, 2, 16, true);
    push_channel(1, 10, 16, true);
    for (int lane = 0; lane < kLanes; ++lane) {
      RangeItem marker;
      marker.kind = ingest::kEndFrame;
      range_[lane].push_back(marker);
    }
    for (int cycle = 0; cycle < 300; ++cycle) tick();
    std::sort(cube_commands_.begin(), cube_commands_.end());
    checker_.check(cube_commands_.size() == 2 && cube_commands_[0] == kCubeBase + 2 * 1024 &&
                       cube_commands_[1] == kCubeBase + 10 * 1024 && cube_closes_ == 1,
                   "after the flush: %zu row commands, %d tag closes", cube_commands_.size(), cube_closes_);
  }

  void drive_lanes() {
    uint32_t valid = 0, kind = 0, ctx = 0, chirp = 0, rx = 0, index = 0, first = 0, last = 0, capture = 0;
    uint64_t sample = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (lanes_[lane].empty() || random_.chance(gap_)) continue;
      const TapBeat &head = lanes_[lane].front();
      // A lane starts the next chirp only once the other lane has finished the current one
      const std::deque<TapBeat> &other = lanes_[1 - lane];
      if (!other.empty() && other.front().step < head.step) continue;
      const ingest::Beat &beat = head.beat;
      valid |= 1u << lane;
      kind |= static_cast<uint32_t>(beat.kind) << (2 * lane);
      ctx |= static_cast<uint32_t>(beat.ctx) << lane;
      chirp |= static_cast<uint32_t>(beat.chirp) << (10 * lane);
      rx |= static_cast<uint32_t>(beat.rx) << (4 * lane);
      index |= static_cast<uint32_t>(beat.index) << (10 * lane);
      first |= static_cast<uint32_t>(beat.first) << lane;
      last |= static_cast<uint32_t>(beat.last) << lane;
      capture |= static_cast<uint32_t>(head.capture) << lane;
      sample |= static_cast<uint64_t>(ingest::pack_iq(beat.sample)) << (32 * lane);
    }
    top_->in_valid = valid;
    top_->in_kind = kind;
    top_->in_ctx = ctx;
    top_->in_chirp = chirp;
    top_->in_rx = rx;
    top_->in_index = index;
    top_->in_first = first;
    top_->in_last = last;
    top_->in_capture = capture;
    top_->in_sample = sample;
  }

  void on_command() {
    const uint64_t address = top_->raw_cmd_address;
    ++bursts_;
    checker_.check(top_->raw_cmd_beats_minus_one == kBurstBeats - 1 && top_->raw_cmd_tag == kTagRaw &&
                       address % (kBurstBeats * 32) == 0,
                   "raw command at 0x%llx with %u beats and tag %u", static_cast<unsigned long long>(address),
                   static_cast<unsigned>(top_->raw_cmd_beats_minus_one) + 1, static_cast<unsigned>(top_->raw_cmd_tag));
    commands_.push_back({address, aborting_});
    ++outstanding_;
    pair_beats();
  }

  void on_beat() {
    std::vector<uint32_t> data(8);
    for (int word = 0; word < 8; ++word) data[word] = top_->raw_beat_data[word];
    beats_.push_back({std::move(data), top_->raw_beat_last != 0});
    pair_beats();
  }

  // Take the beats of the oldest command once all eight have arrived
  void pair_beats() {
    while (!commands_.empty() && beats_.size() >= kBurstBeats) {
      const Burst burst = commands_.front();
      commands_.pop_front();
      for (int beat = 0; beat < kBurstBeats; ++beat) {
        const auto &[data, last] = beats_.front();
        checker_.check(last == (beat == kBurstBeats - 1), "raw beat %d of the burst at 0x%llx has last %d", beat,
                       static_cast<unsigned long long>(burst.address), last);
        if (!burst.drop) {
          for (int word = 0; word < 8; ++word) store(burst.address + 32 * beat + 4 * word, data[word]);
        }
        beats_.pop_front();
      }
      pending_.push_back(checker_.cycles() + (burst.drop ? 1 : latency_ + random_.below(latency_ + 1)));
    }
  }

  // Answer writes in order after their latency
  void respond() {
    while (!pending_.empty() && pending_.front() <= checker_.cycles()) {
      pending_.pop_front();
      --outstanding_;
    }
  }

  // Check a raw word against the frame whose region holds it
  void store(uint64_t address, uint32_t value) {
    for (Frame &frame : frames_) {
      const uint64_t length = 1ull << frame.setup.log2n;
      const uint64_t size = static_cast<uint64_t>(frame.setup.raw_count) * 16 * length * 4;
      if (address < frame.raw_address || address >= frame.raw_address + size) continue;
      const size_t word = static_cast<size_t>((address - frame.raw_address) / 4);
      ++words_checked_;
      checker_.check(!frame.written[word], "raw word at 0x%llx written twice", static_cast<unsigned long long>(address));
      const size_t capture = word / (16 * length), rx = word / length % 16, n = word % length;
      checker_.check(value == frame.image[word],
                     "frame %d capture %zu rx %zu sample %zu: raw word 0x%08x, expected 0x%08x", frame.number,
                     capture, rx, n, value, frame.image[word]);
      frame.written[word] = true;
      return;
    }
    checker_.check(false, "raw write at 0x%llx outside every capture region", static_cast<unsigned long long>(address));
  }

  // Every capture is either written in full or reported incomplete
  void check_frame(const Frame &frame, bool check_status) {
    const size_t length = size_t{1} << frame.setup.log2n;
    uint32_t incomplete = 0;
    for (int capture = 0; capture < frame.setup.raw_count; ++capture) {
      const auto begin = frame.written.begin() + static_cast<long>(capture * 16 * length);
      if (!std::all_of(begin, begin + static_cast<long>(16 * length), [](bool written) { return written; })) {
        incomplete |= 1u << capture;
      }
    }
    const bool flagged = top_->raw_buffer_incomplete >> frame.buffer & 1;
    checker_.check(flagged == (incomplete != 0), "frame %d: header bit %d, %s capture left short", frame.number,
                   flagged, incomplete ? "a" : "no");
    if (check_status) {
      checker_.check(top_->raw_incomplete == incomplete || frame.setup.raw_count == 0,
                     "frame %d: RAW_STATUS 0x%04x, captures left short 0x%04x", frame.number,
                     static_cast<unsigned>(top_->raw_incomplete), incomplete);
    }
    checker_.progress("frame %d: N=%zu, %d captures from chirp %d, %s", frame.number, length, frame.setup.raw_count,
                      frame.setup.raw_first, incomplete ? "some ended early" : "all complete");
  }

  static uint32_t set_field(uint32_t packed, int slot, int width, int value) {
    const uint32_t mask = ((1u << width) - 1) << (slot * width);
    return (packed & ~mask) | (static_cast<uint32_t>(value) << (slot * width) & mask);
  }

  void set_raw_address(int ctx, uint64_t value) {
    const uint64_t mask = ((uint64_t{1} << 28) - 1) << (28 * ctx);
    top_->ctx_raw_address = (top_->ctx_raw_address & ~mask) | (value << (28 * ctx) & mask);
  }

  std::unique_ptr<Vtb> top_;
  hr_unit::Checker checker_;
  hr_unit::Random random_;
  std::deque<TapBeat> lanes_[kLanes];
  std::deque<Frame> frames_;
  std::deque<Burst> commands_;
  std::deque<std::pair<std::vector<uint32_t>, bool>> beats_;
  std::deque<uint64_t> pending_;
  int outstanding_ = 0;
  bool tag_closed_ = false;
  bool tag_readable_q_ = false;
  bool truncated_seen_ = false;
  bool aborting_ = false;
  int done_frame_ = -1;
  int frames_started_ = 0;
  uint64_t step_ = 0;
  std::deque<RangeItem> range_[kLanes];
  std::vector<uint64_t> cube_commands_;
  int cube_closes_ = 0;
  double ready_ = 1.0;
  double gap_ = 0.0;
  uint64_t latency_ = 20;
  uint64_t stall_every_ = 0;
  uint64_t stall_length_ = 0;
  uint64_t quiet_ = 0;
  uint64_t words_checked_ = 0;
  uint64_t bursts_ = 0;
  ingest::Coverage coverage_{{"zero rows queued with a frame end", "capture ended early at a burst start on lane 1",
                              "both lanes with a burst ready"}};
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}

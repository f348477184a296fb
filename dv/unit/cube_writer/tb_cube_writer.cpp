// Raw capture testbench

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"
#include "ingest_lanes.h"

namespace {

constexpr uint64_t kCycleLimit = 3'000'000;
constexpr uint64_t kQuietLimit = 60'000;
constexpr int kLanes = 2;
constexpr int kTagRawA = 2;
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
  int good_mask = -1;  // MMICs good in every chirp, or random per chirp when negative
  int region = -1;     // raw region of an earlier frame to capture into, or its own when negative
};

// A frame in flight and the raw image it must leave
struct Frame {
  FrameSetup setup;
  int number = 0;
  uint64_t raw_address = 0;
  int buffer = 0;
  std::vector<uint32_t> image;  // expected words, capture-major as in DRAM
  std::vector<bool> written;
  bool closed = false;
  bool issued = false;  // a raw command of the frame has been taken
};

struct Burst {
  uint64_t address = 0;
  int buffer = 0;
  bool drop = false;
};

struct Response {
  uint64_t due = 0;
  int buffer = 0;
};

// Range FFT output item on a lane
struct RangeItem {
  int kind = ingest::kSample;
  int ctx = 0;
  int rx = 0;
  int bin = 0;
  bool last = false;
  int32_t re = 0;
  int32_t im = 0;
};

// Cube row layout of the testbench contexts: one TX slot, D = 16, so row g of RX rx sits at
// base + rx * 1 KB + g * 16 KB
constexpr uint64_t kRowChannelBytes = 1024;
constexpr uint64_t kRowSlotBytes = 16384;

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

    checker_.progress("back to back: each frame captures while the other's raw writes are outstanding");
    ready_ = 1.0;
    gap_ = 0.0;
    latency_ = 3000;
    truncated_seen_ = false;
    overlap_seen_ = false;
    queue_frame({0, 6, 6, 2, 4, 1.0});
    queue_frame({1, 6, 6, 0, 4, 1.0});
    finish_frames(false);
    queue_frame({0, 6, 6, 0, 4, 1.0});
    queue_frame({1, 6, 6, 0, 6, 1.0});
    finish_frames(false);
    checker_.check(overlap_seen_, "no raw write was issued while the other buffer had raw writes outstanding");
    checker_.check(!truncated_seen_, "a capture ended early although the memory took every raw burst at once");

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

    checker_.progress("zero rows: two frames enter with every raw write held and every MMIC missing");
    hold_zero_rows();

    checker_.progress("same address: the raw writes of a frame with a missing MMIC go ahead of the next frame's");
    same_address(4);
    same_address(6);

    checker_.progress("abort in mid-capture, then a clean frame");
    abort_frame({0, 9, 8, 0, 8, 0.7});
    run_frame({1, 6, 6, 0, 6, 0.6}, true);

    checker_.progress("cube rows: bins in bit-reversed order against rows built from the values sent");
    const int row_sizes[][2] = {{4, 16}, {5, 32}, {6, 48}, {7, 112}, {8, 128}, {9, 512}, {10, 512}, {10, 16}};
    for (const auto &size : row_sizes) run_rows(size[0], size[1], 1.0, true);
    for (const auto &size : row_sizes) run_rows(size[0], size[1], 0.4, false);
    set_kept_bins(16);

    checker_.progress("cube rows around a flush");
    flush_cube_rows();

    checker_.progress("%llu raw words checked, %llu bursts, %llu cube rows checked, %llu cycles",
                      static_cast<unsigned long long>(words_checked_), static_cast<unsigned long long>(bursts_),
                      static_cast<unsigned long long>(rows_checked_), static_cast<unsigned long long>(checker_.cycles()));
    coverage_.report(checker_);
    return checker_.finish();
  }

 private:
  void reset() {
    top_->in_valid = 0;
    top_->flush = 0;
    top_->raw_cmd_ready = 0;
    top_->raw_beat_ready = 0;
    top_->range_valid = 0;
    top_->cube_cmd_ready = 1;
    top_->cube_beat_ready = 1;
    top_->ctx_cube_base = uint64_t{0x10000} | uint64_t{0x20000} << 28;
    set_kept_bins(16);
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int cycle = 0; cycle < 5; ++cycle) tick();
    top_->rst_n = 1;
    for (int cycle = 0; cycle < 3; ++cycle) tick();
    tag_closed_[0] = tag_closed_[1] = false;
  }

  // Build the items of a frame as the readout sends them: each lane reads the RX of its good MMICs
  // and sends an empty marker when it has none
  void queue_frame(const FrameSetup &setup) {
    Frame frame;
    frame.setup = setup;
    frame.number = frames_started_++;
    const int region = setup.region < 0 ? frame.number : setup.region;
    frame.raw_address = (uint64_t{0x4000} << 12) + kRegionSpacing * static_cast<uint64_t>(region);
    frame.buffer = setup.ctx;
    const int length = 1 << setup.log2n;

    // Open the frame's raw tag as the frame sequencer does when the frame takes its buffer
    const bool buffer_busy = std::any_of(frames_.begin(), frames_.end(),
                                         [&](const Frame &other) { return other.buffer == frame.buffer; });
    checker_.check(!buffer_busy && outstanding_[frame.buffer] == 0,
                   "testbench opened the raw tag of buffer %d with %d writes outstanding", frame.buffer,
                   outstanding_[frame.buffer]);
    tag_closed_[frame.buffer] = false;
    frame.image.assign(static_cast<size_t>(setup.raw_count) * 16 * length, 0);
    frame.written.assign(frame.image.size(), false);

    top_->ctx_log2_samples = set_field(top_->ctx_log2_samples, setup.ctx, 4, setup.log2n);
    top_->ctx_raw_first = set_field(top_->ctx_raw_first, setup.ctx, 10, setup.raw_first);
    top_->ctx_cube_tag = set_field(top_->ctx_cube_tag, setup.ctx, 6, frame.buffer == 1 ? kTagCubeB : 0);
    set_raw_address(setup.ctx, frame.raw_address >> 12);

    for (int chirp = 0; chirp < setup.chirps; ++chirp) {
      ++step_;
      const bool capture = chirp >= setup.raw_first && chirp < setup.raw_first + setup.raw_count;
      unsigned good = random_.chance(setup.all_good) ? 0xF : static_cast<unsigned>(random_.bits(4));
      if (setup.good_mask >= 0) good = static_cast<unsigned>(setup.good_mask);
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

  // Run until the raw tag of every queued frame is readable, which marks its raw writes complete
  void finish_frames(bool check_status) {
    quiet_ = 0;
    while (!frames_.empty()) {
      tick();
      while (!frames_.empty() && frames_.front().closed && outstanding_[frames_.front().buffer] == 0) {
        check_frame(frames_.front(), check_status);
        frames_.pop_front();
      }
    }
    settle();
  }

  // Let the memory answer what is left
  void settle() {
    for (int cycle = 0; cycle < 200; ++cycle) tick();
  }

  // Hold the memory while two frames of 16 captures enter with every MMIC missing, so that each
  // chirp queues zero rows on both lanes and nothing else. The zero queue must keep room for both
  // frame ends, or the second frame never closes.
  void hold_zero_rows() {
    hold_ = true;
    queue_frame({0, 4, 16, 0, 16, 0.0, 0x0});
    queue_frame({1, 4, 16, 0, 16, 0.0, 0x0});
    while (!lanes_[0].empty() || !lanes_[1].empty()) tick();
    for (int cycle = 0; cycle < 200; ++cycle) tick();
    hold_ = false;
    finish_frames(false);
  }

  // Capture the last chirp of one frame, with MMIC 0 missing, and chirp 0 of the next frame, complete,
  // at the same raw address, with the memory held until both frames have passed the lanes. Lane 0
  // then holds the zero rows of the first frame when the second frame's samples arrive, and the
  // zero rows must still be written first. At N = 64 the second frame's bursts do not fit behind the
  // first frame's, so its capture must end early and be flagged.
  void same_address(int log2n) {
    const int length = 1 << log2n;
    const bool must_fit = log2n == 4;
    hold_ = true;
    truncated_seen_ = false;
    queue_frame({0, log2n, 4, 3, 1, 1.0, 0xE});
    const int first = frames_.back().number;
    const std::vector<uint32_t> first_image = frames_.back().image;
    FrameSetup next{1, log2n, 4, 0, 1, 1.0, 0xF};
    next.region = first;
    queue_frame(next);
    const uint64_t address = frames_.back().raw_address;
    const std::vector<uint32_t> next_image = frames_.back().image;
    while (!lanes_[0].empty() || !lanes_[1].empty()) tick();
    for (int cycle = 0; cycle < 200; ++cycle) tick();
    next_written_.clear();
    memory_.clear();
    track_next_ = frames_.back().number;
    hold_ = false;
    status_frame_ = track_next_;
    finish_frames(true);
    status_frame_ = -1;
    track_next_ = -1;

    // Expect the second frame's words where it wrote them and the first frame's everywhere else
    size_t mismatches = 0, from_next = 0;
    for (size_t word = 0; word < next_image.size(); ++word) {
      const bool next_wrote = next_written_.count(address + 4 * word) != 0;
      const uint32_t want = next_wrote ? next_image[word] : first_image[word];
      from_next += next_wrote;
      const auto found = memory_.find(address + 4 * word);
      if (found == memory_.end() || found->second != want) {
        if (mismatches++ < 8) {
          checker_.check(false, "N=%d: raw word rx %zu sample %zu reads 0x%08x, expected 0x%08x from frame %s", length,
                         word / length, word % length, found == memory_.end() ? 0u : found->second, want,
                         next_wrote ? "N+1" : "N");
        }
      }
    }
    checker_.check(mismatches == 0, "N=%d: %zu raw words of the shared region hold the wrong frame's value", length,
                   mismatches);
    if (must_fit) {
      checker_.check(from_next == next_image.size() && !truncated_seen_,
                     "N=%d: frame N+1 wrote %zu of %zu words of its capture", length, from_next, next_image.size());
    } else {
      checker_.check(from_next < next_image.size() && truncated_seen_,
                     "N=%d: frame N+1 fit behind frame N's held raw writes, so its capture was not cut", length);
    }
    checker_.progress("N=%d: frame N+1 holds %zu of %zu words of the shared region", length, from_next,
                      next_image.size());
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
    const bool stalled = hold_ || (stall_every_ != 0 && (checker_.cycles() % stall_every_) < stall_length_);
    top_->raw_cmd_ready = !stalled && random_.chance(ready_);
    top_->raw_beat_ready = !stalled && random_.chance(ready_);
    if (check_rows_) {
      top_->cube_cmd_ready = random_.chance(row_ready_);
      top_->cube_beat_ready = random_.chance(row_ready_);
    }
    top_->clk = 0;
    top_->eval();
    coverage_.sample(top_->cover_events);

    if (top_->raw_cmd_valid && top_->raw_cmd_ready) on_command();
    if (top_->raw_beat_valid && top_->raw_beat_ready) on_beat();
    if (top_->raw_tag_close) on_close();
    if (top_->raw_incomplete_event) truncated_seen_ = true;
    if (top_->cube_cmd_valid && top_->cube_cmd_ready) {
      cube_commands_.push_back(top_->cube_cmd_address);
      if (check_rows_) {
        row_commands_.push_back(top_->cube_cmd_address);
        pair_rows();
      }
    }
    if (check_rows_ && top_->cube_beat_valid && top_->cube_beat_ready) on_row_beat();
    for (int lane = 0; lane < kLanes; ++lane) {
      if ((top_->range_valid >> lane & 1) && !(top_->range_ready >> lane & 1)) ++range_stalls_;
    }
    cube_closes_ += top_->cube_close_valid;
    respond();
    const bool moved = top_->in_valid || (top_->raw_beat_valid && top_->raw_beat_ready) ||
                       (top_->range_valid & top_->range_ready) != 0;
    const uint32_t range_taken = top_->range_valid & top_->range_ready;

    top_->clk = 1;
    top_->eval();
    for (int lane = 0; lane < kLanes; ++lane) {
      if (top_->in_valid >> lane & 1) lanes_[lane].pop_front();
      if (range_taken >> lane & 1) range_[lane].pop_front();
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
    uint64_t re = 0, im = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (range_[lane].empty()) continue;
      const RangeItem &item = range_[lane].front();
      valid |= 1u << lane;
      kind |= static_cast<uint32_t>(item.kind) << (2 * lane);
      ctx |= static_cast<uint32_t>(item.ctx) << lane;
      rx |= static_cast<uint32_t>(item.rx) << (4 * lane);
      bin |= static_cast<uint32_t>(item.bin) << (10 * lane);
      last |= static_cast<uint32_t>(item.last) << lane;
      re |= (static_cast<uint64_t>(item.re) & 0xFFFFFF) << (24 * lane);
      im |= (static_cast<uint64_t>(item.im) & 0xFFFFFF) << (24 * lane);
    }
    top_->range_valid = valid;
    top_->range_kind = kind;
    top_->range_ctx = ctx;
    top_->range_rx = rx;
    top_->range_bin = bin;
    top_->range_last = last;
    top_->range_re = re;
    top_->range_im = im;
  }

  void set_kept_bins(int kept) { top_->ctx_kept_bins = static_cast<uint32_t>(kept) | static_cast<uint32_t>(kept) << 10; }

  static int bit_reverse(int value, int bits) {
    int reversed = 0;
    for (int bit = 0; bit < bits; ++bit) reversed |= (value >> bit & 1) << (bits - 1 - bit);
    return reversed;
  }

  static uint32_t saturate16(int32_t value) {
    return static_cast<uint16_t>(std::clamp(value, -32768, 32767));
  }

  // Send eight channels on each lane, alternating the contexts, with the bins in the order of the
  // range FFT, and expect one row per group of kept bins. With the memory always ready the lanes
  // must never be held.
  void run_rows(int log2n, int kept, double ready, bool keep_up) {
    const int length = 1 << log2n;
    set_kept_bins(kept);
    row_ready_ = ready;
    check_rows_ = true;
    range_stalls_ = 0;
    const uint64_t bases[2] = {uint64_t{0x10000} << 12, uint64_t{0x20000} << 12};
    for (int channel = 0; channel < 8; ++channel) {
      for (int lane = 0; lane < kLanes; ++lane) {
        const int ctx = channel & 1;
        const int rx = 8 * lane + channel;
        std::vector<uint32_t> words(static_cast<size_t>(length));
        for (int position = 0; position < length; ++position) {
          RangeItem item;
          item.ctx = ctx;
          item.rx = rx;
          item.bin = bit_reverse(position, log2n);
          item.last = position == length - 1;
          const bool large = random_.chance(0.05);
          item.re = static_cast<int32_t>(large ? hr_unit::sign_extend(random_.bits(24), 24) : random_.below(40001)) -
                    (large ? 0 : 20000);
          item.im = static_cast<int32_t>(large ? hr_unit::sign_extend(random_.bits(24), 24) : random_.below(40001)) -
                    (large ? 0 : 20000);
          words[static_cast<size_t>(item.bin)] = saturate16(item.im) << 16 | saturate16(item.re);
          range_[lane].push_back(item);
        }
        for (int group = 0; group < kept / 16; ++group) {
          const uint64_t address = bases[ctx] + static_cast<uint64_t>(rx) * kRowChannelBytes +
                                   static_cast<uint64_t>(group) * kRowSlotBytes;
          rows_expected_[address].assign(words.begin() + 16 * group, words.begin() + 16 * group + 16);
        }
      }
    }
    const size_t rows = rows_expected_.size();
    uint64_t cycles = 0;
    while ((!rows_expected_.empty() || !range_[0].empty() || !range_[1].empty()) && cycles < 200'000) {
      tick();
      ++cycles;
    }
    checker_.check(rows_expected_.empty(), "N=%d K=%d: %zu of %zu rows not written", length, kept,
                   rows_expected_.size(), rows);
    checker_.check(row_commands_.empty() && row_beats_.empty(), "N=%d K=%d: %zu row commands and %zu beats unpaired",
                   length, kept, row_commands_.size(), row_beats_.size());
    if (keep_up) {
      checker_.check(range_stalls_ == 0, "N=%d K=%d: range input held for %llu lane cycles with the memory always ready",
                     length, kept, static_cast<unsigned long long>(range_stalls_));
    }
    checker_.progress("N=%d K=%d, memory ready %.1f: %zu rows in %llu cycles, input held %llu lane cycles", length,
                      kept, ready, rows, static_cast<unsigned long long>(cycles),
                      static_cast<unsigned long long>(range_stalls_));
    check_rows_ = false;
    row_ready_ = 1.0;
    cube_commands_.clear();
  }

  // Collect a beat of the row writes
  void on_row_beat() {
    std::vector<uint32_t> data(8);
    for (int word = 0; word < 8; ++word) data[word] = top_->cube_beat_data[word];
    row_beats_.push_back({std::move(data), top_->cube_beat_last != 0});
    pair_rows();
  }

  // Pair each row command with its two beats and compare them with the row expected there
  // A command can be taken after its beats, so pairing runs on both.
  void pair_rows() {
    while (!row_commands_.empty() && row_beats_.size() >= 2) {
      const uint64_t address = row_commands_.front();
      row_commands_.pop_front();
      const auto expected = rows_expected_.find(address);
      if (!checker_.check(expected != rows_expected_.end(), "row write at 0x%llx not expected",
                          static_cast<unsigned long long>(address))) {
        row_beats_.pop_front();
        row_beats_.pop_front();
        continue;
      }
      for (int beat = 0; beat < 2; ++beat) {
        const auto &[words, last] = row_beats_.front();
        checker_.check(last == (beat == 1), "row at 0x%llx beat %d has last %d", static_cast<unsigned long long>(address),
                       beat, last);
        for (int word = 0; word < 8; ++word) {
          checker_.check(words[word] == expected->second[8 * beat + word],
                         "row at 0x%llx bin %d: 0x%08x, expected 0x%08x", static_cast<unsigned long long>(address),
                         8 * beat + word, words[word], expected->second[8 * beat + word]);
        }
        row_beats_.pop_front();
      }
      rows_expected_.erase(expected);
      ++rows_checked_;
    }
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

  // Check the command's tag against the buffer of the frame whose region it writes
  void on_command() {
    const uint64_t address = top_->raw_cmd_address;
    const int tag = static_cast<int>(top_->raw_cmd_tag);
    ++bursts_;
    checker_.check(top_->raw_cmd_beats_minus_one == kBurstBeats - 1 && (tag == kTagRawA || tag == kTagRawA + 1) &&
                       address % (kBurstBeats * 32) == 0,
                   "raw command at 0x%llx with %u beats and tag %d", static_cast<unsigned long long>(address),
                   static_cast<unsigned>(top_->raw_cmd_beats_minus_one) + 1, tag);
    const int buffer = tag == kTagRawA + 1 ? 1 : 0;
    Frame *frame = frame_at(address, buffer);
    const Frame *other = frame_at(address, 1 - buffer);
    if (frame == nullptr && other != nullptr) {
      checker_.check(false, "frame %d: raw command at 0x%llx on tag %d, expected %d", other->number,
                     static_cast<unsigned long long>(address), tag, kTagRawA + other->buffer);
    }
    if (frame != nullptr) {
      checker_.check(!frame->closed, "frame %d: raw command at 0x%llx after the close of its tag", frame->number,
                     static_cast<unsigned long long>(address));

      // Every raw write of a frame goes ahead of the next frame's
      for (const Frame &later : frames_) {
        if (later.number > frame->number && later.issued) {
          checker_.check(false, "frame %d: raw command at 0x%llx after frame %d issued its first", frame->number,
                         static_cast<unsigned long long>(address), later.number);
        }
      }
      frame->issued = true;
    }
    if (outstanding_[1 - buffer] > 0) overlap_seen_ = true;
    commands_.push_back({address, buffer, aborting_});
    ++outstanding_[buffer];
    pair_beats();
  }

  // A close names the buffer of the oldest frame whose tag is still open
  void on_close() {
    const int tag = static_cast<int>(top_->raw_tag_close_tag);
    checker_.check(commands_.empty(), "raw tag closed with a command still waiting for beats");
    if (!checker_.check(tag == kTagRawA || tag == kTagRawA + 1, "raw close on tag %d", tag)) return;
    const int buffer = tag - kTagRawA;
    checker_.check(!tag_closed_[buffer], "raw tag of buffer %d closed twice", buffer);
    tag_closed_[buffer] = true;
    for (Frame &frame : frames_) {
      if (frame.closed) continue;
      checker_.check(frame.buffer == buffer, "raw close of buffer %d while frame %d of buffer %d is still open",
                     buffer, frame.number, frame.buffer);
      frame.closed = true;
      return;
    }
    checker_.check(aborting_, "raw close of buffer %d with no frame open", buffer);
  }

  Frame *frame_at(uint64_t address, int buffer) {
    for (Frame &frame : frames_) {
      if (frame.buffer != buffer) continue;
      const uint64_t size = static_cast<uint64_t>(frame.setup.raw_count) * 16 * (uint64_t{1} << frame.setup.log2n) * 4;
      if (address >= frame.raw_address && address < frame.raw_address + size) return &frame;
    }
    return nullptr;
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
          for (int word = 0; word < 8; ++word) store(burst.address + 32 * beat + 4 * word, data[word], burst.buffer);
        }
        beats_.pop_front();
      }
      pending_.push_back({checker_.cycles() + (burst.drop ? 1 : latency_ + random_.below(latency_ + 1)), burst.buffer});
    }
  }

  // Answer writes in order after their latency
  void respond() {
    while (!pending_.empty() && pending_.front().due <= checker_.cycles()) {
      --outstanding_[pending_.front().buffer];
      pending_.pop_front();
    }
  }

  // Check a raw word against the frame whose region holds it
  void store(uint64_t address, uint32_t value, int buffer) {
    if (track_next_ >= 0) memory_[address] = value;
    for (Frame &frame : frames_) {
      if (frame.buffer != buffer) continue;
      const uint64_t length = 1ull << frame.setup.log2n;
      const uint64_t size = static_cast<uint64_t>(frame.setup.raw_count) * 16 * length * 4;
      if (address < frame.raw_address || address >= frame.raw_address + size) continue;
      if (frame.number == track_next_) next_written_.insert(address);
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
    // RAW_STATUS follows the newest frame that began a capture
    if (check_status && (status_frame_ < 0 || frame.number == status_frame_)) {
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
  std::deque<Response> pending_;
  int outstanding_[2] = {0, 0};
  bool tag_closed_[2] = {false, false};
  bool truncated_seen_ = false;
  bool overlap_seen_ = false;
  bool aborting_ = false;
  int frames_started_ = 0;
  uint64_t step_ = 0;
  std::deque<RangeItem> range_[kLanes];
  std::vector<uint64_t> cube_commands_;
  std::map<uint64_t, std::vector<uint32_t>> rows_expected_;
  std::deque<uint64_t> row_commands_;
  std::deque<std::pair<std::vector<uint32_t>, bool>> row_beats_;
  bool check_rows_ = false;
  double row_ready_ = 1.0;
  uint64_t range_stalls_ = 0;
  uint64_t rows_checked_ = 0;
  int cube_closes_ = 0;
  double ready_ = 1.0;
  double gap_ = 0.0;
  uint64_t latency_ = 20;
  uint64_t stall_every_ = 0;
  uint64_t stall_length_ = 0;
  bool hold_ = false;
  std::map<uint64_t, uint32_t> memory_;
  std::set<uint64_t> next_written_;
  int track_next_ = -1;
  int status_frame_ = -1;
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

// Ingress checker unit test

#include <verilated.h>

#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_model_arith.h"
#include "ref_ingress.h"

namespace {

constexpr uint32_t kSkidDepth = 64;
constexpr uint32_t kCrcLogEntries = 8;
constexpr uint64_t kCycleLimit = 4000000;
constexpr uint64_t kDrainLimit = 20000;
constexpr uint32_t kIdleAfterDrain = 40;
constexpr uint64_t kSeed = 0x1A55E7B1u;

using ref::Beat;
using ref::Context;
using ref::Event;
using ref::IngressModel;
using ref::OutBeat;
using ref::Words;

// Fragment as a deframer would send it
struct Fragment {
  uint32_t sync = ref::kSyncWord;
  uint32_t frame = 0;
  uint32_t chirp = 0;
  uint32_t tx = 0;
  uint32_t mmic = ref::kPortIndex;
  uint32_t samples = 16;
  uint32_t status = 0;
  bool reserved_noise = false;
};

enum class Fault {
  kNone,
  kPayloadFlip,
  kTrailerFlip,
  kTrailerUpperBits,
  kEarlyLast,
  kLateLast,
  kMissingLast,
  kHeaderLast
};

const char *fault_name(Fault fault) {
  switch (fault) {
    case Fault::kNone: return "none";
    case Fault::kPayloadFlip: return "payload bit flip";
    case Fault::kTrailerFlip: return "trailer CRC bit flip";
    case Fault::kTrailerUpperBits: return "trailer upper bits";
    case Fault::kEarlyLast: return "early tlast";
    case Fault::kLateLast: return "late tlast";
    case Fault::kMissingLast: return "missing tlast";
    case Fault::kHeaderLast: return "tlast on the header";
  }
  return "?";
}

class Bench {
 public:
  Bench(int argc, char **argv) : context_(std::make_unique<VerilatedContext>()) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtb>(context_.get());

    // A +seed=N argument replaces the fixed stimulus seed
    const std::string seed_argument = context_->commandArgsPlusMatch("seed=");
    if (!seed_argument.empty()) rng_.seed(std::stoull(seed_argument.substr(6)));

    // Start with reset high so that asserting it is an edge
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  [[noreturn]] void fail(const std::string &message) {
    std::printf("FAIL ingress: %s (cycle %" PRIu64 ")\n", message.c_str(), cycle_);
    std::fflush(stdout);
    top_->final();
    std::exit(1);
  }

  void check(bool condition, const std::string &message) {
    if (!condition) fail(message);
    ++checks_;
  }

  uint64_t checks() const { return checks_; }
  uint64_t cycle() const { return cycle_; }
  std::mt19937_64 &rng() { return rng_; }
  IngressModel &model() { return model_; }

  uint32_t random_below(uint32_t bound) {
    return static_cast<uint32_t>(std::uniform_int_distribution<uint64_t>(0, bound - 1)(rng_));
  }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint32_t random_word() { return static_cast<uint32_t>(rng_()); }

  // Stimulus settings
  void set_traffic(double gap_probability, double ready_probability) {
    gap_probability_ = gap_probability;
    ready_probability_ = ready_probability;
  }
  void hold_ready_low(bool hold) { hold_ready_low_ = hold; }
  void set_status_mask(uint32_t mask) { model_.status_mask = mask; }

  void open_context(int index, const Context &context) {
    model_.ctx[index] = context;
    model_.open_context(index);
    open_pulse_ |= 1u << index;
  }

  void close_context(int index) { model_.ctx[index].open = false; }

  // Build the beats of a fragment
  std::vector<Beat> build(const Fragment &fragment, Fault fault = Fault::kNone,
                          uint32_t fault_parameter = 0) {
    std::vector<Beat> beats;
    Beat header;
    header.data[0] = fragment.sync;
    header.data[1] = (fragment.frame & 0xFFFFu) | (fragment.chirp & 0x3FFu) << 16;
    header.data[2] =
        (fragment.tx & 0xFu) | (fragment.mmic & 0x3u) << 4 | (fragment.samples & 0x7FFu) << 8;
    header.data[3] = fragment.status & 0xFFu;
    if (fragment.reserved_noise) {
      header.data[1] |= (random_word() & 0x3Fu) << 26;
      header.data[2] |= (random_word() & 0x3u) << 6 | (random_word() & 0x1FFFu) << 19;
      header.data[3] |= (random_word() & 0xFFFFFFu) << 8;
    }
    header.last = fault == Fault::kHeaderLast;
    beats.push_back(header);
    if (fault == Fault::kHeaderLast) return beats;

    // Payload and its CRC
    const uint32_t payload_beats = fragment.samples;
    std::vector<uint8_t> bytes;
    for (uint32_t index = 0; index < payload_beats; ++index) {
      Beat beat;
      for (uint32_t &word : beat.data) word = random_word();
      for (uint32_t word : beat.data) {
        for (int byte = 0; byte < 4; ++byte) bytes.push_back(static_cast<uint8_t>(word >> (8 * byte)));
      }
      beats.push_back(beat);
    }
    Beat trailer;
    trailer.data[0] = hr::crc32_bytes(bytes.data(), bytes.size());
    for (int word = 1; word < 4; ++word) trailer.data[word] = random_word();
    trailer.last = true;
    beats.push_back(trailer);

    // Apply the fault
    switch (fault) {
      case Fault::kPayloadFlip: {
        const uint32_t beat = 1 + random_below(payload_beats);
        const uint32_t bit = random_below(128);
        beats[beat].data[bit / 32] ^= 1u << (bit % 32);
        break;
      }
      case Fault::kTrailerFlip:
        beats.back().data[0] ^= 1u << random_below(32);
        break;
      case Fault::kTrailerUpperBits:
        beats.back().data[1 + random_below(3)] ^= 1u << random_below(32);
        break;
      case Fault::kEarlyLast: {
        // tlast on beat fault_parameter (1 to N)
        beats.resize(fault_parameter + 1);
        beats.back().last = true;
        break;
      }
      case Fault::kLateLast: {
        // fault_parameter extra beats after the trailer position
        beats.back().last = false;
        for (uint32_t extra = 0; extra < fault_parameter; ++extra) {
          Beat beat;
          for (uint32_t &word : beat.data) word = random_word();
          beats.push_back(beat);
        }
        beats.back().last = true;
        break;
      }
      case Fault::kMissingLast:
        beats.back().last = false;
        break;
      default:
        break;
    }
    return beats;
  }

  Fragment good_fragment(int ctx, uint32_t chirp) const {
    const Context &context = model_.ctx[ctx];
    Fragment fragment;
    fragment.frame = context.frame;
    fragment.chirp = chirp;
    fragment.tx = context.sequence[chirp % context.tx_count];
    fragment.samples = context.samples();
    return fragment;
  }

  void send(const std::vector<Beat> &beats) {
    for (const Beat &beat : beats) send_queue_.push_back(beat);
  }

  bool input_idle() const { return send_queue_.empty() && !drive_valid_; }

  // One clock cycle
  void step() {
    if (!drive_valid_ && rst_n_ && !send_queue_.empty() && uniform() >= gap_probability_) {
      drive_beat_ = send_queue_.front();
      send_queue_.pop_front();
      drive_valid_ = true;
    }
    if (!drive_valid_) {
      // Idle data is scrambled so that a stray capture shows
      for (uint32_t &word : drive_beat_.data) word = random_word();
      drive_beat_.last = (random_word() & 1u) != 0;
    }
    top_->rst_n = rst_n_;
    top_->cycle_stamp = stamp_;
    top_->log_read_index = log_read_index_;
    top_->s_axis_tvalid = drive_valid_;
    top_->s_axis_tlast = drive_beat_.last;
    for (int word = 0; word < 4; ++word) top_->s_axis_tdata[word] = drive_beat_.data[word];
    top_->frag_ready = !hold_ready_low_ && uniform() < ready_probability_;
    top_->discard = discard_next_;
    top_->ctx_open_pulse = open_pulse_;
    open_pulse_ = 0;
    top_->status_mask = model_.status_mask;
    top_->ctx0_open = model_.ctx[0].open;
    top_->ctx0_frame_number = model_.ctx[0].frame;
    top_->ctx0_trigger_count = model_.ctx[0].triggers;
    top_->ctx0_tx_count = model_.ctx[0].tx_count;
    top_->ctx0_log2_doppler = model_.ctx[0].log2_doppler;
    top_->ctx0_log2_samples = model_.ctx[0].log2_samples;
    top_->ctx0_tx_sequence = model_.ctx[0].packed_sequence();
    top_->ctx1_open = model_.ctx[1].open;
    top_->ctx1_frame_number = model_.ctx[1].frame;
    top_->ctx1_trigger_count = model_.ctx[1].triggers;
    top_->ctx1_tx_count = model_.ctx[1].tx_count;
    top_->ctx1_log2_doppler = model_.ctx[1].log2_doppler;
    top_->ctx1_log2_samples = model_.ctx[1].log2_samples;
    top_->ctx1_tx_sequence = model_.ctx[1].packed_sequence();

    top_->clk = 0;
    top_->eval();

    // Sample before the edge
    const bool input_fire = top_->s_axis_tvalid && top_->s_axis_tready;
    const bool output_fire = top_->frag_valid && top_->frag_ready;
    tready_ = top_->s_axis_tready;
    fill_ = top_->fifo_fill_count;
    header_in_checks_ = top_->header_in_checks;
    OutBeat got;
    got.kind = top_->frag_kind;
    got.ctx = top_->frag_ctx;
    got.chirp = top_->frag_chirp;
    got.good = top_->frag_good;
    for (int word = 0; word < 4; ++word) got.data[word] = top_->frag_data[word];
    got.stamp = top_->frag_stamp;
    const uint32_t oldest_stamp = top_->oldest_stamp;
    const bool event_charged = top_->event_charged != 0;
    const uint32_t event_ctx = top_->event_ctx;
    const std::array<bool, ref::kEventCount> pulses = {
        top_->bad_header_pulse != 0, top_->late_duplicate_pulse != 0,
        top_->sequence_gap_pulse != 0, top_->length_error_pulse != 0,
        top_->crc_error_pulse != 0};
    const uint32_t log_frame = top_->log_frame_number;
    const uint32_t log_chirp = top_->log_chirp;

    // Ready follows the FIFO alone, and stays high while discarding
    if (!rst_n_) {
      if (tready_ || top_->frag_valid) fail("tready or frag_valid high in reset");
      for (bool pulse : pulses) {
        if (pulse) fail("event pulse in reset");
      }
    } else if (cycles_since_reset_ > 0) {
      if (discard_ && !tready_) fail("tready low while discarding");
      if (!discard_ && tready_ != (fill_ != kSkidDepth)) {
        fail("tready " + std::to_string(tready_) + " with " + std::to_string(fill_) +
             " beats held");
      }
    }

    // Offer no beat stamped before the oldest-stamp bound, outside a discard as the aligner checks
    if (rst_n_ && !discard_ && top_->frag_valid &&
        static_cast<int32_t>(got.stamp - oldest_stamp) < 0) {
      fail("beat " + got.describe() + " offered below the oldest-stamp bound " + hex(oldest_stamp));
    }

    top_->clk = 1;
    top_->eval();
    ++cycle_;
    ++stamp_;
    const uint32_t high_water = top_->skid_high_water;
    if (rst_n_) {
      // The mark never falls and covers every fill seen since reset
      if (high_water < high_water_seen_) fail("skid high-water mark fell");
      if (high_water < fill_) fail("skid high-water mark below the fill of the last cycle");
      high_water_seen_ = high_water;
    } else {
      high_water_seen_ = 0;
    }
    cycles_since_reset_ = rst_n_ ? cycles_since_reset_ + 1 : 0;
    if (context_->gotError()) fail("assertion failed in the bound checker");
    if (cycle_ > kCycleLimit) fail("cycle watchdog expired");

    if (input_fire) {
      drive_valid_ = false;
      drive_beat_.stamp = stamp_ - 1;
      ++accepted_;
      if (defer_) {
        deferred_.push_back(drive_beat_);
      } else if (discard_) {
        model_.discard_beat(drive_beat_);
      } else {
        model_.accept(drive_beat_);
      }
    }
    if (output_fire) check_output(got);
    for (int event = 0; event < ref::kEventCount; ++event) {
      if (pulses[event]) {
        check_event(static_cast<Event>(event), log_frame, log_chirp, event_charged, event_ctx);
      }
    }

    // Follow the port's discard flop, which takes the input at this edge
    if (discard_next_ && !discard_) {
      after_discard_ = true;
      for (const OutBeat &beat : model_.expected) loose_.push_back(beat);
      model_.expected.clear();
      model_.begin_discard();
    }
    discard_ = discard_next_ && rst_n_;
  }

  void run(uint32_t cycles) {
    for (uint32_t index = 0; index < cycles; ++index) step();
  }

  // Run until every beat is sent, checked and every event seen
  void drain(const char *what) {
    const uint64_t start = cycle_;
    const uint64_t limit = kDrainLimit + 10 * (send_queue_.size() + model_.expected.size());
    uint32_t idle = 0;
    while (idle < kIdleAfterDrain) {
      step();
      // Dropped beats still in the FIFO can raise events after the last forwarded beat
      const bool busy = !input_idle() || !model_.expected.empty() || fill_ != 0;
      idle = busy ? 0 : idle + 1;
      if (cycle_ - start > limit) {
        fail(std::string("drain watchdog in ") + what + ", " +
             std::to_string(model_.expected.size()) + " beats outstanding, " +
             std::to_string(send_queue_.size()) + " beats unsent, " + std::to_string(fill_) +
             " beats in the FIFO");
      }
    }
    for (int event = 0; event < ref::kEventCount; ++event) {
      check(model_.events[event].empty(),
            std::string(what) + ": " + std::to_string(model_.events[event].size()) + " " +
                ref::kEventNames[event] + " events never counted");
    }
  }

  std::array<uint64_t, ref::kEventCount> seen() const { return seen_; }

  // Start a discard: beats still expected may or may not leave
  // The port registers its input, so the discard starts and ends one cycle after these calls.
  void begin_discard() { discard_next_ = true; }
  void end_discard() { discard_next_ = false; }

  void reset(uint32_t cycles) {
    rst_n_ = false;
    drive_valid_ = false;
    send_queue_.clear();
    loose_.clear();
    after_discard_ = false;
    last_delivered_ = OutBeat{ref::kTrailer, 0, 0, true, {}};
    model_.reset();
    crc_log_ = {};
    crc_written_ = {};
    crc_pointer_ = 0;
    run(cycles);
    rst_n_ = true;
  }

  // Present a beat in the very next cycle
  void force_beat(const Beat &beat) {
    drive_beat_ = beat;
    drive_valid_ = true;
  }

  // Hold accepted beats back from the model, to judge them against a later context
  void defer(bool enable) { defer_ = enable; }
  void release_deferred() {
    for (const Beat &beat : deferred_) model_.accept(beat);
    deferred_.clear();
  }
  bool header_in_checks() const { return header_in_checks_; }

  bool tready() const { return tready_; }
  uint32_t fill() const { return fill_; }
  bool driving() const { return drive_valid_; }
  uint64_t accepted() const { return accepted_; }
  uint64_t delivered() const { return delivered_; }
  uint64_t last_output_cycle() const { return last_output_cycle_; }
  uint64_t output_cycles() const { return output_cycles_; }
  void reset_output_stats() {
    output_cycles_ = 0;
    last_output_cycle_ = 0;
  }

 private:
  void check_output(const OutBeat &got) {
    ++delivered_;
    if (trace_) std::printf("%" PRIu64 " out %s\n", cycle_, got.describe().c_str());
    ++output_cycles_;
    last_output_cycle_ = cycle_;
    const OutBeat previous = last_delivered_;
    last_delivered_ = got;
    if (after_discard_) {
      // Beats from before a discard may still leave, and a cut fragment gets a bad trailer
      if (!loose_.empty() && got == loose_.front()) {
        loose_.pop_front();
        ++checks_;
        return;
      }
      after_discard_ = false;
      loose_.clear();
      const bool open = previous.kind == ref::kHeader || previous.kind == ref::kPayload;
      if (open) {
        OutBeat closing;
        closing.kind = ref::kTrailer;
        closing.ctx = previous.ctx;
        closing.chirp = previous.chirp;
        closing.good = false;
        closing.stamp = previous.stamp;
        if (!(got == closing)) {
          fail("beat " + got.describe() + " after a discard, expected " + closing.describe());
        }
        ++checks_;
        return;
      }
    }
    if (model_.expected.empty()) fail("unexpected beat " + got.describe());
    const OutBeat &want = model_.expected.front();
    if (!(got == want)) fail("beat " + got.describe() + ", expected " + want.describe());
    model_.expected.pop_front();
    ++checks_;
  }

  void check_event(Event event, uint32_t frame, uint32_t chirp, bool charged, uint32_t ctx) {
    auto &queue = model_.events[event];
    if (queue.empty()) {
      fail(std::string("unexpected ") + ref::kEventNames[event] + " event, frame " +
           std::to_string(frame) + " chirp " + std::to_string(chirp));
    }
    const ref::LogEntry want = queue.front();
    queue.pop_front();
    if (want.frame != frame || want.chirp != chirp) {
      fail(std::string(ref::kEventNames[event]) + " logged frame " + std::to_string(frame) +
           " chirp " + std::to_string(chirp) + ", expected frame " + std::to_string(want.frame) +
           " chirp " + std::to_string(want.chirp));
    }
    if (check_charges_) {
      if (want.charged != charged || (charged && want.ctx != ctx)) {
        fail(std::string(ref::kEventNames[event]) + " charged " + std::to_string(charged) +
             " to context " + std::to_string(ctx) + ", expected " + std::to_string(want.charged) +
             " to context " + std::to_string(want.ctx));
      }
      ++checks_;
    }
    if (event == ref::kCrc) {
      last_crc_charged_ = charged;
      crc_log_[crc_pointer_ % kCrcLogEntries] = want;
      crc_written_[crc_pointer_ % kCrcLogEntries] = true;
      ++crc_pointer_;
    }
    ++seen_[event];
    ++checks_;
  }

 public:
  // Read one CRC-error log word through the registered read port
  uint32_t read_log_word(uint32_t index) {
    log_read_index_ = index;
    step();
    return top_->crc_log_read_data;
  }

  // Compare the CRC-error log and its pointer with the events seen so far
  void check_crc_log(const std::string &what) {
    const uint32_t pointer = top_->crc_log_pointer;
    const uint32_t want_pointer =
        (crc_pointer_ % kCrcLogEntries) | (crc_pointer_ >= kCrcLogEntries ? kCrcLogEntries : 0u);
    check(pointer == want_pointer, what + ": CRC log pointer " + std::to_string(pointer) +
                                       ", expected " + std::to_string(want_pointer));
    for (uint32_t entry = 0; entry < kCrcLogEntries; ++entry) {
      const ref::LogEntry &want = crc_log_[entry];
      const uint32_t want_first =
          crc_written_[entry] ? (want.frame & 0xFFFFu) | (want.chirp & 0x3FFu) << 16 : 0u;
      const uint32_t want_second = crc_written_[entry] ? want.stamp : 0u;
      const uint32_t first = read_log_word(2 * entry);
      const uint32_t second = read_log_word(2 * entry + 1);
      check(first == want_first && second == want_second,
            what + ": CRC log entry " + std::to_string(entry) + " reads " + hex(first) + " " +
                hex(second) + ", expected " + hex(want_first) + " " + hex(want_second));
    }
  }

  uint32_t high_water() const { return top_->skid_high_water; }
  uint32_t crc_errors_logged() const { return crc_pointer_; }
  void check_charges(bool enable) { check_charges_ = enable; }
  bool last_crc_charged() const { return last_crc_charged_; }

 private:
  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%08x", value);
    return text;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  std::mt19937_64 rng_{kSeed};
  IngressModel model_;
  std::deque<Beat> send_queue_;
  std::deque<OutBeat> loose_;
  bool trace_ = std::getenv("TB_TRACE") != nullptr;
  OutBeat last_delivered_{ref::kTrailer, 0, 0, true, {}};
  bool after_discard_ = false;
  Beat drive_beat_;
  bool drive_valid_ = false;
  bool rst_n_ = false;
  bool discard_ = false;
  bool discard_next_ = false;
  bool hold_ready_low_ = false;
  bool tready_ = false;
  bool header_in_checks_ = false;
  bool defer_ = false;
  std::vector<Beat> deferred_;
  uint32_t fill_ = 0;
  uint8_t open_pulse_ = 0;
  double gap_probability_ = 0.3;
  double ready_probability_ = 0.7;
  uint64_t cycle_ = 0;
  uint64_t cycles_since_reset_ = 0;
  uint64_t checks_ = 0;
  uint64_t accepted_ = 0;
  uint64_t delivered_ = 0;
  uint64_t output_cycles_ = 0;
  uint64_t last_output_cycle_ = 0;
  std::array<uint64_t, ref::kEventCount> seen_{};
  uint32_t stamp_ = 0x7FFFFF00u;
  uint32_t log_read_index_ = 0;
  uint32_t high_water_seen_ = 0;
  bool check_charges_ = true;
  bool last_crc_charged_ = false;
  std::array<ref::LogEntry, kCrcLogEntries> crc_log_{};
  std::array<bool, kCrcLogEntries> crc_written_{};
  uint32_t crc_pointer_ = 0;
};

Context make_context(std::mt19937_64 &rng, uint32_t frame, uint32_t tx_count, uint32_t log2_doppler,
                     uint32_t log2_samples) {
  Context context;
  context.open = true;
  context.frame = frame;
  context.tx_count = tx_count;
  context.log2_doppler = log2_doppler;
  context.log2_samples = log2_samples;
  context.triggers = context.chirps();
  for (uint32_t &entry : context.sequence) entry = static_cast<uint32_t>(rng() % 12);
  return context;
}

// Check that a case raised exactly the listed events
void expect_events(Bench &bench, const std::array<uint64_t, ref::kEventCount> &before,
                   const std::array<uint64_t, ref::kEventCount> &want, const std::string &what) {
  const auto after = bench.seen();
  for (int event = 0; event < ref::kEventCount; ++event) {
    const uint64_t got = after[event] - before[event];
    bench.check(got == want[event], what + ": " + std::to_string(got) + " " +
                                        ref::kEventNames[event] + " events, expected " +
                                        std::to_string(want[event]));
  }
}

std::array<uint64_t, ref::kEventCount> events_of(const std::vector<Event> &list) {
  std::array<uint64_t, ref::kEventCount> counts{};
  for (Event event : list) ++counts[event];
  return counts;
}

// Reset and bring up two contexts
void start(Bench &bench) {
  std::printf("ingress: reset and bring-up\n");
  bench.reset(5);
  bench.open_context(0, make_context(bench.rng(), 100, 3, 4, 4));
  bench.open_context(1, make_context(bench.rng(), 101, 5, 5, 5));
  bench.set_status_mask(0xF0);
  bench.run(5);
  bench.check(bench.high_water() == 0, "skid high-water mark not 0 after reset");
}

void test_clean(Bench &bench) {
  std::printf("ingress: clean fragments on both contexts\n");
  bench.set_traffic(0.3, 0.7);
  const auto before = bench.seen();
  for (uint32_t chirp = 0; chirp < 10; ++chirp) {
    Fragment fragment = bench.good_fragment(0, chirp);
    fragment.reserved_noise = chirp % 2 == 1;
    bench.send(bench.build(fragment));
    if (chirp < 5) bench.send(bench.build(bench.good_fragment(1, chirp)));
  }
  // Status bits outside the mask are ignored
  Fragment fragment = bench.good_fragment(0, 10);
  fragment.status = 0x0F;
  bench.send(bench.build(fragment));
  bench.drain("clean fragments");
  expect_events(bench, before, events_of({}), "clean fragments");
}

void test_header_errors(Bench &bench) {
  std::printf("ingress: header errors one at a time\n");
  bench.set_traffic(0.2, 0.8);
  Context context = make_context(bench.rng(), 0x1234, 3, 4, 5);
  context.triggers = 40;
  bench.open_context(0, context);
  bench.open_context(1, make_context(bench.rng(), 0x1235, 1, 4, 4));
  bench.run(3);

  struct Case {
    const char *name;
    void (*corrupt)(Fragment &, const Context &);
  };
  const Case cases[] = {
      {"sync word", [](Fragment &f, const Context &) { f.sync ^= 0x00010000u; }},
      {"unknown frame", [](Fragment &f, const Context &) { f.frame = 0x1236; }},
      {"chirp at the trigger count",
       [](Fragment &f, const Context &c) {
         f.chirp = c.triggers;
         f.tx = c.sequence[f.chirp % c.tx_count];
       }},
      {"TX index",
       [](Fragment &f, const Context &c) { f.tx = (c.sequence[f.chirp % c.tx_count] + 1) % 12; }},
      {"MMIC ID", [](Fragment &f, const Context &) { f.mmic = (ref::kPortIndex + 1) % 4; }},
      {"sample count doubled", [](Fragment &f, const Context &) { f.samples *= 2; }},
      {"sample count plus one", [](Fragment &f, const Context &) { f.samples += 1; }},
      {"status bit in the mask", [](Fragment &f, const Context &) { f.status = 0x40; }},
  };

  uint32_t chirp = 0;
  for (const Case &entry : cases) {
    const auto before = bench.seen();
    Fragment bad = bench.good_fragment(0, chirp);
    entry.corrupt(bad, bench.model().ctx[0]);
    bench.send(bench.build(bad));
    bench.send(bench.build(bench.good_fragment(0, chirp)));
    bench.drain(entry.name);
    expect_events(bench, before, events_of({Event::kBadHeader}), entry.name);
    ++chirp;
  }

  // Chirp index beyond T D while the trigger count allows it
  {
    Context wide = bench.model().ctx[0];
    wide.triggers = 2000;
    bench.model().ctx[0] = wide;
    const auto before = bench.seen();
    Fragment bad = bench.good_fragment(0, wide.chirps());
    bench.send(bench.build(bad));
    bench.send(bench.build(bench.good_fragment(0, chirp)));
    bench.drain("chirp at T D");
    expect_events(bench, before, events_of({Event::kBadHeader}), "chirp at T D");
    ++chirp;
  }

  // Frame of a context that is not open
  {
    bench.close_context(1);
    const auto before = bench.seen();
    Fragment bad;
    bad.frame = 0x1235;
    bad.chirp = 0;
    bad.tx = bench.model().ctx[1].sequence[0];
    bad.samples = bench.model().ctx[1].samples();
    bench.send(bench.build(bad));
    bench.send(bench.build(bench.good_fragment(0, chirp)));
    bench.drain("closed context");
    expect_events(bench, before, events_of({Event::kBadHeader}), "closed context");
  }
}

void test_sequence(Bench &bench) {
  std::printf("ingress: late, duplicate and gap fragments\n");
  bench.set_traffic(0.3, 0.6);
  bench.open_context(0, make_context(bench.rng(), 7, 4, 4, 4));
  bench.open_context(1, make_context(bench.rng(), 8, 2, 5, 4));
  bench.run(3);

  struct Step {
    int ctx;
    uint32_t chirp;
    std::vector<Event> events;
  };
  const std::vector<Step> steps = {
      {0, 0, {}},
      {0, 1, {}},
      {0, 2, {}},
      {0, 2, {Event::kLate}},
      {0, 1, {Event::kLate}},
      {0, 3, {}},
      {1, 0, {}},
      {1, 0, {Event::kLate}},
      {0, 9, {Event::kGap}},
      {0, 10, {}},
      {0, 5, {Event::kLate}},
      {1, 6, {Event::kGap}},
      {1, 7, {}},
      {0, 30, {Event::kGap}},
      {0, 30, {Event::kLate}},
  };
  for (const Step &entry : steps) {
    const auto before = bench.seen();
    bench.send(bench.build(bench.good_fragment(entry.ctx, entry.chirp)));
    const std::string name = "context " + std::to_string(entry.ctx) + " chirp " +
                             std::to_string(entry.chirp);
    bench.drain(name.c_str());
    expect_events(bench, before, events_of(entry.events), name);
  }

  // A bad header is not late even when its index is old
  {
    const auto before = bench.seen();
    Fragment bad = bench.good_fragment(0, 2);
    bad.mmic = (ref::kPortIndex + 2) % 4;
    bench.send(bench.build(bad));
    bench.drain("old index with a bad header");
    expect_events(bench, before, events_of({Event::kBadHeader}), "old index with a bad header");
  }

  // A fragment with a bad CRC still counts as received
  {
    const auto before = bench.seen();
    bench.send(bench.build(bench.good_fragment(0, 31), Fault::kPayloadFlip));
    bench.send(bench.build(bench.good_fragment(0, 31)));
    bench.drain("resend after a CRC error");
    expect_events(bench, before, events_of({Event::kCrc, Event::kLate}),
                  "resend after a CRC error");
  }

  // A context reopen starts again at chirp 0
  {
    bench.open_context(0, make_context(bench.rng(), 9, 4, 4, 4));
    bench.run(2);
    const auto before = bench.seen();
    bench.send(bench.build(bench.good_fragment(0, 0)));
    bench.drain("reopened context");
    expect_events(bench, before, events_of({}), "reopened context");
  }
}

void test_reopen_in_flight(Bench &bench) {
  std::printf("ingress: context reopened while a header is in the check stages\n");
  // The model judges a fragment when its beats are accepted, so the contexts its events are
  // charged to are not compared while a reopen overtakes it
  bench.check_charges(false);
  Context context = make_context(bench.rng(), 900, 2, 4, 4);
  bench.open_context(0, context);
  bench.set_traffic(0.0, 0.0);
  bench.run(3);
  uint32_t chirp = 0;
  uint32_t caught = 0;
  for (uint32_t beats_before = 1; beats_before <= 8; ++beats_before) {
    // A short fragment ahead keeps the header of the next one undecided
    const auto before = bench.seen();
    bench.hold_ready_low(true);
    bench.send(bench.build(bench.good_fragment(0, chirp), Fault::kEarlyLast, beats_before));
    while (!bench.input_idle()) bench.step();
    bench.defer(true);
    bench.send(bench.build(bench.good_fragment(0, chirp + 1)));
    bench.run(30);
    const bool in_checks = bench.header_in_checks();
    bench.defer(false);
    if (in_checks) {
      // The header passed the frame check before the reopen and must fail at its decision
      ++caught;
      context.frame += 1;
      bench.open_context(0, context);
      bench.run(1);
    }
    bench.release_deferred();
    bench.hold_ready_low(false);
    bench.set_traffic(0.0, 0.7);
    const std::string name = "reopen with " + std::to_string(beats_before) + " beats ahead";
    bench.drain(name.c_str());
    const std::vector<Event> events = in_checks
                                          ? std::vector<Event>{Event::kLength, Event::kBadHeader}
                                          : std::vector<Event>{Event::kLength};
    expect_events(bench, before, events_of(events), name);
    chirp = in_checks ? 0 : chirp + 2;
  }
  bench.check(caught > 0, "no header was ever held in the check stages");
  bench.check_charges(true);
  std::printf("ingress: %u of 8 cases held a header in the check stages\n", caught);
}

void test_faults(Bench &bench) {
  std::printf("ingress: CRC and length faults\n");
  bench.set_traffic(0.25, 0.7);
  bench.open_context(0, make_context(bench.rng(), 300, 2, 5, 5));
  bench.open_context(1, make_context(bench.rng(), 301, 6, 4, 4));
  bench.run(3);
  const uint32_t samples = bench.model().ctx[0].samples();

  struct Case {
    Fault fault;
    uint32_t parameter;
    std::vector<Event> events;
  };
  const std::vector<Case> cases = {
      {Fault::kPayloadFlip, 0, {Event::kCrc}},
      {Fault::kPayloadFlip, 0, {Event::kCrc}},
      {Fault::kTrailerFlip, 0, {Event::kCrc}},
      {Fault::kTrailerUpperBits, 0, {}},
      {Fault::kEarlyLast, 1, {Event::kLength}},
      {Fault::kEarlyLast, 2, {Event::kLength}},
      {Fault::kEarlyLast, samples, {Event::kLength}},
      {Fault::kLateLast, 1, {Event::kLength}},
      {Fault::kLateLast, 5, {Event::kLength}},
      {Fault::kHeaderLast, 0, {Event::kLength}},
  };
  uint32_t chirp = 0;
  for (const Case &entry : cases) {
    const auto before = bench.seen();
    bench.send(bench.build(bench.good_fragment(0, chirp), entry.fault, entry.parameter));
    bench.send(bench.build(bench.good_fragment(1, chirp)));
    const std::string name = std::string(fault_name(entry.fault)) + " " +
                             std::to_string(entry.parameter);
    bench.drain(name.c_str());
    expect_events(bench, before, events_of(entry.events), name);
    ++chirp;
  }

  // Missing tlast swallows the next fragment up to its tlast
  {
    const auto before = bench.seen();
    bench.send(bench.build(bench.good_fragment(0, chirp), Fault::kMissingLast));
    bench.send(bench.build(bench.good_fragment(1, chirp)));
    bench.send(bench.build(bench.good_fragment(0, chirp + 1)));
    bench.drain("missing tlast");
    expect_events(bench, before, events_of({Event::kLength}), "missing tlast");
    chirp += 2;
  }

  // tlast on a bad header ends the dropped fragment there
  {
    const auto before = bench.seen();
    Fragment bad = bench.good_fragment(0, chirp);
    bad.sync = 0;
    bench.send(bench.build(bad, Fault::kHeaderLast));
    bench.send(bench.build(bench.good_fragment(0, chirp)));
    bench.drain("bad header with tlast");
    expect_events(bench, before, events_of({Event::kBadHeader}), "bad header with tlast");
    ++chirp;
  }

  // A gap and a length error on one fragment
  {
    const auto before = bench.seen();
    bench.send(bench.build(bench.good_fragment(0, chirp + 3), Fault::kHeaderLast));
    bench.send(bench.build(bench.good_fragment(0, chirp + 4), Fault::kEarlyLast, 3));
    bench.drain("gap with a length error");
    expect_events(bench, before, events_of({Event::kGap, Event::kLength, Event::kLength}),
                  "gap with a length error");
  }
}

// One-beat fragments among good ones, into an empty FIFO and behind held beats
void test_one_beat(Bench &bench) {
  std::printf("ingress: one-beat fragments closed by an inserted trailer\n");
  bench.open_context(0, make_context(bench.rng(), 0x5200, 1, 6, 4));
  bench.run(3);
  uint32_t chirp = 0;

  // Send each one-beat fragment alone into an empty FIFO, after a good fragment has passed
  bench.set_traffic(0.0, 1.0);
  for (int round = 0; round < 4; ++round) {
    const auto before = bench.seen();
    bench.send(bench.build(bench.good_fragment(0, chirp++)));
    bench.drain("good fragment before a one-beat fragment");
    bench.run(static_cast<uint32_t>(20 * round));
    bench.send(bench.build(bench.good_fragment(0, chirp++), Fault::kHeaderLast));
    bench.drain("one-beat fragment alone");
    expect_events(bench, before, events_of({Event::kLength}), "one-beat fragment alone");
  }

  // Follow it at once with good fragments, with the aligner slow and fast
  for (const double ready : {1.0, 0.5, 0.1}) {
    bench.set_traffic(0.0, ready);
    const auto before = bench.seen();
    bench.send(bench.build(bench.good_fragment(0, chirp++)));
    bench.send(bench.build(bench.good_fragment(0, chirp++), Fault::kHeaderLast));
    bench.send(bench.build(bench.good_fragment(0, chirp++)));
    bench.send(bench.build(bench.good_fragment(0, chirp++), Fault::kHeaderLast));
    bench.send(bench.build(bench.good_fragment(0, chirp++), Fault::kHeaderLast));
    bench.send(bench.build(bench.good_fragment(0, chirp++)));
    bench.drain("one-beat fragments among good ones");
    expect_events(bench, before, events_of({Event::kLength, Event::kLength, Event::kLength}),
                  "one-beat fragments among good ones");
  }
}

void test_skid_full(Bench &bench) {
  std::printf("ingress: skid FIFO full with the aligner stalled\n");
  bench.open_context(0, make_context(bench.rng(), 500, 1, 6, 4));
  bench.run(3);
  bench.set_traffic(0.0, 0.0);
  bench.hold_ready_low(true);
  const uint64_t accepted_before = bench.accepted();
  const uint64_t delivered_before = bench.delivered();
  for (uint32_t chirp = 0; chirp < 8; ++chirp) bench.send(bench.build(bench.good_fragment(0, chirp)));

  // Fill until ready drops
  uint32_t waited = 0;
  while (bench.tready() || bench.accepted() == accepted_before) {
    bench.step();
    bench.check(++waited < 1000, "tready never dropped with the aligner stalled");
  }
  const uint64_t held = (bench.accepted() - accepted_before) - (bench.delivered() - delivered_before);
  bench.check(bench.fill() == kSkidDepth, "tready dropped with " + std::to_string(bench.fill()) +
                                              " beats in the FIFO");
  bench.check(held >= kSkidDepth, "tready dropped with only " + std::to_string(held) + " beats held");
  bench.check(bench.high_water() == kSkidDepth,
              "skid high-water mark " + std::to_string(bench.high_water()) + " with tready low");
  std::printf("ingress: tready dropped at cycle %" PRIu64 " with %" PRIu64
              " beats held, %u in the FIFO\n",
              bench.cycle(), held, bench.fill());

  // Hold the stall and check nothing moves
  const uint64_t accepted_at_full = bench.accepted();
  bench.run(300);
  bench.check(bench.accepted() == accepted_at_full, "beat accepted while full");
  bench.check(!bench.tready(), "tready rose while the aligner stalled");

  // Release with random backpressure
  bench.hold_ready_low(false);
  bench.set_traffic(0.0, 0.5);
  bench.drain("skid full");
}

void test_throughput(Bench &bench) {
  std::printf("ingress: sustained rate with the aligner always ready\n");
  bench.open_context(0, make_context(bench.rng(), 600, 1, 8, 6));
  bench.open_context(1, make_context(bench.rng(), 601, 1, 4, 10));
  bench.run(3);
  bench.set_traffic(0.0, 1.0);
  bench.drain("throughput setup");
  bench.reset_output_stats();
  const uint64_t start = bench.cycle();
  uint64_t beats = 0;
  for (uint32_t chirp = 0; chirp < 20; ++chirp) {
    const auto fragment = bench.build(bench.good_fragment(0, chirp));
    beats += fragment.size();
    bench.send(fragment);
  }
  const auto longest = bench.build(bench.good_fragment(1, 0));
  beats += longest.size();
  bench.send(longest);
  bool stalled = false;
  while (!bench.input_idle()) {
    bench.step();
    stalled = stalled || !bench.tready();
  }
  bench.drain("throughput");
  bench.check(!stalled, "tready dropped with the aligner always ready");
  bench.check(bench.output_cycles() == beats, "forwarded " + std::to_string(bench.output_cycles()) +
                                                  " of " + std::to_string(beats) + " beats");
  const uint64_t span = bench.last_output_cycle() - start;
  std::printf("ingress: %" PRIu64 " beats in %" PRIu64 " cycles, %.4f beats per cycle\n", beats,
              span, static_cast<double>(beats) / static_cast<double>(span));
  // The first beat enters one cycle after start and needs a short pipeline latency
  bench.check(span <= beats + 16, "rate below one beat per cycle");
}

void test_discard(Bench &bench) {
  std::printf("ingress: discard with beats held and a fragment cut\n");
  bench.open_context(0, make_context(bench.rng(), 700, 2, 4, 4));
  bench.open_context(1, make_context(bench.rng(), 701, 2, 4, 4));
  bench.run(3);

  // Stall the aligner so the FIFO holds beats, then discard
  bench.set_traffic(0.0, 0.0);
  bench.hold_ready_low(true);
  for (uint32_t chirp = 0; chirp < 3; ++chirp) bench.send(bench.build(bench.good_fragment(0, chirp)));
  while (!bench.input_idle()) bench.step();
  bench.run(5);
  const uint32_t held = bench.fill();
  bench.check(held > 20, "FIFO holds " + std::to_string(held) + " beats before the discard");
  const auto before = bench.seen();
  bench.begin_discard();
  bench.send(bench.build(bench.good_fragment(1, 0)));
  bench.run(1);
  bench.open_context(0, bench.model().ctx[0]);
  bench.open_context(1, bench.model().ctx[1]);
  bench.run(9);

  // End the discard inside a fragment, whose tail must be dropped silently
  bench.end_discard();
  bench.hold_ready_low(false);
  bench.set_traffic(0.2, 0.7);
  bench.send(bench.build(bench.good_fragment(0, 0)));
  bench.send(bench.build(bench.good_fragment(1, 0)));
  bench.drain("discard");
  expect_events(bench, before, events_of({}), "discard");

  // Discard releases a full FIFO at once
  bench.set_traffic(0.0, 0.0);
  bench.hold_ready_low(true);
  for (uint32_t chirp = 1; chirp < 6; ++chirp) bench.send(bench.build(bench.good_fragment(0, chirp)));
  uint32_t waited = 0;
  while (bench.tready()) {
    bench.step();
    bench.check(++waited < 1000, "FIFO never filled before the discard");
  }
  bench.begin_discard();
  bench.run(1);
  bench.open_context(0, bench.model().ctx[0]);
  bench.open_context(1, bench.model().ctx[1]);
  bench.run(200);
  bench.check(bench.input_idle(), "input still backed up after 200 discard cycles");
  bench.end_discard();
  bench.hold_ready_low(false);
  bench.set_traffic(0.2, 0.7);
  bench.send(bench.build(bench.good_fragment(0, 0)));
  bench.drain("discard from full");

  // Cut a fragment with a one-cycle discard after the aligner has taken every beat sent
  bench.set_traffic(0.0, 1.0);
  for (uint32_t cut = 1; cut < 6; ++cut) {
    const auto beats = bench.build(bench.good_fragment(0, cut));
    bench.send(std::vector<Beat>(beats.begin(), beats.begin() + cut));
    bench.run(30);
    bench.check(bench.model().expected.empty(), "beats of the cut fragment still held");
    bench.begin_discard();
    bench.run(1);
    bench.end_discard();
    bench.run(static_cast<uint32_t>(3 * cut));
    bench.send(std::vector<Beat>(beats.begin() + cut, beats.end()));
    bench.send(bench.build(bench.good_fragment(0, cut + 1)));
    bench.drain("one-cycle discard");
  }
}

void test_reset(Bench &bench) {
  std::printf("ingress: reset inside a fragment\n");
  bench.set_traffic(0.1, 0.8);
  bench.open_context(0, make_context(bench.rng(), 800, 3, 4, 6));
  bench.run(3);
  bench.send(bench.build(bench.good_fragment(0, 0)));
  bench.drain("before reset");

  // Cut the next fragment with a reset
  const uint64_t accepted_before = bench.accepted();
  bench.send(bench.build(bench.good_fragment(0, 1)));
  while (bench.accepted() - accepted_before < 30) bench.step();
  bench.reset(4);

  // Offer a header in the first cycle after reset
  const auto beats = bench.build(bench.good_fragment(0, 0));
  bench.force_beat(beats.front());
  bench.send(std::vector<Beat>(beats.begin() + 1, beats.end()));
  const uint64_t release = bench.cycle();
  const auto before = bench.seen();
  while (bench.driving()) {
    bench.step();
    bench.check(bench.cycle() - release < 4, "beat offered after reset not taken");
  }
  std::printf("ingress: header offered at reset release taken after %" PRIu64 " cycles\n",
              bench.cycle() - release);
  bench.drain("after reset");
  expect_events(bench, before, events_of({}), "after reset");

  // Reset with the FIFO full
  bench.set_traffic(0.0, 0.0);
  bench.hold_ready_low(true);
  for (uint32_t chirp = 1; chirp < 6; ++chirp) bench.send(bench.build(bench.good_fragment(0, chirp)));
  uint32_t waited = 0;
  while (bench.tready()) {
    bench.step();
    bench.check(++waited < 1000, "FIFO never filled before the reset");
  }
  bench.reset(3);
  bench.hold_ready_low(false);
  bench.set_traffic(0.2, 0.7);
  bench.send(bench.build(bench.good_fragment(0, 0)));
  bench.send(bench.build(bench.good_fragment(0, 1)));
  bench.drain("after reset from full");
}

void test_random(Bench &bench, uint32_t epochs) {
  std::printf("ingress: random traffic, %u epochs\n", epochs);
  uint32_t frame = 1000;
  uint64_t fragments = 0;
  for (uint32_t epoch = 0; epoch < epochs; ++epoch) {
    auto &rng = bench.rng();
    const double gap = 0.5 * bench.uniform();
    const double ready = 0.3 + 0.7 * bench.uniform();
    bench.set_traffic(gap, ready);
    bench.set_status_mask(bench.random_below(256));

    // New descriptors for both contexts
    std::array<uint32_t, 2> next{};
    for (int ctx = 0; ctx < 2; ++ctx) {
      const uint32_t tx_count = 1 + bench.random_below(12);
      uint32_t log2_doppler = 4 + bench.random_below(5);
      while ((tx_count << log2_doppler) > 1024) --log2_doppler;
      uint32_t log2_samples = 4 + bench.random_below(3);
      if (bench.random_below(40) == 0) log2_samples = 9 + bench.random_below(2);
      Context context = make_context(rng, frame++, tx_count, log2_doppler, log2_samples);
      if (bench.random_below(5) == 0) context.triggers = bench.random_below(context.chirps() + 1);
      context.open = bench.random_below(8) != 0;
      bench.open_context(ctx, context);
    }
    bench.run(2);

    const uint32_t count = 60 + bench.random_below(120);
    for (uint32_t index = 0; index < count; ++index) {
      const int ctx = static_cast<int>(bench.random_below(2));
      const Context &context = bench.model().ctx[ctx];
      uint32_t chirp = next[ctx];
      const uint32_t pick = bench.random_below(100);
      if (pick < 6) {
        chirp += 1 + bench.random_below(4);
      } else if (pick < 12 && chirp > 0) {
        chirp = bench.random_below(chirp);
      }
      if (chirp >= context.chirps()) chirp = bench.random_below(context.chirps());
      next[ctx] = std::max(next[ctx], chirp + 1);

      Fragment fragment = bench.good_fragment(ctx, chirp);
      fragment.reserved_noise = bench.random_below(4) == 0;
      fragment.status = bench.random_below(10) == 0 ? bench.random_below(256) : 0;
      const uint32_t header_fault = bench.random_below(100);
      if (header_fault < 2) fragment.sync ^= 1u << bench.random_below(32);
      else if (header_fault < 4) fragment.frame += 1 + bench.random_below(3);
      else if (header_fault < 5) fragment.mmic = bench.random_below(4);
      else if (header_fault < 6) fragment.tx = bench.random_below(12);
      else if (header_fault < 7) fragment.samples = 16u << bench.random_below(4);

      Fault fault = Fault::kNone;
      uint32_t parameter = 0;
      const uint32_t pick_fault = bench.random_below(100);
      if (pick_fault < 4) fault = Fault::kPayloadFlip;
      else if (pick_fault < 7) fault = Fault::kTrailerFlip;
      else if (pick_fault < 9) fault = Fault::kTrailerUpperBits;
      else if (pick_fault < 11) {
        fault = Fault::kEarlyLast;
        parameter = 1 + bench.random_below(fragment.samples);
      } else if (pick_fault < 13) {
        fault = Fault::kLateLast;
        parameter = 1 + bench.random_below(6);
      } else if (pick_fault < 14) {
        fault = Fault::kMissingLast;
      } else if (pick_fault < 15) {
        fault = Fault::kHeaderLast;
      }
      bench.send(bench.build(fragment, fault, parameter));
      ++fragments;
    }
    bench.drain("random epoch");
    if ((epoch + 1) % 10 == 0) {
      const auto seen = bench.seen();
      std::printf("ingress: epoch %u, %" PRIu64 " fragments, events %" PRIu64 "/%" PRIu64
                  "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 ", cycle %" PRIu64 "\n",
                  epoch + 1, fragments, seen[0], seen[1], seen[2], seen[3], seen[4], bench.cycle());
    }
  }
}

// CRC-error log entries, their stamps and the pointer wrap
void test_crc_log(Bench &bench) {
  std::printf("ingress: CRC-error log across its wrap\n");
  bench.set_traffic(0.3, 0.8);
  bench.open_context(0, make_context(bench.rng(), 0x4A00, 4, 4, 4));
  bench.open_context(1, make_context(bench.rng(), 0x4A01, 2, 5, 5));
  bench.run(3);
  bench.check_crc_log("before the CRC errors");
  for (uint32_t chirp = 0; chirp < 13; ++chirp) {
    const int ctx = static_cast<int>(chirp % 2);
    const Fault fault = chirp % 3 == 2 ? Fault::kNone : Fault::kTrailerFlip;
    bench.send(bench.build(bench.good_fragment(ctx, chirp), fault));
    if (chirp % 4 == 1) bench.send(bench.build(bench.good_fragment(ctx, chirp), Fault::kEarlyLast, 2));
    bench.drain("CRC errors");
    bench.check_crc_log("CRC errors up to chirp " + std::to_string(chirp));
  }
  bench.check(bench.crc_errors_logged() > 8, "the CRC-error log never wrapped");
  std::printf("ingress: %u CRC errors logged\n", bench.crc_errors_logged());
}

// Events of a fragment whose context reopened in flight are charged to no frame
void test_stale_charge(Bench &bench) {
  std::printf("ingress: CRC error of a fragment whose context reopened\n");
  Context context = make_context(bench.rng(), 0x5100, 1, 4, 4);
  bench.open_context(0, context);
  bench.run(3);
  bench.check_charges(false);
  bench.set_traffic(0.0, 0.0);
  bench.hold_ready_low(true);
  const auto before = bench.seen();
  bench.send(bench.build(bench.good_fragment(0, 0), Fault::kTrailerFlip));
  bench.run(60);

  // The header has been decided against the old frame, and its trailer waits behind the stall
  context.frame += 1;
  bench.open_context(0, context);
  bench.run(3);
  bench.hold_ready_low(false);
  bench.set_traffic(0.0, 1.0);
  bench.drain("stale fragment");
  expect_events(bench, before, events_of({Event::kCrc}), "stale fragment");
  bench.check(!bench.last_crc_charged(), "CRC error of a reopened context was charged to a frame");
  bench.check_charges(true);
  bench.check_crc_log("stale fragment");
}

}  // namespace

int main(int argc, char **argv) {
  Bench bench(argc, argv);

  // The reference CRC must match the published check value
  const char *check_string = "123456789";
  bench.check(hr::crc32_bytes(reinterpret_cast<const uint8_t *>(check_string), 9) == 0xCBF43926u,
              "reference CRC-32 check value");

  start(bench);
  test_clean(bench);
  test_header_errors(bench);
  test_sequence(bench);
  test_faults(bench);
  bench.check_crc_log("faults");
  test_crc_log(bench);
  test_stale_charge(bench);
  test_reopen_in_flight(bench);
  test_one_beat(bench);
  test_skid_full(bench);
  test_throughput(bench);
  test_discard(bench);
  test_reset(bench);
  test_random(bench, 120);
  bench.check_crc_log("random traffic");

  const auto seen = bench.seen();
  std::printf("ingress: events seen: bad header %" PRIu64 ", late %" PRIu64 ", gap %" PRIu64
              ", length %" PRIu64 ", CRC %" PRIu64 "\n",
              seen[0], seen[1], seen[2], seen[3], seen[4]);
  std::printf("PASS ingress: %" PRIu64 " checks\n", bench.checks());
  return 0;
}

// FFT core testbench

#include <algorithm>
#include <cmath>
#include <deque>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_model_arith.h"
#include "hr_unit.h"

namespace {

constexpr int kCores = 3;
constexpr int kLog2Max[kCores] = {10, 7, 4};
constexpr const char *kCoreNames[kCores] = {"range", "azimuth", "elevation"};
constexpr int kDataWidth = 24;
constexpr int64_t kDataMax = (int64_t{1} << (kDataWidth - 1)) - 1;
constexpr int64_t kDataMin = -(int64_t{1} << (kDataWidth - 1));
constexpr uint64_t kCycleLimit = 1'500'000;
constexpr uint64_t kStallLimit = 20'000;
constexpr int kSettleQuietCycles = 4;

enum class DataKind { kFull, kSmall, kInput16, kExtreme, kCorner, kConstantMin, kTone };
enum class ScaleKind { kNone, kAll, kEven, kOdd, kRandom };

const char *data_name(DataKind kind) {
  switch (kind) {
    case DataKind::kFull: return "full";
    case DataKind::kSmall: return "small";
    case DataKind::kInput16: return "input16";
    case DataKind::kExtreme: return "extreme";
    case DataKind::kCorner: return "corner";
    case DataKind::kConstantMin: return "constant-min";
    case DataKind::kTone: return "tone";
  }
  return "?";
}

struct Transform {
  int log2n = 4;
  uint32_t scale = 0;
  uint8_t tag = 0;
  DataKind kind = DataKind::kFull;
  std::vector<hr::Cplx> input;
  hr::FftResult expected;
  size_t received = 0;
};

// Transforms sent as one stream, drained at the end and checked for saturation events as a whole
struct Batch {
  std::string label;
  std::vector<Transform> transforms;
  double bubble = 0.0;
  double stall = 0.0;
  bool mid_stall = false;
  bool strict_ready = false;
  bool reset_mid = false;
};

enum class Phase { kSend, kDrain, kSettle, kReset, kDone };

struct Core {
  int index = 0;
  int log2max = 4;
  std::string name;
  std::vector<Batch> batches;
  size_t batch = 0;
  size_t transform = 0;
  size_t sample = 0;
  Phase phase = Phase::kSend;
  bool offering = false;
  bool stall_pending = false;
  size_t stall_at = 0;
  int long_stall = 0;
  int settle_quiet = 0;
  int reset_cycles = 0;
  uint64_t since_reset = 0;
  uint64_t since_accept = 0;
  uint64_t accepted = 0;
  uint64_t emitted = 0;
  uint64_t batch_events = 0;
  uint64_t since_output = 0;
  uint64_t first_accept_cycle = 0;
  uint64_t last_accept_cycle = 0;
  bool have_config = false;
  int config_log2n = 0;
  uint32_t config_scale = 0;
  std::deque<Transform *> outstanding;
  uint64_t outputs_checked = 0;
  uint64_t transforms_done = 0;
  uint64_t full_event_cycles = 0;
};

uint32_t mask_bits(int count) { return count >= 32 ? ~0u : ((1u << count) - 1); }

uint32_t make_scale(ScaleKind kind, int log2n, hr_unit::Random &random) {
  switch (kind) {
    case ScaleKind::kNone: return 0;
    case ScaleKind::kAll: return mask_bits(log2n);
    case ScaleKind::kEven: return 0x155u & mask_bits(log2n);
    case ScaleKind::kOdd: return 0x2aau & mask_bits(log2n);
    case ScaleKind::kRandom: return static_cast<uint32_t>(random.bits(log2n));
  }
  return 0;
}

int64_t random_part(DataKind kind, hr_unit::Random &random) {
  switch (kind) {
    case DataKind::kFull: return hr_unit::sign_extend(random.bits(kDataWidth), kDataWidth);
    case DataKind::kSmall: return static_cast<int64_t>(random.below(17)) - 8;
    case DataKind::kInput16: return hr_unit::sign_extend(random.bits(16), 16);
    case DataKind::kExtreme: {
      static constexpr int64_t kChoices[] = {kDataMin, kDataMax, kDataMin + 1, kDataMax - 1, 0};
      return kChoices[random.below(5)];
    }
    case DataKind::kCorner: return random.bits(1) ? kDataMax : kDataMin;
    default: return 0;
  }
}

Transform make_transform(int log2n, uint32_t scale, DataKind kind, hr_unit::Random &random) {
  Transform transform;
  transform.log2n = log2n;
  transform.scale = scale;
  transform.kind = kind;
  transform.tag = static_cast<uint8_t>(random.bits(8));
  const size_t points = size_t{1} << log2n;
  transform.input.resize(points);
  const uint64_t tone_bin = random.below(points);
  const double amplitude = 0.45 * static_cast<double>(kDataMax);
  for (size_t i = 0; i < points; ++i) {
    hr::Cplx &value = transform.input[i];
    if (kind == DataKind::kConstantMin) {
      value.re = kDataMin;
      value.im = kDataMin;
    } else if (kind == DataKind::kTone) {
      const double angle = 2.0 * 3.14159265358979323846 * static_cast<double>(tone_bin * i) /
                           static_cast<double>(points);
      value.re = static_cast<int64_t>(amplitude * std::cos(angle));
      value.im = static_cast<int64_t>(amplitude * std::sin(angle));
    } else {
      value.re = random_part(kind, random);
      value.im = random_part(kind, random);
    }
  }
  transform.expected = hr::fft(transform.input, log2n, scale);
  return transform;
}

uint64_t pack(const hr::Cplx &value) {
  const uint64_t mask = (uint64_t{1} << kDataWidth) - 1;
  return (static_cast<uint64_t>(value.re) & mask) | ((static_cast<uint64_t>(value.im) & mask) << kDataWidth);
}

hr::Cplx unpack(uint64_t word) {
  hr::Cplx value;
  value.re = hr_unit::sign_extend(word, kDataWidth);
  value.im = hr_unit::sign_extend(word >> kDataWidth, kDataWidth);
  return value;
}

// Build the batches of one core, every length from 16 points to its largest
std::vector<Batch> plan_batches(int log2max, hr_unit::Random &random) {
  std::vector<Batch> batches;
  const DataKind kinds[] = {DataKind::kFull,   DataKind::kSmall,       DataKind::kInput16, DataKind::kExtreme,
                            DataKind::kCorner, DataKind::kConstantMin, DataKind::kTone};
  const ScaleKind scales[] = {ScaleKind::kNone, ScaleKind::kAll, ScaleKind::kEven, ScaleKind::kOdd,
                              ScaleKind::kRandom};

  // Isolated transforms, so saturation totals are checked per transform
  for (int log2n = 4; log2n <= log2max; ++log2n) {
    for (int k = 0; k < 7; ++k) {
      Batch batch;
      const ScaleKind scale = scales[(k + log2n) % 5];
      batch.label = "isolated n=" + std::to_string(1 << log2n) + " " + data_name(kinds[k]);
      batch.transforms.push_back(make_transform(log2n, make_scale(scale, log2n, random), kinds[k], random));
      batch.bubble = (k % 2) ? 0.25 : 0.0;
      batch.stall = (k % 3 == 1) ? 0.15 : 0.0;
      batches.push_back(std::move(batch));
    }
    for (ScaleKind scale : scales) {
      Batch batch;
      batch.label = "isolated n=" + std::to_string(1 << log2n) + " full, schedule " +
                    std::to_string(static_cast<int>(scale));
      batch.transforms.push_back(make_transform(log2n, make_scale(scale, log2n, random), DataKind::kFull, random));
      batch.bubble = 0.1;
      batches.push_back(std::move(batch));
    }
  }

  // Back-to-back transforms of one length at one sample per cycle
  for (int log2n = 4; log2n <= log2max; ++log2n) {
    Batch batch;
    batch.label = "back-to-back n=" + std::to_string(1 << log2n);
    const uint32_t scale = make_scale(ScaleKind::kRandom, log2n, random);
    for (int t = 0; t < 4; ++t) {
      batch.transforms.push_back(make_transform(log2n, scale, kinds[(t + log2n) % 7], random));
    }
    batch.strict_ready = true;
    batches.push_back(std::move(batch));
  }

  // Back-to-back transforms under pipeline stalls
  for (int log2n = 4; log2n <= log2max; ++log2n) {
    Batch batch;
    batch.label = "stalled back-to-back n=" + std::to_string(1 << log2n);
    const uint32_t scale = make_scale(ScaleKind::kRandom, log2n, random);
    for (int t = 0; t < 3; ++t) batch.transforms.push_back(make_transform(log2n, scale, kinds[random.below(7)], random));
    batch.strict_ready = true;
    batch.stall = 0.2;
    batches.push_back(std::move(batch));
  }

  // Saturating transforms back to back at the largest length
  {
    Batch batch;
    batch.label = "saturating back-to-back n=" + std::to_string(1 << log2max);
    for (int t = 0; t < 3; ++t) batch.transforms.push_back(make_transform(log2max, 0, DataKind::kExtreme, random));
    for (int t = 0; t < 3; ++t) batch.transforms.push_back(make_transform(log2max, 0, DataKind::kCorner, random));
    batch.transforms.push_back(make_transform(log2max, 0, DataKind::kConstantMin, random));
    batch.strict_ready = true;
    batches.push_back(std::move(batch));
  }

  // Length changes without bubbles, each one waiting for a drain
  {
    Batch batch;
    batch.label = "length changes";
    for (int t = 0; t < 8; ++t) {
      const int log2n = (t % 2) ? log2max : 4 + (t / 2) % (log2max - 3);
      batch.transforms.push_back(make_transform(log2n, make_scale(ScaleKind::kAll, log2n, random), DataKind::kFull, random));
    }
    batches.push_back(std::move(batch));
  }

  // Streams that change length and schedule, with bubbles and stalls
  for (int b = 0; b < 64; ++b) {
    Batch batch;
    batch.label = "mixed stream " + std::to_string(b);
    for (int t = 0; t < 6; ++t) {
      const int log2n = 4 + static_cast<int>(random.below(static_cast<uint64_t>(log2max - 3)));
      const ScaleKind scale = scales[random.below(5)];
      batch.transforms.push_back(make_transform(log2n, make_scale(scale, log2n, random), kinds[random.below(7)], random));
    }
    batch.bubble = 0.3;
    batch.stall = 0.15;
    batch.mid_stall = (b % 2) == 1;
    batches.push_back(std::move(batch));
  }

  // Next transform held part way in while the previous one must flush
  for (int log2n = 4; log2n <= log2max; log2n += 2) {
    Batch batch;
    batch.label = "held next n=" + std::to_string(1 << log2n);
    const uint32_t scale = make_scale(ScaleKind::kRandom, log2n, random);
    for (int t = 0; t < 3; ++t) {
      batch.transforms.push_back(make_transform(log2n, scale, DataKind::kFull, random));
    }
    batch.mid_stall = true;
    batch.bubble = 0.05;
    batches.push_back(std::move(batch));
  }

  // Reset in mid-transform, then a clean transform right after it
  {
    Batch batch;
    batch.label = "reset mid-transform";
    batch.transforms.push_back(make_transform(log2max, 0, DataKind::kFull, random));
    batch.reset_mid = true;
    batches.push_back(std::move(batch));
    Batch after;
    after.label = "after reset";
    after.transforms.push_back(make_transform(log2max, mask_bits(log2max), DataKind::kTone, random));
    batches.push_back(std::move(after));
  }
  return batches;
}

class Bench {
 public:
  Bench(int argc, char **argv) : checker_("fft_core", kCycleLimit), random_(0xf17c0de5) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vtb>(context_.get());
    for (int i = 0; i < kCores; ++i) {
      cores_[i].index = i;
      cores_[i].log2max = kLog2Max[i];
      cores_[i].name = kCoreNames[i];
      hr_unit::Random plan_random(0x5eed0100 + static_cast<uint64_t>(i));
      cores_[i].batches = plan_batches(kLog2Max[i], plan_random);
      checker_.progress("%s core, %d-point maximum: %zu batches planned", cores_[i].name.c_str(),
                        1 << kLog2Max[i], cores_[i].batches.size());
    }
  }

  int run() {
    reset_all();
    while (!all_done()) {
      cycle();
    }
    for (const Core &core : cores_) {
      checker_.progress("%s core: %llu transforms, %llu outputs checked, %llu cycles with 15 events reported",
                        core.name.c_str(), static_cast<unsigned long long>(core.transforms_done),
                        static_cast<unsigned long long>(core.outputs_checked),
                        static_cast<unsigned long long>(core.full_event_cycles));
    }
    top_->final();
    return checker_.finish();
  }

 private:
  // Drop reset from high so the asynchronous reset sees its edge
  void reset_all() {
    for (int i = 0; i < kCores; ++i) top_->rst_n[i] = 1;
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < kCores; ++i) {
      top_->rst_n[i] = 0;
      top_->enable[i] = 1;
      top_->in_valid[i] = 0;
    }
    for (int i = 0; i < 4; ++i) tick();
    for (int i = 0; i < kCores; ++i) top_->rst_n[i] = 1;
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  bool all_done() const {
    return std::all_of(std::begin(cores_), std::end(cores_), [](const Core &core) { return core.phase == Phase::kDone; });
  }

  void cycle() {
    checker_.count_cycle();
    cycle_++;
    for (Core &core : cores_) drive(core);
    top_->clk = 0;
    top_->eval();
    for (Core &core : cores_) sample(core);
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  // Choose this cycle's inputs
  void drive(Core &core) {
    const int i = core.index;
    top_->rst_n[i] = core.phase == Phase::kReset ? 0 : 1;
    if (core.phase == Phase::kDone || core.phase == Phase::kReset) {
      top_->enable[i] = 1;
      top_->in_valid[i] = 0;
      return;
    }
    const Batch &batch = core.batches[core.batch];

    // Stall the pipeline now and then, sometimes for a long stretch
    bool enable = true;
    if (core.long_stall > 0) {
      core.long_stall--;
      enable = false;
    } else if (batch.stall > 0.0 && random_.chance(batch.stall)) {
      enable = false;
      if (random_.chance(0.02)) core.long_stall = 30;
    }
    top_->enable[i] = enable;

    // Keep a refused sample on the port, otherwise decide whether to offer one
    if (!core.offering) {
      core.offering = false;
      if (core.phase == Phase::kSend && core.transform < batch.transforms.size()) {
        const Transform &transform = batch.transforms[core.transform];
        bool hold_back = batch.bubble > 0.0 && random_.chance(batch.bubble);
        if (core.stall_pending && core.sample == core.stall_at) {
          // Wait for the previous transform to leave without more input
          if (!core.outstanding.empty() && core.outstanding.front() != &transform) {
            hold_back = true;
          } else {
            core.stall_pending = false;
          }
        }
        core.offering = !hold_back;
      }
    }

    if (core.offering) {
      const Transform &transform = batch.transforms[core.transform];
      const bool first = core.sample == 0;
      top_->in_valid[i] = 1;
      top_->in_first[i] = first;
      top_->in_data[i] = pack(transform.input[core.sample]);
      if (first) {
        top_->cfg_log2_len[i] = static_cast<uint8_t>(transform.log2n);
        top_->cfg_scale[i] = static_cast<uint16_t>(transform.scale);
        top_->in_tag[i] = transform.tag;
      } else {
        // Drive junk where the core must not look
        top_->cfg_log2_len[i] = static_cast<uint8_t>(random_.bits(4));
        top_->cfg_scale[i] = static_cast<uint16_t>(random_.bits(10));
        top_->in_tag[i] = static_cast<uint8_t>(random_.bits(8));
      }
    } else {
      top_->in_valid[i] = 0;
      top_->in_first[i] = static_cast<uint8_t>(random_.bits(1));
      top_->in_data[i] = random_.bits(48);
      top_->cfg_log2_len[i] = static_cast<uint8_t>(random_.bits(4));
      top_->cfg_scale[i] = static_cast<uint16_t>(random_.bits(10));
      top_->in_tag[i] = static_cast<uint8_t>(random_.bits(8));
    }
  }

  // Observe the handshakes of this cycle, ahead of the clock edge
  void sample(Core &core) {
    const int i = core.index;
    if (core.phase == Phase::kReset) {
      if (--core.reset_cycles == 0) {
        core.since_reset = 0;
        next_batch(core);
      }
      return;
    }
    if (core.phase == Phase::kDone) return;
    const bool enable = top_->enable[i];
    Batch &batch = core.batches[core.batch];
    core.since_reset++;

    if (enable) {
      core.batch_events += top_->sat_event_count[i];
      if (top_->sat_event_count[i] == 15) core.full_event_cycles++;
    }

    if (core.offering) {
      Transform &transform = batch.transforms[core.transform];
      const bool ready = top_->in_ready[i];
      check_ready(core, batch, transform, ready, enable);
      if (ready && enable) {
        core.since_accept = 0;
        accept(core, batch, transform);
      } else if (++core.since_accept > kStallLimit) {
        std::printf("FAIL fft_core: %s core refused input for %llu cycles\n", core.name.c_str(),
                    static_cast<unsigned long long>(kStallLimit));
        std::exit(1);
      }
    }

    if (top_->out_valid[i] && enable) {
      receive(core);
    } else if (!core.outstanding.empty() && enable) {
      if (++core.since_output > kStallLimit) {
        std::printf("FAIL fft_core: %s core produced no output for %llu cycles with %zu transforms outstanding\n",
                    core.name.c_str(), static_cast<unsigned long long>(kStallLimit), core.outstanding.size());
        std::exit(1);
      }
    }

    advance(core, batch, enable);
  }

  // Allow a refusal only ahead of a transform that needs the pipeline drained
  void check_ready(Core &core, const Batch &batch, const Transform &transform, bool ready, bool enable) {
    if (ready) return;
    if (batch.strict_ready && enable && core.accepted > 0 && core.sample != 0) {
      checker_.check(false, "%s: in_ready low inside a back-to-back stream (%s)", core.name.c_str(),
                     batch.label.c_str());
      return;
    }
    const bool first = core.sample == 0;
    const uint32_t scale = transform.scale & mask_bits(transform.log2n);
    const bool differs = !core.have_config || core.config_log2n != transform.log2n || core.config_scale != scale;
    const bool busy = core.accepted > core.emitted;
    const bool after_reset = core.since_reset <= 1;
    if (!(first && ((differs && busy) || after_reset))) {
      checker_.check(false, "%s: in_ready low at sample %zu with no drain pending (%s, cycle %llu)", core.name.c_str(),
                     core.sample, batch.label.c_str(), static_cast<unsigned long long>(cycle_));
    }
  }

  void accept(Core &core, Batch &batch, Transform &transform) {
    core.offering = false;
    core.accepted++;
    if (core.sample == 0) {
      core.outstanding.push_back(&transform);
      core.have_config = true;
      core.config_log2n = transform.log2n;
      core.config_scale = transform.scale & mask_bits(transform.log2n);
      if (core.transform == 0) core.first_accept_cycle = cycle_;
    }
    core.last_accept_cycle = cycle_;
    core.sample++;

    // Reset part way into the transform
    if (batch.reset_mid && core.sample == transform.input.size() / 3) {
      core.phase = Phase::kReset;
      core.reset_cycles = 3;
      core.outstanding.clear();
      core.accepted = 0;
      core.emitted = 0;
      core.have_config = false;
      core.batch_events = 0;
      checker_.progress("%s core: reset after %zu samples of a %zu-point transform", core.name.c_str(), core.sample,
                        transform.input.size());
      return;
    }

    if (core.sample == transform.input.size()) {
      core.sample = 0;
      core.transform++;
      if (batch.mid_stall && core.transform < batch.transforms.size()) {
        const size_t points = batch.transforms[core.transform].input.size();
        core.stall_pending = true;
        core.stall_at = 1 + random_.below(points - 1);
      }
    }
  }

  // Compare one output with the model
  void receive(Core &core) {
    const int i = core.index;
    core.since_output = 0;
    core.emitted++;
    if (core.outstanding.empty()) {
      checker_.check(false, "%s: output with no transform outstanding", core.name.c_str());
      return;
    }
    Transform &transform = *core.outstanding.front();
    const size_t points = transform.input.size();
    const size_t position = transform.received;
    const hr::Cplx expected = transform.expected.out[position];
    const hr::Cplx got = unpack(top_->out_data[i]);
    const uint32_t bin = hr::bitrev(static_cast<uint32_t>(position), transform.log2n);
    const bool first = top_->out_first[i];
    const bool last = top_->out_last[i];
    checker_.check(got.re == expected.re && got.im == expected.im && top_->out_bin[i] == bin &&
                       first == (position == 0) && last == (position + 1 == points) && top_->out_tag[i] == transform.tag,
                   "%s n=%zu pos %zu: data (%lld,%lld) expected (%lld,%lld), bin %u expected %u, first %d last %d, "
                   "tag %u expected %u",
                   core.name.c_str(), points, position, static_cast<long long>(got.re), static_cast<long long>(got.im),
                   static_cast<long long>(expected.re), static_cast<long long>(expected.im),
                   static_cast<unsigned>(top_->out_bin[i]), bin, first, last, static_cast<unsigned>(top_->out_tag[i]),
                   static_cast<unsigned>(transform.tag));
    core.outputs_checked++;
    if (++transform.received == points) {
      core.outstanding.pop_front();
      core.transforms_done++;
    }
  }

  // Move through send, drain and settle for each batch
  void advance(Core &core, Batch &batch, bool enable) {
    if (core.phase == Phase::kSend && core.transform == batch.transforms.size()) {
      core.phase = Phase::kDrain;
      if (batch.strict_ready && batch.stall == 0.0) {
        uint64_t samples = 0;
        for (const Transform &transform : batch.transforms) samples += transform.input.size();
        checker_.check(core.last_accept_cycle - core.first_accept_cycle + 1 == samples,
                       "%s: %s took %llu cycles for %llu samples", core.name.c_str(), batch.label.c_str(),
                       static_cast<unsigned long long>(core.last_accept_cycle - core.first_accept_cycle + 1),
                       static_cast<unsigned long long>(samples));
      }
    }
    if (core.phase == Phase::kDrain && core.outstanding.empty()) {
      core.phase = Phase::kSettle;
      core.settle_quiet = 0;
    }
    if (core.phase == Phase::kSettle && enable) {
      // Let carried saturation events come out before the total is taken
      core.settle_quiet = top_->sat_event_count[core.index] == 0 ? core.settle_quiet + 1 : 0;
      if (core.settle_quiet >= kSettleQuietCycles) {
        uint64_t expected_events = 0;
        for (const Transform &transform : batch.transforms) expected_events += transform.expected.sat_events;
        checker_.check(core.batch_events == expected_events, "%s: %s saturation events %llu expected %llu",
                       core.name.c_str(), batch.label.c_str(), static_cast<unsigned long long>(core.batch_events),
                       static_cast<unsigned long long>(expected_events));
        if (core.batch % 8 == 0 || core.batch + 1 == core.batches.size()) {
          checker_.progress("%s core: batch %zu/%zu done (%s, %llu events), cycle %llu", core.name.c_str(),
                            core.batch + 1, core.batches.size(), batch.label.c_str(),
                            static_cast<unsigned long long>(expected_events), static_cast<unsigned long long>(cycle_));
        }
        total_events_ += expected_events;
        next_batch(core);
      }
    }
  }

  void next_batch(Core &core) {
    core.batch++;
    core.transform = 0;
    core.sample = 0;
    core.batch_events = 0;
    core.stall_pending = false;
    core.offering = false;
    if (core.batch == core.batches.size()) {
      core.phase = Phase::kDone;
    } else {
      core.phase = Phase::kSend;
    }
  }

  hr_unit::Checker checker_;
  hr_unit::Random random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  Core cores_[kCores];
  uint64_t cycle_ = 0;
  uint64_t total_events_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Bench bench(argc, argv);
  return bench.run();
}

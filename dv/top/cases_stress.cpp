// Random stress case
#include <algorithm>
#include <cctype>
#include <map>
#include <string>
#include <vector>

#include "control_runner.h"
#include "tables.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint64_t kAbortBound = 2048;
constexpr uint64_t kFrameLimit = 600'000;
constexpr uint32_t kFrames = 5;
constexpr uint32_t kRespSlverr = 2;
constexpr uint32_t kRespDecerr = 3;
constexpr uint16_t kRegHistogram = 0x0400;
constexpr uint16_t kRegSkidHighWater = 0x0530;

// Lists placed 1 MB apart, because a list of 4,096 records is larger than the stride of the other cases
constexpr uint64_t kListBase = 0x2'0000'0000;
constexpr uint64_t kListStride = 0x10'0000;
constexpr uint32_t kTagBase = 0x7100;

enum class Disruption { kNone, kAbort, kReset };
enum class ErrorPoint { kRowWrite, kTileRead, kGatherRead, kOutputWrite, kHeaderWrite };

const char *point_name(ErrorPoint point) {
  switch (point) {
    case ErrorPoint::kRowWrite: return "row write";
    case ErrorPoint::kTileRead: return "tile read";
    case ErrorPoint::kGatherRead: return "gather read";
    case ErrorPoint::kOutputWrite: return "group 0 output write";
    default: return "header write";
  }
}

struct StressError {
  uint32_t frame = 0;
  ErrorPoint point = ErrorPoint::kRowWrite;
  uint32_t response = kRespSlverr;
  uint64_t delay = 0;
  bool armed = false;
};

// Everything the flow draws besides the frames
struct StressDraw {
  uint32_t first_number = 0x0900;
  std::vector<bool> change_in_post;
  std::vector<int> refused;
  std::vector<uint32_t> start_gap;
  std::vector<MemoryConfig> memory;
  std::vector<StressError> errors;
  Disruption disruption = Disruption::kNone;
  uint32_t disrupted = 0;
  double disruption_point = 0.0;
  uint32_t reset_cycles = 1;
  bool start_during_abort = false;
  uint32_t write_weights = 0x0406;
  uint32_t read_weights = 0x0101;
  uint32_t reserved = 14;
};

// Register values that the random APB reads expect, and the last counter values read
struct ReadState {
  std::map<uint16_t, uint32_t> fixed;
  std::map<uint16_t, uint32_t> rising;
  uint32_t reads = 0;
};

uint32_t between(hr_unit::Random &random, uint32_t low, uint32_t high) {
  return low + static_cast<uint32_t>(random.below(high - low + 1));
}

double fraction(hr_unit::Random &random, double low, double high) {
  return low + (high - low) * static_cast<double>(random.below(1001)) / 1000.0;
}

MemoryConfig draw_memory(hr_unit::Random &random) {
  MemoryConfig memory;
  memory.read_latency = between(random, 1, 400);
  memory.write_latency = between(random, 1, 400);
  memory.aw_ready = fraction(random, 0.25, 1.0);
  memory.w_grant = fraction(random, 0.4, 1.0);
  memory.b_offer = fraction(random, 0.25, 1.0);
  memory.ar_ready = fraction(random, 0.25, 1.0);
  memory.r_grant = fraction(random, 0.25, 1.0);
  memory.reorder = random.chance(0.8);
  return memory;
}

// Descriptor of frame k for the shape of its scene, with the other sizes, the capacity, the detector and the
// timeouts drawn
FrameSpec draw_frame(hr_unit::Random &random, const Scene &scene, uint32_t index, uint32_t bank) {
  const uint32_t samples = scene.samples();
  const uint32_t doppler = 1u << scene.log2_doppler();
  std::vector<uint32_t> sequence;
  for (uint32_t p = 0; p < scene.tx_count(); ++p) sequence.push_back(scene.tx_index(p));

  // Kept bins up to the limits, the largest in a third of the frames
  const uint32_t kept_max = std::min({samples, 512u, 65536u / doppler});
  const uint32_t kept = random.chance(0.33) ? kept_max : 16 * between(random, 1, kept_max / 16);
  FrameSpec frame;
  frame.bank = bank;
  frame.desc = make_descriptor(kControlFamily, scene.log2_samples(), kept, sequence, scene.log2_doppler(),
                               between(random, 4, 7), index);
  hr::Descriptor &desc = frame.desc;
  desc.list_address = kListBase + kListStride * index;
  desc.tag = kTagBase + index;

  // Capacity: small enough to overflow, the largest, or anything
  const uint32_t pick = static_cast<uint32_t>(random.below(10));
  desc.list_capacity = pick < 3 ? between(random, 1, 6) : pick < 4 ? 4096 : pick < 6 ? between(random, 1, 4096) : 256;

  // ADC and interference detector in half of the frames
  if (random.chance(0.5)) {
    desc.intf_enable = true;
    desc.adc_level = between(random, 20000, 32768);
    desc.intf_ratio = between(random, 0x28, 0x80);
    desc.intf_tc = between(random, 0, 8);
    desc.est_init = between(random, 2000, 5000);
  }

  // Trigger period above the readout of a chirp, and in a stalled frame a chirp timeout that a late fragment
  // misses while its next fragment still meets it
  frame.trigger_period = 8 * samples + 150 + between(random, 0, 200);
  if (random.chance(0.3)) {
    const uint32_t fragment = 2 * (samples + 2);
    desc.chirp_timeout = fragment + 300;
    frame.late_delay = desc.chirp_timeout + fragment + 200;
    frame.trigger_period = std::max(frame.trigger_period, frame.late_delay + fragment + 300);
    desc.frame_timeout = 40 * frame.trigger_period;
  }
  return frame;
}

// Port faults away from the last three chirps, so that every fragment finds its context open
void draw_faults(hr_unit::Random &random, FrameSpec &frame) {
  const uint32_t chirps = frame.desc.chirps();
  const Fault kinds[] = {Fault::kCrc,  Fault::kShort,     Fault::kLong,      Fault::kDrop,   Fault::kDuplicate,
                         Fault::kBadStatus, Fault::kBadSync, Fault::kBadMmic};
  const auto add = [&frame](uint32_t chirp, uint32_t mmic, Fault fault) {
    const bool taken = std::any_of(frame.faults.begin(), frame.faults.end(), [&](const FaultSpec &other) {
      return other.chirp == chirp && other.mmic == mmic;
    });
    if (!taken) frame.faults.push_back({chirp, mmic, fault});
  };
  const uint32_t count = static_cast<uint32_t>(random.below(5));
  for (uint32_t i = 0; i < count; ++i) {
    add(between(random, 1, chirps - 4), static_cast<uint32_t>(random.below(4)), kinds[random.below(8)]);
  }

  // A gap of two to four chirps in one MMIC's index
  if (random.chance(0.4)) {
    const uint32_t length = between(random, 2, 4);
    const uint32_t first = between(random, 1, chirps - 4 - length);
    const uint32_t mmic = static_cast<uint32_t>(random.below(4));
    for (uint32_t c = first; c < first + length; ++c) add(c, mmic, Fault::kDrop);
  }

  // Stalled MMICs whose fragments come after the chirp timeout
  if (frame.late_delay > 0) {
    const uint32_t late = between(random, 1, 3);
    for (uint32_t i = 0; i < late; ++i) {
      add(between(random, 1, chirps - 4), static_cast<uint32_t>(random.below(4)), Fault::kLate);
    }
  }
}

// Descriptor of a frame with one field across its limit
constexpr uint32_t kBrokenFields = 31;

void broken_descriptor(const hr::Descriptor &base, uint32_t field, uint32_t words[16]) {
  hr::Descriptor desc = base;
  switch (field) {
    case 0: desc.kept_bins += 8; break;
    case 1: desc.kept_bins = std::min(desc.samples(), 512u) + 16; break;
    case 2: desc = make_descriptor(kControlFamily, 10, 512, {0}, 8, 4, 0); break;
    case 3: desc.tx_count = 0; break;
    case 4: desc.tx_count = 13; break;
    case 5: desc.log2_doppler = 3; break;
    case 6: desc.log2_doppler = 9; break;
    case 7: desc.log2_samples = 3; break;
    case 8: desc.log2_samples = 11; break;
    case 9: desc = make_descriptor(kControlFamily, 4, 16, tx_slots(12), 7, 4, 0); break;
    case 10: desc.tx_sequence[desc.tx_count - 1] = 12; break;
    case 11: desc.list_capacity = 0; break;
    case 12: desc.list_capacity = 4097; break;
    case 13: desc.raw_first = desc.chirps(); break;
    case 14: desc.raw_count = 17; break;
    case 15: desc.chirp_timeout = 0; break;
    case 16: desc.frame_timeout = 0; break;
    case 17: desc.adc_level = 0; break;
    case 18: desc.adc_level = 32769; break;
    case 19: desc.range_shift = 9; break;
    case 20: desc.doppler_shift = 9; break;
    case 21: desc.log2_azimuth = 3; break;
    case 22: desc.log2_azimuth = 8; break;
    case 23: desc.guard_range = 17; break;
    case 24: desc.train_range = 0; break;
    case 25: desc.rank = 0; break;
    case 26: desc.rank = 2 * desc.train_range + 1; break;
    case 27: desc.log2_doppler = 4; desc.guard_doppler = 7; desc.train_doppler_log2 = 0; break;
    case 28: desc.train_doppler_log2 = 5; break;
    case 29: desc.az_shift = 9; break;
    default: desc.el_shift = 9; break;
  }
  hr::encode_descriptor(desc, words);
}

StressDraw draw_flow(hr_unit::Random &random) {
  StressDraw draw;
  for (uint32_t k = 0; k < kFrames; ++k) {
    draw.change_in_post.push_back(k > 0 && random.chance(0.5));
    draw.refused.push_back(random.chance(0.25) ? static_cast<int>(random.below(kBrokenFields)) : -1);
    draw.start_gap.push_back(30 + static_cast<uint32_t>(random.below(3000)));
    draw.memory.push_back(draw_memory(random));
  }

  // Error responses on up to three transactions
  const uint32_t count = static_cast<uint32_t>(random.below(4));
  for (uint32_t i = 0; i < count; ++i) {
    StressError error;
    error.frame = static_cast<uint32_t>(random.below(kFrames));
    error.point = static_cast<ErrorPoint>(random.below(5));
    error.response = random.chance(0.5) ? kRespSlverr : kRespDecerr;
    error.delay = random.below(20000);
    draw.errors.push_back(error);
  }

  // One abort or reset in a third of the seeds each
  const uint32_t kind = static_cast<uint32_t>(random.below(3));
  draw.disruption = kind == 0 ? Disruption::kNone : kind == 1 ? Disruption::kAbort : Disruption::kReset;
  draw.disrupted = between(random, 1, kFrames - 2);
  draw.disruption_point = fraction(random, 0.0, 1.3);
  draw.reset_cycles = between(random, 1, 8);
  draw.start_during_abort = random.chance(0.5);

  // Frame numbers that wrap in a third of the seeds
  draw.first_number = random.chance(0.3) ? 0xFFFD : 0x0900;

  // Arbiter weights and reserved write slots
  draw.write_weights = between(random, 0, 255) | between(random, 0, 255) << 8;
  draw.read_weights = between(random, 0, 255) | between(random, 0, 255) << 8;
  draw.reserved = between(random, 0, 40) & 0x3F;
  return draw;
}

class StressFlow {
 public:
  StressFlow(ControlRunner &runner, const StressDraw &draw, uint64_t seed)
      : runner_(runner), bench_(runner.bench()), checker_(runner.checker()), tracker_(bench_.tracker()), draw_(draw),
        random_(10 * seed + 5), dropped_(runner.frames(), false), errors_(draw.errors) {}

  void run();

 private:
  void configure(uint32_t number, bool reset);
  void step();
  bool wait(const std::function<bool()> &condition, uint64_t limit, const char *what);
  void arm_errors();
  void random_read();
  void push_and_send(uint32_t k);
  void refuse(uint32_t k);
  void abort();
  void reset();
  void read_baseline();
  void check_counter_deltas();

  ControlRunner &runner_;
  Bench &bench_;
  hr_unit::Checker &checker_;
  FrameTracker &tracker_;
  const StressDraw &draw_;
  hr_unit::Random random_;
  std::vector<bool> dropped_;
  std::vector<StressError> errors_;
  std::vector<uint64_t> start_;
  ReadState reads_;
  std::vector<uint32_t> baseline_;
  uint64_t baseline_errors_ = 0;
  uint32_t refused_since_baseline_ = 0;
  std::vector<bool> before_baseline_;
  uint32_t number_ = 0;
  uint64_t last_trigger_ = 0;
  std::vector<uint32_t> banks_;
};

// Reset, bases, weights, tables of every bank in use and the enable
void StressFlow::configure(uint32_t number, bool reset) {
  if (reset) {
    const uint64_t bases[3] = {runner_.spec().cube_a, runner_.spec().cube_b, runner_.spec().spare};
    const uint16_t registers[3] = {kRegCubeA, kRegCubeB, kRegSpare};
    for (int i = 0; i < 3; ++i) {
      bench_.apb_write(registers[i], static_cast<uint32_t>(bases[i]) & 0xFFFFF000u);
      bench_.apb_write(registers[i] + 4, static_cast<uint32_t>(bases[i] >> 32) & 0xFF);
    }
    runner_.set_expected_frame(number);
    runner_.set_irq_enable(kIrqAll);
  } else {
    runner_.start(number, kIrqAll);
  }
  bench_.apb_write(kRegWriteWeights, draw_.write_weights);
  bench_.apb_write(kRegReadWeights, draw_.read_weights);
  bench_.apb_write(kRegReserved, draw_.reserved);
  for (uint32_t bank : banks_) runner_.write_tables(bank);
  runner_.enable();

  // Values that the random reads expect from now on
  reads_.fixed = {{kRegId, 0x48525350},
                  {kRegVersion, 0x00010000},
                  {kRegCtrl, kCtrlEnable},
                  {kRegIrqEnable, kIrqAll},
                  {kRegExpectedFrame, number & 0xFFFF},
                  {kRegStatusMask, 0xFF},
                  {kRegWriteWeights, draw_.write_weights},
                  {kRegReadWeights, draw_.read_weights},
                  {kRegReserved, draw_.reserved},
                  {kRegSkewShift, 4},
                  {kRegCubeB, static_cast<uint32_t>(runner_.spec().cube_b) & 0xFFFFF000u}};
  reads_.rising.clear();
  checker_.progress("configured at cycle %llu: write weights 0x%04x, read weights 0x%04x, %u ingest slots",
                    static_cast<ull>(runner_.cycle()), draw_.write_weights, draw_.read_weights, draw_.reserved);
}

void StressFlow::step() {
  runner_.step();
  arm_errors();
  if (random_.below(400) == 0) random_read();
}

bool StressFlow::wait(const std::function<bool()> &condition, uint64_t limit, const char *what) {
  const uint64_t end = runner_.cycle() + limit;
  while (!condition() && runner_.cycle() < end) step();
  return checker_.check(condition(), "%s did not happen within %llu cycles (cycle %llu)", what,
                        static_cast<ull>(limit), static_cast<ull>(runner_.cycle()));
}

// Add each drawn error rule once its frame reaches the point
void StressFlow::arm_errors() {
  for (StressError &error : errors_) {
    if (error.armed || dropped_[error.frame] || error.frame >= start_.size()) continue;
    const uint32_t k = error.frame;
    ErrorRule rule;
    rule.response = error.response;
    rule.low = 0;
    rule.high = ~0ull;
    switch (error.point) {
      case ErrorPoint::kRowWrite:
        // Once the frame before has left ingest, so the next row written belongs to this frame or a later one
        if (!tracker_.started(k) || runner_.cycle() < start_[k] + error.delay) continue;
        if (k > 0 && !dropped_[k - 1] && tracker_.started(k - 1) && !tracker_.in_post(k - 1) && !tracker_.done(k - 1)) {
          continue;
        }
        rule.write = true;
        rule.id = kIdCubeWriter;
        break;
      case ErrorPoint::kTileRead:
      case ErrorPoint::kGatherRead:
        if (!tracker_.in_post(k)) continue;
        rule.write = false;
        rule.id = error.point == ErrorPoint::kTileRead ? kIdDoppler : kIdAngle;
        break;
      case ErrorPoint::kOutputWrite:
        // Only with a detection, whose gather waits for every group 0 response, so the block counts the error
        if (!tracker_.in_post(k)) continue;
        if (runner_.plan(k).forwarded.empty() || k == draw_.disrupted || k + 1 == draw_.disrupted) {
          error.armed = true;
          checker_.progress("frame %u: group 0 output write error left out of the draw", k);
          continue;
        }
        rule.write = true;
        rule.id = kIdDoppler;
        rule.low = runner_.spec().spare;
        rule.high = rule.low + 0x10'0000;
        break;
      default:
        if (!tracker_.started(k)) continue;
        rule.write = true;
        rule.id = kIdReport;
        rule.low = runner_.plan(k).desc.list_address;
        rule.high = rule.low + 64;
        break;
    }
    error.armed = true;
    bench_.memory().add_error(rule);
    checker_.progress("cycle %llu: next %s answers %s (drawn for frame %u)", static_cast<ull>(runner_.cycle()),
                      point_name(error.point), error.response == kRespSlverr ? "SLVERR" : "DECERR", k);
  }
}

// One APB read of a register, counter, log or table, checked where its value is known
void StressFlow::random_read() {
  ++reads_.reads;
  const uint32_t kind = static_cast<uint32_t>(random_.below(6));
  if (kind == 0) {
    auto entry = reads_.fixed.begin();
    std::advance(entry, static_cast<long>(random_.below(reads_.fixed.size())));
    const uint32_t got = bench_.apb_read(entry->first);
    checker_.check(got == entry->second, "cycle %llu: register 0x%04x reads 0x%08x, expected 0x%08x",
                   static_cast<ull>(runner_.cycle()), entry->first, got, entry->second);
  } else if (kind == 1) {
    // Counters and skid high-water marks never fall between resets
    const bool skid = random_.chance(0.2);
    const uint16_t address = skid ? static_cast<uint16_t>(kRegSkidHighWater + 4 * random_.below(4))
                                  : static_cast<uint16_t>(kCountFirst + 4 * random_.below(29));
    const uint32_t got = bench_.apb_read(address);
    const uint32_t before = reads_.rising.count(address) ? reads_.rising[address] : 0;
    checker_.check(got >= before, "cycle %llu: 0x%04x reads %u after %u", static_cast<ull>(runner_.cycle()), address,
                   got, before);
    if (skid) checker_.check(got <= 64, "cycle %llu: SKID_HIGH_WATER 0x%04x reads %u", static_cast<ull>(runner_.cycle()),
                             address, got);
    reads_.rising[address] = got;
  } else if (kind == 2) {
    // Reserved STATUS bits, buffer owners and ring count
    const uint32_t status = bench_.apb_read(kRegStatus);
    const bool owners = ((status >> 4) & 3) != 3 && ((status >> 6) & 3) != 3;
    checker_.check((status & 0xFFFFC808u) == 0 && owners && ((status >> 8) & 7) <= 4,
                   "cycle %llu: STATUS 0x%08x has a reserved bit, an owner of 3 or a ring count above 4",
                   static_cast<ull>(runner_.cycle()), status);
  } else if (kind == 3) {
    // Logs, pointers and histograms take reads without an error
    const uint16_t bases[3] = {0x0200, 0x0300, kRegHistogram};
    const uint16_t address = static_cast<uint16_t>(bases[random_.below(3)] + 4 * random_.below(64));
    bench_.apb_read(address);
  } else {
    // Table entries as written, also while a unit reads the table
    const uint32_t bank = banks_[random_.below(banks_.size())];
    const hr::Tables &tables = runner_.tables();
    const uint32_t entry = static_cast<uint32_t>(random_.below(16));
    const uint32_t which = static_cast<uint32_t>(random_.below(3));
    const uint16_t address = which == 0   ? range_window_address(bank, entry)
                             : which == 1 ? doppler_window_address(bank, entry)
                                          : rx_cal_address(bank, entry);
    const uint32_t want = which == 0   ? static_cast<uint16_t>(tables.range_window[bank][entry])
                          : which == 1 ? static_cast<uint16_t>(tables.doppler_window[bank][entry])
                                       : cal_word(tables.rx_cal[bank][entry]);
    const uint32_t got = bench_.apb_read(address);
    checker_.check(got == want, "cycle %llu: table entry 0x%04x reads 0x%08x, written 0x%08x",
                   static_cast<ull>(runner_.cycle()), address, got, want);
  }
}

// A frame_start on a descriptor across a limit, once the frame before has taken its own descriptor. A buffer is
// free and at most one context is open, so the descriptor is refused and leaves the ring.
void StressFlow::refuse(uint32_t k) {
  if (k > 0 && !dropped_[k - 1]) {
    wait([this, k] { return tracker_.started(k - 1); }, kFrameLimit, "start of the frame before");
  }
  uint32_t words[16];
  broken_descriptor(runner_.plan(k).desc, static_cast<uint32_t>(draw_.refused[k]), words);
  checker_.check(!hr::descriptor_valid(hr::decode_descriptor(words), hr::Limits{}),
                 "broken descriptor %d passes the model", draw_.refused[k]);
  const uint32_t skipped = bench_.apb_read(kCountFramesSkipped);
  runner_.push(words);
  runner_.pulse_frame_start(runner_.cycle() + 2);
  for (int i = 0; i < 40; ++i) step();
  const uint32_t number = bench_.apb_read(kRegFrameNumber);
  const uint32_t skipped_after = bench_.apb_read(kCountFramesSkipped);
  const uint32_t consumer = bench_.apb_read(kRegRingConsumer);
  const uint32_t producer = bench_.apb_read(kRegRingProducer);
  checker_.progress("frame %u: descriptor with field %d across its limit refused at cycle %llu", k, draw_.refused[k],
                    static_cast<ull>(runner_.cycle()));
  checker_.check(number == (number_ & 0xFFFF) && skipped_after == skipped + 1 && consumer == producer,
                 "refused descriptor: FRAME_NUMBER 0x%04x (expected 0x%04x), frames skipped %u (expected %u), ring "
                 "consumer %u and producer %u",
                 number, number_ & 0xFFFF, skipped_after, skipped + 1, consumer, producer);
  ++number_;
  ++refused_since_baseline_;
}

// Start frame k after the previous one, or during its post stage with its descriptor written then
void StressFlow::push_and_send(uint32_t k) {
  if (k >= 2 && !dropped_[k - 2]) {
    wait([this, k] { return tracker_.done(k - 2); }, kFrameLimit, "frame done two frames back");
  }
  uint64_t start = 0;
  if (draw_.change_in_post[k] && !dropped_[k - 1]) {
    wait([this, k] { return tracker_.in_post(k - 1) || tracker_.done(k - 1); }, kFrameLimit, "post of the frame before");
    if (draw_.refused[k] >= 0) refuse(k);
    checker_.progress("frame %u: descriptor written at cycle %llu with frame %u %s", k,
                      static_cast<ull>(runner_.cycle()), k - 1, tracker_.in_post(k - 1) ? "in post" : "done");
    runner_.push(runner_.plan(k).desc);
    start = runner_.cycle() + 10 + random_.below(500);
  } else {
    if (draw_.refused[k] >= 0) refuse(k);
    runner_.push(runner_.plan(k).desc);
    start = std::max(runner_.cycle() + 10, last_trigger_ + draw_.start_gap[k]);
  }
  const MemoryConfig &memory = draw_.memory[k];
  bench_.memory().configure(memory);
  checker_.progress("frame %u: memory latency %u/%u, ready AW %.2f W %.2f B %.2f AR %.2f R %.2f, reorder %d", k,
                    memory.read_latency, memory.write_latency, memory.aw_ready, memory.w_grant, memory.b_offer,
                    memory.ar_ready, memory.r_grant, memory.reorder);
  start_.push_back(start);
  last_trigger_ = runner_.send(k, start, number_++);
}

// Abort once the fragments already begun have ended, so that no stray beat follows the abort, and with no frame
// near its header, so that no header response races the CTRL write
void StressFlow::abort() {
  bench_.timing().clear();
  for (uint32_t port = 0; port < 4; ++port) bench_.mmic(port).drop_orders();
  const auto idle_ports = [this] {
    for (uint32_t port = 0; port < 4; ++port) {
      if (!bench_.mmic(port).idle()) return false;
    }
    return true;
  };
  if (!wait(idle_ports, 40000, "the end of every fragment begun")) return;
  for (;;) {
    runner_.snapshot();
    bool quiet = !bench_.top().irq_frame_done;
    for (uint32_t k = 0; k < start_.size(); ++k) {
      const FramePlan &plan = runner_.plan(k);
      if (tracker_.in_post(k) && runner_.writes_at(plan.desc.list_address + plan.stats_offset()) > 0) quiet = false;
      if (tracker_.done(k) && tracker_.header_cycle(k) + 50 > runner_.cycle()) quiet = false;
    }
    if (quiet) break;
    for (int i = 0; i < 60; ++i) runner_.step();
  }
  for (uint32_t k = 0; k < start_.size(); ++k) dropped_[k] = dropped_[k] || !tracker_.done(k);
  checker_.progress("abort at cycle %llu", static_cast<ull>(runner_.cycle()));
  runner_.begin_abort();
  runner_.finish_abort(kAbortBound, false, draw_.start_during_abort);
  number_ = 0x5000;
  runner_.set_expected_frame(number_);
  reads_.fixed[kRegExpectedFrame] = number_;
  last_trigger_ = runner_.cycle();
}

// Reset in mid-traffic, then an APB read and a frame_start in the first cycle after it
void StressFlow::reset() {
  for (uint32_t k = 0; k < start_.size(); ++k) dropped_[k] = dropped_[k] || !tracker_.done(k);
  runner_.reset_block(draw_.reset_cycles);
  runner_.pulse_frame_start(runner_.cycle());
  const uint64_t released = runner_.cycle();
  const uint32_t id = bench_.apb_read(kRegId);
  const uint64_t cycles = runner_.cycle() - released;
  checker_.progress("reset for %u cycles, first-cycle APB read completed after %llu cycles", draw_.reset_cycles,
                    static_cast<ull>(cycles));
  checker_.check(id == 0x48525350 && cycles >= 3, "ID read in the first cycle after reset gave 0x%08x after %llu "
                 "cycles", id, static_cast<ull>(cycles));
  runner_.run_for(20);
  checker_.check(bench_.ready_delay() >= 3 && bench_.ready_delay() <= 4,
                 "tready of every port first high at sample %llu after reset, expected 3 or 4",
                 static_cast<ull>(bench_.ready_delay()));
  const std::pair<uint16_t, uint32_t> values[] = {{kRegCtrl, 0},         {kRegStatus, kStatusAbortDone},
                                                  {kRegIrqStatus, 0},    {kRegFrameNumber, 0},
                                                  {kRegRingConsumer, 0}, {kCountFramesDone, 0},
                                                  {kCountFramesSkipped, 0}};
  for (const auto &[address, value] : values) {
    const uint32_t got = bench_.apb_read(address);
    checker_.check(got == value, "register 0x%04x is 0x%08x after reset, expected 0x%08x", address, got, value);
  }
  number_ = 0x5000;
  configure(number_, true);
  last_trigger_ = runner_.cycle();
}

void StressFlow::read_baseline() {
  baseline_.clear();
  for (uint16_t address = kCountFirst; address <= kCountLast; address += 4) baseline_.push_back(bench_.apb_read(address));
  baseline_errors_ = bench_.memory().error_responses();
  refused_since_baseline_ = 0;
  before_baseline_.assign(runner_.frames(), false);
  for (uint32_t k = 0; k < start_.size(); ++k) before_baseline_[k] = tracker_.done(k) || dropped_[k];
}

// Counters against the frames done since the baseline
void StressFlow::check_counter_deltas() {
  std::vector<uint32_t> after_baseline;
  for (uint32_t k = 0; k < runner_.frames(); ++k) {
    if (!before_baseline_[k] && !dropped_[k] && tracker_.done(k)) after_baseline.push_back(k);
  }
  uint64_t sums[6] = {};
  std::array<uint32_t, 21> ports{};
  for (uint32_t k : after_baseline) {
    const FramePlan &plan = runner_.plan(k);
    sums[0] += plan.missing;
    sums[1] += plan.desc.chirps();
    sums[2] += plan.ingest_counts.range_saturation;
    sums[3] += plan.post_counts.doppler_saturation;
    sums[4] += plan.report.dropped + plan.report.not_forwarded;
    const std::array<uint32_t, 64> stats = runner_.expected_stats(k, {0, 0, 0, 0});
    for (int i = 0; i < 21; ++i) ports[i] += stats[3 + i];
  }
  std::vector<std::pair<uint16_t, uint64_t>> expected = {
      {kCountMissing, sums[0]},
      {kCountChirpsClosed, sums[1]},
      {kCountFramesDone, after_baseline.size()},
      {kCountFramesSkipped, refused_since_baseline_},
      {kCountRangeSaturation, sums[2]},
      {kCountDopplerSaturation, sums[3]},
      {kCountListOverflow, sums[4]},
      {kCountMemoryErrors, bench_.memory().error_responses() - baseline_errors_},
      {kCountAlignerLate, ports[20]},
  };
  const uint16_t port_bases[5] = {kCountBadHeader, kCountCrc, kCountLength, kCountGap, kCountLateDuplicate};
  for (uint32_t kind = 0; kind < 5; ++kind) {
    for (uint32_t port = 0; port < 4; ++port) {
      expected.push_back({static_cast<uint16_t>(port_bases[kind] + 4 * port), ports[4 * kind + port]});
    }
  }
  for (const auto &[address, value] : expected) {
    const uint32_t got = bench_.apb_read(address) - baseline_[(address - kCountFirst) / 4];
    checker_.check(got == value, "counter 0x%04x rose by %u, expected %llu", address, got, static_cast<ull>(value));
  }
}

void StressFlow::run() {
  for (uint32_t k = 0; k < runner_.frames(); ++k) {
    if (std::find(banks_.begin(), banks_.end(), runner_.plan(k).bank) == banks_.end()) {
      banks_.push_back(runner_.plan(k).bank);
    }
  }
  runner_.allow_irq(kIrqAbortDone | kIrqDescRefused);
  bench_.set_apb_timeout(20'000);
  number_ = draw_.first_number;
  runner_.set_exact_memory_error(true);
  configure(number_, false);
  read_baseline();
  last_trigger_ = runner_.cycle();

  for (uint32_t k = 0; k < runner_.frames(); ++k) {
    push_and_send(k);
    if (draw_.disruption == Disruption::kNone || k != draw_.disrupted) continue;

    // Abort or reset at a drawn point of the frame, ingest and post
    const FramePlan &plan = runner_.plan(k);
    const uint64_t span = last_trigger_ - start_[k] + 8ull * plan.desc.kept_bins * plan.desc.chirps() + 4000;
    const uint64_t at = start_[k] + static_cast<uint64_t>(draw_.disruption_point * static_cast<double>(span));
    checker_.progress("frame %u: %s drawn at cycle %llu", k, draw_.disruption == Disruption::kAbort ? "abort" : "reset",
                      static_cast<ull>(at));
    wait([this, at] { return runner_.cycle() >= at; }, (at > runner_.cycle() ? at - runner_.cycle() : 0) + 10,
         "the drawn point");
    if (draw_.disruption == Disruption::kAbort) {
      abort();
    } else {
      reset();
    }
    for (uint32_t j = 0; j <= k; ++j) {
      if (dropped_[j]) checker_.progress("frame %u dropped", j);
    }
    read_baseline();
  }

  // Let every frame finish, then check the blocks and counters
  for (uint32_t k = 0; k < runner_.frames(); ++k) {
    if (dropped_[k]) continue;
    wait([this, k] { return tracker_.done(k); }, kFrameLimit, "frame done");
    runner_.run_for(50);
  }
  for (uint32_t k = 0; k < runner_.frames(); ++k) {
    if (dropped_[k] || !tracker_.done(k)) continue;
    const std::array<uint32_t, 4> post = runner_.post_errors(k);
    runner_.check_stats(k, {static_cast<uint32_t>(tracker_.memory_errors(k, kIdCubeWriter)), post[1], post[2], 0});
  }
  check_counter_deltas();
  runner_.check_status(0xFFFFFFFF, 0, "after the last frame");
  checker_.progress("%u random APB reads during the run", reads_.reads);
}

// Seed of a case named random-stress-<seed>, from 1 to 999,999
bool stress_seed(const std::string &name, uint64_t *seed) {
  const std::string prefix = "random-stress-";
  if (name.size() <= prefix.size() || name.compare(0, prefix.size(), prefix) != 0) return false;
  const std::string digits = name.substr(prefix.size());
  if (digits.size() > 6 || !std::all_of(digits.begin(), digits.end(), ::isdigit)) return false;
  *seed = std::stoull(digits);
  return *seed > 0;
}

}  // namespace

bool find_stress_case(const std::string &name, CaseSpec *spec) {
  uint64_t seed = 0;
  if (!stress_seed(name, &seed)) return false;
  spec->name = name;
  spec->seed = seed;
  spec->cycle_limit = 4'000'000;
  spec->min_detections = 0;
  hr_unit::Random random(10 * seed + 2);
  for (uint32_t port = 0; port < 4; ++port) spec->skew[port] = static_cast<uint32_t>(random.below(120));
  spec->jitter = 20;
  spec->link.stall = 0.1;
  spec->link.stall_max = 6;
  spec->control = [](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                     VerilatedContext *context) {
    // Take the shapes from the scenes, and draw the rest of every frame
    CaseSpec stress = own;
    hr_unit::Random random(10 * own.seed + 1);
    uint32_t first_shape[3] = {0, 0, 0};
    for (uint32_t k = 0; k < kFrames; ++k) {
      Scene scene;
      std::string error;
      const std::string path = scenes + "/" + own.name + "_f" + std::to_string(k) + ".bin";
      if (!checker.check(scene.load(path, &error), "%s", error.c_str())) return checker.finish();
      const uint32_t shape[3] = {scene.log2_samples(), scene.tx_count(), scene.log2_doppler()};
      if (k == 0) std::copy(shape, shape + 3, first_shape);
      bool first = std::equal(shape, shape + 3, first_shape);
      if (first && k > 0) {
        for (uint32_t p = 0; p < scene.tx_count(); ++p) {
          first = first && scene.tx_index(p) == stress.frames[0].desc.tx_sequence[p];
        }
      }
      FrameSpec frame = draw_frame(random, scene, k, first ? 0 : 1);
      draw_faults(random, frame);
      stress.frames.push_back(frame);
    }
    const StressDraw draw = draw_flow(random);
    for (const StressError &error : draw.errors) {
      checker.progress("drawn: %s error on frame %u", point_name(error.point), error.frame);
    }
    checker.progress("drawn: %s in frame %u", draw.disruption == Disruption::kNone    ? "no abort or reset"
                                              : draw.disruption == Disruption::kAbort ? "abort"
                                                                                      : "reset",
                     draw.disrupted);
    ControlRunner runner(stress, scenes, checker, context);
    if (runner.prepare(hr::Limits{})) {
      StressFlow flow(runner, draw, own.seed);
      flow.run();
    }
    return runner.finish();
  };
  return true;
}

}  // namespace top_tb

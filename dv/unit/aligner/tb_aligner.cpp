// Chirp aligner testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_model_arith.h"
#include "hr_unit.h"
#include "ref_aligner.h"

namespace {

constexpr int kPorts = 4;
constexpr int kLanes = 2;
constexpr int kRxPerPort = 4;
constexpr int kSkidDepth = 64;
constexpr double kLineCycles = 14.4;  // 360 MHz clock over 25 Msample/s
constexpr int64_t kNever = ref_aligner::kNever;
constexpr int kSkewBins = 16;
constexpr int kArrivalEntries = 16;
// Stamps start near the top of their range so that offsets are taken across the wrap
constexpr uint32_t kStampBase = 0xFFFFF000u;
// SKEW_SHIFT of each case, in turn
constexpr std::array<uint32_t, 7> kSkewShifts = {{4, 0, 6, 2, 8, 31, 5}};

enum BeatKind { kHeader = 0, kPayload = 1, kTrailer = 2 };
enum LaneKind { kSample = 0, kEmpty = 1, kEndFrame = 2 };

// Descriptor fields the aligner uses
struct Desc {
  int log2_samples = 4;
  int tx_count = 1;
  int log2_doppler = 4;
  int64_t chirp_timeout = 2000;
  int64_t frame_timeout = 4000;
  int raw_first = 0;
  int raw_count = 0;
  int chirps() const { return tx_count << log2_doppler; }
  int samples() const { return 1 << log2_samples; }
};

struct PlanFrame {
  Desc desc;
  int64_t open_cycle = 0;
  std::vector<int64_t> triggers;
};

struct PlanFragment {
  int frame = 0;
  int chirp = 0;
  int port = 0;
  int64_t start = 0;      // earliest cycle of the header on the line
  double beat_cycles = 0; // line cycles per beat, 0 for the case default
  bool bad = false;       // trailer marked bad, as after a CRC error
  int payload = -1;       // payload beats sent, -1 for N
  uint64_t seed = 0;
};

// What a case sets up and what it must produce
struct Case {
  std::string name;
  std::vector<PlanFrame> frames;
  std::vector<PlanFragment> fragments;
  double beat_cycles = kLineCycles;
  double lane_ready = 0.8;
  double input_gap = 0.0;
  bool skid_must_not_fill = false;
  int64_t reset_at = -1;    // pulse rst_n low here, then run the frames after it
  int64_t discard_at = -1;  // raise discard for 24 cycles here
  int64_t readout_limit = 0;  // cycles from first to last sample of a chirp on a lane, 0 for no check
  bool offer_at_start = false;  // a header must be offered in the first cycle of the case
  int header_at_open = -1;      // frame whose opening cycle must also take a header of an older frame
  bool reset_first = false;     // reset the block first, so neither context holds state of an earlier case
  int skew_shift = -1;          // SKEW_SHIFT of the case, -1 to take the next of the rotation
  // Outcomes the stimulus is meant to produce, checked against the reference
  struct Intent {
    int frame, chirp, port;
    ref_aligner::Outcome outcome;
  };
  std::vector<Intent> intents;
};

struct Beat {
  int kind = kHeader;
  int ctx = 0;
  int chirp = 0;
  bool good = true;
  std::array<uint32_t, kRxPerPort> data{};
  int fragment = -1;
  uint32_t stamp = 0;
  int64_t line = 0;  // cycle the beat entered the bench skid
};

struct LaneItem {
  int kind = 0, ctx = 0, chirp = 0, slot_pos = 0, doppler = 0, rx = 0, index = 0;
  bool first = false, last = false, capture = false;
  uint32_t mean = 0, sample = 0;
};

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

// Sample of one RX at one payload beat
// One fragment in eight holds full-scale constants, which drives the sums to their limits, and
// one in eight rides on a large offset; the rest are uniform with the extremes now and then.
uint32_t sample_of(uint64_t seed, int beat, int rx) {
  uint64_t value = mix(seed * 4099 + static_cast<uint64_t>(beat) * 17 + rx);
  uint16_t i = static_cast<uint16_t>(value);
  uint16_t q = static_cast<uint16_t>(value >> 16);
  switch (seed % 16) {
    case 0: return 0x7fff8000u;
    case 1: return 0x80007fffu;
    case 2:
    case 3: {
      int offset = (seed % 16 == 2 ? 1 : -1) * (20000 + static_cast<int>(rx) * 1000);
      i = static_cast<uint16_t>(offset + static_cast<int>(value & 0x1ff) - 256);
      q = static_cast<uint16_t>(-offset + static_cast<int>((value >> 9) & 0x1ff) - 256);
      return static_cast<uint32_t>(q) << 16 | i;
    }
    default: break;
  }
  switch ((value >> 40) & 31) {
    case 0: i = 0x8000; break;
    case 1: q = 0x7fff; break;
    case 2: i = 0x7fff; q = 0x8000; break;
    default: break;
  }
  return static_cast<uint32_t>(q) << 16 | i;
}

// Chirp mean of one RX as the specification defines it
uint32_t mean_of(uint64_t seed, int samples, int log2_samples, int rx) {
  int64_t sum_i = 0, sum_q = 0;
  for (int n = 0; n < samples; n++) {
    uint32_t value = sample_of(seed, n, rx);
    sum_i += static_cast<int16_t>(value & 0xffff);
    sum_q += static_cast<int16_t>(value >> 16);
  }
  int64_t mean_i = hr::rnd(sum_i, log2_samples);
  int64_t mean_q = hr::rnd(sum_q, log2_samples);
  return static_cast<uint32_t>(static_cast<uint16_t>(mean_q)) << 16 | static_cast<uint16_t>(mean_i);
}

class Bench {
 public:
  Bench(int argc, char **argv) : checker_("aligner", 3'000'000), random_(0xa11e0001) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vtb>(context_.get());
  }

  int run(const std::vector<Case> &cases) {
    reset(8);
    for (const Case &test : cases) run_case(test);
    top_->final();
    return checker_.finish();
  }

 private:
  // Per-port line and skid model
  struct Port {
    std::deque<int> queue;
    int current = -1;
    int beat = 0;
    double next_time = 0;
    std::deque<Beat> skid;
    int hold = 0;
    size_t peak = 0;
    uint64_t stalls = 0;
  };

  // State of one case
  struct Span {
    int64_t first = kNever;
    int64_t last = 0;
  };

  struct Run {
    const Case *test = nullptr;
    std::vector<PlanFragment> plan;
    std::array<Port, kPorts> ports;
    std::vector<ref_aligner::Frame> frames;
    std::vector<ref_aligner::Fragment> fragments;
    std::vector<uint32_t> header_stamp;  // port acceptance stamp of each fragment's header
    std::array<int, 2> ctx_frame{{-1, -1}};       // frame owning each context
    std::array<int, 2> ctx_eof_seen{{0, 0}};      // end-of-frame markers seen per context
    std::array<std::vector<LaneItem>, kLanes> lanes;
    std::vector<std::vector<int64_t>> close, readout_end;
    std::array<std::map<std::pair<int, int>, Span>, kLanes> spans;
    struct Close {
      int frame, chirp, buffer, bits, missing, empty, count;
      int64_t cycle;
    };
    std::vector<Close> closes;
    std::array<int, kPorts> late{};
    std::vector<int> ctx_ends;
    std::vector<int64_t> blocked_prefix;
    std::vector<std::vector<std::pair<int64_t, int64_t>>> taken =
        std::vector<std::vector<std::pair<int64_t, int64_t>>>(kPorts);
    int next_frame = 0;
    int newest = -1;
    int frames_done = 0;
    int64_t start = 0;
    bool skid_error = false;
    int64_t first_item = kNever, last_item = 0;
    int64_t first_offer = kNever;
  };

  void drive_idle() {
    top_->skew_shift = skew_shift_;
    top_->read_index = read_index_;
    top_->discard = 0;
    top_->ctx_open_pulse = 0;
    top_->ctx_open = ctx_open_;
    top_->chirp_trigger = 0;
    top_->frag_valid = 0;
    top_->lane_ready = 0;
    top_->doppler_read_enable = 0;
    top_->report_read_enable = 0;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
    checker_.count_cycle();
  }

  void reset(int cycles) {
    drive_idle();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      checker_.check(top_->frag_ready == 0 && top_->lane_valid == 0, "reset: ready %x lane_valid %x",
                     top_->frag_ready, top_->lane_valid);
      tick();
    }
    top_->rst_n = 1;
    top_->eval();
  }

  // Put a beat on the aligner input of a port
  void present(int port, const Beat &beat) {
    top_->frag_kind = (top_->frag_kind & ~(3u << (2 * port))) | (beat.kind << (2 * port));
    top_->frag_ctx = (top_->frag_ctx & ~(1u << port)) | (beat.ctx << port);
    uint64_t chirp_mask = uint64_t{0x3ff} << (10 * port);
    top_->frag_chirp = (top_->frag_chirp & ~chirp_mask) | (uint64_t(beat.chirp) << (10 * port));
    top_->frag_good = (top_->frag_good & ~(1u << port)) | (beat.good << port);
    for (int rx = 0; rx < kRxPerPort; rx++) top_->frag_data[port * 4 + rx] = beat.data[rx];
    top_->frag_stamp[port] = beat.stamp;
  }

  Beat make_beat(const Run &run, int index, int beat) {
    const PlanFragment &plan = run.plan[index];
    const Desc &desc = run.test->frames[plan.frame].desc;
    int payload = plan.payload < 0 ? desc.samples() : plan.payload;
    Beat out;
    out.fragment = index;
    out.ctx = frame_ctx_[plan.frame];
    out.chirp = plan.chirp;
    if (beat == 0) {
      out.kind = kHeader;
    } else if (beat <= payload) {
      out.kind = kPayload;
      for (int rx = 0; rx < kRxPerPort; rx++) out.data[rx] = sample_of(plan.seed, beat - 1, rx);
    } else {
      out.kind = kTrailer;
      out.good = !plan.bad && payload == desc.samples();
    }
    return out;
  }

  int beats_of(const Run &run, int index) const {
    const PlanFragment &plan = run.plan[index];
    int payload = plan.payload < 0 ? run.test->frames[plan.frame].desc.samples() : plan.payload;
    return payload + 2;
  }

  // Open a frame in a free context, as the frame sequencer does
  void open_frame(Run &run, int frame) {
    const PlanFrame &plan = run.test->frames[frame];
    int preferred = run.newest < 0 ? 0 : 1 - frame_ctx_[run.newest];
    int ctx = run.ctx_frame[preferred] < 0 ? preferred : run.ctx_frame[1 - preferred] < 0 ? 1 - preferred : -1;
    if (!checker_.check(ctx >= 0, "%s: frame %d opens with both contexts busy", run.test->name.c_str(), frame)) {
      return;
    }
    frame_ctx_[frame] = ctx;
    run.ctx_frame[ctx] = frame;
    run.ctx_eof_seen[ctx] = 0;
    run.newest = frame;
    const Desc &desc = plan.desc;
    auto set4 = [&](auto &field, int shift_bits, uint32_t value, int width) {
      uint64_t mask = ((uint64_t{1} << width) - 1) << (shift_bits);
      field = (field & ~mask) | ((uint64_t(value) << shift_bits) & mask);
    };
    set4(top_->ctx_tx_count, 4 * ctx, desc.tx_count, 4);
    set4(top_->ctx_log2_doppler, 4 * ctx, desc.log2_doppler, 4);
    set4(top_->ctx_log2_samples, 4 * ctx, desc.log2_samples, 4);
    set4(top_->ctx_chirp_timeout, 20 * ctx, static_cast<uint32_t>(desc.chirp_timeout), 20);
    set4(top_->ctx_frame_timeout, 24 * ctx, static_cast<uint32_t>(desc.frame_timeout), 24);
    set4(top_->ctx_raw_first, 10 * ctx, desc.raw_first, 10);
    set4(top_->ctx_raw_count, 5 * ctx, desc.raw_count, 5);
    set4(top_->ctx_buffer_b, ctx, frame & 1, 1);
    trigger_counts_[ctx] = 0;
    top_->ctx_open_pulse = 1u << ctx;
    ctx_open_ |= 1u << ctx;
    top_->ctx_open = ctx_open_;
    ref_aligner::Frame model;
    model.ctx = ctx;
    model.chirps = desc.chirps();
    model.chirp_timeout = desc.chirp_timeout;
    model.frame_timeout = desc.frame_timeout;
    model.open_cycle = cycle_;
    run.frames.push_back(model);
    run.close.emplace_back(desc.chirps(), kNever);
    run.readout_end.emplace_back(desc.chirps(), kNever);
    checker_.progress("%s: frame %d opens in context %d at cycle %lld (N %d, %d chirps)", run.test->name.c_str(),
                      frame, ctx, (long long)(cycle_ - run.start), desc.samples(), desc.chirps());
  }

  int frame_of_ctx(const Run &run, int ctx) const { return run.ctx_frame[ctx]; }

  // One clock cycle of stimulus and observation
  void step(Run &run, int64_t local) {
    const Case &test = *run.test;
    drive_idle();
    top_->ctx_trigger_count = static_cast<uint32_t>(trigger_counts_[1] << 11 | trigger_counts_[0]);

    // Frame starts and triggers of the plan
    for (int frame = run.next_frame; frame < static_cast<int>(test.frames.size()); frame++) {
      if (test.frames[frame].open_cycle == local) {
        open_frame(run, frame);
        run.next_frame = frame + 1;
        break;
      }
    }
    for (size_t frame = 0; frame < test.frames.size(); frame++) {
      for (int64_t trigger : test.frames[frame].triggers) {
        if (trigger == local) {
          top_->chirp_trigger = 1;
          if (run.newest >= 0) {
            run.frames[run.newest].triggers.push_back(cycle_);
            trigger_counts_[frame_ctx_[run.newest]] = run.frames[run.newest].triggers.size();
          }
        }
      }
    }

    // Move the MMIC lines into the skids
    for (int port = 0; port < kPorts; port++) {
      Port &state = run.ports[port];
      if (state.current < 0 && !state.queue.empty() && run.plan[state.queue.front()].start <= local &&
          frame_ctx_[run.plan[state.queue.front()].frame] >= 0) {
        state.current = state.queue.front();
        state.queue.pop_front();
        state.beat = 0;
        state.next_time = std::max(state.next_time, static_cast<double>(local));
      }
      if (state.current >= 0 && state.next_time <= local) {
        if (state.skid.size() < kSkidDepth) {
          // The bench skid stands for the ingress FIFO, so a beat is stamped as it enters it
          Beat beat = make_beat(run, state.current, state.beat);
          beat.stamp = kStampBase + static_cast<uint32_t>(cycle_);
          beat.line = cycle_;
          if (beat.kind == kHeader) run.header_stamp[state.current] = beat.stamp;
          state.skid.push_back(beat);
          double gap = run.plan[state.current].beat_cycles > 0 ? run.plan[state.current].beat_cycles : test.beat_cycles;
          state.next_time += gap;
          if (++state.beat == beats_of(run, state.current)) state.current = -1;
        }
      }
      state.peak = std::max(state.peak, state.skid.size());
      if (state.skid.size() >= kSkidDepth && test.skid_must_not_fill && !run.skid_error) {
        run.skid_error = true;
        checker_.check(false, "%s: skid of port %d filled at cycle %lld", test.name.c_str(), port,
                       (long long)local);
      }
    }


    // Present skid heads, the oldest stamps the skids hold and random lane readiness
    uint32_t valid = 0;
    for (int port = 0; port < kPorts; port++) {
      Port &state = run.ports[port];
      top_->frag_oldest_stamp[port] =
          state.skid.empty() ? kStampBase + static_cast<uint32_t>(cycle_) : state.skid.front().stamp;
      if (!state.skid.empty() && state.hold == 0) {
        valid |= 1u << port;
        present(port, state.skid.front());
      } else if (state.hold > 0) {
        state.hold--;
      }
    }
    top_->frag_valid = valid;
    if (valid && run.first_offer == kNever) run.first_offer = local;
    uint32_t ready = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      if (random_.chance(test.lane_ready)) ready |= 1u << lane;
    }
    top_->lane_ready = ready;
    top_->eval();

    // Take beats the aligner accepted
    for (int port = 0; port < kPorts; port++) {
      Port &state = run.ports[port];
      if (!(valid >> port & 1)) continue;
      if (!(top_->frag_ready >> port & 1)) {
        state.stalls++;
        if (std::getenv("TB_TRACE")) {
          const Beat &head = state.skid.front();
          std::printf("trace: stall port %d at %lld kind %d chirp %d\n", port, (long long)local, head.kind,
                      head.chirp);
        }
        continue;
      }
      Beat beat = state.skid.front();
      state.skid.pop_front();
      ref_aligner::Fragment &fragment = run.fragments[beat.fragment];
      run.taken[port].emplace_back(beat.line, cycle_);
      if (beat.kind == kHeader) {
        fragment.header = cycle_;
        fragment.header_stamp = beat.line;
      }
      if (beat.kind == kTrailer) {
        fragment.trailer = cycle_;
        fragment.trailer_stamp = beat.line;
        fragment.good = beat.good;
      }
      if (test.input_gap > 0 && random_.chance(test.input_gap)) state.hold = 1 + static_cast<int>(random_.below(3));
    }

    // Record lane items
    for (int lane = 0; lane < kLanes; lane++) {
      if (!(top_->lane_valid >> lane & 1) || !(ready >> lane & 1)) continue;
      LaneItem item;
      item.kind = top_->lane_kind >> (2 * lane) & 3;
      item.ctx = top_->lane_ctx >> lane & 1;
      item.chirp = top_->lane_chirp >> (10 * lane) & 0x3ff;
      item.slot_pos = top_->lane_slot_pos >> (4 * lane) & 0xf;
      item.doppler = top_->lane_doppler_index >> (8 * lane) & 0xff;
      item.rx = top_->lane_rx >> (4 * lane) & 0xf;
      item.index = top_->lane_index >> (10 * lane) & 0x3ff;
      item.first = top_->lane_first >> lane & 1;
      item.last = top_->lane_last >> lane & 1;
      item.capture = top_->lane_capture >> lane & 1;
      item.mean = static_cast<uint32_t>(top_->lane_dc_mean >> (32 * lane));
      item.sample = static_cast<uint32_t>(top_->lane_sample >> (32 * lane));
      int frame = frame_of_ctx(run, item.ctx);
      if (frame < 0) {
        checker_.check(false, "%s: lane %d item for closed context %d", test.name.c_str(), lane, item.ctx);
        continue;
      }
      run.lanes[lane].push_back(item);
      if (item.kind == kSample) {
        run.first_item = std::min(run.first_item, cycle_);
        run.last_item = cycle_;
        Span &span = run.spans[lane][{frame, item.chirp}];
        span.first = std::min(span.first, cycle_);
        span.last = cycle_;
      }
      if (item.kind == kEndFrame) {
        if (++run.ctx_eof_seen[item.ctx] == kLanes) {
          run.ctx_frame[item.ctx] = -1;
          ctx_open_ &= ~(1u << item.ctx);
          run.frames_done++;
        }
      } else if (item.chirp < static_cast<int>(run.readout_end[frame].size())) {
        run.readout_end[frame][item.chirp] = cycle_;
      }
    }

    // Record closes, late fragments and context ends
    if (top_->map_write_valid) {
      checker_.check(top_->chirp_closed, "%s: map write without a close pulse", test.name.c_str());
      int frame = frame_of_ctx(run, top_->chirp_ctx);
      int chirp = top_->map_write_chirp;
      if (checker_.check(frame >= 0 && chirp < static_cast<int>(run.close[frame].size()),
                         "%s: close of chirp %d in an unknown frame", test.name.c_str(), chirp)) {
        checker_.check(run.close[frame][chirp] == kNever, "%s: frame %d chirp %d closed twice",
                       test.name.c_str(), frame, chirp);
        run.close[frame][chirp] = cycle_;
        run.closes.push_back({frame, chirp, static_cast<int>(top_->map_write_buffer),
                              static_cast<int>(top_->map_write_bits), static_cast<int>(top_->chirp_missing),
                              static_cast<int>(top_->chirp_empty), static_cast<int>(top_->missing_count), cycle_});
      }
    }
    for (int port = 0; port < kPorts; port++) {
      if (top_->late_fragment >> port & 1) run.late[port]++;
    }
    if (top_->ctx_end) run.ctx_ends.push_back(top_->ctx_end_ctx);
    run.blocked_prefix.push_back((run.blocked_prefix.empty() ? 0 : run.blocked_prefix.back()) + top_->close_blocked);

    tick();
  }

  // Hold discard with every input taken and dropped, then check the block stays quiet
  // The block registers discard, so the input rises one cycle before the beats turn to garbage.
  void drain_discard() {
    drive_idle();
    top_->discard = 1;
    top_->frag_valid = 0;
    top_->lane_ready = 3;
    tick();
    for (int i = 0; i < 24; i++) {
      drive_idle();
      top_->discard = 1;
      top_->frag_valid = 0xf;
      top_->lane_ready = 3;
      top_->eval();
      checker_.check(top_->frag_ready == 0xf, "discard: ready %x", top_->frag_ready);
      tick();
    }
    for (int i = 0; i < 16; i++) {
      drive_idle();
      top_->lane_ready = 3;
      top_->eval();
      checker_.check(!top_->lane_valid && !top_->map_write_valid && !top_->chirp_closed,
                     "after discard: lane_valid %x map write %d", top_->lane_valid, top_->map_write_valid);
      tick();
    }
  }

  bool plan_done(const Run &run) const {
    for (const Port &port : run.ports) {
      if (port.current >= 0 || !port.queue.empty() || !port.skid.empty()) return false;
    }
    return run.next_frame == static_cast<int>(run.test->frames.size());
  }

  void run_case(const Case &test) {
    checker_.progress("case %s", test.name.c_str());
    if (test.reset_first) {
      reset(5);
      check_windows_clear(test);
    }
    ctx_open_ = 0;
    Run run;
    run.test = &test;
    run.start = cycle_;
    run.plan = test.fragments;
    frame_ctx_.assign(test.frames.size(), -1);
    run.fragments.resize(run.plan.size());
    run.header_stamp.assign(run.plan.size(), 0);
    skew_shift_ = kSkewShifts[case_index_++ % kSkewShifts.size()];
    if (test.skew_shift >= 0) skew_shift_ = static_cast<uint32_t>(test.skew_shift);
    const Windows before = read_windows();
    std::vector<int> order(run.plan.size());
    for (size_t i = 0; i < order.size(); i++) order[i] = static_cast<int>(i);
    std::stable_sort(order.begin(), order.end(),
                     [&](int a, int b) { return run.plan[a].start < run.plan[b].start; });
    for (int index : order) {
      const PlanFragment &plan = run.plan[index];
      run.ports[plan.port].queue.push_back(index);
      run.fragments[index] = {plan.frame, plan.chirp, plan.port, kNever, kNever, kNever, kNever, false};
    }

    // Break into the traffic with a reset or a discard, then drain and stop
    int64_t local = 0;
    if (test.reset_at >= 0 || test.discard_at >= 0) {
      int64_t at = test.reset_at >= 0 ? test.reset_at : test.discard_at;
      while (local < at) step(run, local++);
      if (test.reset_at >= 0) {
        checker_.progress("%s: reset at cycle %lld with %zu and %zu lane items out", test.name.c_str(),
                          (long long)local, run.lanes[0].size(), run.lanes[1].size());
        reset(5);
        check_windows_clear(test);
      } else {
        checker_.progress("%s: discard at cycle %lld with %zu and %zu lane items out", test.name.c_str(),
                          (long long)local, run.lanes[0].size(), run.lanes[1].size());
        drain_discard();
        // Chirps open at the discard are dropped unlogged, and the closes before it are not
        // modelled, so the log position is taken again from the block
        const Windows after = read_windows();
        for (int port = 0; port < kPorts; port++) {
          arrival_count_[port] = (after.pointer[port] & 0x10) ? kArrivalEntries + (after.pointer[port] & 0xF)
                                                              : after.pointer[port];
        }
      }
      return;
    }

    // Run until every frame has passed its end-of-frame marker on both lanes
    while (!(plan_done(run) && run.frames_done == static_cast<int>(test.frames.size()))) {
      step(run, local++);
    }
    for (int i = 0; i < 64; i++) step(run, local++);
    int64_t span = cycle_ - run.start;

    // Evaluate the reference on what crossed the aligner input
    ref_aligner::Observed observed;
    observed.close = run.close;
    observed.readout_end = run.readout_end;
    observed.taken = run.taken;
    observed.blocked_prefix.assign(run.start, 0);
    observed.blocked_prefix.insert(observed.blocked_prefix.end(), run.blocked_prefix.begin(), run.blocked_prefix.end());
    ref_aligner::Result result =
        ref_aligner::evaluate(run.frames, run.fragments, observed, kPorts, ref_aligner::Allowance{});
    for (const std::string &text : result.ambiguous) {
      checker_.check(false, "%s: ambiguous stimulus, %s", test.name.c_str(), text.c_str());
    }
    for (const std::string &text : result.timing) {
      checker_.check(false, "%s: %s", test.name.c_str(), text.c_str());
    }

    // Check the stimulus produced the outcomes it was written for
    for (const Case::Intent &intent : test.intents) {
      bool found = false;
      for (size_t i = 0; i < run.plan.size(); i++) {
        const PlanFragment &plan = run.plan[i];
        if (plan.frame == intent.frame && plan.chirp == intent.chirp && plan.port == intent.port &&
            result.outcomes[i] == intent.outcome) {
          found = true;
        }
      }
      checker_.check(found, "%s: stimulus missed its intended outcome for frame %d chirp %d port %d",
                     test.name.c_str(), intent.frame, intent.chirp, intent.port);
    }

    if (std::getenv("TB_TRACE")) {
      for (const Run::Close &close : run.closes) {
        std::printf("trace: close frame %d chirp %d bits %x at %lld\n", close.frame, close.chirp, close.bits,
                    (long long)(close.cycle - run.start));
      }
    }
    if (test.header_at_open >= 0) {
      const int64_t open = run.frames.at(test.header_at_open).open_cycle;
      bool taken = false;
      for (const ref_aligner::Fragment &fragment : run.fragments) {
        if (fragment.frame < test.header_at_open && fragment.header == open) taken = true;
      }
      checker_.check(taken, "%s: no header of an older frame taken as frame %d opened", test.name.c_str(),
                     test.header_at_open);
    }
    if (test.offer_at_start) {
      checker_.check(run.first_offer == 0, "%s: first header offered at cycle %lld, expected 0", test.name.c_str(),
                     (long long)run.first_offer);
    }
    check_closes(run, result);
    check_lanes(run, result);
    check_map(run, result);
    check_skew(run, result, before);

    // Late fragments per port and context ends in frame order
    for (int port = 0; port < kPorts; port++) {
      checker_.check(run.late[port] == result.late_per_port[port], "%s: port %d late count %d, expected %d",
                     test.name.c_str(), port, run.late[port], result.late_per_port[port]);
    }
    checker_.check(run.ctx_ends.size() == test.frames.size(), "%s: %zu context ends for %zu frames",
                   test.name.c_str(), run.ctx_ends.size(), test.frames.size());
    for (size_t i = 0; i < run.ctx_ends.size() && i < test.frames.size(); i++) {
      checker_.check(run.ctx_ends[i] == frame_ctx_[i], "%s: context end %zu for context %d, expected %d",
                     test.name.c_str(), i, run.ctx_ends[i], frame_ctx_[i]);
    }

    // Report throughput figures
    size_t peak = 0;
    uint64_t stalls = 0;
    for (const Port &port : run.ports) {
      peak = std::max(peak, port.peak);
      stalls += port.stalls;
    }
    int missing = 0, late = 0;
    for (const auto &frame : result.chirps) {
      for (const auto &chirp : frame) missing += kPorts - __builtin_popcount(chirp.good_mask);
    }
    for (int count : result.late_per_port) late += count;
    checker_.progress("%s: %lld cycles, %zu closes, %d fragments missing, %d late, peak skid fill %zu, %llu input stalls",
                      test.name.c_str(), (long long)span, run.closes.size(), missing, late, peak,
                      (unsigned long long)stalls);
    if (run.last_item > run.first_item && run.first_item != kNever) {
      checker_.progress("%s: lane samples from cycle %lld to %lld", test.name.c_str(),
                        (long long)(run.first_item - run.start), (long long)(run.last_item - run.start));
    }

    // Time each chirp's readout from its first to its last sample on a lane
    if (test.readout_limit > 0) {
      int64_t longest = 0;
      size_t chirps = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        for (const auto &entry : run.spans[lane]) {
          int64_t cycles = entry.second.last - entry.second.first + 1;
          longest = std::max(longest, cycles);
          chirps++;
          checker_.check(cycles <= test.readout_limit, "%s: lane %d chirp %d read out in %lld cycles, limit %lld",
                         test.name.c_str(), lane, entry.first.second, (long long)cycles,
                         (long long)test.readout_limit);
        }
      }
      checker_.progress("%s: longest chirp readout %lld cycles over %zu lane chirps (limit %lld)", test.name.c_str(),
                        (long long)longest, chirps, (long long)test.readout_limit);
    }
  }

  // Logs and histograms as read through the register port
  struct Windows {
    std::array<std::array<uint32_t, kSkewBins>, kPorts> histogram{};
    std::array<std::array<uint32_t, kArrivalEntries>, kPorts> log{};
    std::array<uint32_t, kPorts> pointer{};
  };

  Windows read_windows() {
    Windows windows;
    drive_idle();
    for (int index = 0; index < kSkewBins; index++) {
      read_index_ = static_cast<uint32_t>(index);
      drive_idle();
      tick();
      for (int port = 0; port < kPorts; port++) {
        windows.histogram[port][index] = top_->histogram_data[port];
        windows.log[port][index] = top_->arrival_data[port];
      }
    }
    for (int port = 0; port < kPorts; port++) windows.pointer[port] = top_->arrival_pointer >> (5 * port) & 31u;
    return windows;
  }

  void check_windows_clear(const Case &test) {
    const Windows after = read_windows();
    for (int port = 0; port < kPorts; port++) {
      checker_.check(after.pointer[port] == 0, "%s: arrival pointer %u of port %d after reset", test.name.c_str(),
                     after.pointer[port], port);
      for (int index = 0; index < kSkewBins; index++) {
        checker_.check(after.histogram[port][index] == 0 && after.log[port][index] == 0,
                       "%s: port %d word %d reads %08x %08x after reset", test.name.c_str(), port, index,
                       after.histogram[port][index], after.log[port][index]);
      }
      arrival_count_[port] = 0;
    }
  }

  // Offsets from the port stamps of the headers that joined each chirp, against the reference
  void check_skew(const Run &run, const ref_aligner::Result &result, const Windows &before) {
    const Case &test = *run.test;
    std::array<std::array<uint32_t, kSkewBins>, kPorts> added{};
    std::array<std::vector<uint32_t>, kPorts> entries;
    uint64_t headers = 0;
    for (size_t frame = 0; frame < test.frames.size(); frame++) {
      for (int chirp = 0; chirp < test.frames[frame].desc.chirps(); chirp++) {
        std::array<int, kPorts> joined;
        joined.fill(-1);
        for (size_t index = 0; index < run.plan.size(); index++) {
          const PlanFragment &plan = run.plan[index];
          if (plan.frame != static_cast<int>(frame) || plan.chirp != chirp) continue;
          if (run.fragments[index].header == kNever || result.outcomes[index] == ref_aligner::Outcome::Late) continue;
          joined[plan.port] = static_cast<int>(index);
        }
        bool any = false;
        int64_t first = 0;
        for (int port = 0; port < kPorts; port++) {
          if (joined[port] < 0) continue;
          // Stamps are compared as signed differences, so the wrap does not reorder them
          const int32_t relative = static_cast<int32_t>(run.header_stamp[joined[port]] - kStampBase);
          if (!any || relative < first) first = relative;
          any = true;
        }
        for (int port = 0; port < kPorts; port++) {
          if (joined[port] < 0) continue;
          const uint32_t offset = run.header_stamp[joined[port]] - (kStampBase + static_cast<uint32_t>(first));
          const uint32_t bin = std::min<uint32_t>(offset >> skew_shift_, kSkewBins - 1);
          added[port][bin]++;
          entries[port].push_back(static_cast<uint32_t>(chirp) << 16 | std::min<uint32_t>(offset, 0xFFFFu));
          headers++;
        }
      }
    }

    const Windows after = read_windows();
    for (int port = 0; port < kPorts; port++) {
      for (int bin = 0; bin < kSkewBins; bin++) {
        const uint32_t got = after.histogram[port][bin] - before.histogram[port][bin];
        checker_.check(got == added[port][bin], "%s: MMIC %d bin %d rose by %u, expected %u (SKEW_SHIFT %u)",
                       test.name.c_str(), port, bin, got, added[port][bin], skew_shift_);
      }
      const uint32_t count = arrival_count_[port] + static_cast<uint32_t>(entries[port].size());
      const uint32_t pointer = (count % kArrivalEntries) | (count >= kArrivalEntries ? 0x10u : 0u);
      checker_.check(after.pointer[port] == pointer, "%s: arrival pointer of port %d is %02x, expected %02x",
                     test.name.c_str(), port, after.pointer[port], pointer);
      const size_t shown = std::min<size_t>(entries[port].size(), kArrivalEntries);
      for (size_t index = entries[port].size() - shown; index < entries[port].size(); index++) {
        const uint32_t slot = (arrival_count_[port] + static_cast<uint32_t>(index)) % kArrivalEntries;
        checker_.check(after.log[port][slot] == entries[port][index],
                       "%s: arrival log of port %d entry %u reads %08x, expected %08x", test.name.c_str(), port,
                       slot, after.log[port][slot], entries[port][index]);
      }
      arrival_count_[port] = std::min<uint32_t>(count, kArrivalEntries) == kArrivalEntries
                                 ? kArrivalEntries + count % kArrivalEntries
                                 : count;
    }
    checker_.progress("%s: %llu headers binned with SKEW_SHIFT %u", test.name.c_str(),
                      (unsigned long long)headers, skew_shift_);
  }

  // Compare every close with the reference, in sequence order
  void check_closes(const Run &run, const ref_aligner::Result &result) {
    const Case &test = *run.test;
    size_t index = 0;
    for (size_t frame = 0; frame < test.frames.size(); frame++) {
      for (int chirp = 0; chirp < test.frames[frame].desc.chirps(); chirp++, index++) {
        if (!checker_.check(index < run.closes.size(), "%s: frame %zu chirp %d never closed", test.name.c_str(),
                            frame, chirp)) {
          return;
        }
        const Run::Close &close = run.closes[index];
        unsigned expected = result.chirps[frame][chirp].good_mask;
        int missing = kPorts - __builtin_popcount(expected);
        checker_.check(close.frame == static_cast<int>(frame) && close.chirp == chirp,
                       "%s: close %zu is frame %d chirp %d, expected frame %zu chirp %d", test.name.c_str(), index,
                       close.frame, close.chirp, frame, chirp);
        checker_.check(close.bits == static_cast<int>(expected) && close.buffer == static_cast<int>(frame & 1),
                       "%s: frame %zu chirp %d map bits %x buffer %d, expected %x buffer %zu", test.name.c_str(),
                       frame, chirp, close.bits, close.buffer, expected, frame & 1);
        checker_.check(close.missing == (missing != 0) && close.empty == (expected == 0) && close.count == missing,
                       "%s: frame %zu chirp %d counts missing %d empty %d count %d, expected %d", test.name.c_str(),
                       frame, chirp, close.missing, close.empty, close.count, missing);
      }
    }
    checker_.check(index == run.closes.size(), "%s: %zu closes, expected %zu", test.name.c_str(), run.closes.size(),
                   index);
  }

  // Build the expected lane streams and compare item by item
  void check_lanes(const Run &run, const ref_aligner::Result &result) {
    const Case &test = *run.test;
    for (int lane = 0; lane < kLanes; lane++) {
      std::vector<LaneItem> expected;
      for (size_t frame = 0; frame < test.frames.size(); frame++) {
        const Desc &desc = test.frames[frame].desc;
        for (int chirp = 0; chirp < desc.chirps(); chirp++) {
          unsigned mask = result.chirps[frame][chirp].good_mask;
          LaneItem base;
          base.ctx = frame_ctx_[frame];
          base.chirp = chirp;
          base.slot_pos = chirp % desc.tx_count;
          base.doppler = chirp / desc.tx_count;
          base.capture = chirp >= desc.raw_first && chirp < desc.raw_first + desc.raw_count;
          bool any = false;
          for (int port = lane * 2; port < lane * 2 + 2; port++) {
            if (!(mask >> port & 1)) continue;
            any = true;
            const PlanFragment *plan = nullptr;
            for (size_t i = 0; i < run.plan.size(); i++) {
              if (run.plan[i].frame == static_cast<int>(frame) && run.plan[i].chirp == chirp &&
                  run.plan[i].port == port && result.outcomes[i] == ref_aligner::Outcome::Good) {
                plan = &run.plan[i];
                break;
              }
            }
            for (int rx = 0; rx < kRxPerPort; rx++) {
              uint32_t mean = mean_of(plan->seed, desc.samples(), desc.log2_samples, rx);
              for (int n = 0; n < desc.samples(); n++) {
                LaneItem item = base;
                item.kind = kSample;
                item.rx = port * kRxPerPort + rx;
                item.index = n;
                item.first = n == 0;
                item.last = n == desc.samples() - 1;
                item.mean = mean;
                item.sample = sample_of(plan->seed, n, rx);
                expected.push_back(item);
              }
            }
          }
          if (!any) {
            LaneItem item = base;
            item.kind = kEmpty;
            item.rx = lane * 8;
            expected.push_back(item);
          }
          if (chirp == desc.chirps() - 1) {
            LaneItem item = base;
            item.kind = kEndFrame;
            item.rx = lane * 8;
            item.capture = false;
            expected.push_back(item);
          }
        }
      }
      const auto &seen = run.lanes[lane];
      size_t errors = 0;
      for (size_t i = 0; i < std::max(expected.size(), seen.size()) && errors < 4; i++) {
        if (i >= seen.size() || i >= expected.size()) {
          checker_.check(false, "%s: lane %d has %zu items, expected %zu", test.name.c_str(), lane, seen.size(),
                         expected.size());
          break;
        }
        const LaneItem &a = seen[i];
        const LaneItem &b = expected[i];
        bool same = a.kind == b.kind && a.ctx == b.ctx && a.chirp == b.chirp && a.slot_pos == b.slot_pos &&
                    a.doppler == b.doppler && a.rx == b.rx && a.index == b.index && a.first == b.first &&
                    a.last == b.last && a.capture == b.capture && a.mean == b.mean && a.sample == b.sample;
        if (!checker_.check(same,
                            "%s: lane %d item %zu kind %d chirp %d rx %d index %d mean %08x sample %08x, expected "
                            "kind %d chirp %d rx %d index %d mean %08x sample %08x",
                            test.name.c_str(), lane, i, a.kind, a.chirp, a.rx, a.index, a.mean, a.sample, b.kind,
                            b.chirp, b.rx, b.index, b.mean, b.sample)) {
          if (errors == 0 && std::getenv("TB_TRACE")) trace_sample(run, a.sample);
          errors++;
        }
      }
      checker_.check(errors == 0 && seen.size() == expected.size(), "%s: lane %d stream of %zu items",
                     test.name.c_str(), lane, expected.size());
    }
  }

  // Name the fragment and beat a stray sample came from
  void trace_sample(const Run &run, uint32_t value) {
    for (size_t i = 0; i < run.plan.size(); i++) {
      const PlanFragment &plan = run.plan[i];
      int samples = run.test->frames[plan.frame].desc.samples();
      for (int n = 0; n < samples; n++) {
        for (int rx = 0; rx < kRxPerPort; rx++) {
          if (sample_of(plan.seed, n, rx) == value) {
            std::printf("trace: %08x is frame %d chirp %d port %d beat %d rx %d (header %lld trailer %lld)\n", value,
                        plan.frame, plan.chirp, plan.port, n, rx, (long long)run.fragments[i].header,
                        (long long)run.fragments[i].trailer);
          }
        }
      }
    }
  }

  // Read back the fragment map of the last frame in each buffer through both read ports
  void check_map(const Run &run, const ref_aligner::Result &result) {
    const Case &test = *run.test;
    for (int buffer = 0; buffer < 2; buffer++) {
      int frame = -1;
      for (size_t f = 0; f < test.frames.size(); f++) {
        if (static_cast<int>(f & 1) == buffer) frame = static_cast<int>(f);
      }
      if (frame < 0) continue;
      int chirps = test.frames[frame].desc.chirps();
      std::vector<int> doppler;
      for (int chirp = 0; chirp < chirps; chirp++) {
        drive_idle();
        top_->doppler_read_enable = 1;
        top_->doppler_read_buffer = buffer;
        top_->doppler_read_chirp = chirp;
        top_->eval();
        tick();
        doppler.push_back(top_->doppler_read_bits);
      }
      for (int chirp = 0; chirp < chirps; chirp++) {
        checker_.check(doppler[chirp] == static_cast<int>(result.chirps[frame][chirp].good_mask),
                       "%s: Doppler map read buffer %d chirp %d gives %x, expected %x", test.name.c_str(), buffer,
                       chirp, doppler[chirp], result.chirps[frame][chirp].good_mask);
      }
      for (int word = 0; word < 128; word++) {
        drive_idle();
        top_->report_read_enable = 1;
        top_->report_read_buffer = buffer;
        top_->report_read_word = word;
        top_->eval();
        tick();
        uint32_t expected = 0;
        for (int position = 0; position < 8; position++) {
          int chirp = word * 8 + position;
          if (chirp < chirps) expected |= result.chirps[frame][chirp].good_mask << (4 * position);
        }
        checker_.check(top_->report_read_data == expected, "%s: report map read buffer %d word %d gives %08x, expected %08x",
                       test.name.c_str(), buffer, word, top_->report_read_data, expected);
      }
    }
  }

  hr_unit::Checker checker_;
  hr_unit::Random random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  int64_t cycle_ = 0;
  std::vector<int> frame_ctx_;
  std::array<size_t, 2> trigger_counts_{};
  uint32_t ctx_open_ = 0;
  uint32_t skew_shift_ = 4;
  uint32_t read_index_ = 0;
  size_t case_index_ = 0;
  std::array<uint32_t, kPorts> arrival_count_{};
};


// Frame whose triggers come every period from lead cycles after its start
PlanFrame regular_frame(const Desc &desc, int64_t open, int64_t lead, int64_t period, int triggers = -1) {
  PlanFrame frame;
  frame.desc = desc;
  frame.open_cycle = open;
  int count = triggers < 0 ? desc.chirps() : triggers;
  for (int chirp = 0; chirp < count; chirp++) frame.triggers.push_back(open + lead + chirp * period);
  return frame;
}

// Fragments of every port for a range of chirps, each skew cycles after its trigger
void add_fragments(Case &test, int frame, std::array<int64_t, kPorts> skew, int first = 0, int last = -1,
                   std::array<bool, kPorts> ports = {{true, true, true, true}}) {
  const PlanFrame &plan = test.frames[frame];
  if (last < 0) last = static_cast<int>(plan.triggers.size()) - 1;
  for (int chirp = first; chirp <= last; chirp++) {
    for (int port = 0; port < kPorts; port++) {
      if (!ports[port]) continue;
      PlanFragment fragment;
      fragment.frame = frame;
      fragment.chirp = chirp;
      fragment.port = port;
      fragment.start = plan.triggers.at(chirp) + skew[port];
      test.fragments.push_back(fragment);
    }
  }
}

// Find a planned fragment to change
PlanFragment &fragment_of(Case &test, int frame, int chirp, int port) {
  for (PlanFragment &fragment : test.fragments) {
    if (fragment.frame == frame && fragment.chirp == chirp && fragment.port == port) return fragment;
  }
  std::printf("FAIL aligner: case %s has no fragment %d/%d/%d\n", test.name.c_str(), frame, chirp, port);
  std::exit(1);
}

void remove_fragment(Case &test, int frame, int chirp, int port) {
  auto &list = test.fragments;
  list.erase(std::remove_if(list.begin(), list.end(),
                            [&](const PlanFragment &fragment) {
                              return fragment.frame == frame && fragment.chirp == chirp && fragment.port == port;
                            }),
             list.end());
}

// Give every fragment its own data
void seed_fragments(Case &test, uint64_t salt) {
  for (size_t i = 0; i < test.fragments.size(); i++) test.fragments[i].seed = mix(salt * 1000003 + i);
}

using ref_aligner::Outcome;

std::vector<Case> build_cases() {
  std::vector<Case> cases;

  // Ordinary frame with a CRC fault, a short fragment and capture flags
  {
    Case test;
    test.name = "basic";
    test.beat_cycles = 4;
    test.lane_ready = 0.7;
    test.input_gap = 0.1;
    Desc desc{4, 2, 4, 2000, 4000, 3, 4};
    test.frames.push_back(regular_frame(desc, 10, 40, 600));
    add_fragments(test, 0, {{0, 20, 45, 90}});
    fragment_of(test, 0, 5, 1).bad = true;
    fragment_of(test, 0, 9, 3).payload = 10;
    test.intents = {{0, 5, 1, Outcome::Missing}, {0, 9, 3, Outcome::Missing}, {0, 6, 1, Outcome::Good}};
    cases.push_back(test);
  }

  // MMICs skewed by up to one and a half chirp periods, one of them in bursts
  {
    Case test;
    test.name = "skew";
    test.input_gap = 0.05;
    test.lane_ready = 0.6;
    Desc desc{5, 1, 4, 2400, 6000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 500));
    add_fragments(test, 0, {{0, 150, 400, 750}});
    for (PlanFragment &fragment : test.fragments) {
      if (fragment.port == 0) fragment.beat_cycles = 1;
    }
    test.intents = {{0, 3, 3, Outcome::Good}, {0, 15, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // One MMIC stalled past the chirp timeout, a gap in another MMIC's chirp index, and a fragment
  // still arriving when its chirp times out
  {
    Case test;
    test.name = "stall_gap";
    test.input_gap = 0.05;
    test.lane_ready = 0.7;
    Desc desc{4, 2, 4, 1500, 5000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 600));
    add_fragments(test, 0, {{0, 30, 60, 90}});
    fragment_of(test, 0, 5, 2).start = test.frames[0].triggers.at(5) + 2000;
    for (int chirp = 6; chirp <= 8; chirp++) remove_fragment(test, 0, chirp, 2);
    remove_fragment(test, 0, 12, 1);
    fragment_of(test, 0, 20, 3).start = test.frames[0].triggers.at(20) + 1380;
    remove_fragment(test, 0, 21, 3);
    remove_fragment(test, 0, 22, 3);
    test.intents = {{0, 5, 2, Outcome::Late}, {0, 9, 2, Outcome::Good}, {0, 12, 0, Outcome::Good},
                    {0, 20, 3, Outcome::Missing}, {0, 23, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // Trailers accepted on the line one cycle before the chirp deadline, at it and one cycle after,
  // on each MMIC in turn while the other three arrive at the trigger
  {
    Case test;
    test.name = "deadline_edge";
    test.beat_cycles = 2;
    test.input_gap = 0.1;
    test.lane_ready = 0.7;
    const int64_t timeout = 200;
    Desc desc{4, 1, 4, timeout, 6000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 600));
    add_fragments(test, 0, {{0, 0, 0, 0}});
    for (int chirp = 0; chirp < 12; chirp++) {
      const int port = chirp % kPorts;
      const int offset = chirp / kPorts - 1;
      PlanFragment &late = fragment_of(test, 0, chirp, port);
      late.beat_cycles = 1;
      late.start = test.frames[0].triggers.at(chirp) + timeout + offset - (desc.samples() + 1);
      test.intents.push_back({0, chirp, port, offset < 0 ? Outcome::Good : Outcome::Missing});
    }
    cases.push_back(test);
  }

  // Every MMIC skips chirps 6 to 12, so the first header of chirp 13 closes the oldest of them
  // without opening them and opens the last two
  {
    Case test;
    test.name = "common_gap";
    test.beat_cycles = 5;
    test.lane_ready = 0.7;
    test.input_gap = 0.05;
    Desc desc{4, 2, 4, 1500, 5000, 8, 8};
    test.frames.push_back(regular_frame(desc, 10, 40, 600));
    add_fragments(test, 0, {{0, 25, 50, 75}});
    for (int chirp = 6; chirp <= 12; chirp++) {
      for (int port = 0; port < kPorts; port++) remove_fragment(test, 0, chirp, port);
    }
    test.intents = {{0, 13, 0, Outcome::Good}, {0, 5, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // A duplicate while its chirp is open and a repeat of a chirp long closed
  {
    Case test;
    test.name = "late_duplicate";
    test.beat_cycles = 4;
    test.lane_ready = 0.7;
    test.input_gap = 0.05;
    Desc desc{4, 1, 4, 1500, 4000, 0, 16};
    test.frames.push_back(regular_frame(desc, 10, 40, 600));
    add_fragments(test, 0, {{0, 10, 20, 200}});
    PlanFragment duplicate = fragment_of(test, 0, 4, 0);
    duplicate.start += 100;
    test.fragments.push_back(duplicate);
    PlanFragment repeat = fragment_of(test, 0, 2, 3);
    repeat.start = test.frames[0].triggers.at(6) + 350;
    test.fragments.push_back(repeat);
    test.intents = {{0, 4, 0, Outcome::Late}, {0, 4, 0, Outcome::Good}, {0, 2, 3, Outcome::Late},
                    {0, 2, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // A burst MMIC three chirps ahead needs a slot whose chirp is still open, then waits for its readout
  {
    Case test;
    test.name = "slot_force";
    test.input_gap = 0.05;
    test.beat_cycles = 4;
    test.lane_ready = 0.8;
    Desc desc{6, 1, 4, 3000, 8000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 600));
    add_fragments(test, 0, {{0, 20, 40, 60}});
    for (PlanFragment &fragment : test.fragments) {
      if (fragment.port == 0) fragment.beat_cycles = 1;
    }
    fragment_of(test, 0, 5, 3).start = test.frames[0].triggers.at(5) + 2500;
    for (int chirp = 6; chirp <= 9; chirp++) remove_fragment(test, 0, chirp, 3);
    test.intents = {{0, 5, 3, Outcome::Late}, {0, 5, 0, Outcome::Good}, {0, 8, 0, Outcome::Good},
                    {0, 10, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // Burst fragments still being written when their chirp times out
  {
    Case test;
    test.name = "cut_by_timeout";
    test.beat_cycles = 4;
    test.lane_ready = 0.8;
    test.input_gap = 0.05;
    Desc desc{7, 1, 4, 1000, 6000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 1500));
    add_fragments(test, 0, {{0, 20, 40, 60}});
    // Stagger the cuts so the close meets every phase of the eight-beat ring word
    int offset = 0;
    for (int chirp : {6, 9, 12}) {
      for (int port = 1; port < kPorts; port++, offset++) {
        PlanFragment &cut = fragment_of(test, 0, chirp, port);
        cut.start = test.frames[0].triggers.at(chirp) + 940 + offset;
        cut.beat_cycles = 1;
        remove_fragment(test, 0, chirp + 1, port);
        remove_fragment(test, 0, chirp + 2, port);
        test.intents.push_back({0, chirp, port, Outcome::Missing});
      }
    }
    test.intents.push_back({0, 6, 0, Outcome::Good});
    test.intents.push_back({0, 15, 1, Outcome::Good});
    cases.push_back(test);
  }

  // Three frames back to back with different N, T and timeouts, the second starting before the
  // first one's last trailer
  {
    Case test;
    test.name = "back_to_back";
    test.input_gap = 0.05;
    test.lane_ready = 0.85;
    Desc a{5, 2, 4, 1500, 3000, 30, 2};
    Desc b{6, 1, 4, 2500, 5000, 0, 2};
    Desc c{4, 4, 4, 1200, 3000, 60, 4};
    test.frames.push_back(regular_frame(a, 10, 40, 500));
    int64_t a_last = test.frames[0].triggers.back();
    test.frames.push_back(regular_frame(b, a_last + 300, 100, 1000));
    int64_t b_last = test.frames[1].triggers.back();
    test.frames.push_back(regular_frame(c, b_last + 400, 60, 300));
    add_fragments(test, 0, {{0, 60, 120, 400}});
    add_fragments(test, 1, {{0, 60, 120, 400}});
    add_fragments(test, 2, {{0, 20, 40, 200}});
    test.intents = {{0, 31, 3, Outcome::Good}, {1, 0, 0, Outcome::Good}, {2, 63, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // Triggers stop early, so the frame-end timer closes the rest as empty chirps
  {
    Case test;
    test.name = "frame_end";
    test.input_gap = 0.05;
    test.beat_cycles = 6;
    test.lane_ready = 0.7;
    Desc desc{4, 1, 5, 1000, 2000, 20, 8};
    test.frames.push_back(regular_frame(desc, 10, 40, 400, 21));
    add_fragments(test, 0, {{0, 15, 30, 45}});
    int64_t expiry = test.frames[0].triggers.back() + desc.frame_timeout;
    test.frames.push_back(regular_frame(desc, expiry + 1000, 40, 400));
    add_fragments(test, 1, {{0, 15, 30, 45}});
    test.intents = {{0, 20, 3, Outcome::Good}, {1, 0, 0, Outcome::Good}};
    cases.push_back(test);
  }

  // A frame of 256 chirps cut short after chirp 99 at full duty; the next frame's first header
  // closes the other 156 as empty chirps without letting the skids fill
  {
    Case test;
    test.name = "cut_short";
    test.input_gap = 0.05;
    test.lane_ready = 0.8;
    test.skid_must_not_fill = true;
    Desc d{6, 1, 8, 1400, 20000, 0, 0};
    Desc e{6, 1, 4, 1400, 5000, 0, 0};
    test.frames.push_back(regular_frame(d, 10, 40, 960, 100));
    add_fragments(test, 0, {{0, 10, 20, 30}});
    test.frames.push_back(regular_frame(e, test.frames[0].triggers.back() + 960, 300, 960));
    add_fragments(test, 1, {{0, 10, 20, 30}});
    test.intents = {{0, 99, 3, Outcome::Good}, {1, 0, 0, Outcome::Good}};
    cases.push_back(test);
  }

  // The same at 512 samples, where the last chirp before the cut takes 4,096 cycles to read out
  {
    Case test;
    test.name = "cut_short_512";
    test.input_gap = 0.05;
    test.lane_ready = 0.9;
    test.skid_must_not_fill = true;
    Desc d{9, 1, 6, 9000, 30000, 0, 0};
    Desc e{9, 1, 4, 9000, 30000, 0, 0};
    test.frames.push_back(regular_frame(d, 10, 40, 7402, 10));
    add_fragments(test, 0, {{0, 10, 20, 30}});
    test.frames.push_back(regular_frame(e, test.frames[0].triggers.back() + 7402, 300, 7402, 6));
    add_fragments(test, 1, {{0, 10, 20, 30}});
    test.intents = {{0, 9, 3, Outcome::Good}, {1, 0, 0, Outcome::Good}};
    cases.push_back(test);
  }

  // One MMIC dead for a whole frame at full duty
  {
    Case test;
    test.name = "dead_mmic";
    test.input_gap = 0.05;
    test.lane_ready = 0.8;
    test.skid_must_not_fill = true;
    Desc desc{6, 1, 5, 1400, 5000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 960));
    add_fragments(test, 0, {{0, 30, 0, 60}}, 0, -1, {{true, true, false, true}});
    test.intents = {{0, 0, 3, Outcome::Good}, {0, 31, 1, Outcome::Good}};
    cases.push_back(test);
  }

  // 512-sample chirps at full duty on all four ports, one of them in bursts
  {
    Case test;
    test.name = "full_rate_512";
    test.lane_ready = 1.0;
    test.readout_limit = 4096;
    test.skid_must_not_fill = true;
    Desc desc{9, 1, 4, 9000, 20000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 7402));
    add_fragments(test, 0, {{0, 40, 80, 120}});
    for (PlanFragment &fragment : test.fragments) {
      if (fragment.port == 1) fragment.beat_cycles = 1;
    }
    test.intents = {{0, 15, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // Header skews on both sides of the last bin's lower edge, with SKEW_SHIFT 0
  {
    Case test;
    test.name = "skew_bins";
    test.lane_ready = 0.9;
    test.skew_shift = 0;
    Desc desc{4, 1, 4, 2000, 4000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 600));
    add_fragments(test, 0, {{0, 15, 16, 17}});
    test.intents = {{0, 0, 2, Outcome::Good}, {0, 15, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // One MMIC 70,000 cycles behind, past the 16-bit offset of the arrival-time log
  {
    Case test;
    test.name = "skew_wide";
    test.lane_ready = 0.9;
    test.skew_shift = 4;
    Desc desc{4, 1, 4, 100000, 200000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 80000, 2));
    add_fragments(test, 0, {{0, 255, 256, 70000}});
    test.intents = {{0, 0, 3, Outcome::Good}, {0, 1, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // Reset in mid-traffic, then a frame whose first header is offered in the first cycle after it
  {
    Case test;
    test.name = "reset_mid";
    test.beat_cycles = 3;
    Desc desc{4, 1, 4, 1500, 4000, 0, 0};
    test.frames.push_back(regular_frame(desc, 0, 10, 300));
    add_fragments(test, 0, {{0, 5, 10, 15}});
    test.reset_at = 1500;
    cases.push_back(test);

    Case after;
    after.name = "after_reset";
    after.offer_at_start = true;
    after.input_gap = 0.05;
    after.beat_cycles = 2;
    after.lane_ready = 0.7;
    after.frames.push_back(regular_frame(desc, 0, 0, 300));
    add_fragments(after, 0, {{0, 5, 10, 15}});
    cases.push_back(after);
  }

  // Discard in mid-traffic, then a clean frame
  {
    Case test;
    test.name = "discard_mid";
    test.beat_cycles = 3;
    Desc desc{5, 2, 4, 1500, 4000, 0, 0};
    test.frames.push_back(regular_frame(desc, 0, 10, 300));
    add_fragments(test, 0, {{0, 5, 10, 100}});
    test.discard_at = 2000;
    cases.push_back(test);

    Case after;
    after.name = "after_discard";
    after.input_gap = 0.05;
    after.beat_cycles = 3;
    after.lane_ready = 0.7;
    Desc clean{4, 3, 4, 1500, 4000, 5, 3};
    after.frames.push_back(regular_frame(clean, 5, 20, 400));
    add_fragments(after, 0, {{0, 5, 10, 15}});
    cases.push_back(after);
  }

  // The last header of one frame is taken in the cycle the next frame opens, in a context unused
  // since reset. It belongs to an earlier chirp, so it must not pull the deadlines of the new frame
  // forward, and the trailers of chirp 1 of the new frame, taken more than a timeout after it,
  // still count.
  {
    Case test;
    test.name = "open_header";
    test.beat_cycles = 4;
    test.lane_ready = 0.8;
    const int64_t timeout = 300;
    Desc desc{4, 1, 4, timeout, 6000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 400));
    const int64_t last = test.frames[0].triggers.back();
    test.frames.push_back(regular_frame(desc, last + 30, 40, 400));
    add_fragments(test, 0, {{0, 10, 20, 30}});
    add_fragments(test, 1, {{0, 10, 20, 30}});
    test.header_at_open = 1;
    test.reset_first = true;
    test.intents = {{0, 15, 3, Outcome::Good}, {1, 0, 0, Outcome::Good}, {1, 1, 0, Outcome::Good},
                    {1, 1, 3, Outcome::Good}};
    cases.push_back(test);
  }

  // MMIC 2 skips chirps 5 and 6, so its header of chirp 7 follows its trailer of chirp 4 at once and
  // cuts chirp 4 while MMICs 0 and 3 are still sending it. The fragments of MMICs 1 and 2 had ended
  // before that header and must be kept.
  {
    Case test;
    test.name = "slot_force_ended";
    test.lane_ready = 0.8;
    Desc desc{4, 1, 4, 4000, 8000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 600));
    add_fragments(test, 0, {{80, 0, 100, 80}});
    const int64_t trigger = test.frames[0].triggers.at(4);
    fragment_of(test, 0, 4, 1).beat_cycles = 4;
    fragment_of(test, 0, 4, 2).beat_cycles = 1;
    remove_fragment(test, 0, 5, 2);
    remove_fragment(test, 0, 6, 2);
    PlanFragment &ahead = fragment_of(test, 0, 7, 2);
    ahead.start = trigger + 101;
    ahead.beat_cycles = 1;
    test.intents = {{0, 4, 1, Outcome::Good}, {0, 4, 2, Outcome::Good}, {0, 4, 0, Outcome::Missing},
                    {0, 4, 3, Outcome::Missing}, {0, 7, 2, Outcome::Good}};
    cases.push_back(test);
  }

  // Fragments late at the aligner whose CRC or length check also fails. In the first frame the
  // header of chirp 5 on port 1 (CRC fault) and of chirp 10 on port 2 (short payload) come after the
  // first header three chirps later. In the second frame the header of chirp 6 on port 3 (CRC fault)
  // and of chirp 10 on port 0 (short payload, so the deadline runs from port 1's header) are stamped
  // at the deadline, and a bad fragment of
  // chirp 3 on port 2 is stamped one cycle before it. The trailer never changes the late count.
  {
    Case test;
    test.name = "late_bad";
    test.beat_cycles = 4;
    test.lane_ready = 0.8;
    Desc reuse{4, 1, 4, 2500, 8000, 0, 0};
    Desc deadline{4, 1, 4, 1000, 8000, 0, 0};
    test.frames.push_back(regular_frame(reuse, 10, 40, 600));
    test.frames.push_back(regular_frame(deadline, test.frames[0].triggers.back() + 3000, 40, 600));
    add_fragments(test, 0, {{0, 20, 40, 60}});
    add_fragments(test, 1, {{0, 20, 40, 60}});
    const std::vector<int64_t> &first = test.frames[0].triggers;
    const std::vector<int64_t> &second = test.frames[1].triggers;
    fragment_of(test, 0, 5, 1).start = first.at(8) + 300;
    fragment_of(test, 0, 5, 1).bad = true;
    fragment_of(test, 0, 10, 2).start = first.at(13) + 300;
    fragment_of(test, 0, 10, 2).payload = 9;
    fragment_of(test, 1, 6, 3).start = second.at(6) + deadline.chirp_timeout;
    fragment_of(test, 1, 6, 3).bad = true;
    fragment_of(test, 1, 10, 0).start = second.at(10) + 20 + deadline.chirp_timeout;
    fragment_of(test, 1, 10, 0).payload = 7;
    fragment_of(test, 1, 3, 2).start = second.at(3) + deadline.chirp_timeout - 1;
    fragment_of(test, 1, 3, 2).bad = true;
    for (int chirp = 6; chirp <= 8; chirp++) remove_fragment(test, 0, chirp, 1);
    for (int chirp = 11; chirp <= 13; chirp++) remove_fragment(test, 0, chirp, 2);
    for (int chirp = 7; chirp <= 8; chirp++) remove_fragment(test, 1, chirp, 3);
    for (int chirp = 11; chirp <= 12; chirp++) remove_fragment(test, 1, chirp, 0);
    for (int chirp = 4; chirp <= 5; chirp++) remove_fragment(test, 1, chirp, 2);
    test.intents = {{0, 5, 1, Outcome::Late},  {0, 10, 2, Outcome::Late},    {1, 6, 3, Outcome::Late},
                    {1, 10, 0, Outcome::Late}, {1, 3, 2, Outcome::Missing},  {0, 5, 0, Outcome::Good},
                    {0, 14, 2, Outcome::Good}, {1, 9, 3, Outcome::Good},     {1, 13, 0, Outcome::Good}};
    cases.push_back(test);
  }

  // The worked example of the close by a later chirp with a CRC fault. Port 3 sends chirp 7 at one
  // beat per cycle into a skid that drains at about half that rate, so its header of chirp 8, the
  // earliest of chirp 8, waits behind the rest of chirp 7. The header of chirp 5 on port 1 is
  // stamped just after it and reaches the aligner first, so it joins chirp 5 and must be counted
  // late at the close, bad trailer and all.
  {
    Case test;
    test.name = "late_bad_held";
    test.beat_cycles = 4;
    test.lane_ready = 0.9;
    test.input_gap = 0.4;
    Desc desc{6, 1, 4, 3500, 12000, 0, 0};
    test.frames.push_back(regular_frame(desc, 10, 40, 900));
    add_fragments(test, 0, {{150, 150, 150, 0}});
    const std::vector<int64_t> &triggers = test.frames[0].triggers;
    fragment_of(test, 0, 7, 3).start = triggers.at(8) - 70;
    fragment_of(test, 0, 7, 3).beat_cycles = 1;
    fragment_of(test, 0, 5, 1).start = triggers.at(8) + 5;
    fragment_of(test, 0, 5, 1).bad = true;
    for (int chirp = 6; chirp <= 7; chirp++) remove_fragment(test, 0, chirp, 1);
    test.intents = {{0, 5, 1, Outcome::Late}, {0, 5, 0, Outcome::Good}, {0, 8, 3, Outcome::Good},
                    {0, 8, 1, Outcome::Good}};
    cases.push_back(test);
  }

  for (size_t i = 0; i < cases.size(); i++) seed_fragments(cases[i], i + 1);
  return cases;
}

}  // namespace

int main(int argc, char **argv) {
  std::vector<Case> cases = build_cases();
  Bench bench(argc, argv);
  return bench.run(cases);
}

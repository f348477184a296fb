// Frame sequencer testbench

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_model.h"
#include "hr_unit.h"
#include "ref_frame_seq.h"

namespace {

constexpr uint64_t kCycleLimit = 6'000'000;
constexpr uint64_t kAccessCycleLimit = 100;
constexpr uint64_t kNever = ~uint64_t{0};
// Cycles from the port and the post units going idle to the ABORT_DONE pulse
constexpr uint64_t kAbortBoundCycles = 4;
// Cycles into an abort in which a report done of the random traffic still counts as the done of a
// header answered before the abort
constexpr uint64_t kReportWaitCycles = 16;

// Register addresses
constexpr uint32_t kCtrl = 0x0008, kStatus = 0x000C, kIrqStatus = 0x0010;
constexpr uint32_t kExpectedFrame = 0x0018, kCubeALow = 0x0020, kCubeAHigh = 0x0024;
constexpr uint32_t kCubeBLow = 0x0028, kCubeBHigh = 0x002C, kSpareLow = 0x0030;
constexpr uint32_t kSpareHigh = 0x0034, kProducer = 0x0044, kConsumer = 0x0048;
constexpr uint32_t kFrameNumber = 0x004C, kFramesDone = 0x015C, kFramesSkipped = 0x0160;

constexpr uint32_t kTableBase[5][2] = {
    {0x4000, 0x5000}, {0x6000, 0x6400}, {0x6800, 0x6840}, {0x7000, 0x7400}, {0x7800, 0x7C00}};

hr::Limits build_limits() {
  hr::Limits limits;
#ifdef HR_REDUCED_BUILD
  limits.range_len_max = 256;
  limits.kept_bins_max = 128;
  limits.doppler_len_max = 64;
  limits.tx_max = 4;
  limits.azimuth_len_max = 64;
  limits.map_cells_max = 8192;
  limits.list_records_max = 1024;
#endif
  return limits;
}

uint32_t log2_of(uint32_t value) {
  uint32_t result = 0;
  while ((1u << (result + 1)) <= value) result++;
  return result;
}

// One APB access with the check of its response
struct ApbOp {
  uint32_t address = 0;
  bool write = false;
  uint32_t data = 0;
  uint32_t strobe = 0xF;
  // Decides the expected response in the first access cycle: error and, for reads, data
  std::function<void(bool &error, bool &check_data, uint32_t &data)> expect;
  std::string label;
};

// Harness tallies, printed at the end
struct Tally {
  uint64_t loads = 0, repeats = 0, refused = 0, skip_buffer = 0, skip_empty = 0, ignored = 0;
  uint64_t post_starts = 0, frames_done = 0, aborts = 0, aborts_ingest = 0, aborts_post = 0;
  uint64_t back_to_back = 0, saturated_triggers = 0, lock_refusals = 0, resets = 0;
};

class Bench {
 public:
  Bench(hr_unit::Checker &checker, hr_unit::Random &random)
      : checker_(checker), random_(random), limits_(build_limits()), model_(limits_) {
    top_.clk = 0;
    top_.rst_n = 1;
    clear_inputs();
    top_.eval();
    reset_pulse(4);
  }

  ~Bench() { top_.final(); }

  const hr::Limits &limits() const { return limits_; }
  const ref_seq::Outputs &expected() const { return model_.outputs(); }
  Tally &tally() { return tally_; }
  uint64_t cycle() const { return cycle_; }
  uint32_t producer() const { return producer_; }
  bool apb_idle() const { return queue_.empty() && !op_active_; }

  // Environment knobs
  double frame_start_rate = 0.0;
  double trigger_rate = 0.0;
  uint64_t eof_min = 20, eof_max = 200;
  uint64_t close_max = 20;
  uint64_t post_min = 10, post_max = 400;
  uint64_t idle_delay_max = 30;
  bool auto_eof = true;
  bool auto_post = true;
  bool feed_ring = false;
  double invalid_rate = 0.0;
  double repeat_rate = 0.3;

  // Queue APB traffic
  void push(const ApbOp &op) { queue_.push_back(op); }

  void write(uint32_t address, uint32_t data, uint32_t strobe = 0xF) {
    ApbOp op;
    op.address = address;
    op.write = true;
    op.data = data;
    op.strobe = strobe;
    op.label = "write";
    op.expect = [](bool &error, bool &, uint32_t &) { error = false; };
    push(op);
  }

  // Write a descriptor into the entry at the producer and advance the producer
  void post_descriptor(const uint32_t words[16]) {
    const uint32_t entry = producer_ & 3;
    for (int w = 0; w < 16; ++w) write(0x0800 + 0x40 * entry + 4 * w, words[w]);
    producer_ = (producer_ + 1) & 7;
    write(kProducer, producer_);
  }

  // Read a sequencer register and compare with the reference at the read
  void read_state(uint32_t address) {
    ApbOp op;
    op.address = address;
    op.label = "state read";
    op.expect = [this, address](bool &error, bool &check, uint32_t &data) {
      error = false;
      check = true;
      const ref_seq::Outputs &out = model_.outputs();
      switch (address) {
        case kStatus: {
          data = out.abort_done ? 1 : 0;
          if (out.owner[0] == 1 || out.owner[1] == 1) data |= 2;
          if (out.owner[0] == 2 || out.owner[1] == 2) data |= 4;
          data |= out.owner[0] << 4 | out.owner[1] << 6;
          data |= ((top_.ring_producer - out.consumer) & 7) << 8;
          data |= (out.ctx_open[0] ? 1u : 0u) << 12 | (out.ctx_open[1] ? 1u : 0u) << 13;
          break;
        }
        case kIrqStatus: data = irq_status_; break;
        case kConsumer: data = out.consumer; break;
        case kFrameNumber: data = out.frame_number; break;
        case kFramesDone: data = counter_done_; break;
        case kFramesSkipped: data = counter_skipped_; break;
        case kCtrl: data = top_.ctrl_enable | (out.abort_active ? 2u : 0u); break;
        default: check = false; break;
      }
    };
    push(op);
  }

  // Write a table entry, refused exactly when the bank is locked at the access
  void table_write(int table, int bank, uint32_t index, uint32_t value) {
    ApbOp op;
    op.address = kTableBase[table][bank] + 4 * index;
    op.write = true;
    op.data = value;
    op.label = "table write";
    op.expect = [this, table, bank](bool &error, bool &, uint32_t &) {
      error = (model_.outputs().locked >> (2 * table + bank)) & 1;
      if (error) tally_.lock_refusals++;
    };
    push(op);
  }

  void clear_irq(uint32_t bits) {
    ApbOp op;
    op.address = kIrqStatus;
    op.write = true;
    op.data = bits;
    op.label = "irq clear";
    op.expect = [this, bits](bool &error, bool &, uint32_t &) {
      error = false;
      irq_clear_ = bits;
    };
    push(op);
  }

  // Pulses from the timing block
  void pulse_frame_start() { force_frame_start_ = true; }
  void pulse_trigger() { force_trigger_ = true; }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) tick();
  }

  // Run until the APB queue has drained
  void drain_apb() {
    const uint64_t start = cycle_;
    while (!apb_idle()) {
      tick();
      if (cycle_ - start > 20000) {
        checker_.check(false, "APB queue did not drain");
        queue_.clear();
        return;
      }
    }
  }

  // Run until the sequencer has no frame left
  void drain_frames(uint64_t limit = 200000) {
    const uint64_t start = cycle_;
    while (cycle_ - start < limit) {
      const ref_seq::Outputs &out = model_.outputs();
      if (out.owner[0] == ref_seq::kFree && out.owner[1] == ref_seq::kFree && apb_idle()) return;
      tick();
    }
    checker_.check(false, "frames still in flight after %llu cycles",
                   static_cast<unsigned long long>(limit));
  }

  // Build a descriptor that keeps every limit
  hr::Descriptor random_descriptor(uint32_t max_chirps = 1024) {
    hr::Descriptor desc;
    const uint32_t log2_dmax = log2_of(limits_.doppler_len_max);
    const uint32_t log2_nmax = log2_of(limits_.range_len_max);
    desc.log2_doppler = 4 + static_cast<uint32_t>(random_.below(log2_dmax - 3));
    const uint32_t doppler = 1u << desc.log2_doppler;
    const uint32_t tx_limit = std::max<uint32_t>(1, std::min(limits_.tx_max, max_chirps / doppler));
    desc.tx_count = 1 + static_cast<uint32_t>(random_.below(tx_limit));
    desc.log2_samples = 4 + static_cast<uint32_t>(random_.below(log2_nmax - 3));
    const uint32_t kept_limit = std::min({desc.samples(), limits_.kept_bins_max,
                                          limits_.map_cells_max / doppler});
    desc.kept_bins = 16 * (1 + static_cast<uint32_t>(random_.below(kept_limit / 16)));
    desc.repeat = random_.chance(repeat_rate);
    desc.bank_range_window = random_.chance(0.5);
    desc.bank_rx_cal = random_.chance(0.5);
    desc.bank_doppler_window = random_.chance(0.5);
    desc.bank_va_cal = random_.chance(0.5);
    desc.bank_antenna = random_.chance(0.5);
    for (uint32_t p = 0; p < 12; ++p) {
      desc.tx_sequence[p] = static_cast<uint32_t>(p < desc.tx_count ? random_.below(12) : random_.bits(4));
    }
    desc.range_scale = static_cast<uint32_t>(random_.bits(10));
    desc.range_shift = static_cast<uint32_t>(random_.below(9));
    desc.doppler_scale = static_cast<uint32_t>(random_.bits(8));
    desc.doppler_shift = static_cast<uint32_t>(random_.below(9));
    desc.map_shift = static_cast<uint32_t>(random_.bits(5));
    desc.list_address = random_.bits(40) & ~uint64_t{0x1F};
    desc.list_capacity = 1 + static_cast<uint32_t>(random_.below(limits_.list_records_max));
    desc.raw_address = random_.bits(40) & ~uint64_t{0xFFF};
    const uint32_t chirps = desc.chirps();
    desc.raw_first = static_cast<uint32_t>(random_.below(chirps));
    desc.raw_count = static_cast<uint32_t>(random_.below(std::min<uint32_t>(16, chirps - desc.raw_first) + 1));
    desc.chirp_timeout = 1 + static_cast<uint32_t>(random_.below(0xFFFFF));
    desc.frame_timeout = 1 + static_cast<uint32_t>(random_.below(0xFFFFFF));
    desc.intf_ratio = static_cast<uint32_t>(random_.bits(8));
    desc.intf_tc = static_cast<uint32_t>(random_.bits(4));
    desc.intf_enable = random_.chance(0.5);
    desc.adc_level = 1 + static_cast<uint32_t>(random_.below(32768));
    desc.est_init = static_cast<uint32_t>(random_.bits(16));
    desc.guard_range = static_cast<uint32_t>(random_.below(17));
    desc.train_range = 1 + static_cast<uint32_t>(random_.below(16));
    desc.rank = 1 + static_cast<uint32_t>(random_.below(2 * desc.train_range));
    desc.train_doppler_log2 = static_cast<uint32_t>(random_.below(5));
    while ((1u << desc.train_doppler_log2) >= doppler / 2) desc.train_doppler_log2--;
    const uint32_t guard_room = doppler / 2 - (1u << desc.train_doppler_log2);
    desc.guard_doppler = static_cast<uint32_t>(random_.below(std::min<uint32_t>(8, guard_room)));
    desc.offset_range = static_cast<uint32_t>(random_.bits(16));
    desc.offset_doppler = static_cast<uint32_t>(random_.bits(16));
    desc.log2_azimuth = 4 + static_cast<uint32_t>(random_.below(log2_of(limits_.azimuth_len_max) - 3));
    desc.az_scale = static_cast<uint32_t>(random_.bits(7));
    desc.az_shift = static_cast<uint32_t>(random_.below(9));
    desc.el_scale = static_cast<uint32_t>(random_.bits(4));
    desc.el_shift = static_cast<uint32_t>(random_.below(9));
    desc.second_threshold = static_cast<uint32_t>(random_.bits(8));
    desc.reciprocal = static_cast<uint32_t>(random_.bits(32));
    desc.tag = static_cast<uint32_t>(random_.bits(16));
    return desc;
  }

  // Break one random word field so that the descriptor may be refused
  void corrupt(uint32_t words[16]) {
    const int word = static_cast<int>(random_.below(16));
    const int bit = static_cast<int>(random_.below(32));
    words[word] ^= 1u << bit;
    if (random_.chance(0.5)) words[0] ^= 1u << random_.below(22);
  }

  // Step the clock once, checking every output against the reference
  void tick() {
    drive_inputs();
    top_.clk = 0;
    top_.eval();
    compare();

    // Build the reference inputs from this cycle
    ref_seq::Inputs in;
    in.frame_start = top_.frame_start;
    in.chirp_trigger = top_.chirp_trigger;
    in.enable = top_.ctrl_enable;
    in.abort_request = top_.abort_request;
    in.expected_frame = top_.expected_frame;
    in.producer = top_.ring_producer;
    for (int e = 0; e < 4; ++e) {
      for (int w = 0; w < 16; ++w) in.words[e][w] = top_.desc_words[e * 16 + w];
    }
    in.cube_a_base = top_.cube_a_base;
    in.cube_b_base = top_.cube_b_base;
    in.spare_base = top_.spare_base;
    in.eof_valid = top_.eof_valid;
    in.eof_ctx = top_.eof_ctx;
    in.readable = std::bitset<ref_seq::kTags>(top_.tag_readable);
    in.mem_idle = top_.mem_idle;
    in.units_idle = top_.units_idle;
    in.doppler_done = top_.doppler_done;
    in.report_done = top_.report_done;

    apb_before_edge();
    const bool abort_next = top_.abort_next != 0;

    // Mirror the interrupt and counter registers at the edge
    const ref_seq::Outputs &out = model_.outputs();
    uint32_t set = (out.frame_done ? 1u : 0u) | (out.skipped ? 2u : 0u) | (out.refused ? 4u : 0u) |
                   (out.abort_done_pulse ? 0x100u : 0u);
    const uint32_t irq_next = (irq_status_ & ~irq_clear_) | set;
    irq_clear_ = 0;
    const uint32_t done_step = out.frame_done ? 1 : 0;
    const uint32_t skip_step = (out.skipped ? 1 : 0) + (out.refused ? 1 : 0);

    top_.clk = 1;
    top_.eval();
    checker_.count_cycle();
    cycle_++;

    if (top_.rst_n) {
      const ref_seq::Decision decision = model_.step(in);
      tally(decision);
      // The units register abort_next, so it must be the abort of the next cycle
      checker_.check(abort_next == model_.outputs().abort_active, "abort_next %d before an abort of %d at cycle %llu",
                     abort_next ? 1 : 0, model_.outputs().abort_active ? 1 : 0,
                     static_cast<unsigned long long>(cycle_));
      irq_status_ = irq_next;
      counter_done_ += done_step_q_;
      counter_skipped_ += skip_step_q_;
      done_step_q_ = done_step;
      skip_step_q_ = skip_step;
    }
    if (model_.outputs().abort_done_pulse) abort_done_pulses++;
    react();
    apb_after_edge();
  }

  // Require ABORT_DONE within the sequencer's bound of the port and the post units going idle
  void check_abort_bound() {
    const uint64_t wait = both_idle_at_ == kNever ? kNever : cycle_ - both_idle_at_;
    checker_.check(wait <= kAbortBoundCycles, "abort finished %llu cycles after the port and post went idle",
                   static_cast<unsigned long long>(wait));
  }

  uint64_t abort_done_pulses = 0;

  // Drop reset between edges, with the environment and the reference
  void reset_pulse(int cycles, bool hold_access = false) {
    top_.rst_n = 0;
    top_.eval();
    model_.reset();
    if (!hold_access) {
      queue_.clear();
      op_active_ = false;
      top_.psel = 0;
      top_.penable = 0;
    } else {
      op_decided_ = false;
    }
    reset_environment();
    irq_status_ = 0;
    irq_clear_ = 0;
    counter_done_ = counter_skipped_ = 0;
    done_step_q_ = skip_step_q_ = 0;
    producer_ = 0;
    for (int i = 0; i < cycles; ++i) {
      tick();
      checker_.check(!top_.pready && top_.ctx_open_pulse == 0 && !top_.post_start &&
                         !top_.seq_chirp_trigger && top_.tag_open == 0,
                     "activity while in reset");
    }
    top_.clk = 0;
    top_.eval();
    top_.rst_n = 1;
    top_.eval();
    tally_.resets++;
  }

  void set_abort_idle_delay(uint64_t cycles) { abort_idle_delay_ = cycles; }

  // Abort a frame in post whose header is answered inside the abort
  // The report writer signals the frame done this many cycles after the abort reaches it and goes
  // idle in the same cycle, as it does for a header response taken before the abort. The frame
  // must be released before the abort ends.
  void abort_with_report_done(uint64_t delay) {
    checker_.check(model_.outputs().post_busy, "no frame in post before the abort");
    doppler_at_ = cycle_;
    report_at_ = kNever;
    report_in_abort_ = delay;
    for (int t = ref_seq::kTagGroupBase; t < ref_seq::kTags; ++t) ready_at_[t] = std::min(ready_at_[t], cycle_);
    const uint64_t done_before = tally_.frames_done;
    const uint64_t pulses_before = abort_done_pulses;
    abort_idle_delay_ = 0;
    write(kCtrl, 0x3);
    uint64_t frame_done_at = kNever;
    uint64_t abort_done_at = kNever;
    const uint64_t start = cycle_;
    while (cycle_ - start < 5000 && abort_done_at == kNever) {
      tick();
      if (model_.outputs().frame_done && frame_done_at == kNever) frame_done_at = cycle_;
      if (abort_done_pulses != pulses_before) abort_done_at = cycle_;
    }
    report_in_abort_ = kNever;
    checker_.check(tally_.frames_done == done_before + 1 && frame_done_at < abort_done_at,
                   "report done %llu cycles into the abort: %llu frames done, frame done at %llu, abort done at %llu",
                   static_cast<unsigned long long>(delay),
                   static_cast<unsigned long long>(tally_.frames_done - done_before),
                   static_cast<unsigned long long>(frame_done_at), static_cast<unsigned long long>(abort_done_at));
    checker_.progress("report done %llu cycles into the abort: frame done %llu cycles before the abort's end",
                      static_cast<unsigned long long>(delay),
                      static_cast<unsigned long long>(abort_done_at - std::min(frame_done_at, abort_done_at)));
    tally_.aborts++;
    tally_.aborts_post++;
  }

  // Abort through CTRL, returning once the abort has finished
  void abort(uint64_t idle_after) {
    const bool in_post = model_.outputs().post_busy;
    const bool in_ingest = model_.outputs().ctx_open[0] || model_.outputs().ctx_open[1];
    abort_idle_delay_ = idle_after;
    write(kCtrl, 0x3);
    const uint64_t start = cycle_;
    while (cycle_ - start < 50000) {
      tick();
      if (model_.outputs().abort_done_pulse) break;
    }
    checker_.check(model_.outputs().abort_done_pulse, "abort did not finish");
    check_abort_bound();
    tally_.aborts++;
    if (in_post) tally_.aborts_post++;
    if (in_ingest) tally_.aborts_ingest++;
  }

 private:
  void clear_inputs() {
    top_.psel = 0;
    top_.penable = 0;
    top_.pwrite = 0;
    top_.paddr = 0;
    top_.pwdata = 0;
    top_.pstrb = 0;
    top_.frame_start = 0;
    top_.chirp_trigger = 0;
    top_.eof_valid = 0;
    top_.eof_ctx = 0;
    top_.tag_readable = ~uint64_t{0} & ((uint64_t{1} << ref_seq::kTags) - 1);
    top_.mem_idle = 1;
    top_.units_idle = 1;
    top_.doppler_done = 0;
    top_.report_done = 0;
    top_.desc_select = 0;
  }

  void reset_environment() {
    for (auto &time : ready_at_) time = 0;
    eof_at_[0] = eof_at_[1] = kNever;
    last_eof_ = 0;
    doppler_at_ = report_at_ = kNever;
    abort_seen_at_ = kNever;
    force_frame_start_ = force_trigger_ = false;
  }

  // Drive this cycle's inputs from the environment state
  void drive_inputs() {
    const bool out_of_reset = top_.rst_n != 0;
    top_.frame_start = (force_frame_start_ || (frame_start_rate > 0 && random_.chance(frame_start_rate))) ? 1 : 0;
    top_.chirp_trigger = (force_trigger_ || (trigger_rate > 0 && random_.chance(trigger_rate))) ? 1 : 0;
    force_frame_start_ = force_trigger_ = false;

    // End of frame from the cube writer, in frame order
    top_.eof_valid = 0;
    for (int c = 0; c < 2; ++c) {
      if (eof_at_[c] != kNever && cycle_ >= eof_at_[c]) {
        top_.eof_valid = 1;
        top_.eof_ctx = c;
        eof_at_[c] = kNever;
        const ref_seq::Outputs &out = model_.outputs();
        if (out.ctx_open[c] && !out.abort_active) {
          ready_at_[out.ctx_tag[c]] = cycle_ + random_.below(close_max + 1);
        }
        break;
      }
    }

    // Tags are readable when closed with a zero count
    uint64_t readable = 0;
    for (int t = 0; t < ref_seq::kTags; ++t) {
      if (cycle_ >= ready_at_[t]) readable |= uint64_t{1} << t;
    }
    top_.tag_readable = readable;

    // Post completions
    top_.doppler_done = (doppler_at_ != kNever && cycle_ >= doppler_at_) ? 1 : 0;
    top_.report_done = (report_at_ != kNever && cycle_ >= report_at_) ? 1 : 0;
    if (top_.doppler_done) doppler_at_ = kNever;
    if (top_.report_done) report_at_ = kNever;

    // Outstanding transactions and the post units drain some time after an abort starts
    if (model_.outputs().abort_active) {
      if (abort_seen_at_ == kNever) {
        abort_seen_at_ = cycle_;
        units_idle_delay_ = random_.below(2 * abort_idle_delay_ + 2);
        both_idle_at_ = kNever;
        if (report_in_abort_ != kNever) {
          report_at_ = cycle_ + report_in_abort_ + 1;
          units_idle_delay_ = report_in_abort_ + 1;
        } else if (report_at_ != kNever && report_at_ > cycle_ + kReportWaitCycles) {
          // The report writer drops a frame whose header is not answered soon after the abort
          report_at_ = kNever;
        }
      }
      top_.mem_idle = cycle_ >= abort_seen_at_ + abort_idle_delay_ ? 1 : 0;
      // The report writer stays busy until it has signalled a frame it still owes
      const bool report_due = report_at_ != kNever && model_.outputs().post_busy;
      top_.units_idle = cycle_ >= abort_seen_at_ + units_idle_delay_ && !report_due ? 1 : 0;
      if (top_.mem_idle && top_.units_idle && both_idle_at_ == kNever) both_idle_at_ = cycle_;
    } else {
      abort_seen_at_ = kNever;
      top_.mem_idle = random_.chance(0.5) ? 1 : 0;
      top_.units_idle = random_.chance(0.5) ? 1 : 0;
    }
    if (!out_of_reset) top_.frame_start = top_.chirp_trigger = 0;

    // Keep the ring fed from the software side
    if (feed_ring && queue_.size() < 4 && out_of_reset) {
      const uint32_t count = (producer_ - model_.outputs().consumer) & 7;
      if (count < 4 && !model_.outputs().abort_active) {
        hr::Descriptor desc = random_descriptor();
        uint32_t words[16];
        hr::encode_descriptor(desc, words);
        if (random_.chance(invalid_rate)) corrupt(words);
        post_descriptor(words);
      }
    }
  }

  // React to this cycle's outputs as the other units would
  void react() {
    const ref_seq::Outputs &out = model_.outputs();
    for (int t = 0; t < ref_seq::kTags; ++t) {
      if (out.tag_open[t]) ready_at_[t] = kNever;
    }
    if (auto_eof) {
      for (int c = 0; c < 2; ++c) {
        if (out.open_pulse & (1u << c)) {
          const uint64_t at = cycle_ + eof_min + random_.below(eof_max - eof_min + 1);
          eof_at_[c] = std::max(at, last_eof_ + 1);
          last_eof_ = eof_at_[c];
        }
      }
    }
    if (out.post_start && auto_post) {
      const uint64_t span = post_max - post_min + 1;
      doppler_at_ = cycle_ + post_min + random_.below(span);
      report_at_ = cycle_ + post_min + random_.below(span);
      for (uint32_t g = 0; g < out.post_desc.kept_bins / 16; ++g) {
        ready_at_[ref_seq::kTagGroupBase + g] = cycle_ + 2 + random_.below(post_max + 20);
      }
    }
    if (out.abort_done_pulse) {
      eof_at_[0] = eof_at_[1] = kNever;
      doppler_at_ = report_at_ = kNever;
      // The writers' tags are left open by the abort and close as the outstanding writes finish
      for (int t = 0; t < ref_seq::kTags; ++t) {
        if (ready_at_[t] == kNever) ready_at_[t] = cycle_ + random_.below(4);
      }
    }
  }

  // Compare the registered outputs with the reference
  void compare() {
    if (!top_.rst_n) return;
    const ref_seq::Outputs &out = model_.outputs();
    uint32_t owner = out.owner[0] | out.owner[1] << 2;
    bool same = top_.buffer_owner == owner && top_.ring_consumer == out.consumer &&
                top_.frame_number == out.frame_number &&
                top_.abort_active == (out.abort_active ? 1u : 0u) &&
                top_.abort_done == (out.abort_done ? 1u : 0u) && top_.locked_banks == out.locked &&
                top_.frame_done_pulse == (out.frame_done ? 1u : 0u) &&
                top_.frame_skipped_pulse == (out.skipped ? 1u : 0u) &&
                top_.desc_refused_pulse == (out.refused ? 1u : 0u) &&
                top_.abort_done_pulse == (out.abort_done_pulse ? 1u : 0u) &&
                top_.ctx_open_pulse == out.open_pulse &&
                top_.seq_chirp_trigger == (out.trigger_out ? 1u : 0u) &&
                top_.post_start == (out.post_start ? 1u : 0u) &&
                top_.post_busy == (out.post_busy ? 1u : 0u) &&
                top_.tag_open == out.tag_open.to_ullong();
    checker_.check(same,
                   "sequencer state differs at cycle %llu: owner %u/%u consumer %u/%u frame %u/%u "
                   "abort %u/%d open %u/%u post %u/%d tags %llx/%llx locks %x/%x",
                   static_cast<unsigned long long>(cycle_), top_.buffer_owner, owner,
                   top_.ring_consumer, out.consumer, top_.frame_number, out.frame_number,
                   top_.abort_active, out.abort_active ? 1 : 0, top_.ctx_open_pulse, out.open_pulse,
                   top_.post_start, out.post_start ? 1 : 0,
                   static_cast<unsigned long long>(top_.tag_open),
                   static_cast<unsigned long long>(out.tag_open.to_ullong()), top_.locked_banks,
                   out.locked);

    // Contexts while open
    const uint32_t open = (out.ctx_open[0] ? 1u : 0u) | (out.ctx_open[1] ? 2u : 0u);
    checker_.check(top_.ctx_open == open, "context open %u, expected %u", top_.ctx_open, open);
    const bool full_check = out.open_pulse != 0 || out.post_start || (cycle_ % 32) == 0;
    for (int c = 0; c < 2; ++c) {
      if (!out.ctx_open[c]) continue;
      const uint32_t frame = c == 0 ? top_.ctx0_frame_number : top_.ctx1_frame_number;
      const uint32_t triggers = c == 0 ? top_.ctx0_trigger_count : top_.ctx1_trigger_count;
      const uint64_t base = c == 0 ? top_.ctx0_cube_base : top_.ctx1_cube_base;
      const uint32_t tag = c == 0 ? top_.ctx0_cube_tag : top_.ctx1_cube_tag;
      checker_.check(frame == out.ctx_frame[c] && triggers == out.ctx_triggers[c] &&
                         base == out.ctx_base[c] && tag == static_cast<uint32_t>(out.ctx_tag[c]),
                     "context %d: frame %u/%u triggers %u/%u base %llx/%llx tag %u/%d", c, frame,
                     out.ctx_frame[c], triggers, out.ctx_triggers[c],
                     static_cast<unsigned long long>(base),
                     static_cast<unsigned long long>(out.ctx_base[c]), tag, out.ctx_tag[c]);
      if (triggers == out.ctx_desc[c].chirps() && triggers > 0) saturated_seen_ = true;
      if (full_check) compare_desc(c, out.ctx_desc[c], "context");
    }
    if (out.post_busy) {
      checker_.check(top_.post_cube_base == out.post_base &&
                         top_.post_cube_tag == static_cast<uint32_t>(out.post_tag) &&
                         top_.post_spare_base == out.post_spare &&
                         top_.post_frame_number == out.post_frame &&
                         top_.post_desc_tag == out.post_desc.tag,
                     "post frame %u/%u base %llx/%llx tag %u/%d", top_.post_frame_number,
                     out.post_frame, static_cast<unsigned long long>(top_.post_cube_base),
                     static_cast<unsigned long long>(out.post_base), top_.post_cube_tag,
                     out.post_tag);
      if (full_check) compare_desc(2, out.post_desc, "post");
    }
    if (out.open_pulse && (out.ctx_open[0] && out.ctx_open[1])) tally_.back_to_back++;
  }

  // Compare one descriptor field by field with the specification's decode
  void compare_desc(int select, const hr::Descriptor &d, const char *where) {
    top_.desc_select = select;
    top_.eval();
    uint64_t sequence = 0;
    for (int p = 0; p < 12; ++p) sequence |= uint64_t{d.tx_sequence[p] & 0xF} << (4 * p);
    const bool same =
        top_.sel_tx_count == d.tx_count && top_.sel_log2_doppler == d.log2_doppler &&
        top_.sel_log2_samples == d.log2_samples && top_.sel_kept_bins == d.kept_bins &&
        top_.sel_repeat_last == (d.repeat ? 1u : 0u) &&
        top_.sel_bank_range_window == (d.bank_range_window ? 1u : 0u) &&
        top_.sel_bank_rx_cal == (d.bank_rx_cal ? 1u : 0u) &&
        top_.sel_bank_doppler_window == (d.bank_doppler_window ? 1u : 0u) &&
        top_.sel_bank_va_cal == (d.bank_va_cal ? 1u : 0u) &&
        top_.sel_bank_antenna == (d.bank_antenna ? 1u : 0u) && top_.sel_tx_sequence == sequence &&
        top_.sel_range_scale == d.range_scale && top_.sel_range_shift == d.range_shift &&
        top_.sel_doppler_scale == d.doppler_scale && top_.sel_doppler_shift == d.doppler_shift &&
        top_.sel_map_shift == d.map_shift && top_.sel_list_address == (d.list_address >> 5) &&
        top_.sel_list_capacity == d.list_capacity && top_.sel_raw_address == (d.raw_address >> 12) &&
        top_.sel_raw_first == d.raw_first && top_.sel_raw_count == d.raw_count &&
        top_.sel_chirp_timeout == d.chirp_timeout && top_.sel_frame_timeout == d.frame_timeout &&
        top_.sel_intf_ratio == d.intf_ratio && top_.sel_intf_tc == d.intf_tc &&
        top_.sel_intf_enable == (d.intf_enable ? 1u : 0u) && top_.sel_adc_level == d.adc_level &&
        top_.sel_est_init == d.est_init && top_.sel_cfar_guard_range == d.guard_range &&
        top_.sel_cfar_train_range == d.train_range && top_.sel_cfar_rank == d.rank &&
        top_.sel_cfar_guard_doppler == d.guard_doppler &&
        top_.sel_cfar_train_doppler_log2 == d.train_doppler_log2 &&
        top_.sel_cfar_offset_range == d.offset_range &&
        top_.sel_cfar_offset_doppler == d.offset_doppler &&
        top_.sel_log2_azimuth == d.log2_azimuth && top_.sel_az_scale == d.az_scale &&
        top_.sel_az_shift == d.az_shift && top_.sel_el_scale == d.el_scale &&
        top_.sel_el_shift == d.el_shift && top_.sel_second_threshold == d.second_threshold &&
        top_.sel_reciprocal == d.reciprocal && top_.sel_tag == d.tag;
    checker_.check(same, "%s %d descriptor differs from the decoded words", where, select);
  }

  void tally(ref_seq::Decision decision) {
    switch (decision) {
      case ref_seq::Decision::kLoad: tally_.loads++; break;
      case ref_seq::Decision::kRepeat: tally_.repeats++; break;
      case ref_seq::Decision::kRefused: tally_.refused++; break;
      case ref_seq::Decision::kSkipNoBuffer: tally_.skip_buffer++; break;
      case ref_seq::Decision::kSkipEmpty: tally_.skip_empty++; break;
      case ref_seq::Decision::kIgnored: tally_.ignored++; break;
      default: break;
    }
    last_decision_ = decision;
    const ref_seq::Outputs &out = model_.outputs();
    if (out.post_start) tally_.post_starts++;
    if (out.frame_done) tally_.frames_done++;
    if (saturated_seen_) {
      tally_.saturated_triggers++;
      saturated_seen_ = false;
    }
  }

 public:
  ref_seq::Decision last_decision() const { return last_decision_; }

  // Wait for the next decision of a frame start and return it
  ref_seq::Decision frame_start_and_wait() {
    pulse_frame_start();
    for (int i = 0; i < 4; ++i) {
      tick();
      if (last_decision_ != ref_seq::Decision::kNone) return last_decision_;
    }
    return ref_seq::Decision::kNone;
  }

 private:
  // APB master, one access at a time
  void apb_before_edge() {
    if (!op_active_ || !top_.rst_n) return;
    if (op_setup_done_ && !op_decided_) {
      op_decided_ = true;
      op_error_ = false;
      op_check_ = false;
      op_data_ = 0;
      if (op_.expect) op_.expect(op_error_, op_check_, op_data_);
    }
    if (top_.pready) {
      checker_.check(top_.pslverr == (op_error_ ? 1u : 0u), "%s 0x%04x: pslverr %u, expected %d",
                     op_.label.c_str(), op_.address, top_.pslverr, op_error_ ? 1 : 0);
      if (op_check_ && !op_.write) {
        checker_.check(top_.prdata == op_data_, "%s 0x%04x: 0x%08x, expected 0x%08x",
                       op_.label.c_str(), op_.address, top_.prdata, op_data_);
      }
      op_done_ = true;
    }
    if (cycle_ - op_start_ > kAccessCycleLimit) {
      checker_.check(false, "%s 0x%04x never completed", op_.label.c_str(), op_.address);
      op_done_ = true;
    }
  }

  void apb_after_edge() {
    if (op_active_ && op_done_) {
      op_active_ = false;
      top_.psel = 0;
      top_.penable = 0;
      idle_until_ = cycle_ + random_.below(3);
      return;
    }
    if (op_active_ && !op_setup_done_) {
      op_setup_done_ = true;
      top_.penable = 1;
      return;
    }
    if (!op_active_ && !queue_.empty() && cycle_ >= idle_until_) {
      op_ = queue_.front();
      queue_.pop_front();
      op_active_ = true;
      op_setup_done_ = false;
      op_decided_ = false;
      op_done_ = false;
      op_start_ = cycle_;
      top_.psel = 1;
      top_.penable = 0;
      top_.pwrite = op_.write ? 1 : 0;
      top_.paddr = op_.address;
      top_.pwdata = op_.data;
      top_.pstrb = op_.write ? op_.strobe : 0;
    }
  }

  hr_unit::Checker &checker_;
  hr_unit::Random &random_;
  hr::Limits limits_;
  Vtb top_;
  ref_seq::SequencerModel model_;
  Tally tally_;
  uint64_t cycle_ = 0;
  uint32_t producer_ = 0;

  // Environment
  std::array<uint64_t, ref_seq::kTags> ready_at_{};
  uint64_t eof_at_[2] = {kNever, kNever};
  uint64_t last_eof_ = 0;
  uint64_t doppler_at_ = kNever;
  uint64_t report_at_ = kNever;
  uint64_t abort_seen_at_ = kNever;
  uint64_t abort_idle_delay_ = 10;
  uint64_t report_in_abort_ = kNever;
  uint64_t units_idle_delay_ = 0;
  uint64_t both_idle_at_ = kNever;
  bool force_frame_start_ = false;
  bool force_trigger_ = false;
  bool saturated_seen_ = false;
  ref_seq::Decision last_decision_ = ref_seq::Decision::kNone;

  // Register mirror
  uint32_t irq_status_ = 0;
  uint32_t irq_clear_ = 0;
  uint32_t counter_done_ = 0, counter_skipped_ = 0;
  uint32_t done_step_q_ = 0, skip_step_q_ = 0;

  // APB master state
  std::deque<ApbOp> queue_;
  ApbOp op_;
  bool op_active_ = false;
  bool op_setup_done_ = false;
  bool op_decided_ = false;
  bool op_done_ = false;
  bool op_error_ = false;
  bool op_check_ = false;
  uint32_t op_data_ = 0;
  uint64_t op_start_ = 0;
  uint64_t idle_until_ = 0;
};

// A descriptor that keeps every limit, for the limit sweep
hr::Descriptor base_descriptor() {
  hr::Descriptor d;
  d.tx_count = 2;
  d.log2_doppler = 5;
  d.log2_samples = 7;
  d.kept_bins = 64;
  d.tx_sequence = {3, 7, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15};
  d.range_shift = 8;
  d.doppler_shift = 8;
  d.map_shift = 31;
  d.list_capacity = 100;
  d.raw_first = 60;
  d.raw_count = 4;
  d.chirp_timeout = 1;
  d.frame_timeout = 1;
  d.adc_level = 32768;
  d.guard_range = 16;
  d.train_range = 16;
  d.rank = 32;
  d.guard_doppler = 7;
  d.train_doppler_log2 = 3;
  d.log2_azimuth = 4;
  d.az_shift = 8;
  d.el_shift = 8;
  d.tag = 0xBEEF;
  return d;
}

// Keep the Doppler training window inside the shortest transform
void narrow_doppler_training(hr::Descriptor &d) {
  d.guard_doppler = 0;
  d.train_doppler_log2 = 2;
}

// One limit broken alone, or kept at its edge
struct Variant {
  const char *label;
  std::function<void(hr::Descriptor &, const hr::Limits &)> apply;
  bool valid;
};

std::vector<Variant> limit_variants() {
  using D = hr::Descriptor;
  using L = hr::Limits;
  return {
      {"T = 0", [](D &d, const L &) { d.tx_count = 0; }, false},
      {"T above TX_MAX", [](D &d, const L &l) { d.tx_count = l.tx_max + 1; d.log2_doppler = 4; d.raw_first = 0; narrow_doppler_training(d); }, false},
      {"T at TX_MAX", [](D &d, const L &l) { d.tx_count = l.tx_max; d.log2_doppler = 4; d.raw_first = 0; narrow_doppler_training(d);
         for (uint32_t p = 0; p < 12; ++p) d.tx_sequence[p] = 11; }, true},
      {"log2 D = 3", [](D &d, const L &) { d.log2_doppler = 3; d.train_doppler_log2 = 0; d.guard_doppler = 0; d.raw_first = 0; }, false},
      {"log2 D above maximum", [](D &d, const L &l) { d.log2_doppler = log2_of(l.doppler_len_max) + 1; d.tx_count = 1; d.kept_bins = 16; d.raw_first = 0; }, false},
      {"log2 D at maximum", [](D &d, const L &l) { d.log2_doppler = log2_of(l.doppler_len_max); d.tx_count = 1; d.kept_bins = 16; d.raw_first = 0; }, true},
      {"log2 N = 3", [](D &d, const L &) { d.log2_samples = 3; d.kept_bins = 16; }, false},
      {"log2 N above maximum", [](D &d, const L &l) { d.log2_samples = log2_of(l.range_len_max) + 1; }, false},
      {"log2 N at maximum", [](D &d, const L &l) { d.log2_samples = log2_of(l.range_len_max); }, true},
      {"K = 0", [](D &d, const L &) { d.kept_bins = 0; }, false},
      {"K = 8", [](D &d, const L &) { d.kept_bins = 8; }, false},
      {"K not a multiple of 16", [](D &d, const L &) { d.kept_bins = 72; }, false},
      {"K above N", [](D &d, const L &) { d.log2_samples = 6; d.kept_bins = 80; }, false},
      {"K equal to N", [](D &d, const L &) { d.log2_samples = 6; d.kept_bins = 64; }, true},
      {"K above KEPT_BINS_MAX", [](D &d, const L &l) { d.log2_samples = log2_of(l.range_len_max); d.log2_doppler = 4; d.raw_first = 0; narrow_doppler_training(d); d.kept_bins = l.kept_bins_max + 16; }, false},
      {"K at KEPT_BINS_MAX", [](D &d, const L &l) { d.log2_samples = log2_of(l.range_len_max); d.log2_doppler = 4; d.raw_first = 0; narrow_doppler_training(d); d.kept_bins = l.kept_bins_max; }, true},
      {"K D above MAP_CELLS_MAX", [](D &d, const L &l) { d.tx_count = 1; d.log2_samples = log2_of(l.range_len_max); d.log2_doppler = log2_of(l.doppler_len_max); d.kept_bins = l.kept_bins_max; d.raw_first = 0;
         while (d.kept_bins * d.doppler() <= l.map_cells_max) d.log2_doppler++; }, false},
      {"K D at MAP_CELLS_MAX", [](D &d, const L &l) { d.tx_count = 1; d.log2_samples = log2_of(l.range_len_max); d.log2_doppler = log2_of(l.doppler_len_max); d.raw_first = 0;
         d.kept_bins = std::min(l.kept_bins_max, l.map_cells_max / d.doppler()); }, true},
      {"T D above 1024", [](D &d, const L &l) { d.log2_doppler = log2_of(l.doppler_len_max); d.kept_bins = 16;
         d.tx_count = std::min<uint32_t>(l.tx_max, 1024 / d.doppler() + 1); for (uint32_t p = 0; p < 12; ++p) d.tx_sequence[p] = 0; }, false},
      {"TX index 12 in use", [](D &d, const L &) { d.tx_sequence[1] = 12; }, false},
      {"TX index 15 in use", [](D &d, const L &) { d.tx_sequence[0] = 15; }, false},
      {"TX index 15 past T", [](D &d, const L &) { d.tx_sequence[2] = 15; }, true},
      {"RANGE_SHIFT = 9", [](D &d, const L &) { d.range_shift = 9; }, false},
      {"DOPPLER_SHIFT = 9", [](D &d, const L &) { d.doppler_shift = 9; }, false},
      {"C = 0", [](D &d, const L &) { d.list_capacity = 0; }, false},
      {"C above LIST_RECORDS_MAX", [](D &d, const L &l) { d.list_capacity = l.list_records_max + 1; }, false},
      {"C at LIST_RECORDS_MAX", [](D &d, const L &l) { d.list_capacity = l.list_records_max; }, true},
      {"RAW_FIRST at T D with no capture", [](D &d, const L &) { d.raw_first = 64; d.raw_count = 0; }, false},
      {"RAW_COUNT = 17", [](D &d, const L &) { d.raw_first = 0; d.raw_count = 17; }, false},
      {"RAW_FIRST + RAW_COUNT above T D", [](D &d, const L &) { d.raw_first = 60; d.raw_count = 5; }, false},
      {"RAW_FIRST + RAW_COUNT at T D", [](D &d, const L &) { d.raw_first = 48; d.raw_count = 16; }, true},
      {"chirp timeout 0", [](D &d, const L &) { d.chirp_timeout = 0; }, false},
      {"frame timeout 0", [](D &d, const L &) { d.frame_timeout = 0; }, false},
      {"ADC_LEVEL 0", [](D &d, const L &) { d.adc_level = 0; }, false},
      {"ADC_LEVEL 32769", [](D &d, const L &) { d.adc_level = 32769; }, false},
      {"GR = 17", [](D &d, const L &) { d.guard_range = 17; }, false},
      {"TR = 0", [](D &d, const L &) { d.train_range = 0; d.rank = 1; }, false},
      {"TR = 17", [](D &d, const L &) { d.train_range = 17; }, false},
      {"RANK = 0", [](D &d, const L &) { d.rank = 0; }, false},
      {"RANK above 2 TR", [](D &d, const L &) { d.train_range = 5; d.rank = 11; }, false},
      {"TD_LOG2 = 5", [](D &d, const L &l) { d.log2_doppler = log2_of(l.doppler_len_max); d.tx_count = 1; d.kept_bins = 16; d.raw_first = 0; d.guard_doppler = 0; d.train_doppler_log2 = 5; }, false},
      {"GD + TD at D / 2", [](D &d, const L &) { d.guard_doppler = 0; d.train_doppler_log2 = 4; }, false},
      {"GD + TD just below D / 2", [](D &d, const L &) { d.guard_doppler = 7; d.train_doppler_log2 = 3; }, true},
      {"GD + TD at D / 2, D = 16", [](D &d, const L &) { d.log2_doppler = 4; d.raw_first = 0; d.guard_doppler = 0; d.train_doppler_log2 = 3; }, false},
      {"log2 A = 3", [](D &d, const L &) { d.log2_azimuth = 3; }, false},
      {"log2 A above maximum", [](D &d, const L &l) { d.log2_azimuth = log2_of(l.azimuth_len_max) + 1; }, false},
      {"log2 A at maximum", [](D &d, const L &l) { d.log2_azimuth = log2_of(l.azimuth_len_max); }, true},
      {"AZ_SHIFT = 9", [](D &d, const L &) { d.az_shift = 9; }, false},
      {"EL_SHIFT = 9", [](D &d, const L &) { d.el_shift = 9; }, false},
  };
}

// Give a frame the events it needs, then let post finish
void finish_frames(Bench &bench) {
  bench.drain_apb();
  bench.drain_frames();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
#ifdef HR_REDUCED_BUILD
  hr_unit::Checker checker("frame_seq_reduced", kCycleLimit);
#else
  hr_unit::Checker checker("frame_seq", kCycleLimit);
#endif
  hr_unit::Random random(0x4652'5351);
  Bench bench(checker, random);
  using ref_seq::Decision;

  // Read state in the first cycle after reset
  checker.progress("first access after reset");
  bench.read_state(kStatus);
  bench.read_state(kFrameNumber);
  bench.drain_apb();

  // Program the buffers and a first frame
  checker.progress("single frame");
  bench.write(kCubeALow, 0x1234'5000);
  bench.write(kCubeAHigh, 0x12);
  bench.write(kCubeBLow, 0xABCD'E000);
  bench.write(kCubeBHigh, 0x34);
  bench.write(kSpareLow, 0x0F00'0000);
  bench.write(kSpareHigh, 0x56);
  bench.write(kExpectedFrame, 0x0100);
  {
    hr::Descriptor d = bench.random_descriptor();
    d.repeat = false;
    uint32_t words[16];
    hr::encode_descriptor(d, words);
    bench.post_descriptor(words);
  }
  bench.drain_apb();
  checker.check(bench.frame_start_and_wait() == Decision::kIgnored, "frame start accepted while disabled");
  bench.write(kCtrl, 1);
  bench.drain_apb();
  checker.check(bench.frame_start_and_wait() == Decision::kLoad, "first frame not loaded");
  checker.check(bench.expected().frame_number == 0x0100, "first frame number %u",
                bench.expected().frame_number);
  bench.read_state(kStatus);
  bench.read_state(kFrameNumber);
  bench.read_state(kConsumer);
  finish_frames(bench);
  bench.read_state(kIrqStatus);
  bench.read_state(kStatus);
  bench.read_state(kFramesDone);
  bench.clear_irq(0x3FF);
  bench.drain_apb();

  // Ring order, refusal, repeat and an empty ring
  checker.progress("ring and repeat rule");
  {
    uint32_t words[16];
    hr::Descriptor first = bench.random_descriptor();
    first.repeat = false;
    hr::encode_descriptor(first, words);
    bench.post_descriptor(words);
    hr::Descriptor bad = first;
    bad.tx_count = 0;
    hr::encode_descriptor(bad, words);
    bench.post_descriptor(words);
    hr::Descriptor repeat = bench.random_descriptor();
    repeat.repeat = true;
    hr::encode_descriptor(repeat, words);
    bench.post_descriptor(words);
    bench.drain_apb();
    checker.check(bench.frame_start_and_wait() == Decision::kLoad, "ring head not loaded");
    finish_frames(bench);
    checker.check(bench.frame_start_and_wait() == Decision::kRefused, "bad descriptor not refused");
    checker.check(bench.frame_start_and_wait() == Decision::kLoad, "repeat descriptor not loaded");
    finish_frames(bench);
    for (int i = 0; i < 3; ++i) {
      checker.check(bench.frame_start_and_wait() == Decision::kRepeat, "repeat not used on an empty ring");
      finish_frames(bench);
    }
    hr::Descriptor last = bench.random_descriptor();
    last.repeat = false;
    hr::encode_descriptor(last, words);
    bench.post_descriptor(words);
    bench.drain_apb();
    checker.check(bench.frame_start_and_wait() == Decision::kLoad, "new descriptor not loaded after repeats");
    finish_frames(bench);
    checker.check(bench.frame_start_and_wait() == Decision::kSkipEmpty, "empty ring without repeat not skipped");
    bench.read_state(kIrqStatus);
    bench.read_state(kFramesSkipped);
    bench.clear_irq(0x3FF);
    bench.drain_apb();
  }

  // Every limit broken alone is refused, and every edge value is loaded
  checker.progress("descriptor limits");
  for (const Variant &variant : limit_variants()) {
    // The reduced build cannot express more than 1,024 chirps
    if (std::string(variant.label) == "T D above 1024" &&
        bench.limits().tx_max * bench.limits().doppler_len_max <= 1024) {
      checker.progress("variant '%s' cannot be built at these maxima, skipped", variant.label);
      continue;
    }
    hr::Descriptor d = base_descriptor();
    variant.apply(d, bench.limits());
    checker.check(hr::descriptor_valid(d, bench.limits()) == variant.valid,
                  "variant '%s' is not what the specification says", variant.label);
    uint32_t words[16];
    hr::encode_descriptor(d, words);
    bench.post_descriptor(words);
    bench.drain_apb();
    const Decision decision = bench.frame_start_and_wait();
    checker.check(decision == (variant.valid ? Decision::kLoad : Decision::kRefused),
                  "variant '%s' decided %d", variant.label, static_cast<int>(decision));
    finish_frames(bench);
  }
  bench.clear_irq(0x3FF);
  bench.drain_apb();

  // Triggers counted per context and held at T D
  checker.progress("trigger counts");
  {
    hr::Descriptor d = bench.random_descriptor();
    d.tx_count = 1;
    d.log2_doppler = 4;
    d.raw_first = 0;
    d.raw_count = 0;
    d.repeat = true;
    d.guard_doppler = 0;
    d.train_doppler_log2 = 0;
    uint32_t words[16];
    hr::encode_descriptor(d, words);
    bench.post_descriptor(words);
    bench.drain_apb();
    bench.auto_eof = false;
    bench.pulse_frame_start();
    bench.pulse_trigger();
    bench.run(3);
    for (int i = 0; i < 20; ++i) {
      bench.pulse_trigger();
      bench.run(1 + random.below(3));
    }
    checker.check(bench.expected().ctx_triggers[0] == 16, "triggers of context 0: %u",
                  bench.expected().ctx_triggers[0]);
    bench.pulse_frame_start();
    bench.run(1);
    bench.pulse_trigger();
    bench.run(4);
    for (int i = 0; i < 5; ++i) {
      bench.pulse_trigger();
      bench.run(2);
    }
    checker.check(bench.expected().ctx_triggers[1] == 6, "triggers of context 1: %u",
                  bench.expected().ctx_triggers[1]);
    bench.auto_eof = true;
    bench.abort(5);
    bench.drain_apb();
  }

  // Overlapping frames, skips and ownership with random completion timing
  checker.progress("random ownership sequences");
  bench.write(kCtrl, 1);
  bench.feed_ring = true;
  bench.invalid_rate = 0.15;
  bench.frame_start_rate = 0.004;
  bench.trigger_rate = 0.05;
  bench.eof_min = 5;
  bench.eof_max = 600;
  bench.post_min = 10;
  bench.post_max = 500;
  for (int round = 0; round < 40; ++round) {
    bench.run(15000);
    switch (random.below(6)) {
      case 0: bench.abort(random.below(40)); break;
      case 1: bench.read_state(kStatus); bench.read_state(kIrqStatus); bench.read_state(kFramesDone); break;
      case 2: {
        for (int i = 0; i < 8; ++i) {
          const int table = static_cast<int>(random.below(5));
          bench.table_write(table, static_cast<int>(random.below(2)), static_cast<uint32_t>(random.below(16)),
                            static_cast<uint32_t>(random.bits(32)));
        }
        break;
      }
      case 3: bench.clear_irq(static_cast<uint32_t>(random.bits(10))); bench.read_state(kIrqStatus); break;
      case 4: bench.write(kExpectedFrame, static_cast<uint32_t>(random.bits(16))); break;
      default: bench.read_state(kConsumer); bench.read_state(kFrameNumber); bench.read_state(kFramesSkipped); break;
    }
    if (round % 10 == 9) checker.progress("round %d, cycle %llu", round + 1, static_cast<unsigned long long>(bench.cycle()));
  }

  // Back-to-back frames with short gaps
  checker.progress("back-to-back frames");
  bench.frame_start_rate = 0.02;
  bench.eof_min = 50;
  bench.eof_max = 300;
  bench.post_max = 200;
  bench.run(60000);

  // Abort in the middle of ingest and of post
  checker.progress("abort in ingest and post");
  bench.frame_start_rate = 0.0;
  bench.feed_ring = false;
  bench.invalid_rate = 0.0;
  bench.drain_apb();
  bench.abort(3);
  for (int round = 0; round < 12; ++round) {
    hr::Descriptor d = bench.random_descriptor();
    uint32_t words[16];
    hr::encode_descriptor(d, words);
    bench.post_descriptor(words);
    bench.post_descriptor(words);
    bench.drain_apb();
    bench.eof_min = 100;
    bench.eof_max = 200;
    bench.post_min = 2000;
    bench.post_max = 3000;
    bench.frame_start_and_wait();
    if (round % 2 == 1) {
      bench.run(250 + random.below(100));
      bench.frame_start_and_wait();
      bench.run(20);
    }
    checker.check(bench.expected().ctx_open[0] || bench.expected().ctx_open[1] || bench.expected().post_busy,
                  "nothing in flight before the abort");
    bench.abort(random.below(60));
    bench.read_state(kStatus);
    bench.read_state(kConsumer);
    bench.read_state(kIrqStatus);
    bench.write(kExpectedFrame, 0x7000 + round);
    bench.drain_apb();
    checker.check(bench.frame_start_and_wait() == Decision::kSkipEmpty, "frame after abort not skipped on the empty ring");
    checker.check(bench.expected().frame_number == static_cast<uint32_t>(0x7000 + round),
                  "frame number after abort %u", bench.expected().frame_number);
    bench.post_descriptor(words);
    bench.drain_apb();
    checker.check(bench.frame_start_and_wait() == Decision::kLoad, "clean frame after abort not loaded");
    bench.post_min = 10;
    bench.post_max = 100;
    finish_frames(bench);
    bench.clear_irq(0x3FF);
  }

  // Release a frame whose header is answered inside the abort, at several delays into it
  checker.progress("report done inside the abort");
  for (uint64_t delay : {0, 1, 2, 3, 4, 6, 12}) {
    hr::Descriptor d = bench.random_descriptor();
    uint32_t words[16];
    hr::encode_descriptor(d, words);
    bench.post_descriptor(words);
    bench.drain_apb();
    bench.eof_min = 20;
    bench.eof_max = 40;
    bench.post_min = 100000;
    bench.post_max = 100000;
    checker.check(bench.frame_start_and_wait() == Decision::kLoad, "frame before the abort not loaded");
    for (int i = 0; i < 4000 && !bench.expected().post_busy; ++i) bench.run(1);
    bench.abort_with_report_done(delay);
    bench.read_state(kIrqStatus);
    bench.read_state(kFramesDone);
    bench.clear_irq(0x3FF);
    bench.drain_apb();
  }
  bench.post_min = 10;
  bench.post_max = 100;

  // A second abort write and timing pulses while an abort runs change nothing
  checker.progress("abort written twice, pulses during the abort");
  for (int round = 0; round < 6; ++round) {
    hr::Descriptor d = bench.random_descriptor();
    uint32_t words[16];
    hr::encode_descriptor(d, words);
    bench.post_descriptor(words);
    bench.post_descriptor(words);
    bench.drain_apb();
    bench.eof_min = 100;
    bench.eof_max = 200;
    bench.post_min = 2000;
    bench.post_max = 3000;
    bench.frame_start_and_wait();
    bench.run(300);
    bench.frame_start_and_wait();
    bench.run(10);
    const uint32_t number_before = bench.expected().frame_number;
    const uint64_t pulses_before = bench.abort_done_pulses;
    bench.set_abort_idle_delay(150 + random.below(100));
    bench.write(kCtrl, 0x3);
    bench.drain_apb();
    bench.run(3);
    checker.check(bench.expected().abort_active, "abort not running after the write");
    for (int i = 0; i < 8; ++i) {
      if (i == 2) bench.write(kCtrl, 0x3);
      if (i == 5) bench.write(kCtrl, 0x3);
      bench.pulse_frame_start();
      bench.run(1 + random.below(4));
      bench.pulse_trigger();
      bench.run(1 + random.below(4));
    }
    bench.drain_apb();
    bench.run(600);
    checker.check(!bench.expected().abort_active, "abort still running");
    checker.check(bench.abort_done_pulses == pulses_before + 1, "abort finished %llu times",
                  static_cast<unsigned long long>(bench.abort_done_pulses - pulses_before));
    checker.check(bench.expected().frame_number == number_before, "frame number moved during the abort");
    checker.check(!bench.expected().ctx_open[0] && !bench.expected().ctx_open[1] && !bench.expected().post_busy,
                  "a frame is open after the abort");
    bench.read_state(kIrqStatus);
    bench.read_state(kFramesSkipped);
    bench.clear_irq(0x3FF);
    bench.drain_apb();
  }

  // Frame numbers wrap modulo 2**16
  checker.progress("frame number wrap");
  bench.write(kExpectedFrame, 0xFFFE);
  bench.abort(3);
  for (int i = 0; i < 4; ++i) {
    hr::Descriptor d = bench.random_descriptor();
    uint32_t words[16];
    hr::encode_descriptor(d, words);
    bench.post_descriptor(words);
    bench.drain_apb();
    bench.frame_start_and_wait();
    finish_frames(bench);
  }
  checker.check(bench.expected().frame_number == 1, "frame number after the wrap %u",
                bench.expected().frame_number);
  bench.read_state(kFrameNumber);
  bench.drain_apb();

  // Reset in the middle of frames, then carry on
  checker.progress("reset in mid-frame");
  for (int round = 0; round < 6; ++round) {
    bench.write(kCtrl, 1);
    bench.feed_ring = true;
    bench.frame_start_rate = 0.01;
    bench.run(2000 + random.below(3000));
    bench.reset_pulse(1 + static_cast<int>(random.below(4)));
    bench.read_state(kStatus);
    bench.read_state(kConsumer);
    bench.drain_apb();
  }
  bench.frame_start_rate = 0.0;
  bench.feed_ring = false;
  bench.write(kCtrl, 1);
  bench.drain_apb();
  bench.drain_frames();

  const Tally &t = bench.tally();
  checker.progress("loads %llu, repeats %llu, refused %llu, skipped for buffers %llu, "
                   "skipped on an empty ring %llu, ignored %llu",
                   static_cast<unsigned long long>(t.loads), static_cast<unsigned long long>(t.repeats),
                   static_cast<unsigned long long>(t.refused), static_cast<unsigned long long>(t.skip_buffer),
                   static_cast<unsigned long long>(t.skip_empty), static_cast<unsigned long long>(t.ignored));
  checker.progress("post starts %llu, frames done %llu, overlapping opens %llu, aborts %llu "
                   "(%llu in ingest, %llu in post), lock refusals %llu, saturated trigger cycles %llu, resets %llu",
                   static_cast<unsigned long long>(t.post_starts), static_cast<unsigned long long>(t.frames_done),
                   static_cast<unsigned long long>(t.back_to_back), static_cast<unsigned long long>(t.aborts),
                   static_cast<unsigned long long>(t.aborts_ingest), static_cast<unsigned long long>(t.aborts_post),
                   static_cast<unsigned long long>(t.lock_refusals),
                   static_cast<unsigned long long>(t.saturated_triggers), static_cast<unsigned long long>(t.resets));

  // Require every kind of event to have happened
  checker.check(t.loads > 50 && t.repeats > 2 && t.refused > 40 && t.skip_buffer > 5 && t.skip_empty > 2 &&
                    t.post_starts > 50 && t.frames_done > 50 && t.back_to_back > 5 && t.aborts_ingest > 5 &&
                    t.aborts_post > 5 && t.lock_refusals > 3 && t.saturated_triggers > 0,
                "some event kinds were not reached");
  std::fflush(stdout);
  return checker.finish();
}
